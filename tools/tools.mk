# Command lines of the simulator, synthesis, the router and the equivalence checker

# Simulator. The test runner fills the {fields} for each test: {files} is one
# file list, {params} expands to one SIM_PARAM per parameter, {args} to the
# test's plusargs. The build step only checks that the design elaborates, and
# the compiled image is kept in {cache} by the first run.
SIM_BUILD = poppy sim --lint-only -f {files} --top {top} {params}
SIM_RUN = poppy sim --threads 1 --build-threads 2 --cache {cache} -f {files} --top {top} {params} --seed {seed} {args}
SIM_PARAM = -G{name}={value}
# A test with init=random runs the block, {dut}, in two states from random
# values drawn from the test's seed
SIM_INIT = --two-state=random:{seed} --two-state-module {dut}
export SIM_BUILD SIM_RUN SIM_PARAM SIM_INIT

# Synthesis reads the whole design and refuses latches, combinational loops,
# undriven and multiply driven nets. The clock gate is a library cell.
# $(call synth_lint,TOP,FILE_LIST,NAME=VALUE ..)
synth_lint = gatesyn lint --top $(1) --rules chip --no-latches --blackbox kr_clock_gate -f $(2) $(addprefix -G,$(3))

# Versions for tools/README.rst
tool_versions = poppy --version; gatesyn --version; laypnr --version; eqcheck --version

# Synthesis of the whole design with its timing reports. The script reads the
# file lists itself, so that synthesis models of the RAM wrappers replace the
# behavioural ones.
# $(call synth_run,TOP,LISTS,OVERRIDE_LISTS,SDC,LIBS,MACRO_LIBS,LEFS,DONT_USE,THREADS,OUT,NAME=VALUE ..)
synth_run = gatesyn tools/synth.tcl top=$(1) lists='$(2)' overrides='$(3)' sdc=$(4) \
  libs='$(5)' macros='$(6)' lefs='$(7)' dont_use='$(8)' threads=$(9) out=$(10) params='$(11)'
