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
# with the optimization goal of SYN_GOAL
synth_run = gatesyn tools/synth.tcl top=$(1) goal=$(or $(SYN_GOAL),balanced) lists='$(2)' overrides='$(3)' sdc=$(4) \
  libs='$(5)' macros='$(6)' lefs='$(7)' dont_use='$(8)' threads=$(9) out=$(10) params='$(11)'

# Lines of the constraints that synthesis could not apply, as its log names
# them. Such a line leaves its ports or paths unconstrained.
# $(call synth_sdc_faults,LOG)
synth_sdc_faults = grep -F '[SDC-002]' $(1)

# Synthesis of one unit for layout, at the parameters given, with the
# reference and stage files for its equivalence check in EQUIV_IN. Modules
# of BLACKBOXES stay instances of the cells that MACRO_LIBS gives them.
# $(call synth_unit_run,TOP,LISTS,OVERRIDE_LISTS,SDC,LIBS,MACRO_LIBS,LEFS,DONT_USE,THREADS,OUT,NAME=VALUE ..,EQUIV_IN,BLACKBOXES)
synth_unit_run = $(call synth_run,$(1),$(2),$(3),$(4),$(5),$(6),$(7),$(8),$(9),$(10),$(11)) \
  stages=$(12)/stages reference=$(12)/ref.v blackboxes='$(13)'

# Place and route under the stock OpenROAD flow, with the router standing in
# for OpenROAD and its wiring check in the final report
# $(call layout_run,CONFIG,TARGET,NAME=VALUE ..)
layout_run = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  OPENROAD_EXE=$(shell command -v laypnr) PNR_WIRING_CHECK=$(abspath tools/wiring.tcl) $(3) $(2)

# Equivalence of a routed netlist with the RTL reference that synthesis wrote
# in FOLDER/in. The result is the checker's exit status: 0 for a proof.
# $(call equiv_run,FOLDER,TOP,NETLIST,CLOCKS,LIBS,THREADS,BUDGET_S)
equiv_run = tools/equiv.sh $(1) $(2) $(abspath $(3)) '$(4)' '$(abspath $(5))' $(6) $(7)

# Gate-level simulation of the synthesized netlist from unknown flop values,
# with the kit's cell models and their specify blocks off. GLS_FILES is the
# netlist's file list, which the Makefile writes. The top-level tests take
# these templates in place of SIM_BUILD and SIM_RUN.
GLS_SIM = poppy sim -nospecify --threads 1 --build-threads 2
GLS_SIM_BUILD = $(GLS_SIM) --lint-only -f $(abspath $(GLS_FILES)) -f dv/tb/tb.f dv/gls/kr_gls_progress.sv --top {top}
GLS_SIM_RUN = $(GLS_SIM) --cache {cache} -f $(abspath $(GLS_FILES)) -f dv/tb/tb.f dv/gls/kr_gls_progress.sv --top {top} --seed {seed} {args}
# $(call gls_run,FILES,TESTBENCH,TOP,SEED)
gls_run = $(GLS_SIM) -f $(1) $(2) --top $(3) --seed $(4)
