# Krafla-RDC lint, tests and synthesis checks

BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell n=$$(nproc); echo $$(( n > 8 ? 8 : n )))

TOP := kr_rdc
RTL_LIST := rtl/kr_rdc.f
SVA_LIST := rtl/kr_rdc_sva.f

include tools/tools.mk

# Shipped builds: the defaults and the ends of every parameter range
BUILDS := default small large llr5 llr7 fir8 fir16 cores6 cores12 global6 cpc1
PARAMS_default :=
PARAMS_small := LLR_W=5 FIR_TAPS=8 DET_CORES=6 GLOBAL_CORES=6 DEC_CPC=1
PARAMS_large := LLR_W=7 FIR_TAPS=16 DET_CORES=12 GLOBAL_CORES=24 DEC_CPC=2
PARAMS_llr5 := LLR_W=5
PARAMS_llr7 := LLR_W=7
PARAMS_fir8 := FIR_TAPS=8
PARAMS_fir16 := FIR_TAPS=16
PARAMS_cores6 := DET_CORES=6
PARAMS_cores12 := DET_CORES=12
PARAMS_global6 := GLOBAL_CORES=6
PARAMS_cpc1 := DEC_CPC=1

VERILATOR_LINT := verilator --lint-only -Wall --quiet --top-module $(TOP) rtl/lint/verilator.vlt
# Two of slang's extra warnings are off. A cast to the width a value already
# has keeps a pointer difference modulo its range inside a wider comparison,
# and a unique case keeps its default arm so that an illegal state still has a
# defined next state in synthesis.
SLANG := slang --quiet -Wextra -Wno-useless-cast -Wno-case-redundant-default -Werror --top $(TOP)

# Coverage builds the testbenches in Verilator instead of the simulator. The
# top level is built once, with its default parameters. Its testbench's test
# tasks are inlined into one function of about 150,000 lines, which the
# optimizer takes far longer over than the tests take to run, so the file that
# holds it is compiled without optimization (rtl/lint/coverage_build.mk) and
# every other file at -O1, which runs the tests about three times faster than
# -O0 throughout. The C++ files are not concatenated, so that the large one
# stays alone. The unit testbenches' tests are short, so those are compiled
# without optimization, which takes about a third of the compile time of
# Verilator's default -Os and costs far less than it saves, and their builds
# share Verilator's runtime objects (rtl/lint/coverage_runtime.mk). A test
# goes on past an $error, so a known issue still writes its data.
COVERAGE_VERILATE := verilator --binary --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --build-jobs 2 --Mdir {cache} -o sim \
  rtl/lint/coverage.vlt -f {files} --top-module {top} {params}
COVERAGE_BUILD = $(COVERAGE_VERILATE) -MAKEFLAGS "-f $(abspath rtl/lint/coverage_runtime.mk) \
  COVERAGE_RUNTIME_DIR=$(abspath $(COVERAGE_DIR))/runtime OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
COVERAGE_BUILD_TOP := $(COVERAGE_VERILATE) --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 \
  -MAKEFLAGS "-f $(abspath rtl/lint/coverage_build.mk) OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COVERAGE_RUN := {cache}/sim +verilator+seed+{seed} +verilator+rand+reset+2 +verilator+error+limit+1000 \
  +verilator+coverage+file+{dir}/coverage.dat {args}
COVERAGE_INIT := +verilator+rand+reset+2
# Past the error limit a test can still print its pass line, so an error
# line of the simulator fails the test
COVERAGE_FAIL_LINE := ^(\[[0-9]+\] )?%Error
COVERAGE_DIR = $(BUILD)/coverage
# The unoptimized top level runs several times slower than the simulator, so
# every test's time limit is stretched
COVERAGE_TIMEOUT_SCALE ?= 3
COVERAGE_ENV = SIM_RUN='$(COVERAGE_RUN)' SIM_PARAM='-G{name}={value}' SIM_INIT='$(COVERAGE_INIT)' \
  SIM_FAIL_LINE='$(COVERAGE_FAIL_LINE)' SIM_TIMEOUT_SCALE=$(COVERAGE_TIMEOUT_SCALE)
# Top-level tests run for coverage, chosen by the lines and cover points that
# each adds (see the test plan, section Coverage)
COVERAGE_TOP ?= host_regs host_bad_cmd host_write_gate host_reset_channel host_reset_host host_cut_output \
  read_wrong_lba read_asperity_sm1 read_low_snr_covers read_cut_output \
  mixed_random_s2 mixed_gate_errors mixed_freq_write mixed_reset_channel mixed_reset_decode \
  sys_deadline adapt_reset_replay adapt_target_lms err_deadline err_overflow err_freq_write err_reset_decode
# Unit tests run for coverage: the ones that reach points that the top-level
# tests miss, chosen the same way, or all of them with COVERAGE_UNIT=all
COVERAGE_UNIT ?= tr_kick tr_asperity adapt_lms adapt_llr adapt_capture adapt_hist sched ldpc seq_s1 \
  det_exact fe_fir
