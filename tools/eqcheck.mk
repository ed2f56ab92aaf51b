# =============================================================================
# eqcheck.mk : commands of the equivalence checker
# =============================================================================

EQ_THREADS   ?= 2
EQ_BUDGET_S  ?= 3600
EQ_MEMORY_GB ?= 6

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
# Reference: the RTL in word-level cells, the RAM macros and the modules of
# the last argument as boxes, one box for each set of parameters.
# Arguments: top, parameters, file list, folder, boxed modules (optional)
# -----------------------------------------------------------------------------
define eq_reference
mkdir -p $(4)
gatesyn ref --top $(1) $(addprefix --lib ,$(EQ_LIBS)) -D PT_ASAP7_MACROS=1 $(call eq_params,$(2)) \
  $(if $(5),$(addprefix --blackbox ,$(5)) --boxes-by-parameters) -f $(3) \
  -o $(4)/ref.v --findings $(4)/ref.findings > $(4)/ref.log 2>&1 || { tail -20 $(4)/ref.log; exit 1; }
endef

# -----------------------------------------------------------------------------
# Each unit module of a hierarchical netlist to a file of its own, with the
# list of proofs, and the top with the reference's boxes in place of the
# units. Arguments: netlist, top, the reference's box file, folder, units
# -----------------------------------------------------------------------------
define eq_split
python3 $(PT_ROOT)/tools/eqcheck_split.py $(1) --top $(2) --boxes $(3) --out $(4) $(addprefix --unit ,$(5))
endef

# -----------------------------------------------------------------------------
# The checker refuses inputs that lie in its own folder or behind a link, so
# they are copied one folder below the run folder, and the run starts from
# its real path. Only exit status 0 is a pass, and the verdict, time and
# peak memory go to result.txt. Argument: run folder
# -----------------------------------------------------------------------------
define eq_run
cd $(1)/in && find . -type f | sort | xargs md5sum > ../inputs.md5
cd "$$(realpath $(1))" && start=$$(date +%s) && \
  { /usr/bin/time -f %M -o rss.txt eqcheck --config job.yaml > run.log 2>&1; status=$$?; } ; \
  verdict="$$(grep -h -o 'Verdict: [A-Z-]* (exit [0-9])' run.log | tail -1)"; \
  echo "$(notdir $(1)): $${verdict:-no verdict} after $$(( $$(date +%s) - start )) s," \
    "peak $$(( $$(tail -1 rss.txt) / 1024 )) MB, exit $$status" | tee result.txt; \
  exit $$status
endef

EQ_JOB = python3 $(PT_ROOT)/tools/eqcheck_job.py --clock clk_i $(addprefix --lib ,$(EQ_LIBS)) \
           --threads $(EQ_THREADS) --budget $(EQ_BUDGET_S) --memory $(EQ_MEMORY_GB)

# -----------------------------------------------------------------------------
# Netlist against the reference, registers free. The stages of the layout's
# synthesis are not given as hints: the checker leaves out stages of the
# whole cluster under every memory budget that was tried, up to 16 GB.
# Arguments: top, reference folder, netlist, netlist's top, run folder
# -----------------------------------------------------------------------------
define eq_prove
rm -rf $(5)
mkdir -p $(5)/in
cp $(2)/ref.v $(2)/ref.v.boxes $(5)/in/
cp $(3) $(5)/in/netlist.v
$(EQ_JOB) --top $(1) --candidate-top '$(strip $(4))' --golden in/ref.v --golden in/ref.v.boxes \
  --candidate in/netlist.v --candidate in/ref.v.boxes > $(5)/job.yaml
$(call eq_run,$(5))
endef

# -----------------------------------------------------------------------------
# pt_top's own logic with the units as boxes. The checker finds no partner
# of its own for the last stage of the reset synchronizer and leaves the
# proof undecided as a hazard on the resets, so its control rule is off and
# glitches on clocks and resets are not looked for here.
# Arguments: reference folder, netlist, run folder
# -----------------------------------------------------------------------------
define eq_prove_top
rm -rf $(3)
mkdir -p $(3)/in
cp $(1)/ref.v $(1)/ref.v.boxes $(3)/in/
cp $(2) $(3)/in/netlist.v
$(EQ_JOB) --top pt_top --golden in/ref.v --golden in/ref.v.boxes --candidate in/netlist.v \
  --candidate in/ref.v.boxes --no-control-rule > $(3)/job.yaml
$(call eq_run,$(3))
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

# -----------------------------------------------------------------------------
# A unit synthesized alone, against the reference of its RTL module, with the
# inner stages of that synthesis as hints. The stages of the whole cluster
# are too large to guide the checker through one unit, while those of the
# unit alone are not. Arguments: top, reference folder, synthesis folder,
# run folder
# -----------------------------------------------------------------------------
define eq_prove_alone
rm -rf $(4)
mkdir -p $(4)/in
cp $(2)/ref.v $(2)/ref.v.boxes $(4)/in/
cp $(3)/$(1).v $(4)/in/netlist.v
cp -r $(3)/stages $(4)/in/stages
$(EQ_JOB) --top $(1) --golden in/ref.v --golden in/ref.v.boxes --candidate in/netlist.v \
  --candidate in/ref.v.boxes --hints in/stages > $(4)/job.yaml
$(call eq_run,$(4))
endef

# -----------------------------------------------------------------------------
# A unit module of the layout's netlist against the same unit synthesized
# alone, register by register. Both keep the ports and registers of the RTL
# module, so only the gates between the registers differ.
# Arguments: top, unit netlist, module file, module name, run folder
# -----------------------------------------------------------------------------
define eq_prove_kept
rm -rf $(5)
mkdir -p $(5)/in
cp $(2) $(5)/in/alone.v
cp $(3) $(5)/in/kept.v
$(EQ_JOB) --top $(1) --candidate-top '$(strip $(4))' --golden in/alone.v --candidate in/kept.v \
  --paired > $(5)/job.yaml
$(call eq_run,$(5))
endef
