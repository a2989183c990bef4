LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# one block per make, the core unless these name another
PNR_TOP ?= $(TOP)
PNR_DESIGN_LIST ?= $(DESIGN_LIST)
PNR_SDC ?= $(SYNTH_SDC)
PNR_KEEP_MODULES ?= $(SYNTH_KEEP_MODULES)
PNR_BUILD ?= build/pnr
PNR_PARAMETERS ?= LANES=16 WIN_ROWS=3 MAX_LINE=2048
PNR_CONFIG ?= syn/pnr/config.mk
PNR_REPORT_OPTIONS ?=
PNR_FLOW_TARGET ?= finish
PNR_EQCHECK_WALL ?= 3600
PNR_EQCHECK_THREADS ?= 4

pnr_root = $(abspath $(PNR_BUILD))
pnr_flow_dir = $(pnr_root)/flow
pnr_results = $(pnr_flow_dir)/results/asap7/$(PNR_TOP)/base
pnr_eqcheck_dir = $(pnr_root)/eqcheck

pnr_flow = cd $(pnr_flow_dir) && nice $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(pnr_flow_dir) FLOW_HOME=$(FLOW_HOME) \
	OPENROAD_EXE=$$(command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(pnr_results)/1_2_yosys.v \
	-o $(pnr_results)/1_2_yosys.v -o $(pnr_results)/1_2_yosys.sdc

# the macros of the reference and the netlist are compared at their pins
pnr_eqcheck_libs = $(call asap7_cell_libs,SS) $(SYNTH_MACRO_LIBS)

pnr_synth_environment = \
	SYNTH_TOP=$(PNR_TOP) \
	SYNTH_DESIGN_LIST=$(PNR_DESIGN_LIST) \
	SYNTH_SDC=$(PNR_SDC) \
	SYNTH_PARAMETERS='$(PNR_PARAMETERS)' \
	SYNTH_KEEP_MODULES='$(PNR_KEEP_MODULES)' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
	SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)'

.PHONY: pnr pnr_block pnr_netlist pnr_layout pnr_reference pnr_reset_flop pnr_eqcheck

# Each block's layout and each block's netlist simulation runs in a make of its
# own, so that one failure still lets the rest run, and the target fails if any
# of them does.
pnr:
	@failed=; \
	$(MAKE) --no-print-directory pnr_block || failed="$$failed $(TOP)"; \
	$(MAKE) --no-print-directory tnr-pnr || failed="$$failed $(TNR_TOP)"; \
	$(MAKE) --no-print-directory netlist-sim || failed="$$failed netlist-sim"; \
	$(MAKE) --no-print-directory tnr-netlist-sim || failed="$$failed tnr-netlist-sim"; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

pnr_block: pnr_layout pnr_eqcheck
	$(PYTHON) tools/pnr_report.py --build $(PNR_BUILD) --top $(PNR_TOP) $(PNR_REPORT_OPTIONS)

