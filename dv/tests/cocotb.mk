# one simulator invocation, driven by Makefile
comma := ,

SIM := verilator
TOPLEVEL_LANG := verilog
COCOTB_TOPLEVEL := cpt_top
COCOTB_HDL_TIMEUNIT := 1ns
COCOTB_HDL_TIMEPRECISION := 1ps

SIM_BUILD := $(DV_BUILD)/sim_build
CHECKER_DIR ?= $(CPT_ROOT)/rtl/checkers
CHECKERS := $(sort $(wildcard $(CHECKER_DIR)/*.sv))
VERILOG_SOURCES := $(CHECKERS)
CUSTOM_COMPILE_DEPS := $(wildcard $(CPT_ROOT)/rtl/*.v $(CPT_ROOT)/rtl/*.f $(CPT_ROOT)/rtl/*/*.v $(CPT_ROOT)/rtl/include/*.vh)

SIM_FILELIST ?= $(CPT_ROOT)/rtl/cpt_sim.f
COMPILE_ARGS += -f $(SIM_FILELIST)
COMPILE_ARGS += --x-initial unique --x-assign unique
COMPILE_ARGS += -Wno-fatal -Wno-lint -Wno-style

# gcc spends minutes on a single long generated function while the other jobs wait for it, so every
# function is split at 3,000 statements
COMPILE_ARGS += --output-split-cfuncs 3000

# build options, cut down for mutant builds by scripts/mutants.py
ASSERT ?= 1
BUILD_JOBS ?= $(shell nproc)
CXX_OPT ?=
VERILATOR_OPTS ?=
OBJCACHE ?=
COMPILE_ARGS += $(if $(filter 1,$(ASSERT)),--assert) $(VERILATOR_OPTS)

# line, branch and cover-property counts, written beside the results file of each run; the switch is
# not called COVERAGE, which cocotb takes from the environment as a request for Python coverage
RTL_COVERAGE ?= 1
COMPILE_ARGS += $(if $(filter 1,$(RTL_COVERAGE)),--coverage-line --coverage-user)
COVERAGE_FILE = $(basename $(RESULT_FILE)).dat
BUILD_ARGS += -j $(BUILD_JOBS) $(if $(CXX_OPT),OPT_FAST=$(CXX_OPT) OPT_SLOW=$(CXX_OPT) OPT_GLOBAL=$(CXX_OPT))
BUILD_ARGS += $(if $(OBJCACHE),OBJCACHE=$(OBJCACHE))

# INIT_SEED names a random initial state, turned into a Verilator seed by its checksum
RAND_RESET ?= 2
RAND_RESET_SEED ?= 1
INIT_SEED ?=
ifneq ($(INIT_SEED),)
RAND_RESET_SEED := $(shell printf '%s' '$(INIT_SEED)' | cksum | awk '{print $$1 % 2147483646 + 1}')
endif
COCOTB_PLUSARGS += +verilator+rand+reset+$(RAND_RESET) +verilator+seed+$(RAND_RESET_SEED) $(EXTRA_PLUSARGS)
COCOTB_PLUSARGS += $(if $(filter 1,$(RTL_COVERAGE)),+verilator+coverage+file+$(COVERAGE_FILE))

COCOTB_TEST_MODULES := $(subst $(eval) ,$(comma),$(strip $(MODULE_LIST)))
COCOTB_TEST_FILTER := $(if $(FILTER),'$(FILTER)')
COCOTB_RESULTS_FILE := $(RESULT_FILE)
export PYTHONPATH := $(DV_TESTS):$(abspath $(DV_TESTS)/..):$(PYTHONPATH)
export DV_RESULTS := $(dir $(RESULT_FILE))

include $(shell cocotb-config --makefiles)/Makefile.sim

# only the ports and the reset synchroniser are made visible to the testbench, because with every
# signal public (the cocotb default) Verilator keeps them all and writes about four times the C++
COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) $(DV_TESTS)/public.vlt

# files excluded whole from coverage get no coverage points, so that Verilator keeps the generated
# constant tables as tables
COVERAGE_OFF := $(DV_BUILD)/coverage_off.vlt
ifeq ($(RTL_COVERAGE),1)
COMPILE_ARGS += $(COVERAGE_OFF)
$(SIM_BUILD)/Vtop.mk: $(COVERAGE_OFF)
endif

$(COVERAGE_OFF): $(CPT_ROOT)/dv/coverage_exclusions.tsv
	@mkdir -p $(dir $@)
	@awk -F'\t' 'BEGIN {print "`verilator_config"} NR > 1 && $$2 == "*" {print "coverage_off -file \"*/" $$1 "\""}' $< > $@

# a change of build options (coverage, assertions, optimisation) rebuilds the model
BUILD_OPTIONS := $(SIM_BUILD)/build_options
ifneq ($(file <$(BUILD_OPTIONS)),$(strip $(COMPILE_ARGS) $(CXX_OPT)))
$(shell mkdir -p $(SIM_BUILD))
$(file >$(BUILD_OPTIONS),$(strip $(COMPILE_ARGS) $(CXX_OPT)))
endif
$(SIM_BUILD)/Vtop.mk: $(BUILD_OPTIONS)

.PHONY: build
build: $(SIM_BUILD)/Vtop