COVERAGE_UNIT_NAMES = $(if $(filter all,$(COVERAGE_UNIT)),'unit/*',$(addprefix unit/,$(COVERAGE_UNIT)))
# Files whose cover points must all be hit or named as known issues
COVERAGE_POINTS := dv/tb/kr_cover.sv dv/tb/kr_cover_sched.sv

# Synthesis of the full design at the slow corner of ASAP7, with the kit's
# memory macros for arrays above 4,096 bits, from the platform of the stock
# OpenROAD flow
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SYN_LIBS := $(addprefix $(SYN_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS = $(sort $(wildcard $(SYN_LIB_DIR)/fakeram*.lib $(SYN_LIB_DIR)/fakeregfile*.lib))
SYN_LEFS = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef))
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_SDC := syn/kr_rdc.sdc
SYN_RAM_LIST := syn/ram.f
SYN_THREADS ?= $(JOBS)
# Parameters of the synthesized top, as NAME=VALUE words
SYN_PARAMS ?=
# What synthesis favours beside the constraints: balanced, speed or area
SYN_GOAL ?= balanced

# Layout of the units on ASAP7 at the slow and fast corners. Each unit is
# synthesized alone against the unit constraints, then placed and routed by
# the stock OpenROAD flow from the same constraints and settings. A unit goes
# at its default sizes unless PNR_PARAMS_<unit> gives others. The detector
# bank (det) follows its core (detcore), whose layout it places six times as
# a block, so that every path between the bank and its cores is timed.
# make pnr is the release check: every layout, then the equivalence of every
# routed netlist, then the gate-level runs of the synthesized whole design,
# then the summary.
PNR_UNITS ?= hif seq wrf sync fe fifo adapt detcore det tr sched ilvslot ilv ldpc
PNR_DIR = $(BUILD)/pnr
PNR_SETTINGS := syn/pnr
PNR_SDC := $(PNR_SETTINGS)/kr_unit.sdc
# Threads of each unit's synthesis, layout and equivalence check. The units
# go one after another, so each can take every core.
PNR_CORES ?= $(JOBS)
PNR_PKG_FILES := rtl/pkg/kr_pkg.sv rtl/pkg/kr_code_pkg.sv
# Prefix for the synthesis and layout commands, such as a lock shared with
# other large jobs on the same machine
BIG_JOB ?=

PNR_TOP_hif := kr_hif
PNR_TOP_seq := kr_seq
PNR_TOP_wrf := kr_wrf
PNR_TOP_sync := kr_sync
PNR_TOP_fe := kr_fe
# Timing recovery whole, flat, at its only size
PNR_TOP_tr := kr_tr
PNR_TOP_sched := kr_sched
# The interleave buffer whole and flat at its smallest sizes, and one slot
# with its memories alone
PNR_TOP_ilv := kr_ilv
PNR_PARAMS_ilv := LLR_W=5 DEC_CPC=1
PNR_TOP_ilvslot := kr_ilv_slot
PNR_LIST_ilvslot := rtl/common/common.f rtl/ilv/ilv.f
PNR_PARAMS_ilvslot := LLR_W=5
PNR_TOP_adapt := kr_adapt
PNR_TOP_fifo := kr_async_fifo
# One core of the detector bank, laid out as the block that the bank places
PNR_TOP_detcore := kr_det_core
PNR_LIST_detcore := rtl/common/common.f rtl/det/det.f
PNR_PARAMS_detcore := LLR_W=5
PNR_CONFIG_detcore := $(PNR_SETTINGS)/kr_det_core.mk
# The detector bank at its smallest sizes (six cores, 5-bit LLRs and the
# inline bank's 16 lanes), with the core layout above as its six blocks
PNR_TOP_det := kr_det
PNR_PARAMS_det := LLR_W=5 DET_CORES=6 IO_LANES=16
PNR_BLOCKS_det := detcore
PNR_CONFIG_det := $(PNR_SETTINGS)/kr_det.mk
# The decoder at the smallest sizes
PNR_TOP_ldpc := kr_ldpc
PNR_PARAMS_ldpc := DEC_CPC=1 LLR_W=5
PNR_LIST_fifo := rtl/common/common.f
# The command FIFO of the host interface
PNR_PARAMS_fifo := WIDTH=129 DEPTH=16
# Reduced sizes, the smallest of the parameter ranges
PNR_PARAMS_adapt := FIR_TAPS=8 LLR_W=5
PNR_TOP = $(PNR_TOP_$(1))
PNR_LIST = $(or $(PNR_LIST_$(1)),rtl/common/common.f rtl/$(1)/$(1).f)

