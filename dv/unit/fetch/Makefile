BUILD_ROOT ?= build/fetch
VERILATOR ?= verilator
UNIT_DIR := dv/unit/fetch
OBJ_DIR := $(BUILD_ROOT)/unit_fetch

SOURCES := \
	rtl/lint_waivers.vlt \
	$(UNIT_DIR)/lint_waivers.vlt \
	rtl/fbd_pkg.sv \
	rtl/common/fbd_ram_sp.sv \
	rtl/common/fbd_ram_1r1w.sv \
	rtl/core/fbd_loop_stack.sv \
	rtl/core/fbd_loop_buffer.sv \
	rtl/core/fbd_fetch.sv \
	dv/sva/fbd_fetch_checker.sv \
	dv/sva/fbd_fetch_cover.sv \
	$(UNIT_DIR)/fbd_fetch_tb.sv

# x in the memory models becomes a random value per run, seeded below
VERILATOR_FLAGS := --cc --exe --build -j 4 --assert -Wall \
	--x-assign unique --x-initial unique \
	--top-module fbd_fetch_tb --Mdir $(OBJ_DIR) -o Vfbd_fetch_tb \
	-CFLAGS -O2 -CFLAGS -std=c++17

.PHONY: run build
run: build
	$(OBJ_DIR)/Vfbd_fetch_tb +verilator+rand+reset+2 +verilator+seed+11 +seed=1

build:
	mkdir -p $(OBJ_DIR)
	$(VERILATOR) $(VERILATOR_FLAGS) $(SOURCES) $(abspath $(UNIT_DIR)/fbd_fetch_tb.cpp)
