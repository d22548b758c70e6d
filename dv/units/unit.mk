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
BUILD_ARGS += -j 2

RAND_RESET_SEED ?= 1
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(RAND_RESET_SEED)

# regular expression of test names, for example FILTER='test_fill_.*'
FILTER ?=
COCOTB_TEST_FILTER := $(if $(FILTER),'$(FILTER)')

export PYTHONPATH := $(UNIT_TB):$(CPT_ROOT)/dv:$(PYTHONPATH)

include $(shell cocotb-config --makefiles)/Makefile.sim