PNR_CLOCKS_hif := clk_host clk_ch
PNR_CLOCKS_fifo := wr_clk rd_clk
# Kinds of clock-domain crossing that each two-clock unit holds, each of
# which the layout summary requires to be timed under its delay limit
PNR_CROSSINGS_hif := gray storage handshake
PNR_CROSSINGS_fifo := gray storage
PNR_CLOCKS = $(or $(PNR_CLOCKS_$(1)),clk)
PNR_CONFIG = $(or $(PNR_CONFIG_$(1)),$(PNR_SETTINGS)/config.mk)
PNR_RESULTS = $(PNR_DIR)/$(1)/flow/results/asap7/$(call PNR_TOP,$(1))/base
PNR_ROUTED = $(call PNR_RESULTS,$(1))/6_final.v
# A unit laid out as a block of another: the stem of its abstract views
# (.lef, _WC.lib and _BC.lib), which the flow writes beside its layout
PNR_ABSTRACT = $(abspath $(call PNR_RESULTS,$(1))/$(call PNR_TOP,$(1)))
PNR_BLOCK_TOPS = $(foreach block,$(PNR_BLOCKS_$(1)),$(call PNR_TOP,$(block)))
PNR_BLOCK_LIBS = $(foreach block,$(PNR_BLOCKS_$(1)),$(call PNR_ABSTRACT,$(block))_WC.lib)
PNR_FLOW_VARS = WORK_HOME=$(abspath $(PNR_DIR)/$(1)/flow) NUM_CORES=$(PNR_CORES) PNR_TOP=$(call PNR_TOP,$(1)) \
  PNR_NETLIST=$(abspath $(PNR_DIR)/$(1)/synth/$(call PNR_TOP,$(1)).v) PNR_SDC=$(abspath $(PNR_SDC)) \
  PNR_SETTINGS_DIR=$(abspath $(PNR_SETTINGS)) PNR_MACROS="$$(cat $(PNR_DIR)/$(1)/macros.txt)" \
  PNR_CROSSINGS="$(PNR_CROSSINGS_$(1))" PNR_BLOCKS="$(foreach block,$(PNR_BLOCKS_$(1)),$(call PNR_ABSTRACT,$(block)))"
EQUIV_BUDGET ?= 1800

PNR_KNOWN := $(sort $(PNR_UNITS) $(patsubst PNR_TOP_%,%,$(filter PNR_TOP_%,$(.VARIABLES))))

.PHONY: pnr equiv $(addprefix pnr-,$(PNR_KNOWN)) $(addprefix equiv-,$(PNR_KNOWN)) $(addprefix pnr-block-,$(PNR_KNOWN))

# A failed step does not stop the ones after it. The gate-level runs need the
# netlist of make synth, which make pnr does not build.
pnr:
	@failed=; \
	step() { \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$1 || failed="$$failed $$1"; \
	  echo "pnr: $$1 took $$(( $$(date +%s) - start )) s"; \
	}; \
	for unit in $(PNR_UNITS); do step pnr-$$unit; done; \
	for unit in $(PNR_UNITS); do step equiv-$$unit; done; \
	if test -s $(GLS_NETLIST); then \
	  step gls; \
	else \
	  echo "pnr: no synthesized netlist $(GLS_NETLIST) for the gate-level runs, run make synth first"; \
	  failed="$$failed gls"; \
	fi; \
	$(PYTHON) scripts/pnr_report.py --dir $(PNR_DIR) $(PNR_UNITS) || failed="$$failed summary"; \
	if test -n "$$failed"; then echo "pnr: failed:$$failed"; exit 1; fi; \
	echo "pnr: every check passed"

$(addprefix pnr-,$(PNR_KNOWN)): pnr-%:
	@test -n "$(call PNR_TOP,$*)" || { echo "pnr: no top module for unit $*"; exit 1; }
	@$(foreach block,$(PNR_BLOCKS_$*),$(MAKE) --no-print-directory pnr-block-$(block) &&) true
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@printf '%s\n' $(PNR_PKG_FILES) > $(PNR_DIR)/$*/pkg.f
	@echo "synthesis of $(call PNR_TOP,$*), log in $(PNR_DIR)/$*/synth/synth.log"
	@mkdir -p $(PNR_DIR)/$*/synth
	@$(BIG_JOB) $(call synth_unit_run,$(call PNR_TOP,$*),$(PNR_DIR)/$*/pkg.f $(call PNR_LIST,$*),$(SYN_RAM_LIST),$(PNR_SDC),$(SYN_LIBS),$(SYN_MACROS) $(call PNR_BLOCK_LIBS,$*),$(SYN_LEFS),$(SYN_DONT_USE),$(PNR_CORES),$(PNR_DIR)/$*/synth,$(PNR_PARAMS_$*),$(PNR_DIR)/$*/equiv/in,$(call PNR_BLOCK_TOPS,$*)) \
	  > $(PNR_DIR)/$*/synth/synth.log 2>&1 || { tail -n 40 $(PNR_DIR)/$*/synth/synth.log; exit 1; }
	@grep -o 'fake[a-z0-9]*_[0-9]*x[0-9]*' $(PNR_DIR)/$*/synth/$(call PNR_TOP,$*).v | sort -u | xargs > $(PNR_DIR)/$*/macros.txt || true
	@echo "layout of $(call PNR_TOP,$*), logs in $(PNR_DIR)/$*/flow/logs"
	@$(BIG_JOB) $(call layout_run,$(call PNR_CONFIG,$*),finish,$(call PNR_FLOW_VARS,$*)) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/$*/flow.log; exit 1; }

