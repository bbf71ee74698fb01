# Krafla-RDC lint, tests and synthesis checks

BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell n=$$(nproc); echo $$(( n > 8 ? 8 : n )))

TOP := kr_rdc
RTL_LIST := rtl/kr_rdc.f
SVA_LIST := rtl/kr_rdc_sva.f

include tools/tools.mk

# Shipped builds: the defaults and the ends of every parameter range
BUILDS := default small large llr5 llr7 fir8 fir16 cores6 cores12 cpc1
PARAMS_default :=
PARAMS_small := LLR_W=5 FIR_TAPS=8 DET_CORES=6 DEC_CPC=1
PARAMS_large := LLR_W=7 FIR_TAPS=16 DET_CORES=12 DEC_CPC=2
PARAMS_llr5 := LLR_W=5
PARAMS_llr7 := LLR_W=7
PARAMS_fir8 := FIR_TAPS=8
PARAMS_fir16 := FIR_TAPS=16
PARAMS_cores6 := DET_CORES=6
PARAMS_cores12 := DET_CORES=12
PARAMS_cpc1 := DEC_CPC=1

VERILATOR_LINT := verilator --lint-only -Wall --quiet --top-module $(TOP) rtl/lint/verilator.vlt
# Two of slang's extra warnings are off. A cast to the width a value already
# has keeps a pointer difference modulo its range inside a wider comparison,
# and a unique case keeps its default arm so that an illegal state still has a
# defined next state in synthesis.
SLANG := slang --quiet -Wextra -Wno-useless-cast -Wno-case-redundant-default -Werror --top $(TOP)

# Coverage builds the top-level testbench in Verilator instead of the simulator
COVERAGE_BUILD := verilator --binary --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 --Mdir {cache} -o sim \
  rtl/lint/coverage.vlt -f {files} --top-module {top} {params}
COVERAGE_RUN := {cache}/sim +verilator+seed+{seed} +verilator+coverage+file+{dir}/coverage.dat {args}
COVERAGE_KIND ?= top

LINT_JOBS := $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b)) lint-slang-checkers
ELAB_JOBS := $(addprefix elab-,$(BUILDS))

.PHONY: lint test elab coverage mutants clean $(LINT_JOBS) $(ELAB_JOBS)

lint:
	@$(MAKE) --no-print-directory -k -O -j$(JOBS) $(LINT_JOBS)

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	$(VERILATOR_LINT) $(addprefix -G,$(PARAMS_$*)) -f $(RTL_LIST)

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	$(SLANG) $(addprefix -G ,$(PARAMS_$*)) -f $(RTL_LIST)

lint-slang-checkers:
	$(SLANG) -f $(RTL_LIST) -f $(SVA_LIST)

test:
	$(PYTHON) scripts/run_tests.py --build $(BUILD)/test --jobs $(JOBS)

elab:
	@$(MAKE) --no-print-directory -k -O -j$(JOBS) $(ELAB_JOBS)

$(ELAB_JOBS): elab-%:
	@mkdir -p $(BUILD)/elab
	$(call synth_lint,$(TOP),$(RTL_LIST),$(PARAMS_$*)) > $(BUILD)/elab/$*.log 2>&1 \
	  || { cat $(BUILD)/elab/$*.log; exit 1; }

coverage:
	SIM_BUILD='$(COVERAGE_BUILD)' SIM_RUN='$(COVERAGE_RUN)' SIM_PARAM='-G{name}={value}' \
	  $(PYTHON) scripts/run_tests.py --kind $(COVERAGE_KIND) --build $(BUILD)/coverage --jobs $(JOBS)
	verilator_coverage --write $(BUILD)/coverage/merged.dat $$(find $(BUILD)/coverage -name coverage.dat)
	verilator_coverage --annotate $(BUILD)/coverage/annotated $(BUILD)/coverage/merged.dat

mutants:
	$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
