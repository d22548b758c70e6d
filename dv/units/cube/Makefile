UNIT_TB := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT := cube
COCOTB_TOPLEVEL := cpt_cube
COCOTB_TEST_MODULES := test_cube
UNIT_SOURCES = $(RTL)/cpt_cube.v $(sort $(wildcard $(RTL)/cpt_cube_*.v)) $(RTL)/checkers/cpt_cube_chk.sv

include $(UNIT_TB)/../unit.mk
