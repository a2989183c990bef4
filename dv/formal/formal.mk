FORMAL_BUILD ?= build/formal
FORMAL_JOBS ?= 4

.PHONY: formal
formal:
	FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/sby/run.sh $(FORMAL_BUILD)
