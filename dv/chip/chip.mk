# =============================================================================
# chip.mk : builds the eight-cluster testbench and runs its list
# =============================================================================

include $(PT_ROOT)/tools/tools.mk

BUILD        ?= $(PT_ROOT)/build
CHIP_MODELS  ?= chip_h2 chip_h4 chip_native_h2
CHIP_JOBS    ?= 2
CHIP_LIST    ?= $(PT_ROOT)/dv/tests/cases/chip.list

CHIP_SOURCES := $(wildcard $(PT_ROOT)/dv/chip/*.cpp) \
                $(addprefix $(PT_ROOT)/dv/tb/,tb_env.cpp tb_axi.cpp tb_apb.cpp) \
                $(filter-out %/model_selftest.cpp,$(wildcard $(PT_ROOT)/dv/model/*.cpp))
CHIP_HEADERS := $(wildcard $(PT_ROOT)/dv/chip/*.h $(PT_ROOT)/dv/model/*.h) \
                $(addprefix $(PT_ROOT)/dv/tb/,tb_env.h tb_axi.h tb_apb.h tb_bits.h)
CHIP_RTL     := $(shell find $(PT_ROOT)/rtl -name '*.sv' -o -name '*.svh' -o -name '*.f') \
                $(PT_ROOT)/dv/chip/tb_chip.sv
CHIP_CFLAGS  := -std=c++17 -O2 -I$(PT_ROOT)/dv/chip -I$(PT_ROOT)/dv/model -I$(PT_ROOT)/dv/tb
CHIP_FLAGS   := --cc --exe --build -j 2 --assert -O2 -Wno-fatal --top-module tb_chip \
                --x-assign unique --x-initial unique

.PHONY: build run

build: $(addprefix $(BUILD)/,$(addsuffix /Vtb_chip,$(CHIP_MODELS)))

# One model per build and hart count: chip_hN is the HYP build, chip_native_hN the NATIVE one
$(BUILD)/chip_h%/Vtb_chip: $(CHIP_SOURCES) $(CHIP_HEADERS) $(CHIP_RTL)
	mkdir -p $(BUILD)/chip_h$*
	$(call sim_cpp_build,$(BUILD)/chip_h$*,$(CHIP_FLAGS) -GNUM_HARTS=$* -f $(PT_ROOT)/rtl/pt_hyp.f \
	  $(PT_ROOT)/dv/chip/tb_chip.sv $(CHIP_SOURCES) -CFLAGS "$(CHIP_CFLAGS) -DTB_NUM_HARTS=$*") \
	  > $(BUILD)/chip_h$*/build.log 2>&1 || { tail -40 $(BUILD)/chip_h$*/build.log; exit 1; }

$(BUILD)/chip_native_h%/Vtb_chip: $(CHIP_SOURCES) $(CHIP_HEADERS) $(CHIP_RTL)
	mkdir -p $(BUILD)/chip_native_h$*
	$(call sim_cpp_build,$(BUILD)/chip_native_h$*,$(CHIP_FLAGS) -GNUM_HARTS=$* -f $(PT_ROOT)/rtl/pt_native.f \
	  $(PT_ROOT)/dv/chip/tb_chip.sv $(CHIP_SOURCES) -CFLAGS "$(CHIP_CFLAGS) -DTB_NUM_HARTS=$* -DTB_NATIVE") \
	  > $(BUILD)/chip_native_h$*/build.log 2>&1 || { tail -40 $(BUILD)/chip_native_h$*/build.log; exit 1; }

run: build
	$(PT_ROOT)/dv/chip/run_list.sh $(CHIP_LIST) $(BUILD) $(CHIP_JOBS)
