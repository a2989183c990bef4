POWER_BUILD ?= build/power
POWER_UNITS := u_core/u_fetch u_core/u_scalar u_core/u_vector u_core/u_window u_core/u_pixel \
	u_host u_stream_in u_stream_out u_dmem u_dma

# power at the typical corner, one timer per window, each reading the activity of its own window
power_timer = POWER_TOP=$(TOP) POWER_NETLIST=$(SYNTH_BUILD)/$(TOP).v POWER_SDC=$(SYNTH_SDC) \
	POWER_CELL_LIBS='$(call asap7_cell_libs,TT)' POWER_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' POWER_UNITS='$(POWER_UNITS)' \
	POWER_SAIF=$(POWER_BUILD)/$(1).saif POWER_SCOPE=top/$(TOP) POWER_REPORT=$(POWER_BUILD)/$(1) \
	$(STA) -no_init -no_splash -exit tools/power.tcl > $(POWER_BUILD)/$(1).log 2>&1

# The writer counts every bit that is high when a window opens as one toggle. The start file of the
# window holds exactly those counts, line for line, and they are taken off here.
power_saif = awk 'NR == FNR { if (match($$0, /\(TC [0-9]+\)\)$$/)) { name[FNR] = $$1; start[FNR] = substr($$0, RSTART + 4) + 0 } next } \
	FNR in start { if ($$1 != name[FNR] || !match($$0, /\(TC [0-9]+\)\)$$/)) { print "line " FNR " differs" > "/dev/stderr"; exit 1 } \
	$$0 = substr($$0, 1, RSTART - 1) "(TC " substr($$0, RSTART + 4) - start[FNR] "))" } { print }' \
	$(NETLIST_STEM)_$(1)_start.saif $(NETLIST_STEM)_$(1).saif > $(POWER_BUILD)/$(1).saif

.PHONY: power

power: $(NETLIST_STEM).windows
	@mkdir -p $(POWER_BUILD)
	@rm -f $(POWER_BUILD)/*
	$(call power_saif,active)
	$(call power_saif,blanking)
	@start=$$(date +%s); \
	$(call power_timer,active) & active_pid=$$!; \
	$(call power_timer,blanking) & blanking_pid=$$!; \
	status=0; \
	wait $$active_pid || { status=1; tail -20 $(POWER_BUILD)/active.log; }; \
	wait $$blanking_pid || { status=1; tail -20 $(POWER_BUILD)/blanking.log; }; \
	echo "timers took $$(( $$(date +%s) - start )) s"; \
	exit $$status
	$(PYTHON) tools/power_report.py --build $(POWER_BUILD) --windows $(NETLIST_STEM).windows
