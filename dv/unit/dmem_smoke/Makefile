BUILD_ROOT ?= build/dmem
VERILATOR ?= verilator
UNIT_DIR := dv/unit/dmem_smoke
OBJ_ROOT := $(BUILD_ROOT)/unit_dmem_smoke

LANE_CONFIGS := 16 32

SOURCES := \
	rtl/fbd_pkg.sv \
	rtl/common/fbd_clock_gate.sv \
	rtl/common/fbd_ram_sp.sv \
	rtl/dmem/fbd_dmem_pkg.sv \
	rtl/dmem/fbd_dmem_port.sv \
	rtl/dmem/fbd_dmem_arbiter.sv \
	rtl/dmem/fbd_dmem_bank.sv \
	rtl/dmem/fbd_dmem.sv \
	dv/sva/fbd_dmem_checker.sv

VERILATOR_FLAGS := --cc --exe --build -j 4 --assert -Wall \
	--x-assign unique --x-initial unique \
	--top-module fbd_dmem -CFLAGS -O1

.PHONY: run $(addprefix run-,$(LANE_CONFIGS))

run: $(addprefix run-,$(LANE_CONFIGS))
	@failed=0; passed=0; \
	for lanes in $(LANE_CONFIGS); do \
	  log=$(OBJ_ROOT)/L$$lanes/run.log; \
	  line=$$(grep -E '^dmem_smoke L[0-9]+: [0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  status=$$(cat $(OBJ_ROOT)/L$$lanes/status 2>/dev/null || echo 1); \
	  if [ -z "$$line" ]; then \
	    echo "dmem_smoke L$$lanes: no result line"; failed=$$((failed + 1)); continue; \
	  fi; \
	  grep -E '^FAIL|Assertion failed|%Error' $$log | head -n 12; \
	  grep -E 'worst latency' $$log; \
	  echo "$$line"; \
	  p=$$(echo "$$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed/\1/'); \
	  f=$$(echo "$$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed/\2/'); \
	  if [ "$$status" != 0 ] && [ "$$f" = 0 ]; then f=1; fi; \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	done; \
	echo "dmem_smoke: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# a build that fails leaves no result line, which the summary counts as a failure
$(addprefix run-,$(LANE_CONFIGS)): run-%:
	@mkdir -p $(OBJ_ROOT)/L$*
	@rm -f $(OBJ_ROOT)/L$*/run.log $(OBJ_ROOT)/L$*/status
	@if $(VERILATOR) $(VERILATOR_FLAGS) --Mdir $(OBJ_ROOT)/L$* -o Vfbd_dmem -GLANES=$* \
	  -CFLAGS "-DTB_LANES=$*" \
	  rtl/lint_waivers.vlt $(SOURCES) $(abspath $(UNIT_DIR)/fbd_dmem_smoke_tb.cpp) \
	  > $(OBJ_ROOT)/L$*/build.log 2>&1; then \
	  $(OBJ_ROOT)/L$*/Vfbd_dmem +verilator+rand+reset+2 +verilator+seed+7 > $(OBJ_ROOT)/L$*/run.log 2>&1; \
	  echo $$? > $(OBJ_ROOT)/L$*/status; \
	else \
	  tail -n 20 $(OBJ_ROOT)/L$*/build.log; \
	  echo "build failed" > $(OBJ_ROOT)/L$*/run.log; \
	  echo 1 > $(OBJ_ROOT)/L$*/status; \
	fi