# A block is laid out again unless its layout is newer than the RTL, the
# constraints, the shared layout settings, its own (named after its top) and
# the Makefile. It must meet its own targets, its routed netlist proved equal
# to its RTL, before another unit takes it.
# The flow then writes its abstract views from the final layout.
PNR_BLOCK_INPUTS = rtl tools syn/ram.f $(wildcard syn/*.sv) Makefile $(PNR_SDC) \
  $(addprefix $(PNR_SETTINGS)/,config.mk macro_align.tcl signoff_report.tcl) \
  $(wildcard $(PNR_SETTINGS)/$(call PNR_TOP,$(1))*)

$(addprefix pnr-block-,$(PNR_KNOWN)): pnr-block-%:
	@if test -s $(call PNR_ROUTED,$*) && \
	  test -z "$$(find $(call PNR_BLOCK_INPUTS,$*) -type f -newer $(call PNR_ROUTED,$*) | head -n 1)"; then \
	  echo "layout of $(call PNR_TOP,$*) is newer than its sources, kept as a block"; \
	else $(MAKE) --no-print-directory pnr-$* || exit 1; fi
	@if test "$$(cat $(PNR_DIR)/$*/equiv/result 2>/dev/null)" = 0 && \
	  test $(PNR_DIR)/$*/equiv/result -nt $(call PNR_ROUTED,$*); then \
	  echo "equivalence of $(call PNR_TOP,$*) proved after its layout, kept"; \
	else $(MAKE) --no-print-directory equiv-$* || exit 1; fi
	@$(PYTHON) scripts/pnr_report.py --dir $(PNR_DIR) $*
	@if test -z "$$(for view in .lef _WC.lib _BC.lib; do \
	  test $(call PNR_ABSTRACT,$*)$$view -nt $(call PNR_ROUTED,$*) || echo stale; done)"; then \
	  echo "abstract of $(call PNR_TOP,$*) is newer than its layout, kept"; \
	else echo "abstract of $(call PNR_TOP,$*), log in $(PNR_DIR)/$*/abstract.log"; \
	  $(BIG_JOB) $(call layout_run,$(call PNR_CONFIG,$*),do-generate_abstract,$(call PNR_FLOW_VARS,$*)) \
	  > $(PNR_DIR)/$*/abstract.log 2>&1 || { tail -n 40 $(PNR_DIR)/$*/abstract.log; exit 1; }; fi
	@for view in .lef _WC.lib _BC.lib; do test -s $(call PNR_ABSTRACT,$*)$$view || \
	  { echo "pnr: no abstract view $(call PNR_ABSTRACT,$*)$$view"; exit 1; }; done

# Each routed netlist against the RTL of its unit, at the same parameters
equiv:
	@status=0; \
	for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory equiv-$$unit || status=1; done; \
	exit $$status

$(addprefix equiv-,$(PNR_KNOWN)): equiv-%:
	@test -s $(call PNR_ROUTED,$*) || { echo "equiv: no routed netlist of $*, lay it out first (make pnr-$*)"; exit 1; }
	@$(BIG_JOB) $(call equiv_run,$(PNR_DIR)/$*/equiv,$(call PNR_TOP,$*),$(call PNR_ROUTED,$*),$(call PNR_CLOCKS,$*),$(SYN_LIBS) $(SYN_MACROS) $(call PNR_BLOCK_LIBS,$*),$(PNR_CORES),$(EQUIV_BUDGET))

# Gate-level runs of the synthesized whole design (make synth first): the
# reset test from unknown flop values, then one read and one write test of the
# top-level testbench. The testbench's bound checkers need the RTL hierarchy
# and stay out.
GLS_NETLIST ?= $(BUILD)/synth/$(TOP).v
GLS_DIR = $(BUILD)/gls
GLS_FILES = $(GLS_DIR)/files.f
GLS_CELL_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v))
# Tests to run, such as top/read_basic; all of dv/gls/tests.txt by default
GLS_ONLY ?=
GLS_MODELS := $(addprefix dv/gls/,kr_gls_fakeram.sv kr_gls_fakeregfile.sv kr_gls_macros.sv kr_gls_rdc.sv)

.PHONY: gls gls-reset gls-tests
gls:
	@status=0; \
	$(MAKE) --no-print-directory gls-reset || status=1; \
	$(MAKE) --no-print-directory gls-tests || status=1; \
	exit $$status

