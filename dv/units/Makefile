DV_UNITS := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CPT_ROOT ?= $(abspath $(DV_UNITS)/../..)
export CPT_ROOT

PYTHON ?= python3
UNITS_BUILD ?= $(CPT_ROOT)/build/units
RESULTS := $(UNITS_BUILD)/results

# every folder with a Makefile is one unit testbench
UNITS ?= $(sort $(notdir $(patsubst %/Makefile,%,$(wildcard $(DV_UNITS)/*/Makefile))))

.PHONY: all clean

all:
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)
	@for unit in $(UNITS); do \
	  $(MAKE) --no-print-directory -C $(DV_UNITS)/$$unit UNIT_BUILD=$(UNITS_BUILD)/$$unit \
	    RESULT_FILE=$(RESULTS)/$$unit.xml || true; \
	done
	@$(PYTHON) $(CPT_ROOT)/dv/tests/summary.py $(RESULTS) --modules "$(UNITS)"

clean:
	rm -rf $(UNITS_BUILD)
