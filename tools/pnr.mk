# =============================================================================
# pnr.mk : layout by laypnr under the stock flow
# =============================================================================

LAYOUT_TOOL := /usr/local/bin/laypnr
PNR_CORES   ?= 6

# -----------------------------------------------------------------------------
# Netlist to GDS in the stock flow, with laypnr in place of openroad. The
# netlist and the constraints are copied in as the flow's synthesis results
# and marked old (-o), so the flow's own synthesis never runs. The layout's
# port delays follow the synthesis constraints in the same file. Arguments:
# netlist, work folder, design name, log
# -----------------------------------------------------------------------------
PNR_RESULTS = $(2)/results/asap7/$(3)/base

define pnr_flow
rm -rf $(2)/results/asap7/$(3) $(2)/reports/asap7/$(3) $(2)/logs/asap7/$(3) $(2)/objects/asap7/$(3)
mkdir -p $(PNR_RESULTS)
cp $(1) $(PNR_RESULTS)/1_2_yosys.v
cat $(PT_ROOT)/syn/pt_top.sdc $(PT_ROOT)/syn/pnr_ports.sdc > $(PNR_RESULTS)/1_2_yosys.sdc
env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PT_ROOT)/syn/config.mk WORK_HOME=$(2) DESIGN_NICKNAME=$(3) \
  OPENROAD_EXE=$(LAYOUT_TOOL) NUM_CORES=$(PNR_CORES) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish > $(4) 2>&1 \
  || { tail -40 $(4); exit 1; }
endef
