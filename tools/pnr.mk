LAYPNR ?= laypnr
EQCHECK ?= eqcheck

PNR_BUILD ?= build/pnr
PNR_PARAMETERS ?= LANES=16 WIN_ROWS=3 MAX_LINE=2048
PNR_CONFIG := syn/pnr/config.mk
PNR_FLOW_TARGET ?= finish
PNR_EQCHECK_WALL ?= 3600
PNR_EQCHECK_THREADS ?= 4

pnr_root = $(abspath $(PNR_BUILD))
pnr_flow_dir = $(pnr_root)/flow
pnr_results = $(pnr_flow_dir)/results/asap7/$(TOP)/base
pnr_eqcheck_dir = $(pnr_root)/eqcheck

pnr_flow = cd $(pnr_flow_dir) && nice $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(pnr_flow_dir) FLOW_HOME=$(FLOW_HOME) \
	OPENROAD_EXE=$$(command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(pnr_results)/1_2_yosys.v \
	-o $(pnr_results)/1_2_yosys.v -o $(pnr_results)/1_2_yosys.sdc

# the macros of the reference and the netlist are compared at their pins
pnr_eqcheck_libs = $(call asap7_cell_libs,SS) $(SYNTH_MACRO_LIBS)

.PHONY: pnr pnr_netlist pnr_layout pnr_reference pnr_eqcheck

pnr: pnr_layout pnr_eqcheck
	$(PYTHON) tools/pnr_report.py --build $(PNR_BUILD) --top $(TOP)

pnr_netlist: SYNTH_PARAMETERS = $(PNR_PARAMETERS)
pnr_netlist:
	@mkdir -p $(PNR_BUILD)/synth $(PNR_BUILD)/eqcheck/in
	@rm -rf $(PNR_BUILD)/synth/* $(PNR_BUILD)/eqcheck/in/stages
	@echo "synthesis of $(TOP) ($(PNR_PARAMETERS)) into $(PNR_BUILD)/synth"
	@git describe --always --dirty > $(PNR_BUILD)/synth/source_version 2>/dev/null \
		|| echo unknown > $(PNR_BUILD)/synth/source_version
	$(synth_environment) SYNTH_STAGES=$(pnr_eqcheck_dir)/in/stages \
		SYNTH_CELL_LIBS='$(call asap7_cell_libs,SS)' \
		nice $(GATESYN) tools/synth.tcl $(PNR_BUILD)/synth $(SYNTH_THREADS) $(SYNTH_EFFORT) \
		> $(PNR_BUILD)/synth/gatesyn.log 2>&1 || { tail -20 $(PNR_BUILD)/synth/gatesyn.log; exit 1; }
	@grep -E "FLOW-040|FLOW-042|PROOF-001" $(PNR_BUILD)/synth/gatesyn.log

# The flow starts from the netlist in its results folder, and the -o options
# keep its own synthesis from running.
pnr_layout: pnr_netlist
	@rm -rf $(PNR_BUILD)/flow
	@mkdir -p $(PNR_BUILD)/flow/results/asap7/$(TOP)/base
	cp $(PNR_BUILD)/synth/$(TOP).v $(pnr_results)/1_2_yosys.v
	cp $(SYNTH_SDC) $(pnr_results)/1_2_yosys.sdc
	@date +%s > $(PNR_BUILD)/flow/start_seconds
	$(pnr_flow) $(PNR_FLOW_TARGET) > $(pnr_flow_dir)/flow.log 2>&1 || { tail -30 $(pnr_flow_dir)/flow.log; exit 1; }
	@date +%s > $(PNR_BUILD)/flow/end_seconds

pnr_reference:
	@mkdir -p $(PNR_BUILD)/eqcheck/in
	nice $(GATESYN) ref --top $(TOP) $(addprefix -G,$(PNR_PARAMETERS)) \
		$(addprefix --lib ,$(pnr_eqcheck_libs)) --findings $(PNR_BUILD)/eqcheck/in/ref.findings \
		-o $(PNR_BUILD)/eqcheck/in/ref.v -f $(DESIGN_LIST) > $(PNR_BUILD)/eqcheck/ref.log 2>&1 \
		|| { tail -20 $(PNR_BUILD)/eqcheck/ref.log; exit 1; }

# x in the reference (reads past the end of an array, SV-276 in synthesis)
# may take any value in the netlist, so those findings select dont_care.
pnr_golden_x = $$(grep -qE '^(x|undriven|full_case|parallel_case) ' $(PNR_BUILD)/eqcheck/in/ref.findings \
	&& echo dont_care || echo free)
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_quoted_libs = $(subst $(pnr_space),$(comma)$(pnr_space),$(foreach library,$(pnr_eqcheck_libs),'$(library)'))

# eqcheck refuses a path through a symbolic link and inputs in its working
# folder, so it runs in the real folder with its inputs in in/. The exit status
# is kept for the report, which fails on anything but 0.
pnr_eqcheck: pnr_layout pnr_reference
	rm -f $(PNR_BUILD)/eqcheck/status $(PNR_BUILD)/eqcheck/report.json $(PNR_BUILD)/eqcheck/eqcheck.log
	cp $(pnr_results)/6_final.v $(PNR_BUILD)/eqcheck/in/routed.v
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files: [$(pnr_quoted_libs)]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(pnr_golden_x)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(PNR_EQCHECK_WALL)"; \
	  echo "threads: $(PNR_EQCHECK_THREADS)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; } > $(PNR_BUILD)/eqcheck/job.yaml
	cd $(pnr_eqcheck_dir) && { nice $(EQCHECK) --config job.yaml > run.log 2>&1; echo $$? > status; }
	@tail -5 $(PNR_BUILD)/eqcheck/run.log
