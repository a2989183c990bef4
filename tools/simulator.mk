POPPY ?= poppy
SIMULATOR_BUILD ?= $(BUILD)/simulator
SIMULATOR_TESTS := scalar_alu loops_nested loop_first_iteration_branch error_write_conflict window_edges \
	line_2048 output_backpressure core_reset_traffic pixel_gamma_tables dmem_back_to_back dmem_chroma_ring
SIMULATOR_CPP = $(wildcard dv/tb/*.cpp dv/tests/top/*.cpp dv/model/*.cpp)

# The top-level harness built by the second simulator through its Verilator-compatible front end, default
# build only, so both simulators run the same C++ testbench.
.PHONY: simulator-top
simulator-top:
	mkdir -p $(SIMULATOR_BUILD)/work
	$(POPPY) verilate --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique -Wno-fatal \
		--top-module fbd_top -GLANES=32 -GWIN_ROWS=5 -GMAX_LINE=4096 \
		-CFLAGS "-O2 -std=c++17 -DFBD_LANES=32 -DFBD_WIN_ROWS=5 -DFBD_MAX_LINE=4096 \
		-I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tests/top" \
		--Mdir $(SIMULATOR_BUILD)/obj -o ../fbd_top_tests \
		-f rtl/fbd_top.f -f dv/sva/checkers.f dv/tb/fbd_trace_probe.sv $(SIMULATOR_CPP) \
		> $(SIMULATOR_BUILD)/build.log 2>&1 || { tail -40 $(SIMULATOR_BUILD)/build.log; exit 1; }
	@passed=0; failed=0; \
	for test in $(SIMULATOR_TESTS); do \
		if FBD_ROOT=$(CURDIR) FBD_WORK=$(abspath $(SIMULATOR_BUILD))/work \
			$(SIMULATOR_BUILD)/fbd_top_tests --test $$test --seed 1 > $(SIMULATOR_BUILD)/$$test.log 2>&1; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); echo "FAIL $$test"; tail -5 $(SIMULATOR_BUILD)/$$test.log; \
		fi; \
	done; \
	echo "simulator: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

SIMULATOR_DMEM_LANES := 32 16
SIMULATOR_DMEM_SOURCES = dv/unit/dmem/lint_waivers.vlt rtl/fbd_pkg.sv rtl/dmem/fbd_dmem_pkg.sv \
	rtl/common/fbd_clock_gate.sv rtl/common/fbd_ram_sp.sv $(filter-out %_pkg.sv,$(wildcard rtl/dmem/*.sv)) \
	dv/sva/fbd_dmem_checker.sv
SIMULATOR_DMEM_HARNESS = $(addprefix $(CURDIR)/dv/unit/dmem/,fbd_dmem_tb.cpp arbiter_model.cpp transaction_checker.cpp)

# The arbiter testbench under the second simulator with assertions on, so the ownership and bound
# properties that the formal run proves are also checked here. A run passes only on exit 0 and a
# summary line with no failures.
.PHONY: simulator-dmem
simulator-dmem:
	@passed=0; failed=0; \
	for lanes in $(SIMULATOR_DMEM_LANES); do \
		directory=$(SIMULATOR_BUILD)/dmem/lanes$$lanes; \
		mkdir -p $$directory; \
		if ! $(POPPY) verilate --cc --exe --build -j $(JOBS) --assert -Wall --x-assign unique --x-initial unique \
			-GLANES=$$lanes --top-module fbd_dmem --Mdir $$directory/obj -o ../Vfbd_dmem \
			-CFLAGS "-O1 -std=c++17 -DTB_RESET=rst_n -DTB_LANES=$$lanes -I$(CURDIR)/dv/unit/dmem" \
			$(SIMULATOR_DMEM_SOURCES) $(SIMULATOR_DMEM_HARNESS) > $$directory/build.log 2>&1; then \
			failed=$$((failed + 1)); echo "FAIL dmem lanes$$lanes: build"; tail -20 $$directory/build.log; \
			continue; \
		fi; \
		$$directory/Vfbd_dmem +verilator+rand+reset+2 +verilator+seed+$$lanes > $$directory/run.log 2>&1; \
		code=$$?; \
		if [ $$code -eq 0 ] && grep -qE '^dmem: [1-9][0-9]* passed, 0 failed$$' $$directory/run.log; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); echo "FAIL dmem lanes$$lanes: exit $$code"; tail -20 $$directory/run.log; \
		fi; \
	done; \
	echo "simulator dmem: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
