UNIT_TB := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT := aniso
COCOTB_TOPLEVEL := cpt_aniso
COCOTB_TEST_MODULES := test_aniso_setup
UNIT_SOURCES = $(sort $(wildcard $(RTL)/cpt_*.v)) $(RTL)/checkers/cpt_aniso_chk.sv $(RTL)/checkers/cpt_aniso_centre_chk.sv \
  $(RTL)/checkers/cpt_aniso_delay_chk.sv $(RTL)/checkers/cpt_aniso_lane_chk.sv

include $(UNIT_TB)/../unit.mk
