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

# Parameters as synth.tcl takes them: a hart count, NAME=VALUE,.. or -
comma      := ,
eq_params   = $(foreach setting,$(subst $(comma), ,$(1)),$(if $(findstring =,$(setting)),-G $(setting), \
                $(if $(filter -,$(setting)),,-G NUM_HARTS=$(setting))))

# -----------------------------------------------------------------------------
# Reference: the RTL in word-level cells, the RAM macros as boxes.
# Arguments: top, parameters, file list, folder
# -----------------------------------------------------------------------------
define eq_reference
mkdir -p $(4)
gatesyn ref --top $(1) $(addprefix --lib ,$(EQ_LIBS)) -D PT_ASAP7_MACROS=1 $(call eq_params,$(2)) -f $(3) \
  -o $(4)/ref.v --findings $(4)/ref.findings > $(4)/ref.log 2>&1 || { tail -20 $(4)/ref.log; exit 1; }
endef

# -----------------------------------------------------------------------------
# The checker refuses inputs that lie in its own folder or behind a link, so
# they are copied one folder below the run folder, and the run starts from
# its real path. Only exit status 0 is a pass. Argument: run folder
# -----------------------------------------------------------------------------
define eq_run
cd $(1)/in && md5sum *.v > ../inputs.md5
cd "$$(realpath $(1))" && start=$$(date +%s) && \
  { eqcheck --config job.yaml > run.log 2>&1; status=$$?; } ; \
  verdict="$$(grep -h -o 'Verdict: [A-Z-]* (exit [0-9])' run.log | tail -1)"; \
  echo "$(notdir $(1)): $${verdict:-no verdict} after $$(( $$(date +%s) - start )) s, exit $$status"; \
  exit $$status
endef

EQ_JOB = python3 $(PT_ROOT)/tools/eqcheck_job.py --clock clk_i $(addprefix --lib ,$(EQ_LIBS)) \
           --threads $(EQ_THREADS) --budget $(EQ_BUDGET_S) --memory $(EQ_MEMORY_GB)

# -----------------------------------------------------------------------------
# Netlist against the reference, guided by the synthesis stages.
# Arguments: top, reference folder, netlist, stages, run folder
# -----------------------------------------------------------------------------
define eq_prove
rm -rf $(5)
mkdir -p $(5)/in
cp $(2)/ref.v $(2)/ref.v.boxes $(5)/in/
cp $(3) $(5)/in/netlist.v
cp -r $(4) $(5)/in/stages
$(EQ_JOB) --top $(1) --golden in/ref.v --golden in/ref.v.boxes --candidate in/netlist.v \
  --candidate in/ref.v.boxes --findings $(2)/ref.findings --stages in/stages > $(5)/job.yaml
$(call eq_run,$(5))
endef

# -----------------------------------------------------------------------------
# Routed netlist against the synthesized one, register by register.
# Arguments: top, synthesized netlist, routed netlist, run folder
# -----------------------------------------------------------------------------
define eq_compare
rm -rf $(4)
mkdir -p $(4)/in
cp $(2) $(4)/in/synthesized.v
cp $(3) $(4)/in/routed.v
$(EQ_JOB) --top $(1) --golden in/synthesized.v --candidate in/routed.v --paired > $(4)/job.yaml
$(call eq_run,$(4))
endef
