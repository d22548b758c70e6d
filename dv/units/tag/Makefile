UNIT_TB := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT := tag
COCOTB_TOPLEVEL := cpt_tag
COCOTB_TEST_MODULES := test_tag
UNIT_SOURCES = $(RTL)/cpt_tag.v $(sort $(wildcard $(RTL)/cpt_tag_*.v)) $(RTL)/checkers/cpt_tag_chk.sv

include $(UNIT_TB)/../unit.mk
