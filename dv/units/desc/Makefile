UNIT_TB := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT := desc
COCOTB_TOPLEVEL := cpt_desc
COCOTB_TEST_MODULES := test_desc
UNIT_SOURCES = $(RTL)/cpt_desc.v $(sort $(wildcard $(RTL)/cpt_desc_*.v)) $(RTL)/checkers/cpt_desc_chk.sv

include $(UNIT_TB)/../unit.mk