$(GLS_FILES): $(GLS_NETLIST)
	@test -s $(GLS_NETLIST) || { echo "gls: no netlist $(GLS_NETLIST), run make synth first"; exit 1; }
	@test -n "$(GLS_CELL_MODELS)" || { echo "gls: no cell models in $(PLATFORM_DIR)/verilog/stdcell"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@sed '0,/^module $(TOP)\b/s//module $(TOP)_gates/' $(GLS_NETLIST) > $(GLS_DIR)/$(TOP)_gates.v
	@printf '%s\n' +define+KR_GATE_LEVEL $(PNR_PKG_FILES) $(GLS_CELL_MODELS) $(GLS_MODELS) $(abspath $(GLS_DIR)/$(TOP)_gates.v) > $@

# The reset test runs twice, with either domain released first
gls-reset: $(GLS_FILES)
	@status=0; \
	for order in host_first channel_first; do \
	  log=$(GLS_DIR)/reset_$$order.log; \
	  echo "gate-level reset test, $$order, log in $$log"; \
	  $(call gls_run,$(GLS_FILES),dv/gls/kr_gls_reset_tb.sv,kr_gls_reset_tb,1) +$$order > $$log 2>&1; \
	  code=$$?; tail -n 6 $$log; \
	  test $$code -eq 0 && grep -q '^PASS' $$log || status=1; \
	done; \
	exit $$status

# A gate-level run of the whole design takes about 14 GB, so the tests run one
# at a time
gls-tests: $(GLS_FILES)
	SIM_BUILD='$(GLS_SIM_BUILD)' SIM_RUN='$(GLS_SIM_RUN)' \
	  $(PYTHON) scripts/run_tests.py --kind top --top-list dv/gls/tests.txt \
	  --build $(GLS_DIR)/tests --jobs 1 $(if $(GLS_ONLY),--only $(GLS_ONLY))

# Seconds of each test and build in an earlier run. The runner starts the
# longest work first by them, so that on few cores no core waits at the end
# for one long test. Each run writes its own table as run_times.txt in its
# build folder; copy it here when tests are added or change much.
TEST_TIMES := dv/tests/run_times_test.txt
COVERAGE_TIMES := dv/tests/run_times_coverage.txt

# Verilator's lint takes about ten times as long as slang's, so its jobs start
# first and slang's fill the other core at the end
LINT_JOBS := $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) lint-slang-checkers
ELAB_JOBS := $(addprefix elab-,$(BUILDS))

.PHONY: lint test elab coverage mutants synth synth-ldpc clean $(LINT_JOBS) $(ELAB_JOBS)

lint:
	@$(MAKE) --no-print-directory -k -O -j$(JOBS) $(LINT_JOBS)

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	$(VERILATOR_LINT) $(addprefix -G,$(PARAMS_$*)) -f $(RTL_LIST)

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	$(SLANG) $(addprefix -G ,$(PARAMS_$*)) -f $(RTL_LIST)

lint-slang-checkers:
	$(SLANG) -f $(RTL_LIST) -f $(SVA_LIST)

test:
	$(PYTHON) scripts/run_tests.py --build $(BUILD)/test --jobs $(JOBS) --times $(TEST_TIMES) \
	  --write-times $(BUILD)/test/run_times.txt

elab:
	@$(MAKE) --no-print-directory -k -O -j$(JOBS) $(ELAB_JOBS)

$(ELAB_JOBS): elab-%:
	@mkdir -p $(BUILD)/elab
	$(call synth_lint,$(TOP),$(RTL_LIST),$(PARAMS_$*)) > $(BUILD)/elab/$*.log 2>&1 \
	  || { cat $(BUILD)/elab/$*.log; exit 1; }

# A top-level test takes the case files that make test generated for it, where
# no source is newer than they are, instead of generating them again
coverage:
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@echo "coverage: $(words $(COVERAGE_UNIT)) unit and $(words $(COVERAGE_TOP)) top-level tests, logs in $(COVERAGE_DIR)"
	@status=0; \
	$(COVERAGE_ENV) SIM_BUILD='$(COVERAGE_BUILD)' SIM_BUILD_TOP='$(COVERAGE_BUILD_TOP)' \
	  $(PYTHON) scripts/run_tests.py --build $(COVERAGE_DIR) --jobs $(JOBS) --times $(COVERAGE_TIMES) \
	  --write-times $(COVERAGE_DIR)/run_times.txt --generated-from $(BUILD)/test \
	  --only $(COVERAGE_UNIT_NAMES) $(addprefix top/,$(COVERAGE_TOP)) || status=1; \
	$(PYTHON) scripts/merge_coverage.py --out $(COVERAGE_DIR)/merged --results $(COVERAGE_DIR)/results.tsv \
	  --cover-file $(COVERAGE_POINTS) || status=1; \
	exit $$status

# A baseline test that make test has just passed or failed on the same
# sources is not run again
mutants:
	$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) \
	  --baseline-results $(BUILD)/test/results.tsv

