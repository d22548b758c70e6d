UNIT_TB := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT := centre
COCOTB_TOPLEVEL := cpt_aniso_centre
COCOTB_TEST_MODULES := test_centre
UNIT_SOURCES = $(sort $(wildcard $(RTL)/cpt_aniso_centre*.v)) $(RTL)/checkers/cpt_aniso_centre_chk.sv

include $(UNIT_TB)/../unit.mk
