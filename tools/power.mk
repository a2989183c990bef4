POWER_BUILD ?= build/power
POWER_TEST ?= refline_camera_rate
POWER_SEED ?= 1
POWER_WINDOWS ?= +fbd_power_line=4 +fbd_power_offset=200 +fbd_power_active=1000 +fbd_power_blanking=1000
POWER_PERIOD_PS := 2778
POWER_UNITS := u_core/u_fetch u_core/u_scalar u_core/u_vector u_core/u_window u_core/u_pixel \
	u_host u_stream_in u_stream_out u_dmem u_dma
POWER_SIM := $(POWER_BUILD)/sim
POWER_STEM := $(POWER_BUILD)/refline

power_rtl_files = $(shell grep -hE '\.s?vh?$$' $(DESIGN_LIST) $(CHECKER_LIST))
power_cpp_files = $(wildcard dv/tb/*.cpp dv/tests/top/*.cpp dv/model/*.cpp) dv/power/fbd_power_trace.cpp

# The top-level harness of the default build with tracing and the window probe. The default trace limits
# leave out wide vectors and long arrays, which hold most of the registers, so both are lifted.
POWER_VERILATOR_FLAGS := --cc --exe --build -j 2 --trace --trace-max-array 65536 --trace-max-width 65536 \
	--assert --x-assign unique --x-initial unique -Wno-fatal \
	--top-module $(TOP) -GLANES=32 -GWIN_ROWS=5 -GMAX_LINE=4096 \
	-CFLAGS "-O2 -std=c++17 -DFBD_LANES=32 -DFBD_WIN_ROWS=5 -DFBD_MAX_LINE=4096 \
	-I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tests/top" \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

# power at the typical corner, one timer per window
power_timer = POWER_TOP=$(TOP) POWER_NETLIST=$(SYNTH_BUILD)/$(TOP).v POWER_SDC=$(SYNTH_SDC) \
	POWER_CELL_LIBS='$(call asap7_cell_libs,TT)' POWER_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' POWER_UNITS='$(POWER_UNITS)' \
	POWER_SAIF=$(POWER_BUILD)/$(1).saif POWER_REPORT=$(POWER_BUILD)/$(1) \
	$(STA) -no_init -no_splash -exit tools/power.tcl > $(POWER_BUILD)/$(1).log 2>&1

.PHONY: power power_sim power_activity power_timing

power: power_timing
	$(PYTHON) tools/power_report.py --build $(POWER_BUILD)

$(POWER_SIM)/fbd_power_tests: tools/power.mk $(power_rtl_files) dv/tb/fbd_trace_probe.sv dv/power/fbd_power_window.sv \
		$(power_cpp_files) $(wildcard dv/tb/*.h dv/tests/top/*.h dv/model/*.h)
	@mkdir -p $(POWER_SIM)
	$(VERILATOR) $(POWER_VERILATOR_FLAGS) --Mdir $(POWER_SIM)/obj -o ../fbd_power_tests \
		-f $(DESIGN_LIST) -f $(CHECKER_LIST) dv/tb/fbd_trace_probe.sv dv/power/fbd_power_window.sv \
		$(addprefix $(CURDIR)/,$(power_cpp_files)) > $(POWER_SIM)/build.log 2>&1 \
		|| { tail -40 $(POWER_SIM)/build.log; exit 1; }

power_sim: $(POWER_SIM)/fbd_power_tests
	@mkdir -p $(POWER_SIM)/work
	@rm -f $(POWER_STEM).vcd $(POWER_STEM).windows
	FBD_ROOT=$(CURDIR) FBD_WORK=$(abspath $(POWER_SIM)/work) FBD_POWER_STEM=$(abspath $(POWER_STEM)) \
		$(POWER_SIM)/fbd_power_tests --test $(POWER_TEST) --seed $(POWER_SEED) $(POWER_WINDOWS) \
		> $(POWER_SIM)/run.log 2>&1 || { tail -20 $(POWER_SIM)/run.log; exit 1; }
	@grep -q "^PASS " $(POWER_SIM)/run.log || { tail -20 $(POWER_SIM)/run.log; exit 1; }

power_activity: power_sim
	$(PYTHON) tools/power_activity.py --vcd $(POWER_STEM).vcd --windows $(POWER_STEM).windows \
		--netlist $(SYNTH_BUILD)/$(TOP).v --top $(TOP) --period-ps $(POWER_PERIOD_PS) --out $(POWER_BUILD)

power_timing: power_activity
	@rm -f $(POWER_BUILD)/report.txt $(foreach window,active blanking,\
		$(addprefix $(POWER_BUILD)/$(window).,log power power_quiet units annotation sources))
	$(call power_timer,active) & active_pid=$$!; \
	$(call power_timer,blanking) & blanking_pid=$$!; \
	status=0; \
	wait $$active_pid || { status=1; tail -20 $(POWER_BUILD)/active.log; }; \
	wait $$blanking_pid || { status=1; tail -20 $(POWER_BUILD)/blanking.log; }; \
	exit $$status
