# =============================================================================
# coverage.mk : line, branch and cover point figures of the regression
# =============================================================================

TB_HARTS     ?= 4
TB_JOBS      ?= 2
COV_CC_JOBS  ?= 2
COV_GROUPS   ?= 16
COV_BUILD    := $(PT_ROOT)/build/coverage
COV_DIR      := $(PT_ROOT)/dv/coverage
COV_LISTS     = $(TB_LISTS) $(PT_ROOT)/dv/tests/cases/random_h4.txt

include $(PT_ROOT)/dv/tb/tb.mk

# -----------------------------------------------------------------------------
# Model build
# -----------------------------------------------------------------------------
# Generated functions of up to 20,000 lines are split, and the pieces are
# grouped into COV_GROUPS files, so that the compile jobs stay evenly loaded.
COV_FLAGS    := --coverage-line --coverage-user \
                --output-split 5000 --output-split-cfuncs 1000 --output-groups $(COV_GROUPS) \
                -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0

# The harness's -O2 is left out, because it comes after OPT_FAST and OPT_SLOW
# on the compile line and overrides them. At -O2 one group took 5 to 11 minutes.
COV_CFLAGS   := $(filter-out -O%,$(TB_CFLAGS))
COV_TB_FLAGS := $(subst --build -j 2,--build -j $(COV_CC_JOBS),$(TB_FLAGS))

.DEFAULT_GOAL := coverage
.PHONY: coverage cov-build

cov-build: $(COV_BUILD)/tb_hyp/Vpt_top $(COV_BUILD)/tb_native/Vpt_top

# The simulator counts no coverage, so these two builds use Verilator itself.
# MAKEFLAGS is cleared so that the model's own make runs COV_CC_JOBS jobs
# rather than waiting on the job slots of this make.
define cov_model
mkdir -p $(COV_BUILD)/tb_$(1)
MAKEFLAGS= verilator --Mdir $(COV_BUILD)/tb_$(1) $(COV_TB_FLAGS) $(COV_FLAGS) -f $(PT_ROOT)/rtl/pt_$(1).f \
  $(TB_SOURCES) -CFLAGS "$(COV_CFLAGS) $(2)" \
  > $(COV_BUILD)/tb_$(1)/build.log 2>&1 || { tail -40 $(COV_BUILD)/tb_$(1)/build.log; exit 1; }
@grep -h 'Verilator: Walltime' $(COV_BUILD)/tb_$(1)/build.log | sed 's/^- Verilator: /coverage model $(1): /'
endef

$(COV_BUILD)/tb_hyp/Vpt_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_ACCESS) $(TB_RTL)
	$(call cov_model,hyp,)

$(COV_BUILD)/tb_native/Vpt_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_ACCESS) $(TB_RTL)
	$(call cov_model,native,-DTB_NATIVE)

# Every list runs on both builds. A failing run still adds its data, and the
# target fails at the end, after the figures of both builds.
coverage: cov-build
	rm -rf $(COV_BUILD)/data $(COV_BUILD)/regress
	mkdir -p $(COV_BUILD)/data $(COV_BUILD)/regress
	cat $(COV_LISTS) > $(COV_BUILD)/regress/all.list
	PT_COVERAGE_DIR=$(COV_BUILD)/data $(PT_ROOT)/dv/tb/regress.sh \
	  $(COV_BUILD)/regress/all.list $(COV_BUILD) $(TB_JOBS) > $(COV_BUILD)/regress.log; \
	  echo $$? > $(COV_BUILD)/regress.status
	tail -2 $(COV_BUILD)/regress.log
	status=0; \
	for build in hyp native; do \
	  verilator_coverage --write $(COV_BUILD)/$$build.dat $(COV_BUILD)/data/$$build-*.dat \
	    && verilator_coverage --write-info $(COV_BUILD)/$$build.info $(COV_BUILD)/$$build.dat \
	    || { echo "coverage $$build: merge failed"; status=1; continue; }; \
	  $(COV_DIR)/summary.py $$build $(COV_BUILD)/$$build.info $(COV_BUILD)/$$build.dat \
	    $(COV_DIR)/exclusions $(COV_DIR)/points $(COV_BUILD)/data $(COV_BUILD)/summary-$$build.txt || status=1; \
	done; \
	[ "$$(cat $(COV_BUILD)/regress.status)" = 0 ] || { echo "coverage: regression failed, see $(COV_BUILD)/regress.log"; status=1; }; \
	exit $$status
