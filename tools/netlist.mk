YOSYS ?= yosys
NETLIST_BUILD ?= build/netlist
NETLIST_TEST ?= refline_camera_rate
NETLIST_SEED ?= 1
# output line, then offset and length of the active window from its first beat and of the blanking
# window from its last beat, in cycles
NETLIST_WINDOWS ?= 3 500 300 10 300
NETLIST_SIZE ?= -DFBD_LANES=32 -DFBD_WIN_ROWS=5 -DFBD_MAX_LINE=4096
NETLIST_SIM := $(NETLIST_BUILD)/sim
NETLIST_STEM := $(NETLIST_BUILD)/refline
ASAP7_CELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell

netlist_rtl_files = $(shell grep -hE '\.s?vh?$$' $(DESIGN_LIST))
netlist_cpp_files = $(wildcard dv/tb/*.cpp dv/tests/top/*.cpp dv/model/*.cpp) dv/netlist/fbd_activity.cpp
netlist_models := dv/netlist/fbd_macro_models.sv dv/netlist/fbd_icg_model.sv

# The top-level harness, built by the second simulator through its Verilator-compatible front end
# (Verilator itself ran out of memory on the full netlist). The ports alone are driven and read,
# because the bound probes of the RTL build have nothing to bind to in a netlist. The activity of
# every cell pin is written in whole cycles, without glitches.
NETLIST_VERILATOR_FLAGS := --cc --exe --build -j 2 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
	--trace-saif --trace-underscore --timescale 1ps/1ps --top-module $(TOP) \
	-CFLAGS "-O1 -std=c++17 $(NETLIST_SIZE) -DFBD_PORTS_ONLY -DFBD_ACTIVITY \
	-I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tests/top -I$(CURDIR)/dv/netlist" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: netlist-sim netlist-test netlist-xstart

netlist-sim: netlist-test netlist-xstart

$(SYNTH_BUILD)/$(TOP).v: $(netlist_rtl_files) $(DESIGN_LIST) $(SYNTH_SDC)
	$(MAKE) synth_netlist

# Cell functions from the Liberty files. The clock gate has none there and is left out, so the model in
# dv/netlist takes its place.
$(NETLIST_BUILD)/cells.v:
	@mkdir -p $(NETLIST_BUILD)
	$(YOSYS) -q -p "read_liberty -ignore_miss_func $(call asap7_cell_libs,TT); \
		write_verilog -noattr $@" > $(NETLIST_BUILD)/yosys.log 2>&1 \
		|| { tail -20 $(NETLIST_BUILD)/yosys.log; exit 1; }

$(NETLIST_SIM)/fbd_netlist_tests: $(SYNTH_BUILD)/$(TOP).v $(NETLIST_BUILD)/cells.v $(netlist_models) \
		$(netlist_cpp_files) $(wildcard dv/tb/*.h dv/tests/top/*.h dv/model/*.h dv/netlist/*.h)
	@mkdir -p $(NETLIST_SIM)
	@echo "building the harness around $(SYNTH_BUILD)/$(TOP).v in $(NETLIST_SIM)"
	@date +%s > $(NETLIST_SIM)/build_start_seconds
	nice $(POPPY) verilate $(NETLIST_VERILATOR_FLAGS) --Mdir $(NETLIST_SIM)/obj -o ../fbd_netlist_tests \
		$(SYNTH_BUILD)/$(TOP).v $(NETLIST_BUILD)/cells.v $(netlist_models) \
		$(addprefix $(CURDIR)/,$(netlist_cpp_files)) > $(NETLIST_SIM)/build.log 2>&1 \
		|| { tail -40 $(NETLIST_SIM)/build.log; exit 1; }
	@echo "build took $$(( $$(date +%s) - $$(cat $(NETLIST_SIM)/build_start_seconds) )) s"

# one run gives the pass or fail of the test and the activity of both power windows
$(NETLIST_STEM).windows: $(NETLIST_SIM)/fbd_netlist_tests
	@mkdir -p $(NETLIST_SIM)/work
	@rm -f $(NETLIST_STEM)*
	@start=$$(date +%s); \
	FBD_ROOT=$(CURDIR) FBD_WORK=$(abspath $(NETLIST_SIM)/work) FBD_ACTIVITY_STEM=$(abspath $(NETLIST_STEM)) \
		FBD_ACTIVITY_WINDOWS='$(NETLIST_WINDOWS)' \
		$(NETLIST_SIM)/fbd_netlist_tests --test $(NETLIST_TEST) --seed $(NETLIST_SEED) > $(NETLIST_SIM)/run.log 2>&1 \
		|| { tail -20 $(NETLIST_SIM)/run.log; rm -f $(NETLIST_STEM)*; exit 1; }; \
	echo "netlist run took $$(( $$(date +%s) - start )) s"
	@grep "^PASS " $(NETLIST_SIM)/run.log || { tail -20 $(NETLIST_SIM)/run.log; rm -f $(NETLIST_STEM)*; exit 1; }
	@test $$(grep -c . $@) -eq 2 || { echo "FAIL a power window is missing"; rm -f $(NETLIST_STEM)*; exit 1; }
	@cat $@

netlist-test: $(NETLIST_STEM).windows

# The kit's sequential models less their clock gates, whose place the project's model takes. The
# copy stays under build/.
$(NETLIST_BUILD)/xstart/cells_seq.v:
	@mkdir -p $(NETLIST_BUILD)/xstart
	awk '/^module ICG/ {skip = 1} !skip {print} /^endmodule/ {skip = 0}' \
		$(wildcard $(ASAP7_CELL_MODELS)/asap7sc7p5t_SEQ_RVT_*.v) > $@

netlist-xstart: $(SYNTH_BUILD)/$(TOP).v $(NETLIST_BUILD)/xstart/cells_seq.v
	cd $(NETLIST_BUILD)/xstart && $(POPPY) sim -nospecify --timescale 1ns/1ps --top fbd_xstart_tb \
		$(filter-out $(wildcard $(ASAP7_CELL_MODELS)/*SEQ*),$(wildcard $(ASAP7_CELL_MODELS)/*RVT*.v)) $(ASAP7_CELL_MODELS)/empty.v \
		cells_seq.v $(abspath $(SYNTH_BUILD)/$(TOP).v $(netlist_models) rtl/fbd_pkg.sv dv/netlist/fbd_xstart_tb.sv) \
		> sim.log 2>&1 || { tail -30 sim.log; exit 1; }
	@grep "^xstart: " $(NETLIST_BUILD)/xstart/sim.log || { tail -30 $(NETLIST_BUILD)/xstart/sim.log; exit 1; }
