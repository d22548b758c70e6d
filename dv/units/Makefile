DV_UNITS := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CPT_ROOT ?= $(abspath $(DV_UNITS)/../..)
export CPT_ROOT

PYTHON ?= python3
UNITS_BUILD ?= $(CPT_ROOT)/build/units
RESULTS := $(UNITS_BUILD)/results

# every folder with a Makefile is one unit testbench
UNITS ?= $(sort $(notdir $(patsubst %/Makefile,%,$(wildcard $(DV_UNITS)/*/Makefile))))

.PHONY: all clean

# the testbenches build and run side by side, each printing its log when it ends
UNIT_JOBS ?= $(shell nproc)

all:
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -k -j $(UNIT_JOBS) $(addprefix unit-,$(UNITS)) || true
	@$(PYTHON) $(CPT_ROOT)/dv/tests/summary.py $(RESULTS) --modules "$(UNITS)"

unit-%:
	@mkdir -p $(UNITS_BUILD)/$*
	@$(MAKE) --no-print-directory -C $(DV_UNITS)/$* UNIT_BUILD=$(UNITS_BUILD)/$* \
	  RESULT_FILE=$(RESULTS)/$*.xml > $(UNITS_BUILD)/$*/run.log 2>&1 || true; \
	  cat $(UNITS_BUILD)/$*/run.log

clean:
	rm -rf $(UNITS_BUILD)
