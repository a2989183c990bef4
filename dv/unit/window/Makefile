BUILD_ROOT ?= build/window
VERILATOR ?= verilator
UNIT_DIR := dv/unit/window
OBJ_ROOT := $(BUILD_ROOT)/unit_window

# lanes, window rows and longest line of each build
CONFIGS := L16_R3_M2048 L16_R5_M8192 L16_R7_M4096 L32_R3_M8192 L32_R5_M4096 L32_R7_M2048

SOURCES := \
	rtl/fbd_pkg.sv \
	rtl/common/fbd_clock_gate.sv \
	rtl/common/fbd_ram_sp.sv \
	rtl/core/fbd_window_row.sv \
	rtl/core/fbd_window.sv \
	dv/sva/fbd_window_checker.sv

field = $(patsubst $(2)%,%,$(filter $(2)%,$(subst _, ,$(1))))

VERILATOR_FLAGS := --cc --exe --build -j 1 --assert -Wall \
	--x-assign unique --x-initial unique \
	--top-module fbd_window -CFLAGS -O1

.PHONY: run $(addprefix run-,$(CONFIGS))

run: $(addprefix run-,$(CONFIGS))
	@failed=0; passed=0; \
	for config in $(CONFIGS); do \
	  log=$(OBJ_ROOT)/$$config/run.log; \
	  line=$$(grep -E '^window L[0-9]+ R[0-9]+ M[0-9]+: [0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  status=$$(cat $(OBJ_ROOT)/$$config/status 2>/dev/null || echo 1); \
	  if [ -z "$$line" ]; then \
	    echo "window $$config: no result line"; failed=$$((failed + 1)); continue; \
	  fi; \
	  grep -E ': error:|Assertion failed|%Error' $$log | head -n 12; \
	  echo "$$line"; \
	  p=$$(echo "$$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed/\1/'); \
	  f=$$(echo "$$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed/\2/'); \
	  if [ "$$status" != 0 ] && [ "$$f" = 0 ]; then f=1; fi; \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	done; \
	echo "window: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# a build that fails leaves no result line, which the summary counts as a failure
$(addprefix run-,$(CONFIGS)): run-%:
	@mkdir -p $(OBJ_ROOT)/$*
	@rm -f $(OBJ_ROOT)/$*/run.log $(OBJ_ROOT)/$*/status
	@if $(VERILATOR) $(VERILATOR_FLAGS) --Mdir $(OBJ_ROOT)/$* -o Vfbd_window \
	  -GLANES=$(call field,$*,L) -GWIN_ROWS=$(call field,$*,R) -GMAX_LINE=$(call field,$*,M) \
	  -CFLAGS "-DTB_LANES=$(call field,$*,L) -DTB_WIN_ROWS=$(call field,$*,R) -DTB_MAX_LINE=$(call field,$*,M)" \
	  $(UNIT_DIR)/lint_waivers.vlt rtl/lint_waivers.vlt $(SOURCES) $(abspath $(UNIT_DIR)/fbd_window_tb.cpp) \
	  > $(OBJ_ROOT)/$*/build.log 2>&1; then \
	  $(OBJ_ROOT)/$*/Vfbd_window +verilator+rand+reset+2 +verilator+seed+5 > $(OBJ_ROOT)/$*/run.log 2>&1; \
	  echo $$? > $(OBJ_ROOT)/$*/status; \
	else \
	  tail -n 20 $(OBJ_ROOT)/$*/build.log; \
	  echo "build failed" > $(OBJ_ROOT)/$*/run.log; \
	  echo 1 > $(OBJ_ROOT)/$*/status; \
	fi
