CUBE_TB := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CPT_ROOT ?= $(abspath $(CUBE_TB)/../../..)
export CPT_ROOT

UNIT_BUILD ?= $(CPT_ROOT)/build/units/cube
RESULT_FILE ?= $(UNIT_BUILD)/results.xml

SIM := verilator
TOPLEVEL_LANG := verilog
COCOTB_TOPLEVEL := cpt_cube
COCOTB_TEST_MODULES := test_cube
COCOTB_HDL_TIMEUNIT := 1ns
COCOTB_HDL_TIMEPRECISION := 1ps
COCOTB_RESULTS_FILE := $(RESULT_FILE)

SIM_BUILD := $(UNIT_BUILD)/sim_build
RTL := $(CPT_ROOT)/rtl
VERILOG_SOURCES := $(RTL)/cpt_cube.v $(sort $(wildcard $(RTL)/cpt_cube_*.v))
VERILOG_SOURCES += $(sort $(wildcard $(RTL)/common/*.v) $(wildcard $(RTL)/sim/*.v))
VERILOG_SOURCES += $(RTL)/checkers/cpt_cube_chk.sv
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

export PYTHONPATH := $(CUBE_TB):$(CPT_ROOT)/dv:$(PYTHONPATH)

include $(shell cocotb-config --makefiles)/Makefile.sim
