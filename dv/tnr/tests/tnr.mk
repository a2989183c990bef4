ROOT ?= $(abspath ../../..)
MAX_LINE ?= 4096
RANGE_Y ?= 4
VERILATOR ?= verilator
DIR ?= $(ROOT)/build/tests/tnr_m$(MAX_LINE)r$(RANGE_Y)
DESIGN_LIST ?= rtl/fbd_tnr_top.f
CHECKER_LIST ?= dv/sva/tnr_checkers.f
MODEL_DIR ?= dv/tnr/model

RTL_FILES := $(shell cd $(ROOT) && grep -hE '\.s?vh?$$' $(DESIGN_LIST) $(CHECKER_LIST))
# the model's stand-alone runners carry their own main
MODEL_FILES := $(addprefix $(ROOT)/,$(shell cd $(ROOT) && grep -L '^int main' $(MODEL_DIR)/*.cpp))
CPP_FILES := $(wildcard $(ROOT)/dv/tnr/tb/*.cpp $(ROOT)/dv/tnr/tests/*.cpp) $(MODEL_FILES)
HEADERS := $(wildcard $(ROOT)/dv/tnr/tb/*.h $(ROOT)/dv/tnr/tests/*.h $(ROOT)/$(MODEL_DIR)/*.h)

DEFINES := -DFBD_TNR_MAX_LINE=$(MAX_LINE) -DFBD_TNR_RANGE_Y=$(RANGE_Y)
INCLUDES := -I$(ROOT)/dv/tnr/tb -I$(ROOT)/dv/tnr/tests -I$(ROOT)/$(MODEL_DIR)

VERILATOR_FLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal \
  --top-module fbd_tnr_top -GMAX_LINE=$(MAX_LINE) -GRANGE_Y=$(RANGE_Y) \
  -CFLAGS "-O2 -std=c++17 $(DEFINES) $(INCLUDES)" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

$(DIR)/fbd_tnr_tests: $(addprefix $(ROOT)/,$(RTL_FILES)) $(ROOT)/$(DESIGN_LIST) $(ROOT)/$(CHECKER_LIST) \
  $(CPP_FILES) $(HEADERS) $(ROOT)/dv/tnr/tests/tnr.mk
	@test -n "$(MODEL_FILES)" || { echo "FAIL no model sources in $(MODEL_DIR)"; exit 1; }
	mkdir -p $(DIR)
	cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) --Mdir $(DIR)/obj -o ../fbd_tnr_tests \
	  -f $(DESIGN_LIST) -f $(CHECKER_LIST) $(CPP_FILES) > $(DIR)/build.log 2>&1 \
	  || { tail -40 $(DIR)/build.log; exit 1; }
