# =============================================================================
# coverage.mk : line, branch and cover point figures of the regression
# =============================================================================

TB_HARTS     ?= 4
TB_JOBS      ?= 2
COV_CC_JOBS  ?= 2
COV_BUILD    := $(PT_ROOT)/build/coverage
COV_FLAGS    := --coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
COV_DIR      := $(PT_ROOT)/dv/coverage
COV_LISTS     = $(TB_LISTS) $(PT_ROOT)/dv/tests/cases/random_h4.txt

include $(PT_ROOT)/dv/tb/tb.mk

COV_TB_FLAGS := $(subst --build -j 2,--build -j $(COV_CC_JOBS),$(TB_FLAGS))

.DEFAULT_GOAL := coverage
.PHONY: coverage cov-build

cov-build: $(COV_BUILD)/tb_hyp/Vpt_top $(COV_BUILD)/tb_native/Vpt_top

# The simulator counts no coverage, so these two builds use Verilator itself
$(COV_BUILD)/tb_hyp/Vpt_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_ACCESS) $(TB_RTL)
	mkdir -p $(COV_BUILD)/tb_hyp
	verilator --Mdir $(COV_BUILD)/tb_hyp $(COV_TB_FLAGS) $(COV_FLAGS) -f $(PT_ROOT)/rtl/pt_hyp.f \
	  $(TB_SOURCES) -CFLAGS "$(TB_CFLAGS)" \
	  > $(COV_BUILD)/tb_hyp/build.log 2>&1 || { tail -40 $(COV_BUILD)/tb_hyp/build.log; exit 1; }

$(COV_BUILD)/tb_native/Vpt_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_ACCESS) $(TB_RTL)
	mkdir -p $(COV_BUILD)/tb_native
	verilator --Mdir $(COV_BUILD)/tb_native $(COV_TB_FLAGS) $(COV_FLAGS) -f $(PT_ROOT)/rtl/pt_native.f \
	  $(TB_SOURCES) -CFLAGS "$(TB_CFLAGS) -DTB_NATIVE" \
	  > $(COV_BUILD)/tb_native/build.log 2>&1 || { tail -40 $(COV_BUILD)/tb_native/build.log; exit 1; }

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