synth:
	@test -d $(SYN_LIB_DIR) || { echo "synth: no ASAP7 libraries in $(SYN_LIB_DIR)"; exit 1; }
	@rm -rf $(BUILD)/synth && mkdir -p $(BUILD)/synth
	@echo "synthesis of $(TOP), log in $(BUILD)/synth/synth.log"
	@$(call synth_run,$(TOP),$(RTL_LIST),$(SYN_RAM_LIST),$(SYN_SDC),$(SYN_LIBS),$(SYN_MACROS),$(SYN_LEFS),$(SYN_DONT_USE),$(SYN_THREADS),$(BUILD)/synth,$(SYN_PARAMS)) \
	  > $(BUILD)/synth/synth.log 2>&1 || { tail -n 40 $(BUILD)/synth/synth.log; exit 1; }
	@cat $(BUILD)/synth/reports/summary.txt $(BUILD)/synth/reports/clocks.txt $(BUILD)/synth/reports/units.txt
	@if $(call synth_sdc_faults,$(BUILD)/synth/synth.log); then \
	  echo "synth: the constraint lines above were not applied"; exit 1; fi

# The decoder synthesized alone at default parameters against its own
# constraints, which fails on any failing clk_ch endpoint. It takes well under
# a minute, so CI runs it and a change to the decoder or to the RAM mapping
# that breaks its timing shows without the whole design.
synth-ldpc:
	@$(MAKE) --no-print-directory synth TOP=kr_ldpc RTL_LIST=syn/kr_ldpc.f SYN_SDC=syn/kr_ldpc.sdc \
	  SYN_PARAMS= BUILD=$(BUILD)/ldpc
	@awk '$$1 == "clk_ch" && $$5 == "setup" { found = 1; if ($$7 == "none" || $$7 < 0) missed = 1 } \
	  END { exit !(found && !missed) }' $(BUILD)/ldpc/synth/reports/clocks.txt \
	  || { echo "synth-ldpc: clk_ch missed or not reported"; exit 1; }

clean:
	rm -rf $(BUILD)

# Long random mixed traffic outside CI, 30 steps on each of four seeds
.PHONY: mixed-long
mixed-long:
	$(PYTHON) scripts/run_tests.py --kind top --top-list dv/tests/mixed/long_tests.txt \
	  --build $(BUILD)/mixed-long --jobs $(JOBS)

# Every read-gate low time at every lead after a read of each zone, outside CI
.PHONY: system-long
system-long:
	$(PYTHON) scripts/run_tests.py --kind top --top-list dv/tests/system/long_tests.txt \
	  --build $(BUILD)/system-long --jobs $(JOBS)

# Use case 1 outside CI: UC1_SECTORS reads at each of the three SNR points in
# UC1_SNR (by default those of make operating-points), in runs of UC1_RUN_READS
# reads that each start from reset with the plant at +0.2% or -0.2%, each read
# compared with the floating-point read model on the ADC words that the block
# took. UC1_SIM_JOBS runs are simulated at a time. UC1_RUNS names the runs of
# each point to simulate (run 0 is the first), so that a sweep can be split
# over processes with the seeds of the whole sweep, and such a part reports its
# runs without a verdict on the use case.
UC1_SNR ?= $(shell awk '!/^\#/ { print $$2 }' $(BUILD)/operating_points.txt 2>/dev/null)
UC1_SECTORS ?= 200
UC1_RUN_READS ?= 20
UC1_SIM_JOBS ?= 1
UC1_SEED ?= 1
UC1_RUNS ?=
# Model reads run in parallel in the check steps of the long runs
MODEL_JOBS ?= 2

.PHONY: uc1
uc1:
	@test -n "$(UC1_SNR)" || { echo 'uc1: run make operating-points or give three SNR points, as in make uc1 UC1_SNR="16.5 17 17.5"'; exit 1; }
	$(PYTHON) dv/tests/read/model_compare.py sweep --snr $(UC1_SNR) --sectors $(UC1_SECTORS) \
	  --run-reads $(UC1_RUN_READS) --sim-jobs $(UC1_SIM_JOBS) --seed $(UC1_SEED) --build $(BUILD)/uc1 \
	  --jobs $(MODEL_JOBS) $(if $(UC1_RUNS),--runs $(UC1_RUNS))

# Use case 4 outside CI: UC4_SECTORS reads with a sector pulse every 4,736
# cycles at the 1% point UC4_SNR (the last point of UC1_SNR), from reset with
# the plant at +0.2% for an even UC4_SEED and -0.2% for an odd one, random
# completion backpressure, each read compared with the read model, then one
# read at a wrong LBA. CI runs eight of them (top/sys_full_rate).
UC4_SECTORS ?= 64
UC4_SNR ?= $(lastword $(UC1_SNR))
UC4_SEED ?= 0

.PHONY: uc4
uc4:
	@test -n "$(UC4_SNR)" || { echo 'uc4: run make operating-points or give the 1% point, as in make uc4 UC4_SNR=17.92'; exit 1; }
	$(PYTHON) dv/tests/system/system_case.py run sys_full_rate_long --snr $(UC4_SNR) \
	  --sectors $(UC4_SECTORS) --seed $(UC4_SEED) --build $(BUILD)/uc4 --jobs $(MODEL_JOBS)

