# the gate-level run of test_gl_stream in Icarus, started by syn/gl_test.sh
SIM := icarus
TOPLEVEL_LANG := verilog
COCOTB_TOPLEVEL := cpt_top
COCOTB_TEST_MODULES := test_gl_stream
COCOTB_HDL_TIMEUNIT := 1ns
COCOTB_HDL_TIMEPRECISION := 1ps
VERILOG_SOURCES := $(GL_SOURCES)
COMPILE_ARGS += -g2012 -I$(CPT_ROOT)/rtl/include
SIM_BUILD := $(GL_BUILD)
COCOTB_RESULTS_FILE := $(GL_BUILD)/results.xml
export DV_RESULTS := $(GL_BUILD)/
export PYTHONPATH := $(CPT_ROOT)/syn/gl:$(CPT_ROOT)/dv/tests:$(CPT_ROOT)/dv:$(PYTHONPATH)

include $(shell cocotb-config --makefiles)/Makefile.sim
