# =============================================================================
# coverage.mk : line and branch coverage of the top-level regression
# =============================================================================

TB_HARTS   ?= 4
TB_JOBS    ?= 2
COV_BUILD  := $(PT_ROOT)/build/coverage
COV_FLAGS  := --coverage-line --coverage-user

include $(PT_ROOT)/dv/tb/tb.mk

.DEFAULT_GOAL := coverage
.PHONY: coverage cov-build

cov-build: $(COV_BUILD)/tb_hyp/Vpt_top $(COV_BUILD)/tb_native/Vpt_top

# The simulator counts no coverage, so these two builds use Verilator itself
$(COV_BUILD)/tb_hyp/Vpt_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL)
	mkdir -p $(COV_BUILD)/tb_hyp
	verilator --Mdir $(COV_BUILD)/tb_hyp $(TB_FLAGS) $(COV_FLAGS) -f $(PT_ROOT)/rtl/pt_hyp.f \
	  $(TB_SOURCES) -CFLAGS "$(TB_CFLAGS)" \
	  > $(COV_BUILD)/tb_hyp/build.log 2>&1 || { tail -40 $(COV_BUILD)/tb_hyp/build.log; exit 1; }

$(COV_BUILD)/tb_native/Vpt_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL)
	mkdir -p $(COV_BUILD)/tb_native
	verilator --Mdir $(COV_BUILD)/tb_native $(TB_FLAGS) $(COV_FLAGS) -f $(PT_ROOT)/rtl/pt_native.f \
	  $(TB_SOURCES) -CFLAGS "$(TB_CFLAGS) -DTB_NATIVE" \
	  > $(COV_BUILD)/tb_native/build.log 2>&1 || { tail -40 $(COV_BUILD)/tb_native/build.log; exit 1; }

# A failing run still counts towards coverage, and fails the target at the end
coverage: cov-build
	rm -rf $(COV_BUILD)/data $(COV_BUILD)/regress
	mkdir -p $(COV_BUILD)/data $(COV_BUILD)/regress
	cat $(TB_LISTS) > $(COV_BUILD)/regress/all.list
	PT_COVERAGE_DIR=$(COV_BUILD)/data $(PT_ROOT)/dv/tb/regress.sh \
	  $(COV_BUILD)/regress/all.list $(COV_BUILD) $(TB_JOBS) > $(COV_BUILD)/regress.log; \
	  echo $$? > $(COV_BUILD)/regress.status
	tail -2 $(COV_BUILD)/regress.log
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/data/*.dat
	verilator_coverage --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	$(PT_ROOT)/dv/coverage/summary.py $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat \
	  $(PT_ROOT)/dv/coverage/exclusions \
	  $(COV_BUILD)/summary.txt; status=$$?; \
	  [ "$$(cat $(COV_BUILD)/regress.status)" = 0 ] || { echo "coverage: regression failed, see $(COV_BUILD)/regress.log"; exit 1; }; \
	  exit $$status