# Use case 6 outside CI: the LMS from the default taps over a live read and
# UC6_PASSES replays of its capture at each point of UC6_SNR (the 1% point of
# use case 1 from make operating-points, and a high SNR), on the nominal plant
# and on a PW50/T 2.8 plant, each against the Wiener solution of the same
# samples, then one replay under the frozen taps, printed beside the model's
# read of the capture
UC6_SNR ?= 17.92 30
UC6_PASSES ?= 6

.PHONY: uc6
uc6:
	$(PYTHON) dv/tests/adapt/adapt_case.py uc6 --snr $(UC6_SNR) --passes $(UC6_PASSES) --build $(BUILD)/uc6

# The same points on the adaptation model, outside CI: the LMS with the timing
# unit's windowed Viterbi decisions, with the written bits, with TAP_MU 0 and
# with decisions one word late, on records played at the bit centres
.PHONY: uc6-model
uc6-model:
	$(PYTHON) dv/tests/adapt/lms_study.py --snr $(UC6_SNR)

# Timing-recovery figures on the floating-point model, outside CI. The
# operating points (SNRs where about 30%, 10% and 1% of 200 sectors fail on the
# read model through its own timing loop) feed use case 1 and the lock and
# pull-in studies. OP_SNR measures the SNRs given instead of searching, and
# OP_CHECK_SCALE runs the model with another check-message scale for comparison.
# The equalized samples are kept for codec-study and engine-load.
# operating-points-centres samples at the bit centres instead.
FIGURE_JOBS ?= 4
OP_SECTORS ?= 200
TR_DEVICES ?= viterbi:8,8

.PHONY: operating-points operating-points-centres tr-uc3 tr-lock tr-decode tr-pullin
operating-points:
	$(PYTHON) dv/model/operating_points.py --jobs $(FIGURE_JOBS) --cache $(BUILD)/codec_study \
	  --sectors $(OP_SECTORS) $(if $(OP_SNR),--snr $(OP_SNR)) \
	  $(if $(OP_CHECK_SCALE),--check-scale $(OP_CHECK_SCALE) --out $(BUILD)/operating_points_$(OP_CHECK_SCALE).txt,\
	  --out $(BUILD)/operating_points.txt)

operating-points-centres:
	$(PYTHON) dv/model/operating_points.py --centres --jobs $(FIGURE_JOBS) \
	  --out $(BUILD)/operating_points_centres.txt

# Use case 3 on 16 jittered reads from each of 32 starting phases at each offset limit. The
# worst phase at each offset is written for the top-level tests.
TR_UC3_CASE ?= dv/tests/cases/tr_uc3_worst_phase.txt

tr-uc3:
	$(PYTHON) dv/model/timing_study.py uc3 --jobs $(FIGURE_JOBS) --chunk 4 --worst-out $(TR_UC3_CASE)

# Bit-exact detector and decoder chain against the floating-point read model at
# the use case 1 points, for each LLR width and check normalization, on samples
# taken through the model's timing loop as the operating points are. The read
# model also runs with each scale of CODEC_MODEL_SCALES on the same samples.
CODEC_SNR ?= 17.75 17.81 17.92
CODEC_SECTORS ?= 60
CODEC_WIDTHS ?= 5 6 7
CODEC_RULES ?= down model
CODEC_MODEL_SCALES ?= 0.75

.PHONY: codec-study engine-load
codec-study:
	$(PYTHON) dv/model/codec_study.py --snr $(CODEC_SNR) --sectors $(CODEC_SECTORS) --widths $(CODEC_WIDTHS) \
	  --rules $(CODEC_RULES) --model-scales $(CODEC_MODEL_SCALES) --jobs $(FIGURE_JOBS) \
	  --cache $(BUILD)/codec_study

# Loads of the global bank and both decoders on a full-rate stream at the 1%
# point, from the bit-exact chain's iteration counts at each LLR width
ENGINE_SNR ?= 17.92
ENGINE_WIDTHS ?= 5 6 7

engine-load:
	$(PYTHON) dv/model/engine_load.py --snr $(ENGINE_SNR) --widths $(ENGINE_WIDTHS) --jobs $(FIGURE_JOBS) \
	  --cache $(BUILD)/codec_study

# Lock at the use case 1 points, cold and with the zone frequency known, 200 reads at each
# offset limit. TR_LOCK_ALLOWED gives the losses allowed at each point in the order of
# TR_LOCK_SNR. Both runs go ahead when the first misses, and the target fails if either does.
TR_LOCK_SNR ?= 17.75 17.81 17.92
TR_LOCK_ALLOWED ?= 2 0 0
TR_LOCK_SECTORS ?= 200
TR_LOCK_CHUNK ?= 200

tr-lock:
	status=0; \
	$(PYTHON) dv/model/timing_study.py lock --devices $(TR_DEVICES) --snr $(TR_LOCK_SNR) \
	  --allowed $(TR_LOCK_ALLOWED) --sectors $(TR_LOCK_SECTORS) --chunk $(TR_LOCK_CHUNK) --jobs $(FIGURE_JOBS) \
	  --save $(BUILD)/tr_lock/cold || status=1; \
	$(PYTHON) dv/model/timing_study.py lock --devices $(TR_DEVICES) --snr $(TR_LOCK_SNR) \
	  --allowed $(TR_LOCK_ALLOWED) --sectors $(TR_LOCK_SECTORS) --chunk $(TR_LOCK_CHUNK) --jobs $(FIGURE_JOBS) \
	  --save $(BUILD)/tr_lock/warm --warm || status=1; \
	exit $$status