pnr_netlist:
	@mkdir -p $(PNR_BUILD)/synth $(PNR_BUILD)/eqcheck/in
	@rm -rf $(PNR_BUILD)/synth/* $(PNR_BUILD)/eqcheck/in/stages
	@echo "synthesis of $(PNR_TOP) ($(PNR_PARAMETERS)) into $(PNR_BUILD)/synth"
	@git describe --always --dirty > $(PNR_BUILD)/synth/source_version 2>/dev/null \
		|| echo unknown > $(PNR_BUILD)/synth/source_version
	$(pnr_synth_environment) SYNTH_STAGES=$(pnr_eqcheck_dir)/in/stages \
		SYNTH_CELL_LIBS='$(call asap7_cell_libs,SS)' \
		nice $(GATESYN) tools/synth.tcl $(PNR_BUILD)/synth $(SYNTH_THREADS) $(SYNTH_EFFORT) \
		> $(PNR_BUILD)/synth/gatesyn.log 2>&1 || { tail -20 $(PNR_BUILD)/synth/gatesyn.log; exit 1; }
	@grep -E "FLOW-040|FLOW-042|PROOF-001" $(PNR_BUILD)/synth/gatesyn.log

# The flow starts from the netlist in its results folder, and the -o options
# keep its own synthesis from running.
pnr_layout: pnr_netlist
	@rm -rf $(PNR_BUILD)/flow
	@mkdir -p $(PNR_BUILD)/flow/results/asap7/$(PNR_TOP)/base
	cp $(PNR_BUILD)/synth/$(PNR_TOP).v $(pnr_results)/1_2_yosys.v
	cp $(PNR_SDC) $(pnr_results)/1_2_yosys.sdc
	@date +%s > $(PNR_BUILD)/flow/start_seconds
	$(pnr_flow) $(PNR_FLOW_TARGET) > $(pnr_flow_dir)/flow.log 2>&1 || { tail -30 $(pnr_flow_dir)/flow.log; exit 1; }
	@date +%s > $(PNR_BUILD)/flow/end_seconds

pnr_reference:
	@mkdir -p $(PNR_BUILD)/eqcheck/in
	nice $(GATESYN) ref --top $(PNR_TOP) $(addprefix -G,$(PNR_PARAMETERS)) \
		$(addprefix --lib ,$(pnr_eqcheck_libs)) --findings $(PNR_BUILD)/eqcheck/in/ref.findings \
		-o $(PNR_BUILD)/eqcheck/in/ref.v -f $(PNR_DESIGN_LIST) > $(PNR_BUILD)/eqcheck/ref.log 2>&1 \
		|| { tail -20 $(PNR_BUILD)/eqcheck/ref.log; exit 1; }

# x in the reference (reads past the end of an array, SV-276 in synthesis)
# may take any value in the netlist, so those findings select dont_care.
pnr_golden_x = $$(grep -qE '^(x|undriven|full_case|parallel_case) ' $(PNR_BUILD)/eqcheck/in/ref.findings \
	&& echo dont_care || echo free)
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_quoted_libs = $(subst $(pnr_space),$(comma)$(pnr_space),$(foreach library,$(pnr_eqcheck_libs),'$(library)'))

# The reset flop's synthesis view is a library cell placed by hand, which both
# sides of the block's check hold. Its simulation view (SYNTHESIS undefined) is
# proved equal to a netlist of that cell here, and the greps make sure that the
# reference is the inferred register and the netlist the cell.
pnr_reset_flop_dir = $(pnr_root)/reset_flop
pnr_reset_flop_libs = $(call asap7_cell_libs,SS)
pnr_reset_flop_quoted_libs = $(subst $(pnr_space),$(comma)$(pnr_space),$(foreach library,$(pnr_reset_flop_libs),'$(library)'))

pnr_reset_flop:
	@rm -rf $(pnr_reset_flop_dir)
	@mkdir -p $(pnr_reset_flop_dir)/in
	$(GATESYN) ref --top fbd_reset_flop -U SYNTHESIS $(addprefix --lib ,$(pnr_reset_flop_libs)) \
		-o $(pnr_reset_flop_dir)/in/ref.v rtl/common/fbd_reset_flop.sv > $(pnr_reset_flop_dir)/ref.log 2>&1 \
		|| { tail -20 $(pnr_reset_flop_dir)/ref.log; exit 1; }
	$(GATESYN) --top fbd_reset_flop $(addprefix --lib ,$(pnr_reset_flop_libs)) \
		$(foreach pattern,$(SYNTH_DONT_USE),--dont-use '$(pattern)') --same-polarity \
		-o $(pnr_reset_flop_dir)/in/net.v rtl/common/fbd_reset_flop.sv > $(pnr_reset_flop_dir)/gatesyn.log 2>&1 \
		|| { tail -20 $(pnr_reset_flop_dir)/gatesyn.log; exit 1; }
	@grep -q 'adff' $(pnr_reset_flop_dir)/in/ref.v || { echo "no inferred register in the reset flop's reference"; exit 1; }
	@grep -q 'DFFASRHQNx1_ASAP7_75t_R' $(pnr_reset_flop_dir)/in/net.v || { echo "no DFFASRHQNx1 in the reset flop's netlist"; exit 1; }
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'fbd_reset_flop'"; \
	  echo "verilog_design2_top: 'fbd_reset_flop'"; \
	  echo "liberty_files: [$(pnr_reset_flop_quoted_libs)]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "budget_wall_s: 600"; \
	  echo "threads: 1"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; } > $(pnr_reset_flop_dir)/job.yaml
	cd $(pnr_reset_flop_dir) && $(EQCHECK) --config job.yaml > run.log 2>&1 || { tail -5 run.log; exit 1; }
	@grep "Verdict" $(pnr_reset_flop_dir)/run.log

# eqcheck refuses a path through a symbolic link and inputs in its working
# folder, so it runs in the real folder with its inputs in in/. The exit status
# is kept for the report, which fails on anything but 0.
pnr_eqcheck: pnr_layout pnr_reference pnr_reset_flop
	rm -f $(PNR_BUILD)/eqcheck/status $(PNR_BUILD)/eqcheck/report.json $(PNR_BUILD)/eqcheck/eqcheck.log
	cp $(pnr_results)/6_final.v $(PNR_BUILD)/eqcheck/in/routed.v
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_TOP)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP)'"; \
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

# The denoiser runs the same targets in a make of its own with its top, file
# list, constraints and flow config, so that both blocks share one equivalence job.
TNR_PNR_BUILD ?= build/tnr_pnr
TNR_PNR_PARAMETERS ?= MAX_LINE=4096 RANGE_Y=4
TNR_PNR_CONFIG := syn/pnr/tnr_config.mk

tnr_pnr_variables = \
	PNR_TOP=$(TNR_TOP) \
	PNR_DESIGN_LIST=$(TNR_DESIGN_LIST) \
	PNR_SDC=$(TNR_SYNTH_SDC) \
	PNR_KEEP_MODULES='$(TNR_SYNTH_KEEP_MODULES)' \
	PNR_BUILD=$(TNR_PNR_BUILD) \
	PNR_PARAMETERS='$(TNR_PNR_PARAMETERS)' \
	PNR_CONFIG=$(TNR_PNR_CONFIG) \
	PNR_REPORT_OPTIONS=--no-core-reset

.PHONY: tnr-pnr tnr-pnr-netlist tnr-pnr-layout tnr-pnr-reference tnr-pnr-eqcheck

tnr-pnr:
	$(MAKE) --no-print-directory $(tnr_pnr_variables) pnr_block

tnr-pnr-netlist:
	$(MAKE) --no-print-directory $(tnr_pnr_variables) pnr_netlist

tnr-pnr-layout:
	$(MAKE) --no-print-directory $(tnr_pnr_variables) pnr_layout

tnr-pnr-reference:
	$(MAKE) --no-print-directory $(tnr_pnr_variables) pnr_reference

tnr-pnr-eqcheck:
	$(MAKE) --no-print-directory $(tnr_pnr_variables) pnr_eqcheck
