# =============================================================================
# tools.mk : commands of the synthesis tool and the simulator
# =============================================================================

SYNTH_TOOL    := gatesyn
SIM_TOOL      := poppy

# -----------------------------------------------------------------------------
# Elaboration check: no latch, combinational loop, undriven or multiply
# driven net. Arguments: top, file list, log
# -----------------------------------------------------------------------------
define elab_check
gatesyn lint --top $(1) --rules chip --no-latches -f $(2) > $(3) 2>&1 || { tail -40 $(3); exit 1; }
endef

# -----------------------------------------------------------------------------
# SystemVerilog testbench in the four-state simulator, registers starting
# from random values. Arguments: file lists, top, seed, log
# -----------------------------------------------------------------------------
define sim_sv
poppy sim $(foreach f,$(1),-f $(f)) --top $(2) --seed $(3) -initreg random:$(3) > $(4) 2>&1 || { tail -40 $(4); exit 1; }
endef

# Compile only, for the mutant runs. Arguments: file lists, top
define sim_sv_check
poppy sim --lint-only $(foreach f,$(1),-f $(f)) --top $(2)
endef

# -----------------------------------------------------------------------------
# C++ harness build through the simulator's Verilator-compatible front end.
# Arguments: build folder, options and sources
# -----------------------------------------------------------------------------
define sim_cpp_build
poppy verilate --Mdir $(1) $(2)
endef

# -----------------------------------------------------------------------------
# Presence of the tools named above
# -----------------------------------------------------------------------------
.PHONY: tools-check
tools-check:
	@for tool in gatesyn poppy; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Synthesis at the ASAP7 slow corner with the RAM macros. Arguments: top,
# constraints, harts, file list, build folder
# -----------------------------------------------------------------------------
ASAP7_LIBS    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELLS   := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                 OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                 SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS  := fakeram_256x128 fakeram7_256x32 fakeram7_64x28
SYNTH_THREADS ?= 8

define synth
mkdir -p $(5)
gatesyn --top $(1) \
  $(foreach cell,$(SYNTH_CELLS),--lib $(ASAP7_LIBS)/asap7sc7p5t_$(cell)) \
  $(foreach macro,$(SYNTH_MACROS),--lib $(ASAP7_LIBS)/$(macro).lib) \
  --sdc $(2) --threads $(SYNTH_THREADS) --same-polarity \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  -D PT_ASAP7_MACROS -G NUM_HARTS=$(3) -f $(4) -o $(5)/$(1).v > $(5)/synth.log 2>&1 \
  || { tail -40 $(5)/synth.log; exit 1; }
grep -E 'FLOW-04[06]' $(5)/synth.log
endef
