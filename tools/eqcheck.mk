# =============================================================================
# eqcheck.mk : commands of the equivalence checker
# =============================================================================

EQ_THREADS   ?= 4
EQ_BUDGET_S  ?= 3600
EQ_MEMORY_GB ?= 10

# Libraries as synth.tcl reads them, macros last
ASAP7_NLDM := $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_LIBS    := $(addprefix $(ASAP7_NLDM)/asap7sc7p5t_, \
                AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                SIMPLE_RVT_SS_nldm_211120.lib.gz) \
              $(addprefix $(ASAP7_NLDM)/, \
                fakeram_256x128.lib fakeram7_256x32.lib fakeram7_64x28.lib)

# -----------------------------------------------------------------------------
# Reference: the RTL in word-level cells, the RAM macros as boxes.
# Arguments: top, harts, file list, folder
# -----------------------------------------------------------------------------
define eq_reference
mkdir -p $(4)
gatesyn ref --top $(1) $(addprefix --lib ,$(EQ_LIBS)) -D PT_ASAP7_MACROS=1 -G NUM_HARTS=$(2) -f $(3) \
  -o $(4)/ref.v --findings $(4)/ref.findings > $(4)/ref.log 2>&1 || { tail -20 $(4)/ref.log; exit 1; }
endef

# -----------------------------------------------------------------------------
# Proof of a netlist against the reference. The checker refuses inputs that
# lie in its own folder or behind a link, so they are copied one folder below
# the run folder, and the run starts from its real path. Only exit status 0
# is a pass. Arguments: top, reference folder, netlist, stages, run folder
# -----------------------------------------------------------------------------
define eq_prove
rm -rf $(5)
mkdir -p $(5)/in
cp $(2)/ref.v $(2)/ref.v.boxes $(3) $(5)/in/
cp -r $(4) $(5)/in/stages
cd $(5)/in && md5sum ref.v $(notdir $(3)) > ../inputs.md5
python3 $(PT_ROOT)/tools/eqcheck_job.py --top $(1) --netlist $(notdir $(3)) --findings $(2)/ref.findings \
  --stages in/stages --clock clk_i $(addprefix --lib ,$(EQ_LIBS)) \
  --threads $(EQ_THREADS) --budget $(EQ_BUDGET_S) --memory $(EQ_MEMORY_GB) > $(5)/job.yaml
cd "$$(realpath $(5))" && start=$$(date +%s) && \
  { eqcheck --config job.yaml > run.log 2>&1; status=$$?; } ; \
  verdict="$$(grep -h -o 'Verdict: .*' run.log | tail -1 | cut -c1-160)"; \
  echo "$(notdir $(5)): $${verdict:-no verdict} after $$(( $$(date +%s) - start )) s, exit $$status"; \
  exit $$status
endef
