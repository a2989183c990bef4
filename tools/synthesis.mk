GATESYN ?= gatesyn
MACRO_STUBS := syn/asap7_macro_stubs.sv

# The clock gate is a black box because its synthesis view is a library cell,
# and the macro stubs are read as trusted files that only declare ports.
elab:
	$(foreach config,$(LINT_CONFIGS),\
		@echo "elab $(config)"$(newline)\
		$(GATESYN) --no-guess lint --top $(TOP) $(call config_params,$(config)) \
			--rules chip --no-latches --blackbox fbd_clock_gate \
			--ours $(MACRO_STUBS) -f $(DESIGN_LIST)$(newline))
	$(foreach config,$(TNR_LINT_CONFIGS),\
		@echo "elab $(TNR_TOP) $(config)"$(newline)\
		$(GATESYN) --no-guess lint --top $(TNR_TOP) $(call config_params,$(config)) \
			--rules chip --no-latches --blackbox fbd_clock_gate \
			--ours $(MACRO_STUBS) -f $(TNR_DESIGN_LIST)$(newline))

# full-size synthesis and timing
include tools/synth.mk

# the netlist in simulation, and from unknown registers through reset
include tools/netlist.mk

# active and blanking power of the reference line program
include tools/power.mk

# layout and equivalence at the smallest shipped build
include tools/pnr.mk

# full-size synthesis and timing of the temporal denoiser
include tools/tnr_synth.mk

# the denoiser's netlist in simulation, and from unknown registers through reset
include tools/tnr_netlist.mk
