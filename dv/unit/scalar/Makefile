BUILD_ROOT ?= build/scalar
VERILATOR ?= verilator
UNIT_DIR := dv/unit/scalar
OBJ_ROOT := $(BUILD_ROOT)/unit_scalar

SOURCES := \
	rtl/lint_waivers.vlt \
	rtl/fbd_pkg.sv \
	rtl/core/fbd_scalar_pkg.sv \
	rtl/common/fbd_clock_gate.sv \
	rtl/core/fbd_decode.sv \
	rtl/core/fbd_scalar_alu.sv \
	rtl/core/fbd_scalar_regfile.sv \
	rtl/core/fbd_lsu.sv \
	rtl/core/fbd_write_scoreboard.sv \
	rtl/core/fbd_sequencer.sv \
	rtl/core/fbd_scalar.sv \
	dv/sva/fbd_scalar_checker.sv

TB_SOURCES := $(abspath $(UNIT_DIR)/fbd_scalar_tb.cpp) $(abspath $(UNIT_DIR)/scalar_model.cpp)

# one build per tested parameter set, as lanes/window rows
CONFIGS := 32_5 16_3 32_7

VERILATOR_FLAGS := --cc --exe --build -j 4 --assert \
	--x-assign unique --x-initial unique --top-module fbd_scalar \
	-CFLAGS -O2 -CFLAGS -I$(abspath $(UNIT_DIR))

.PHONY: run
run: $(addprefix run_,$(CONFIGS))

run_%:
	mkdir -p $(OBJ_ROOT)/$*
	$(VERILATOR) $(VERILATOR_FLAGS) \
		-GLANES=$(word 1,$(subst _, ,$*)) -GWIN_ROWS=$(word 2,$(subst _, ,$*)) \
		-CFLAGS -DTB_LANES=$(word 1,$(subst _, ,$*)) -CFLAGS -DTB_WIN_ROWS=$(word 2,$(subst _, ,$*)) \
		--Mdir $(OBJ_ROOT)/$* -o Vfbd_scalar_tb $(SOURCES) $(TB_SOURCES) > $(OBJ_ROOT)/$*/build.log 2>&1 \
		|| (cat $(OBJ_ROOT)/$*/build.log; exit 1)
	$(OBJ_ROOT)/$*/Vfbd_scalar_tb +verilator+rand+reset+2 +verilator+seed+11
