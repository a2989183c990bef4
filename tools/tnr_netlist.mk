TNR_NETLIST_BUILD ?= build/tnr_netlist
TNR_NETLIST_TEST ?= moving_object
TNR_NETLIST_SEED ?= 1
# wall-clock limits in seconds
TNR_NETLIST_TEST_LIMIT ?= 3600
TNR_NETLIST_XSTART_LIMIT ?= 600
TNR_NETLIST_SIM := $(TNR_NETLIST_BUILD)/sim
TNR_NETLIST_XSTART := $(TNR_NETLIST_BUILD)/xstart

tnr_netlist_file = $(TNR_SYNTH_BUILD)/$(TNR_TOP).v
tnr_netlist_rtl_files = $(shell grep -hE '\.s?vh?$$' $(TNR_DESIGN_LIST))
tnr_netlist_model_files = $(shell grep -L '^int main' dv/tnr/model/*.cpp)
tnr_netlist_cpp_files = $(wildcard dv/tnr/tb/*.cpp dv/tnr/tests/*.cpp) $(tnr_netlist_model_files)
tnr_netlist_headers = $(wildcard dv/tnr/tb/*.h dv/tnr/tests/*.h dv/tnr/model/*.h)
# the build parameters of the netlist, as the bench's defines
tnr_netlist_defines = $(addprefix -DFBD_TNR_,$(TNR_SYNTH_PARAMETERS))

# The harness reads and drives the ports alone, so the bound checkers of the RTL build are left out.
TNR_NETLIST_VERILATOR_FLAGS := --cc --exe --build -j 2 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
	--timescale 1ps/1ps --top-module $(TNR_TOP) \
	-CFLAGS "-O1 -std=c++17 $(tnr_netlist_defines) \
	-I$(CURDIR)/dv/tnr/tb -I$(CURDIR)/dv/tnr/tests -I$(CURDIR)/dv/tnr/model" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: tnr-netlist-sim tnr-netlist-test tnr-netlist-xstart

tnr-netlist-sim: tnr-netlist-test tnr-netlist-xstart

$(tnr_netlist_file): $(tnr_netlist_rtl_files) $(TNR_DESIGN_LIST) $(TNR_SYNTH_SDC)
	$(MAKE) tnr-synth-netlist

$(TNR_NETLIST_SIM)/fbd_tnr_netlist_tests: $(tnr_netlist_file) $(NETLIST_BUILD)/cells.v $(netlist_models) \
		$(tnr_netlist_cpp_files) $(tnr_netlist_headers)
	@mkdir -p $(TNR_NETLIST_SIM)
	@echo "building the harness around $(tnr_netlist_file) in $(TNR_NETLIST_SIM)"
	@date +%s > $(TNR_NETLIST_SIM)/build_start_seconds
	nice $(POPPY) verilate $(TNR_NETLIST_VERILATOR_FLAGS) --Mdir $(TNR_NETLIST_SIM)/obj -o ../fbd_tnr_netlist_tests \
		$(tnr_netlist_file) $(NETLIST_BUILD)/cells.v $(netlist_models) \
		$(addprefix $(CURDIR)/,$(tnr_netlist_cpp_files)) > $(TNR_NETLIST_SIM)/build.log 2>&1 \
		|| { tail -40 $(TNR_NETLIST_SIM)/build.log; exit 1; }
	@echo "build took $$(( $$(date +%s) - $$(cat $(TNR_NETLIST_SIM)/build_start_seconds) )) s"

# A pass needs exit 0, the bench's PASS line and its summary with frames blended, so a run that stops
# early or never reaches the model's comparison fails.
tnr-netlist-test: $(TNR_NETLIST_SIM)/fbd_tnr_netlist_tests
	@mkdir -p $(TNR_NETLIST_SIM)
	@rm -f $(TNR_NETLIST_SIM)/run.log
	@start=$$(date +%s); status=0; \
	timeout $(TNR_NETLIST_TEST_LIMIT) $(TNR_NETLIST_SIM)/fbd_tnr_netlist_tests --test $(TNR_NETLIST_TEST) \
		--seed $(TNR_NETLIST_SEED) > $(TNR_NETLIST_SIM)/run.log 2>&1 || status=$$?; \
	echo "netlist run took $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 124 ]; then echo "FAIL $(TNR_NETLIST_TEST) stopped after $(TNR_NETLIST_TEST_LIMIT) s"; fi; \
	if [ $$status -ne 0 ]; then tail -20 $(TNR_NETLIST_SIM)/run.log; echo "FAIL $(TNR_NETLIST_TEST) exit $$status"; exit 1; fi
	@grep -E "^  $(TNR_NETLIST_TEST): [1-9][0-9]* frames, [1-9][0-9]* of [0-9]+ block rows blended" \
		$(TNR_NETLIST_SIM)/run.log || { tail -20 $(TNR_NETLIST_SIM)/run.log; echo "FAIL no frame summary"; exit 1; }
	@if grep -q "^FAIL" $(TNR_NETLIST_SIM)/run.log; then tail -20 $(TNR_NETLIST_SIM)/run.log; exit 1; fi
	@grep -E "^PASS tnr_[a-z0-9]+ $(TNR_NETLIST_TEST) seed $(TNR_NETLIST_SEED)$$" $(TNR_NETLIST_SIM)/run.log \
		|| { tail -20 $(TNR_NETLIST_SIM)/run.log; echo "FAIL no pass line"; exit 1; }

# The kit's cell models, with the sequential file of netlist.mk that leaves out its clock gates.
tnr-netlist-xstart: $(tnr_netlist_file) $(NETLIST_BUILD)/xstart/cells_seq.v
	@mkdir -p $(TNR_NETLIST_XSTART)
	@rm -f $(TNR_NETLIST_XSTART)/sim.log
	cd $(TNR_NETLIST_XSTART) && timeout $(TNR_NETLIST_XSTART_LIMIT) $(POPPY) sim -nospecify --timescale 1ns/1ps \
		--top fbd_tnr_xstart_tb \
		$(filter-out $(wildcard $(ASAP7_CELL_MODELS)/*SEQ*),$(wildcard $(ASAP7_CELL_MODELS)/*RVT*.v)) \
		$(ASAP7_CELL_MODELS)/empty.v $(abspath $(NETLIST_BUILD)/xstart/cells_seq.v) \
		$(abspath $(tnr_netlist_file) $(netlist_models) rtl/tnr/fbd_tnr_pkg.sv dv/netlist/fbd_tnr_xstart_tb.sv) \
		> sim.log 2>&1 || { tail -30 sim.log; echo "FAIL tnr-netlist-xstart"; exit 1; }
	@grep -E "^xstart: [1-9][0-9]* of [0-9]+ control outputs unknown before reset" $(TNR_NETLIST_XSTART)/sim.log \
		|| { tail -30 $(TNR_NETLIST_XSTART)/sim.log; echo "FAIL no unknown output before reset"; exit 1; }
	@grep -E "^xstart: [0-9]+ control outputs known in all [0-9]+ cycles" $(TNR_NETLIST_XSTART)/sim.log \
		|| { tail -30 $(TNR_NETLIST_XSTART)/sim.log; echo "FAIL tnr-netlist-xstart"; exit 1; }
