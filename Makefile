BUILD ?= build/make
JOBS ?= 4
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang

TOP := fbd_top
DESIGN_LIST := rtl/fbd_top.f
CHECKER_LIST := dv/sva/checkers.f
LINT_WAIVERS := rtl/lint_waivers.vlt

# shipped builds, one parameter set each
LINT_CONFIGS ?= \
	LANES=32,WIN_ROWS=5,MAX_LINE=4096 \
	LANES=16,WIN_ROWS=3,MAX_LINE=2048 \
	LANES=32,WIN_ROWS=7,MAX_LINE=8192

TNR_TOP := fbd_tnr_top
TNR_DESIGN_LIST := rtl/fbd_tnr_top.f
TNR_CHECKER_LIST := dv/sva/tnr_checkers.f
TNR_LINT_WAIVERS := rtl/tnr/lint_waivers.vlt

# temporal denoiser builds
TNR_LINT_CONFIGS ?= \
	MAX_LINE=4096,RANGE_Y=4 \
	MAX_LINE=2048,RANGE_Y=4 \
	MAX_LINE=8192,RANGE_Y=4 \
	MAX_LINE=4096,RANGE_Y=8

comma := ,
config_params = $(addprefix -G,$(subst $(comma), ,$(1)))

.PHONY: all lint elab test model clean

all: lint elab test

lint:
	$(foreach config,$(LINT_CONFIGS),\
		@echo "lint $(config)"$(newline)\
		$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(call config_params,$(config)) \
			$(LINT_WAIVERS) -f $(DESIGN_LIST) -f $(CHECKER_LIST)$(newline)\
		$(SLANG) -q -Werror --top $(TOP) $(call config_params,$(config)) \
			-f $(DESIGN_LIST) -f $(CHECKER_LIST)$(newline))
	$(foreach config,$(TNR_LINT_CONFIGS),\
		@echo "lint $(TNR_TOP) $(config)"$(newline)\
		$(VERILATOR) --lint-only -Wall --top-module $(TNR_TOP) $(call config_params,$(config)) \
			$(TNR_LINT_WAIVERS) -f $(TNR_DESIGN_LIST) -f $(TNR_CHECKER_LIST)$(newline)\
		$(SLANG) -q -Werror --top $(TNR_TOP) $(call config_params,$(config)) \
			-f $(TNR_DESIGN_LIST) -f $(TNR_CHECKER_LIST)$(newline))

test:
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --build $(BUILD)

model:
	dv/formal/murphi/run.sh build/murphi

clean:
	rm -rf $(BUILD)

.PHONY: mutants refline
MUTANT_FLAGS ?=
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) $(MUTANT_FLAGS)

# every test first passes without a mutant, then each test stops at its first failed check
.PHONY: mutants-ci
mutants-ci:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --ci --baseline

refline:
	$(PYTHON) dv/scripts/refline_target.py --build $(BUILD)

# the temporal denoiser's throughput, memory traffic and noise reduction figures
.PHONY: tnr-targets
tnr-targets:
	$(PYTHON) dv/scripts/tnr_targets.py --build $(BUILD)

define newline


endef

include dv/coverage/coverage.mk
include dv/formal/formal.mk
include tools/synthesis.mk
include tools/simulator.mk
