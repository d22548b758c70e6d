UNIT_TB := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT := filt
COCOTB_TOPLEVEL := cpt_filt
COCOTB_TEST_MODULES := test_filt
UNIT_SOURCES = $(RTL)/cpt_filt.v $(sort $(wildcard $(RTL)/cpt_filt_*.v)) $(RTL)/checkers/cpt_filt_chk.sv

include $(UNIT_TB)/../unit.mk
