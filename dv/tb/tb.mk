# =============================================================================
# tb.mk : builds the top-level testbench and runs the regression list
# =============================================================================

include $(PT_ROOT)/tools/tools.mk

BUILD      ?= $(PT_ROOT)/build
TB_HARTS   ?= 16
TB_JOBS    ?= $(shell nproc)
TB_LISTS   ?= $(filter-out %/chip.list,$(wildcard $(PT_ROOT)/dv/tests/cases/*.list))

# Tests whose runs take 4-hart models when the lists run at another hart
# count. Empty, every run takes the TB_HARTS models.
TB_FOUR_HARTS ?= $(PT_ROOT)/dv/tests/cases/four_harts.txt
TB_SPLIT      := $(if $(filter-out 4,$(TB_HARTS)),$(TB_FOUR_HARTS))

TB_SOURCES := $(wildcard $(PT_ROOT)/dv/tb/*.cpp) \
              $(filter-out %/model_selftest.cpp,$(wildcard $(PT_ROOT)/dv/model/*.cpp))
TB_HEADERS := $(wildcard $(PT_ROOT)/dv/tb/*.h $(PT_ROOT)/dv/model/*.h)
TB_ACCESS  := $(PT_ROOT)/dv/tb/tb_access.vlt
TB_RTL     := $(shell find $(PT_ROOT)/rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')
TB_BASE_CFLAGS := -std=c++17 -O2 -I$(PT_ROOT)/dv/model -I$(PT_ROOT)/dv/tb
TB_BASE_FLAGS  := --cc --exe --build -j 2 --assert -O2 -Wno-fatal --top-module pt_top \
                  --x-assign unique --x-initial unique

# Internal signals for fault injection and measuring points, through VPI
TB_BASE_FLAGS  += --vpi $(TB_ACCESS)

TB_CFLAGS  := $(TB_BASE_CFLAGS) -DTB_NUM_HARTS=$(TB_HARTS)
TB_FLAGS   := $(TB_BASE_FLAGS) -GNUM_HARTS=$(TB_HARTS)

.PHONY: build run

build: $(BUILD)/tb_hyp/Vpt_top $(BUILD)/tb_native/Vpt_top \
       $(if $(TB_SPLIT),$(BUILD)/tb_hyp_h4/Vpt_top $(BUILD)/tb_native_h4/Vpt_top)

# One model of a build at a hart count. Arguments: folder, build, harts, C flags
define tb_model
$(BUILD)/$(1)/Vpt_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_ACCESS) $(TB_RTL)
	mkdir -p $(BUILD)/$(1)
	$(call sim_cpp_build,$(BUILD)/$(1),$(TB_BASE_FLAGS) -GNUM_HARTS=$(3) -f $(PT_ROOT)/rtl/pt_$(2).f $(TB_SOURCES) \
	  -CFLAGS "$(TB_BASE_CFLAGS) -DTB_NUM_HARTS=$(3) $(4)") \
	  > $(BUILD)/$(1)/build.log 2>&1 || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }
endef

$(eval $(call tb_model,tb_hyp,hyp,$(TB_HARTS),))
$(eval $(call tb_model,tb_native,native,$(TB_HARTS),-DTB_NATIVE))
$(eval $(call tb_model,tb_hyp_h4,hyp,4,))
$(eval $(call tb_model,tb_native_h4,native,4,-DTB_NATIVE))

run: build
	mkdir -p $(BUILD)/regress
	cat $(TB_LISTS) > $(BUILD)/regress/all.list
	$(PT_ROOT)/dv/tb/regress.sh $(BUILD)/regress/all.list $(BUILD) $(TB_JOBS) $(TB_SPLIT)
