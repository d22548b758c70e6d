DV_TESTS := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CPT_ROOT ?= $(abspath $(DV_TESTS)/../..)
export CPT_ROOT

PYTHON ?= python3
DV_BUILD ?= $(CPT_ROOT)/build/dv
INIT_SEED ?=
RESULTS ?= $(DV_BUILD)/results$(if $(INIT_SEED),_$(INIT_SEED))
XFAIL_FILE := $(DV_TESTS)/xfail.txt

# modules and expected failures (module.test, one a line)
MODULES ?= $(sort $(basename $(notdir $(wildcard $(DV_TESTS)/test_*.py))))
XFAIL_TESTS := $(strip $(shell sed -e 's/\#.*//' $(XFAIL_FILE) 2>/dev/null))
XFAIL_MODULES := $(sort $(foreach t,$(XFAIL_TESTS),$(firstword $(subst ., ,$(t)))))
XFAIL_NAMES := $(subst $(eval) ,|,$(foreach t,$(XFAIL_TESTS),$(lastword $(subst ., ,$(t)))))

RUN_XFAIL ?= 0
TESTCASE ?=
# modules run side by side, each in its own simulator process on the one build
TEST_JOBS ?= $(shell nproc)

# the longest modules run one simulator process per test and start first, so that on many cores
# the run is not held up by one module's tests one after the other
SPLIT_MODULES ?=
tests_of = $(shell sed -n 's/^async def \(test_[A-Za-z0-9_]*\).*/\1/p' $(DV_TESTS)/$(1).py)
split_runs = $(addprefix $(1).,$(filter-out $(XFAIL_NAMES_OF_$(1)),$(call tests_of,$(1))))
$(foreach m,$(MODULES),$(eval XFAIL_NAMES_OF_$(m) := $(patsubst $(m).%,%,$(filter $(m).%,$(XFAIL_TESTS)))))
RUNS := $(foreach m,$(filter $(SPLIT_MODULES),$(MODULES)),$(call split_runs,$(m))) $(filter-out $(SPLIT_MODULES),$(MODULES))

SIM_MAKE = $(MAKE) --no-print-directory -f $(DV_TESTS)/cocotb.mk DV_TESTS=$(DV_TESTS) DV_BUILD=$(DV_BUILD) TESTCASE= MODULES=

.PHONY: all build run-normal run-xfail summary clean

ifneq ($(TESTCASE),)
all: build
	@mkdir -p $(RESULTS)
	@rm -f $(RESULTS)/*.xml $(RESULTS)/*.dat $(RESULTS)/targets.txt
	-@$(SIM_MAKE) sim MODULE_LIST="$(MODULES)" FILTER='\.($(TESTCASE))\b' RESULT_FILE=$(RESULTS)/single.xml
	@$(PYTHON) $(DV_TESTS)/summary.py $(RESULTS)
else
all: build
	@mkdir -p $(RESULTS)
	@rm -f $(RESULTS)/*.xml $(RESULTS)/*.dat $(RESULTS)/targets.txt
	@$(MAKE) --no-print-directory -j $(TEST_JOBS) -f $(DV_TESTS)/Makefile run-normal
ifeq ($(RUN_XFAIL),1)
	@$(MAKE) --no-print-directory -j $(TEST_JOBS) -f $(DV_TESTS)/Makefile run-xfail
endif
	@$(PYTHON) $(DV_TESTS)/summary.py $(RESULTS) --xfail "$(XFAIL_TESTS)" --modules "$(RUNS)"
endif

build:
	@$(SIM_MAKE) build

run-normal: $(addprefix run-normal-,$(RUNS))

# a run is a module, or module.test for one test of a split module
run-normal-%:
	@$(SIM_MAKE) sim MODULE_LIST=$(firstword $(subst ., ,$*)) RESULT_FILE=$(RESULTS)/$*.xml \
	  FILTER='$(if $(findstring .,$*),\.$(word 2,$(subst ., ,$*))\b,$(if $(XFAIL_NAMES),^(?!.*\.($(XFAIL_NAMES))\b),.))' \
	  > $(RESULTS)/$*.log 2>&1 || true
	@cat $(RESULTS)/$*.log

run-xfail: $(addprefix run-xfail-,$(XFAIL_MODULES))

run-xfail-%:
	@$(SIM_MAKE) sim MODULE_LIST=$* RESULT_FILE=$(RESULTS)/xfail_$*.xml \
	  FILTER='\.($(XFAIL_NAMES))\b' > $(RESULTS)/xfail_$*.log 2>&1 || true
	@cat $(RESULTS)/xfail_$*.log

clean:
	rm -rf $(DV_BUILD)/sim_build $(RESULTS)
