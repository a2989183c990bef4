TNR_SYNTH_BUILD ?= build/tnr_synth
TNR_SYNTH_PARAMETERS ?= MAX_LINE=4096 RANGE_Y=4
TNR_SYNTH_SDC := syn/fbd_tnr_top.sdc
TNR_SYNTH_UNITS := u_fetch u_cache u_motion u_blend u_output u_input u_host
TNR_SYNTH_KEEP_MODULES := fbd_tnr_fetch fbd_tnr_cache fbd_tnr_motion fbd_tnr_blend fbd_tnr_output \
	fbd_tnr_input fbd_tnr_host

tnr_synth_empty :=
tnr_synth_space := $(tnr_synth_empty) $(tnr_synth_empty)

# An empty stall list leaves out the core stall report, which this top has no pins for.
tnr_synth_environment = \
	SYNTH_TOP=$(TNR_TOP) \
	SYNTH_DESIGN_LIST=$(TNR_DESIGN_LIST) \
	SYNTH_SDC=$(TNR_SYNTH_SDC) \
	SYNTH_PARAMETERS='$(TNR_SYNTH_PARAMETERS)' \
	SYNTH_KEEP_MODULES='$(TNR_SYNTH_KEEP_MODULES)' \
	SYNTH_UNITS='$(TNR_SYNTH_UNITS)' \
	SYNTH_STALL_PINS='' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
	SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)'

.PHONY: tnr-synth tnr-synth-netlist tnr-synth-clock-gate tnr-synth-timing

# the unit table goes to the console as well, also when timing fails
tnr-synth: tnr-synth-clock-gate tnr-synth-timing
	@status=0; \
	$(PYTHON) tools/synth_report.py --build $(TNR_SYNTH_BUILD) --top $(TNR_TOP) --no-stall-path \
		--units $(subst $(tnr_synth_space),$(comma),$(TNR_SYNTH_UNITS)) || status=$$?; \
	if [ $$status -ne 2 ]; then sed -n '/^== units/,/^$$/p' $(TNR_SYNTH_BUILD)/report.txt; fi; \
	exit $$status

tnr-synth-netlist:
	@mkdir -p $(TNR_SYNTH_BUILD)
	@rm -f $(TNR_SYNTH_BUILD)/$(TNR_TOP).v $(TNR_SYNTH_BUILD)/gatesyn* $(TNR_SYNTH_BUILD)/timing_* \
		$(TNR_SYNTH_BUILD)/*_seconds $(TNR_SYNTH_BUILD)/source_version $(TNR_SYNTH_BUILD)/report.txt \
		$(TNR_SYNTH_BUILD)/summary.txt
	@echo "synthesis of $(TNR_TOP) ($(TNR_SYNTH_PARAMETERS)) into $(TNR_SYNTH_BUILD)"
	@date +%s > $(TNR_SYNTH_BUILD)/start_seconds
	@git describe --always --dirty > $(TNR_SYNTH_BUILD)/source_version 2>/dev/null \
		|| echo unknown > $(TNR_SYNTH_BUILD)/source_version
	$(tnr_synth_environment) SYNTH_CELL_LIBS='$(call asap7_cell_libs,SS)' \
		$(GATESYN) tools/synth.tcl $(TNR_SYNTH_BUILD) $(SYNTH_THREADS) $(SYNTH_EFFORT) \
		> $(TNR_SYNTH_BUILD)/gatesyn.log 2>&1 \
		|| { tail -20 $(TNR_SYNTH_BUILD)/gatesyn.log; exit 1; }
	@date +%s > $(TNR_SYNTH_BUILD)/netlist_seconds
	@grep -E "FLOW-040|FLOW-042|PROOF-001" $(TNR_SYNTH_BUILD)/gatesyn.log

tnr-synth-clock-gate:
	@mkdir -p $(TNR_SYNTH_BUILD)/clock_gate
	@rm -f $(TNR_SYNTH_BUILD)/clock_gate/*
	$(GATESYN) --top fbd_clock_gate $(addprefix --lib ,$(call asap7_cell_libs,SS)) \
		$(foreach pattern,$(SYNTH_DONT_USE),--dont-use '$(pattern)') --same-polarity \
		-o $(TNR_SYNTH_BUILD)/clock_gate/fbd_clock_gate.v rtl/common/fbd_clock_gate.sv \
		> $(TNR_SYNTH_BUILD)/clock_gate/gatesyn.log 2>&1 \
		|| { cat $(TNR_SYNTH_BUILD)/clock_gate/gatesyn.log; exit 1; }

tnr_synth_timer = $(tnr_synth_environment) SYNTH_CELL_LIBS='$(call asap7_cell_libs,$(1))' \
	SYNTH_CORNER=$(1) SYNTH_NETLIST=$(TNR_SYNTH_BUILD)/$(TNR_TOP).v \
	$(STA) -no_init -no_splash -exit tools/synth_timing.tcl > $(TNR_SYNTH_BUILD)/timing_$(1).log 2>&1

tnr-synth-timing: tnr-synth-netlist
	$(call tnr_synth_timer,SS) & slow_pid=$$!; \
	$(call tnr_synth_timer,FF) & fast_pid=$$!; \
	status=0; \
	wait $$slow_pid || { status=1; tail -20 $(TNR_SYNTH_BUILD)/timing_SS.log; }; \
	wait $$fast_pid || { status=1; tail -20 $(TNR_SYNTH_BUILD)/timing_FF.log; }; \
	exit $$status
	@date +%s > $(TNR_SYNTH_BUILD)/timing_seconds
