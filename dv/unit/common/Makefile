BUILD_ROOT ?= build/make
VERILATOR ?= verilator
UNIT_DIR := dv/unit/common
OBJ_DIR := $(BUILD_ROOT)/unit/common

SOURCES := \
	rtl/lint_waivers.vlt \
	rtl/common/fbd_fifo.sv \
	rtl/common/fbd_ram_sp.sv \
	rtl/common/fbd_ram_1r1w.sv \
	dv/sva/fbd_fifo_checker.sv \
	$(UNIT_DIR)/fbd_common_tb.sv

# x in the models becomes a random value per run, seeded below
VERILATOR_FLAGS := --cc --exe --build -j 2 --assert -Wall \
	--x-assign unique --x-initial unique \
	--top-module fbd_common_tb --Mdir $(OBJ_DIR) -o Vfbd_common_tb \
	-CFLAGS -O1

.PHONY: run
run:
	mkdir -p $(OBJ_DIR)
	$(VERILATOR) $(VERILATOR_FLAGS) $(SOURCES) $(abspath $(UNIT_DIR)/fbd_common_tb.cpp)
	$(OBJ_DIR)/Vfbd_common_tb +verilator+rand+reset+2 +verilator+seed+7
