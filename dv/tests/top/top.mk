ROOT ?= $(abspath ../../..)
LANES ?= 32
ROWS ?= 5
LINE ?= 4096
VERILATOR ?= verilator
DIR ?= $(ROOT)/build/tests/top_l$(LANES)r$(ROWS)m$(LINE)

RTL_FILES := $(shell cd $(ROOT) && grep -hE '\.s?vh?$$' rtl/fbd_top.f dv/sva/checkers.f)
CPP_FILES := $(wildcard $(ROOT)/dv/tb/*.cpp $(ROOT)/dv/tests/top/*.cpp $(ROOT)/dv/model/*.cpp)
HEADERS := $(wildcard $(ROOT)/dv/tb/*.h $(ROOT)/dv/tests/top/*.h $(ROOT)/dv/model/*.h)

DEFINES := -DFBD_LANES=$(LANES) -DFBD_WIN_ROWS=$(ROWS) -DFBD_MAX_LINE=$(LINE)
INCLUDES := -I$(ROOT)/dv/tb -I$(ROOT)/dv/model -I$(ROOT)/dv/tests/top

VERILATOR_FLAGS := --cc --exe --build -j 4 --assert --x-assign unique --x-initial unique -Wno-fatal \
  --top-module fbd_top -GLANES=$(LANES) -GWIN_ROWS=$(ROWS) -GMAX_LINE=$(LINE) \
  -CFLAGS "-O2 -std=c++17 $(DEFINES) $(INCLUDES)" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

$(DIR)/fbd_top_tests: $(addprefix $(ROOT)/,$(RTL_FILES)) $(ROOT)/rtl/fbd_top.f $(ROOT)/dv/sva/checkers.f \
  $(ROOT)/dv/tb/fbd_trace_probe.sv $(CPP_FILES) $(HEADERS)
	mkdir -p $(DIR)
	cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) --Mdir $(DIR)/obj -o ../fbd_top_tests \
	  -f rtl/fbd_top.f -f dv/sva/checkers.f dv/tb/fbd_trace_probe.sv $(CPP_FILES) > $(DIR)/build.log 2>&1 \
	  || { tail -40 $(DIR)/build.log; exit 1; }
