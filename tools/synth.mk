FLOW_HOME ?= /opt/orfs/flow
STA ?= sta

SYNTH_BUILD ?= build/synth
SYNTH_THREADS ?= 4
SYNTH_EFFORT ?= medium
SYNTH_PARAMETERS ?= LANES=32 WIN_ROWS=5 MAX_LINE=4096
SYNTH_SDC := syn/fbd_top.sdc
SYNTH_KEEP_MODULES := fbd_core fbd_fetch fbd_scalar fbd_vector fbd_window fbd_pixel fbd_host fbd_stream_in fbd_stream_out fbd_dmem fbd_dma

ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# RVT cells of one corner (SS or FF)
asap7_cell_libs = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,\
	AO_RVT_$(1)_nldm_211120.lib.gz \
	INVBUF_RVT_$(1)_nldm_220122.lib.gz \
	OA_RVT_$(1)_nldm_211120.lib.gz \
	SEQ_RVT_$(1)_nldm_220123.lib \
	SIMPLE_RVT_$(1)_nldm_211120.lib.gz)

# The macros have one Liberty file each, which serves both corners.
SYNTH_MACROS := fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram7_2048x39 \
	fakeram_256x64 fakeram7_128x64 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64
SYNTH_MACRO_LIBS := $(foreach macro,$(SYNTH_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# The platform list without ICG*, because the clock-gate wrapper instantiates
# ICGx1_ASAP7_75t_R and synthesis itself gates no clocks here.
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF*

synth_environment = \
	SYNTH_TOP=$(TOP) \
	SYNTH_DESIGN_LIST=$(DESIGN_LIST) \
	SYNTH_SDC=$(SYNTH_SDC) \
	SYNTH_PARAMETERS='$(SYNTH_PARAMETERS)' \
	SYNTH_KEEP_MODULES='$(SYNTH_KEEP_MODULES)' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
	SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)'

.PHONY: synth synth_core synth_netlist synth_clock_gate synth_timing

# Each block runs in a make of its own, so that a failed core run still lets
# the denoiser run, and the target fails if either block does.
synth:
	@failed=; \
	$(MAKE) --no-print-directory synth_core || failed="$$failed $(TOP)"; \
	$(MAKE) --no-print-directory tnr-synth || failed="$$failed $(TNR_TOP)"; \
	if [ -n "$$failed" ]; then echo "synth failed:$$failed"; exit 1; fi

synth_core: synth_clock_gate synth_timing
	$(PYTHON) tools/synth_report.py --build $(SYNTH_BUILD) --top $(TOP)

synth_netlist:
	@mkdir -p $(SYNTH_BUILD)
	@rm -f $(SYNTH_BUILD)/$(TOP).v $(SYNTH_BUILD)/gatesyn* $(SYNTH_BUILD)/timing_* \
		$(SYNTH_BUILD)/*_seconds $(SYNTH_BUILD)/source_version $(SYNTH_BUILD)/report.txt $(SYNTH_BUILD)/summary.txt
	@echo "synthesis of $(TOP) ($(SYNTH_PARAMETERS)) into $(SYNTH_BUILD)"
	@date +%s > $(SYNTH_BUILD)/start_seconds
	@git describe --always --dirty > $(SYNTH_BUILD)/source_version 2>/dev/null || echo unknown > $(SYNTH_BUILD)/source_version
	$(synth_environment) SYNTH_CELL_LIBS='$(call asap7_cell_libs,SS)' \
		$(GATESYN) tools/synth.tcl $(SYNTH_BUILD) $(SYNTH_THREADS) $(SYNTH_EFFORT) > $(SYNTH_BUILD)/gatesyn.log 2>&1 \
		|| { tail -20 $(SYNTH_BUILD)/gatesyn.log; exit 1; }
	@date +%s > $(SYNTH_BUILD)/netlist_seconds
	@grep -E "FLOW-040|FLOW-042|PROOF-001" $(SYNTH_BUILD)/gatesyn.log

# the wrapper alone, to see that its library clock gate survives
synth_clock_gate:
	@mkdir -p $(SYNTH_BUILD)/clock_gate
	@rm -f $(SYNTH_BUILD)/clock_gate/*
	$(GATESYN) --top fbd_clock_gate $(addprefix --lib ,$(call asap7_cell_libs,SS)) \
		$(foreach pattern,$(SYNTH_DONT_USE),--dont-use '$(pattern)') --same-polarity \
		-o $(SYNTH_BUILD)/clock_gate/fbd_clock_gate.v rtl/common/fbd_clock_gate.sv \
		> $(SYNTH_BUILD)/clock_gate/gatesyn.log 2>&1 \
		|| { cat $(SYNTH_BUILD)/clock_gate/gatesyn.log; exit 1; }

synth_timer = $(synth_environment) SYNTH_CELL_LIBS='$(call asap7_cell_libs,$(1))' \
	SYNTH_CORNER=$(1) SYNTH_NETLIST=$(SYNTH_BUILD)/$(TOP).v \
	$(STA) -no_init -no_splash -exit tools/synth_timing.tcl > $(SYNTH_BUILD)/timing_$(1).log 2>&1

# both corners at once, each in its own timer
synth_timing: synth_netlist
	$(call synth_timer,SS) & slow_pid=$$!; \
	$(call synth_timer,FF) & fast_pid=$$!; \
	status=0; \
	wait $$slow_pid || { status=1; tail -20 $(SYNTH_BUILD)/timing_SS.log; }; \
	wait $$fast_pid || { status=1; tail -20 $(SYNTH_BUILD)/timing_FF.log; }; \
	exit $$status
	@date +%s > $(SYNTH_BUILD)/timing_seconds
