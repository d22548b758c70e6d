UNIT_TB := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT := cubefold
COCOTB_TOPLEVEL := cpt_addr
COCOTB_TEST_MODULES := test_cubefold
UNIT_SOURCES = $(sort $(wildcard $(RTL)/cpt_addr*.v)) $(RTL)/checkers/cpt_addr_chk.sv

include $(UNIT_TB)/../unit.mk
