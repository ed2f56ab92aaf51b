# =============================================================================
# Makefile : lint, elaboration, tests and protocol models
# =============================================================================

PT_ROOT   := $(abspath .)
BUILD     := $(PT_ROOT)/build
export PT_ROOT

include $(PT_ROOT)/tools/tools.mk
include $(PT_ROOT)/tools/pnr.mk
include $(PT_ROOT)/tools/eqcheck.mk

BUILDS    := hyp native
FLIST_hyp    := $(PT_ROOT)/rtl/pt_hyp.f
FLIST_native := $(PT_ROOT)/rtl/pt_native.f
LINT_WAIVERS := $(PT_ROOT)/rtl/lint/pt_lint.vlt

UNIT_TESTS := $(notdir $(wildcard $(PT_ROOT)/dv/unit/*))

# Unit testbenches that find a known issue: run and reported, never failing
UNIT_XFAIL :=
SEED      ?= 1

.PHONY: all lint elab synth synth-units netlist-reset netlist-test netlist-routed routed-cells eqcheck \
        eqcheck-synth eqcheck-unit eqcheck-top eqcheck-layout test unit refmodel top chip spike mutants model \
        coverage formal random-long clean pnr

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
	$(call synth,pt_top,$(PT_ROOT)/syn/pt_top.sdc,$(SYNTH_HARTS),$(FLIST_$*),$(BUILD)/synth/$*-$(SYNTH_HARTS))

# Units kept apart, for their cell counts
UNIT_MODULES := pt_l1tlb pt_l2tlb pt_l2tlb_census pt_sd_agent pt_walker pt_axi pt_sd_init \
                pt_sd_dist pt_xc pt_regs pt_counters
UNIT_HARTS   ?= 4
UNIT_BUILD   ?= hyp
UNIT_DIR     := $(BUILD)/synth/units-$(UNIT_BUILD)-$(UNIT_HARTS)

synth-units:
	$(call synth,pt_top,$(PT_ROOT)/syn/pt_top.sdc,$(UNIT_HARTS),$(FLIST_$(UNIT_BUILD)),$(UNIT_DIR),$(UNIT_MODULES))
	python3 $(PT_ROOT)/syn/unit_cells.py $(UNIT_DIR)/cells.txt $(UNIT_BUILD) $(UNIT_HARTS) | tee $(UNIT_DIR)/units.md

# =============================================================================
# Netlist runs from unknown state, outside CI
# =============================================================================
NETLIST_HARTS  := 4
NETLIST_DIR    := $(BUILD)/netlist
NETLIST_KINDS  := hyp native routed
RTL_SOURCES    := $(shell find $(PT_ROOT)/rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')

# Synthesized netlists, and the routed HYP netlist that the layout writes
NETLIST_hyp    ?= $(BUILD)/synth/hyp-$(NETLIST_HARTS)/pt_top.v
NETLIST_native ?= $(BUILD)/synth/native-$(NETLIST_HARTS)/pt_top.v
ROUTED_NETLIST ?=
NETLIST_routed := $(ROUTED_NETLIST)

# Cells of the routed netlist beyond the kit's RVT models
PHYSICAL_CELLS := $(PT_ROOT)/dv/netlist/tb_physical_cells.v
VT_CELLS       := $(NETLIST_DIR)/routed/vt_cells.v

NETLIST_MODELS_routed  := $(PHYSICAL_CELLS) $(VT_CELLS)
NETLIST_DEFINES_native := PT_NATIVE

netlist-reset: $(addprefix netlist-reset-,$(BUILDS))
netlist-test: $(addprefix netlist-test-,$(BUILDS))
netlist-routed: netlist-reset-routed netlist-test-routed

$(BUILD)/synth/%-$(NETLIST_HARTS)/pt_top.v: $(RTL_SOURCES) $(PT_ROOT)/syn/pt_top.sdc
	$(MAKE) synth-$* SYNTH_HARTS=$(NETLIST_HARTS)

netlist-reset-hyp netlist-test-hyp: $(NETLIST_hyp)
netlist-reset-native netlist-test-native: $(NETLIST_native)
netlist-reset-routed netlist-test-routed: routed-cells

# Written again on every run, since ROUTED_NETLIST may name another file
routed-cells:
	@test -n "$(ROUTED_NETLIST)" || { echo "ROUTED_NETLIST must name the layout's final netlist"; exit 1; }
	mkdir -p $(dir $(VT_CELLS))
	python3 $(PT_ROOT)/dv/netlist/vt_cells.py $(ROUTED_NETLIST) $(ASAP7_CELL_MODELS) $(PHYSICAL_CELLS) \
	  -o $(VT_CELLS)

$(addprefix netlist-reset-,$(NETLIST_KINDS)): netlist-reset-%:
	mkdir -p $(NETLIST_DIR)
	$(call sim_netlist,$(PT_ROOT)/rtl/pkg/pt_cfg_pkg.sv $(PT_ROOT)/dv/netlist/tb_fakeram.sv \
	  $(NETLIST_MODELS_$*) $(NETLIST_$*) $(PT_ROOT)/dv/netlist/tb_netlist_reset.sv,tb_netlist_reset, \
	  $(NETLIST_DIR)/reset-$*.log,$(NETLIST_DEFINES_$*))
	@tail -1 $(NETLIST_DIR)/reset-$*.log

# One top-level test on the netlist, in the C++ harness
NETLIST_TEST  ?= page_sizes
NETLIST_CPP   := $(wildcard $(PT_ROOT)/dv/tb/*.cpp) \
                 $(filter-out %/model_selftest.cpp,$(wildcard $(PT_ROOT)/dv/model/*.cpp))
NETLIST_FLAGS := --cc --exe --build -j 2 -O1 -Wno-fatal --top-module pt_top
NETLIST_CFLAGS_hyp    := -std=c++17 -O1 -I$(PT_ROOT)/dv/model -I$(PT_ROOT)/dv/tb \
                         -DTB_NUM_HARTS=$(NETLIST_HARTS) -DTB_NETLIST
NETLIST_CFLAGS_native := $(NETLIST_CFLAGS_hyp) -DTB_NATIVE
NETLIST_CFLAGS_routed := $(NETLIST_CFLAGS_hyp)

$(addprefix netlist-test-,$(NETLIST_KINDS)): netlist-test-%:
	mkdir -p $(NETLIST_DIR)/tb-$*
	$(call sim_cpp_build,$(NETLIST_DIR)/tb-$*,$(NETLIST_FLAGS) -CFLAGS "$(NETLIST_CFLAGS_$*)" \
	  $(ASAP7_CELL_MODELS) $(NETLIST_MODELS_$*) $(PT_ROOT)/dv/netlist/tb_fakeram.sv $(NETLIST_$*) \
	  $(NETLIST_CPP)) > $(NETLIST_DIR)/tb-$*/build.log 2>&1 || { tail -40 $(NETLIST_DIR)/tb-$*/build.log; exit 1; }
	$(NETLIST_DIR)/tb-$*/Vpt_top +test=$(NETLIST_TEST) +seed=1 > $(NETLIST_DIR)/test-$*.log 2>&1 \
	  || { tail -20 $(NETLIST_DIR)/test-$*.log; exit 1; }
	@tail -1 $(NETLIST_DIR)/test-$*.log

# =============================================================================
# Layout of the 4-hart HYP cluster, outside CI
# =============================================================================
PNR_DIR     := $(BUILD)/pnr
PNR_DESIGN  ?= hyp4
PNR_SYNTH   := $(BUILD)/synth/hyp4-units
PNR_NETLIST ?= $(PNR_SYNTH)/pt_top.v

# The units stay whole in the layout's netlist, so that each instance can be
# proved against its own RTL
PNR_UNITS   := pt_l1tlb pt_l2tlb pt_sd_agent pt_walker pt_axi pt_sd_init pt_sd_dist pt_xc pt_regs

$(PNR_SYNTH)/pt_top.v: $(RTL_SOURCES) $(PT_ROOT)/syn/pt_top.sdc
	$(call synth,pt_top,$(PT_ROOT)/syn/pt_top.sdc,4,$(FLIST_hyp),$(PNR_SYNTH),$(PNR_UNITS))

pnr: $(PNR_NETLIST)
	mkdir -p $(PNR_DIR)
	$(call pnr_flow,$(PNR_NETLIST),$(PNR_DIR),$(PNR_DESIGN),$(PNR_DIR)/$(PNR_DESIGN).log)
	python3 $(PT_ROOT)/syn/pnr_check.py $(PNR_DIR) $(PNR_DESIGN)

# =============================================================================
# Equivalence of the layout's netlists with the RTL, outside CI
# =============================================================================
# Each unit module of the synthesized netlist is proved against its RTL module
# with the parameters that pt_top gives it at 4 harts, and pt_top's own logic
# with the units as boxes. Each unit is named after its instance (u_<name>).
# The routed netlist is then proved against the synthesized one.
EQ_DIR    := $(BUILD)/eqcheck
EQ_HARTS  := 4
EQ_SYNTH  := $(PNR_SYNTH)
EQ_ROUTED ?= $(PNR_DIR)/results/asap7/$(PNR_DESIGN)/base/6_final.v
EQ_UNITS  := itlb:pt_l1tlb:ENTRIES=32 dtlb:pt_l1tlb:ENTRIES=48 l2tlb:pt_l2tlb:- agent:pt_sd_agent:- \
             walker:pt_walker:$(EQ_HARTS) axi:pt_axi:- sd_init:pt_sd_init:$(EQ_HARTS) \
             sd_dist:pt_sd_dist:$(EQ_HARTS) xc:pt_xc:- regs:pt_regs:$(EQ_HARTS),LOST_W=5
eq_unit    = $(word $(2),$(subst :, ,$(filter $(1):%,$(EQ_UNITS))))
EQ_REFS   := $(foreach unit,$(EQ_UNITS),$(EQ_DIR)/ref-$(firstword $(subst :, ,$(unit)))/ref.v)
EQ_SPLIT  := $(EQ_DIR)/split

# Units proved in two links, as the proof of the layout's module against its
# RTL stays open (L2 slice) or is slow (DTLB): the unit synthesized alone
# against its RTL module, guided by its own synthesis (<unit>-alone), then the
# layout's module against that netlist register by register (<unit>)
EQ_CHAIN  := dtlb l2tlb
EQ_LINKS  := $(addsuffix -alone,$(EQ_CHAIN))

.PHONY: eqcheck-alone

# Every proof is run, and the summary fails on any that is not proved or has
# no result
eqcheck:
	@mkdir -p $(EQ_DIR)
	@rm -f $(EQ_DIR)/*/result.txt $(EQ_SPLIT)/proofs.txt
	-$(MAKE) eqcheck-synth
	-$(MAKE) eqcheck-layout
	@{ test -f $(EQ_SPLIT)/proofs.txt || echo "units: no list of proofs"; \
	  for proof in $(EQ_LINKS) $$(cut -d' ' -f1 $(EQ_SPLIT)/proofs.txt 2> /dev/null) top layout; do \
	    cat $(EQ_DIR)/$$proof/result.txt 2> /dev/null || echo "$$proof: no result"; \
	  done; } > $(EQ_DIR)/summary.txt
	@cat $(EQ_DIR)/summary.txt
	@! grep -v -q 'exit 0$$' $(EQ_DIR)/summary.txt

eqcheck-synth: $(EQ_SYNTH)/pt_top.v $(EQ_DIR)/ref-top/ref.v $(EQ_REFS)
	$(call eq_split,$(EQ_SYNTH)/pt_top.v,pt_top,$(EQ_DIR)/ref-top/ref.v.boxes,$(EQ_SPLIT),$(EQ_UNITS))
	@status=0; for unit in $(EQ_CHAIN); do \
	  $(MAKE) -s eqcheck-alone EQ_UNIT=$$unit < /dev/null || status=1; \
	done; \
	for proof in $$(tr ' ' ':' < $(EQ_SPLIT)/proofs.txt); do \
	  set -- $$(echo $$proof | tr ':' ' '); \
	  $(MAKE) -s eqcheck-unit EQ_PROOF=$$1 EQ_UNIT=$$2 EQ_MODULE=$$3 < /dev/null || status=1; \
	done; \
	$(MAKE) -s eqcheck-top < /dev/null || status=1; exit $$status

ifeq ($(filter $(EQ_UNIT),$(EQ_CHAIN)),)
eqcheck-unit: $(EQ_DIR)/ref-$(EQ_UNIT)/ref.v
	$(call eq_prove,$(call eq_unit,$(EQ_UNIT),2),$(EQ_DIR)/ref-$(EQ_UNIT),$(EQ_SPLIT)/$(EQ_MODULE).v, \
	  $(EQ_MODULE),$(EQ_DIR)/$(EQ_PROOF))
else
eqcheck-unit: $(EQ_DIR)/synth-$(EQ_UNIT)/netlist.v
	$(call eq_prove_kept,$(call eq_unit,$(EQ_UNIT),2),$<,$(EQ_SPLIT)/$(EQ_MODULE).v,$(EQ_MODULE), \
	  $(EQ_DIR)/$(EQ_PROOF))
endif

# The chained unit synthesized alone, with the parameters that pt_top gives it
eqcheck-alone: $(EQ_DIR)/ref-$(EQ_UNIT)/ref.v $(EQ_DIR)/synth-$(EQ_UNIT)/netlist.v
	$(call eq_prove_alone,$(call eq_unit,$(EQ_UNIT),2),$(EQ_DIR)/ref-$(EQ_UNIT),$(EQ_DIR)/synth-$(EQ_UNIT), \
	  $(EQ_DIR)/$(EQ_UNIT)-alone)

$(EQ_DIR)/synth-%/netlist.v: SYNTH_THREADS := $(EQ_THREADS)
$(EQ_DIR)/synth-%/netlist.v: $(RTL_SOURCES) $(PT_ROOT)/syn/pt_top.sdc
	$(call synth,$(call eq_unit,$*,2),$(PT_ROOT)/syn/pt_top.sdc,$(call eq_unit,$*,3),$(FLIST_hyp),$(@D))
	cp $(@D)/$(call eq_unit,$*,2).v $@

eqcheck-top: $(EQ_DIR)/ref-top/ref.v
	$(call eq_prove_top,$(EQ_DIR)/ref-top,$(EQ_SPLIT)/top.v,$(EQ_DIR)/top)

$(EQ_DIR)/ref-top/ref.v: $(RTL_SOURCES)
	$(call eq_reference,pt_top,$(EQ_HARTS),$(FLIST_hyp),$(@D),$(PNR_UNITS))

$(EQ_DIR)/ref-%/ref.v: $(RTL_SOURCES)
	$(call eq_reference,$(call eq_unit,$*,2),$(call eq_unit,$*,3),$(FLIST_hyp),$(@D))

# The routed netlist against the synthesized netlist it was laid out from,
# which the router's results folder holds as 1_2_yosys.v
eqcheck-layout: $(EQ_SYNTH)/pt_top.v
	@test -f "$(EQ_ROUTED)" || { echo "no routed netlist at $(EQ_ROUTED) (make pnr writes it)"; exit 1; }
	cmp $(dir $(EQ_ROUTED))1_2_yosys.v $(EQ_SYNTH)/pt_top.v
	$(call eq_compare,pt_top,$(EQ_SYNTH)/pt_top.v,$(EQ_ROUTED),$(EQ_DIR)/layout)

# =============================================================================
# Tests
# =============================================================================
TEST_JOBS ?= $(shell nproc)

# The parts run side by side, the two regressions first, so that their models
# build while the unit testbenches run. Every part runs, even after a failure.
test:
	$(MAKE) -j $(TEST_JOBS) --keep-going --output-sync=target top chip unit refmodel spike

unit: $(addprefix unit-,$(filter-out $(UNIT_XFAIL),$(UNIT_TESTS))) $(addprefix xfail-unit-,$(UNIT_XFAIL)) \
      unit-l2tlb-native

xfail-unit-%:
	@rm -f $(BUILD)/unit/$*.log
	@-$(MAKE) -s unit-$* > /dev/null 2>&1
	@summary="$$(grep -h -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/unit/$*.log 2> /dev/null | tail -1)"; \
	  [ -n "$$summary" ] || { echo "unit-$*: no result"; exit 1; }; \
	  echo "unit-$* (known issue): $$summary"

unit-%:
	mkdir -p $(BUILD)/unit
	$(call sim_sv,$(FLIST_hyp) $(PT_ROOT)/dv/unit/$*/tb.f,tb_$*,$(SEED),$(BUILD)/unit/$*.log)
	@grep -h -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/unit/$*.log | tail -1 | grep .

# The L2 slice testbench once more on the NATIVE build
unit-l2tlb-native:
	mkdir -p $(BUILD)/unit
	$(call sim_sv,$(FLIST_native) $(PT_ROOT)/dv/unit/l2tlb/tb.f,tb_l2tlb,$(SEED),$(BUILD)/unit/l2tlb-native.log)
	@grep -h -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/unit/l2tlb-native.log | tail -1

build-unit-%:
	$(call sim_sv_check,$(FLIST_hyp) $(PT_ROOT)/dv/unit/$*/tb.f,tb_$*)

top:
	$(MAKE) -f $(PT_ROOT)/dv/tb/tb.mk run

chip:
	$(MAKE) -f $(PT_ROOT)/dv/chip/chip.mk run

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
MUTANT_TESTS ?= unit-axi unit-regs unit-sd unit-l1tlb unit-l2tlb unit-walker unit-agent unit-xc

mutants:
	$(PT_ROOT)/dv/mutants/run.sh $(MUTANT_TESTS)

# =============================================================================
# Line and branch coverage, outside CI, and formal proofs
# =============================================================================
FORMAL_PROOFS := $(basename $(notdir $(wildcard $(PT_ROOT)/dv/formal/*.sby)))

coverage:
	$(MAKE) -f $(PT_ROOT)/dv/coverage/coverage.mk coverage

FORMAL_JOBS   ?= 8

# The proofs run side by side and share the job slots with the tasks
# inside each proof
formal:
	$(MAKE) -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS)) formal-sim

formal-%:
	mkdir -p $(BUILD)/formal
	cd $(PT_ROOT) && sby -f --prefix $(BUILD)/formal/$* dv/formal/$*.sby > $(BUILD)/formal/$*.log 2>&1 \
	  || { tail -20 $(BUILD)/formal/$*.log; exit 1; }
	@grep -h -E 'DONE' $(BUILD)/formal/$*.log

# The same properties as concurrent assertions, under random stimulus
formal-sim:
	mkdir -p $(BUILD)/formal
	$(call sim_sv,$(FLIST_hyp) $(PT_ROOT)/dv/formal/tb_formal.f,tb_formal,$(SEED),$(BUILD)/formal/tb_formal.log)
	@tail -1 $(BUILD)/formal/tb_formal.log

# =============================================================================
# Protocol models, outside CI
# =============================================================================
MODELS     := sd_messages sd_window
XC_RUNS    := $(shell sed -n 's/^\([a-z0-9_]*\) .*/\1/p' $(PT_ROOT)/dv/murphi/xc_link.runs)
MODEL_TIME := 300

model: $(addprefix model-,$(MODELS)) $(addprefix model-xc_link-,$(XC_RUNS))

model-%:
	mkdir -p $(BUILD)/model
	rumur --threads 2 $(PT_ROOT)/dv/murphi/$*.m --output $(BUILD)/model/$*.c
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout $(MODEL_TIME) $(BUILD)/model/$*

# One run of the link model, its constants set from the run list and XC_SET
model-xc_link-%:
	mkdir -p $(BUILD)/model
	set -e; m=$(BUILD)/model/xc_link-$*; \
	sets="$$(awk '$$1 == "$*" { $$1 = ""; print }' $(PT_ROOT)/dv/murphi/xc_link.runs)"; \
	test -n "$$sets" || { echo "no run $* in xc_link.runs"; exit 1; }; \
	cp $(PT_ROOT)/dv/murphi/xc_link.m $$m.m; \
	for s in $$sets $(XC_SET); do \
	  grep -q "^  $${s%%=*} *: " $$m.m || { echo "no constant $${s%%=*}"; exit 1; }; \
	  sed -i "s/^\(  $${s%%=*} *: *\)[^;]*;/\1$${s#*=};/" $$m.m; \
	done; \
	rumur --threads 2 --deadlock-detection off $$m.m --output $$m.c; \
	cc -O2 -mcx16 -o $$m $$m.c -lpthread; \
	timeout $(MODEL_TIME) $$m > $$m.log || { tail -40 $$m.log; exit 1; }; \
	grep -q 'No error found' $$m.log; grep 'rules fired in' $$m.log

clean:
	rm -rf $(BUILD)
