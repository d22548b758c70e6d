UNIT_TB := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT := fmt
COCOTB_TOPLEVEL := cpt_fmt
COCOTB_TEST_MODULES := test_fmt
UNIT_SOURCES = $(RTL)/cpt_fmt.v $(sort $(wildcard $(RTL)/cpt_fmt_*.v)) $(RTL)/checkers/cpt_fmt_chk.sv

include $(UNIT_TB)/../unit.mk
