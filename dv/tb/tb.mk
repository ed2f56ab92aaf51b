# =============================================================================
# tb.mk : builds the top-level testbench and runs the regression list
# =============================================================================

include $(PT_ROOT)/tools/tools.mk

BUILD      ?= $(PT_ROOT)/build
TB_HARTS   ?= 16
TB_JOBS    ?= $(shell nproc)
TB_LISTS   ?= $(filter-out %/chip.list,$(wildcard $(PT_ROOT)/dv/tests/cases/*.list))

TB_SOURCES := $(wildcard $(PT_ROOT)/dv/tb/*.cpp) \
              $(filter-out %/model_selftest.cpp,$(wildcard $(PT_ROOT)/dv/model/*.cpp))
TB_HEADERS := $(wildcard $(PT_ROOT)/dv/tb/*.h $(PT_ROOT)/dv/model/*.h)
TB_ACCESS  := $(PT_ROOT)/dv/tb/tb_access.vlt
TB_RTL     := $(shell find $(PT_ROOT)/rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')
TB_CFLAGS  := -std=c++17 -O2 -I$(PT_ROOT)/dv/model -I$(PT_ROOT)/dv/tb -DTB_NUM_HARTS=$(TB_HARTS)
TB_FLAGS   := --cc --exe --build -j 2 --assert -O2 -Wno-fatal --top-module pt_top \
              -GNUM_HARTS=$(TB_HARTS) --x-assign unique --x-initial unique

# Internal signals for fault injection and measuring points, through VPI
TB_FLAGS   += --vpi $(TB_ACCESS)

.PHONY: build run

build: $(BUILD)/tb_hyp/Vpt_top $(BUILD)/tb_native/Vpt_top

$(BUILD)/tb_hyp/Vpt_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_ACCESS) $(TB_RTL)
	mkdir -p $(BUILD)/tb_hyp
	$(call sim_cpp_build,$(BUILD)/tb_hyp,$(TB_FLAGS) -f $(PT_ROOT)/rtl/pt_hyp.f $(TB_SOURCES) -CFLAGS "$(TB_CFLAGS)") \
	  > $(BUILD)/tb_hyp/build.log 2>&1 || { tail -40 $(BUILD)/tb_hyp/build.log; exit 1; }

$(BUILD)/tb_native/Vpt_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_ACCESS) $(TB_RTL)
	mkdir -p $(BUILD)/tb_native
	$(call sim_cpp_build,$(BUILD)/tb_native,$(TB_FLAGS) -f $(PT_ROOT)/rtl/pt_native.f $(TB_SOURCES) -CFLAGS "$(TB_CFLAGS) -DTB_NATIVE") \
	  > $(BUILD)/tb_native/build.log 2>&1 || { tail -40 $(BUILD)/tb_native/build.log; exit 1; }

run: build
	mkdir -p $(BUILD)/regress
	cat $(TB_LISTS) > $(BUILD)/regress/all.list
	$(PT_ROOT)/dv/tb/regress.sh $(BUILD)/regress/all.list $(BUILD) $(TB_JOBS)
