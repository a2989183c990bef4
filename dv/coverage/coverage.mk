COVERAGE_BUILD ?= build/coverage
COVERAGE_JOBS ?= 2

.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage/run.py --build $(COVERAGE_BUILD) --jobs $(COVERAGE_JOBS)
