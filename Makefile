# =============================================================================
# Makefile : lint, elaboration, tests and protocol models
# =============================================================================

PT_ROOT   := $(abspath .)
BUILD     := $(PT_ROOT)/build
export PT_ROOT

include $(PT_ROOT)/tools/tools.mk

BUILDS    := hyp native
FLIST_hyp    := $(PT_ROOT)/rtl/pt_hyp.f
FLIST_native := $(PT_ROOT)/rtl/pt_native.f
LINT_WAIVERS := $(PT_ROOT)/rtl/lint/pt_lint.vlt

UNIT_TESTS := $(notdir $(wildcard $(PT_ROOT)/dv/unit/*))
SEED      ?= 1

.PHONY: all lint elab synth test unit refmodel top spike mutants model random-long clean

all: lint elab test

# =============================================================================
# Lint
# =============================================================================
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(FLIST_$*) --top-module pt_top
	slang --quiet -f $(FLIST_$*) --top pt_top

# =============================================================================
# Elaboration
# =============================================================================
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD)/elab
	$(call elab_check,pt_top,$(FLIST_$*),$(BUILD)/elab/$*.log)
	@echo "elab $*: clean"

# =============================================================================
# Synthesis, outside CI
# =============================================================================
SYNTH_HARTS ?= 16

synth: $(addprefix synth-,$(BUILDS))

synth-%:
	$(call synth,pt_top,$(PT_ROOT)/syn/pt_top.sdc,$(SYNTH_HARTS),$(FLIST_$*),$(BUILD)/synth/$*)

# =============================================================================
# Tests
# =============================================================================
test: unit refmodel top spike

unit: $(addprefix unit-,$(UNIT_TESTS))

unit-%:
	mkdir -p $(BUILD)/unit
	$(call sim_sv,$(FLIST_hyp) $(PT_ROOT)/dv/unit/$*/tb.f,tb_$*,$(SEED),$(BUILD)/unit/$*.log)
	@tail -1 $(BUILD)/unit/$*.log

build-unit-%:
	$(call sim_sv_check,$(FLIST_hyp) $(PT_ROOT)/dv/unit/$*/tb.f,tb_$*)

top:
	$(MAKE) -f $(PT_ROOT)/dv/tb/tb.mk run

spike:
	$(PT_ROOT)/dv/spike/run.sh

refmodel:
	mkdir -p $(BUILD)/refmodel
	g++ -std=c++17 -O2 -Wall -Wextra $(PT_ROOT)/dv/model/*.cpp -o $(BUILD)/refmodel/selftest
	$(BUILD)/refmodel/selftest

# =============================================================================
# Long random runs, outside CI
# =============================================================================
random-long:
	$(MAKE) -f $(PT_ROOT)/dv/tb/tb.mk build
	$(PT_ROOT)/dv/tb/regress.sh $(PT_ROOT)/dv/tests/cases/random_long.txt $(BUILD) 2

# =============================================================================
# Mutants of the units whose own tests pass
# =============================================================================
MUTANT_TESTS ?= unit-axi unit-regs unit-sd unit-l1tlb unit-l2tlb unit-walker unit-agent

mutants:
	$(PT_ROOT)/dv/mutants/run.sh $(MUTANT_TESTS)

# =============================================================================
# Protocol models, outside CI
# =============================================================================
MODELS := $(basename $(notdir $(wildcard $(PT_ROOT)/dv/murphi/*.m)))

model: $(addprefix model-,$(MODELS))

model-%:
	mkdir -p $(BUILD)/model
	rumur $(PT_ROOT)/dv/murphi/$*.m --output $(BUILD)/model/$*.c
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	$(BUILD)/model/$*

clean:
	rm -rf $(BUILD)
