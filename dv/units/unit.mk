# shared by the unit testbenches: each Makefile sets UNIT_TB, UNIT, COCOTB_TOPLEVEL,
# COCOTB_TEST_MODULES and UNIT_SOURCES, then includes this file
CPT_ROOT ?= $(abspath $(UNIT_TB)/../../..)
export CPT_ROOT

UNIT_BUILD ?= $(CPT_ROOT)/build/units/$(UNIT)
RESULT_FILE ?= $(UNIT_BUILD)/results.xml

SIM := verilator
TOPLEVEL_LANG := verilog
COCOTB_HDL_TIMEUNIT := 1ns
COCOTB_HDL_TIMEPRECISION := 1ps
COCOTB_RESULTS_FILE := $(RESULT_FILE)

SIM_BUILD := $(UNIT_BUILD)/sim_build
RTL := $(CPT_ROOT)/rtl
VERILOG_SOURCES := $(UNIT_SOURCES)
VERILOG_SOURCES += $(sort $(wildcard $(RTL)/common/*.v) $(wildcard $(RTL)/sim/*.v))
CUSTOM_COMPILE_DEPS := $(wildcard $(RTL)/include/*.vh)

COMPILE_ARGS += +incdir+$(RTL)/include
COMPILE_ARGS += --assert --x-initial unique --x-assign unique
COMPILE_ARGS += -Wno-fatal -Wno-lint -Wno-style
COMPILE_ARGS += --output-split-cfuncs 3000
BUILD_ARGS += -j 2

# line, branch and cover-property counts beside the results file, left out of the mutant builds
RTL_COVERAGE ?= 1
COMPILE_ARGS += $(if $(filter 1,$(RTL_COVERAGE)),--coverage-line --coverage-user)

RAND_RESET_SEED ?= 1
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(RAND_RESET_SEED)
COCOTB_PLUSARGS += $(if $(filter 1,$(RTL_COVERAGE)),+verilator+coverage+file+$(basename $(RESULT_FILE)).dat)

# regular expression of test names, for example FILTER='test_fill_.*'
FILTER ?=
COCOTB_TEST_FILTER := $(if $(FILTER),'$(FILTER)')

export PYTHONPATH := $(UNIT_TB):$(CPT_ROOT)/dv:$(PYTHONPATH)

include $(shell cocotb-config --makefiles)/Makefile.sim

# only the unit's ports are made visible to the testbench, which keeps the model small
PUBLIC_VLT := $(UNIT_BUILD)/public.vlt
COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) $(PUBLIC_VLT)

# files excluded whole from coverage get no coverage points, so that Verilator keeps the generated
# constant tables as tables
COVERAGE_OFF := $(UNIT_BUILD)/coverage_off.vlt
ifeq ($(RTL_COVERAGE),1)
COMPILE_ARGS += $(COVERAGE_OFF)
$(SIM_BUILD)/Vtop.mk: $(COVERAGE_OFF)
endif

$(COVERAGE_OFF): $(CPT_ROOT)/dv/coverage_exclusions.tsv
	@mkdir -p $(dir $@)
	@awk -F'\t' 'BEGIN {print "`verilator_config"} NR > 1 && $$2 == "*" {print "coverage_off -file \"*/" $$1 "\""}' $< > $@

# a change of build options rebuilds the model
BUILD_OPTIONS := $(SIM_BUILD)/build_options
ifneq ($(file <$(BUILD_OPTIONS)),$(strip $(COMPILE_ARGS)))
$(shell mkdir -p $(SIM_BUILD))
$(file >$(BUILD_OPTIONS),$(strip $(COMPILE_ARGS)))
endif
$(SIM_BUILD)/Vtop.mk: $(BUILD_OPTIONS) $(PUBLIC_VLT)

$(PUBLIC_VLT):
	@mkdir -p $(dir $@)
	@printf '%s\n' '`verilator_config' 'public_flat_rw -module "$(COCOTB_TOPLEVEL)" -var "*"' > $@