# The lock monitor's verdicts on the reads that tr-lock saved, for the present rule and others,
# and the losses in the first lock window that a linear estimator cannot avoid
.PHONY: tr-monitor tr-bound
tr-monitor:
	$(PYTHON) dv/model/timing_study.py monitor --save $(BUILD)/tr_lock

tr-bound:
	$(PYTHON) dv/model/timing_study.py bound --sectors 40000 --jobs $(FIGURE_JOBS)

tr-decode:
	@test -s $(BUILD)/operating_points.txt || { echo "tr-decode: run make operating-points first"; exit 1; }
	$(PYTHON) dv/model/timing_study.py decode --points $(BUILD)/operating_points.txt \
	  --sectors 50 --chunk 25 --jobs $(FIGURE_JOBS) --warm

tr-pullin:
	@test -s $(BUILD)/operating_points.txt || { echo "tr-pullin: run make operating-points first"; exit 1; }
	$(PYTHON) dv/model/timing_study.py pullin --points $(BUILD)/operating_points.txt --sectors 20 \
	  --stretches 512 768 1152 --jobs $(FIGURE_JOBS)

.PHONY: tr-window
tr-window:
	$(PYTHON) dv/model/timing_study.py window --sectors 64 --jobs $(FIGURE_JOBS) --warm
	$(PYTHON) dv/model/timing_study.py window --sectors 64 --jobs $(FIGURE_JOBS)

# Use case 3 in the unit testbench: the eight parts of the phase sweep, then
# the table of every phase and offset from the reads that the parts recorded.
# The summary fails on a missing part as on a missed figure.
.PHONY: tr-uc3-unit
tr-uc3-unit:
	-$(PYTHON) scripts/run_tests.py --build $(BUILD)/test --jobs $(JOBS) --only 'unit/tr_uc3_*'
	$(PYTHON) dv/unit/tr/uc3_summary.py $(BUILD)/test/runs/unit

# Formal proofs at small sizes. Each prints its result, its method and its
# depth. A harness that proves an induction step by itself says so in a
# "# method:" line of its .sby file. A proof that fails, times out or cannot run fails the target, unless
# the known-issues list names it (formal/NAME).
FORMAL_PROOFS := kr_ilv_map kr_seq_queue kr_async_fifo kr_sched_jobs kr_det_acs kr_det_acs_backward
FORMAL_TIMEOUT ?= 300

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))
formal:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-,$(FORMAL_PROOFS)) > /dev/null 2>&1; \
	status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  dir=$(BUILD)/formal/$$proof; \
	  result=$$(cat $$dir/result 2>/dev/null || echo "NOT RUN"); \
	  mode=$$(sed -n 's/^mode *//p' dv/formal/$$proof.sby); \
	  depth=$$(sed -n 's/^depth *//p' dv/formal/$$proof.sby); \
	  engine=$$(sed -n '/^\[engines\]/{n;p;}' dv/formal/$$proof.sby); \
	  method=$$(sed -n 's/^# method: *//p' dv/formal/$$proof.sby); \
	  case "$$mode $$engine" in \
	    "prove abc pdr") kind="unbounded (pdr)";; \
	    prove*) kind="unbounded (k-induction, depth $${depth:-20})";; \
	    *) kind="bounded, depth $${depth:-20}";; \
	  esac; \
	  kind=$${method:-$$kind}; \
	  known=$$(awk -F'|' -v name=formal/$$proof '{ sub(/#.*/, ""); gsub(/^[ \t]+|[ \t]+$$/, "", $$1) } \
	    $$1 == name { sub(/^[ \t]+/, "", $$2); print $$2 }' dv/tests/known_issues.txt); \
	  note=""; \
	  if [ "$$result" != PASS ] && [ -n "$$known" ]; then note="known issue: $$known"; result="$$result, KNOWN"; \
	  elif [ "$$result" != PASS ]; then status=1; \
	  elif [ -n "$$known" ]; then note="listed as a known issue but passes"; fi; \
	  printf '%-20s %-16s %-42s %s\n' $$proof "$$result" "$$kind" "$$note"; \
	done; \
	exit $$status

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@rm -rf $(BUILD)/formal/$* && mkdir -p $(BUILD)/formal/$*
	@(cd dv/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(BUILD))/formal/$* $*.sby) \
	  > $(BUILD)/formal/$*.log 2>&1; \
	code=$$?; \
	result=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $(BUILD)/formal/$*.log | tail -n 1); \
	if [ $$code -eq 124 ]; then result=TIMEOUT; fi; \
	echo "$${result:-ERROR}" > $(BUILD)/formal/$*/result; \
	test "$$result" = PASS
