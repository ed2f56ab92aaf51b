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
# Synthesis at the ASAP7 slow corner with the RAM macros, by synth.tcl, which
# also writes the cell counts and the estimate's latest paths. Arguments: top,
# constraints, harts, file list, build folder, modules kept apart (optional)
# -----------------------------------------------------------------------------
SYNTH_THREADS ?= 8

# Layout estimate that the build aims at: gatesyn's own figures, fitted to
# laypnr, or the longer wires and deeper clock tree of OpenROAD (longer)
SYNTH_WIRES          ?= laypnr
SYNTH_FIGURES_longer := wires 1.5 wire_lag 0.7 latency_buffers 2.6 latency_growth 0.3
SYNTH_FIGURES_laypnr :=

ifeq ($(filter $(SYNTH_WIRES),longer laypnr),)
  $(error SYNTH_WIRES must be longer or laypnr)
endif

define synth
mkdir -p $(5)
PT_SYNTH_FIGURES='$(SYNTH_FIGURES_$(SYNTH_WIRES))' gatesyn $(PT_ROOT)/tools/synth.tcl $(1) $(2) $(3) $(4) $(5) $(SYNTH_THREADS) $(6) > $(5)/synth.log 2>&1 \
  || { tail -40 $(5)/synth.log; exit 1; }
grep -E 'FLOW-04[0246]' $(5)/synth.log
endef

# -----------------------------------------------------------------------------
# Netlist in the four-state simulator from unknown state, with the kit's cell
# models and no timing. Arguments: files, top, log, macros (optional)
# -----------------------------------------------------------------------------
ASAP7_CELL_MODELS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))

define sim_netlist
poppy sim -nospecify $(addprefix -D,$(4)) $(ASAP7_CELL_MODELS) $(1) --top $(2) > $(3) 2>&1 \
  || { tail -40 $(3); exit 1; }
endef
