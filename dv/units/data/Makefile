UNIT_TB := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT := data
COCOTB_TOPLEVEL := cpt_data
COCOTB_TEST_MODULES := test_data
UNIT_SOURCES = $(RTL)/cpt_data_bank.v $(RTL)/cpt_data.v $(RTL)/checkers/cpt_data_chk.sv $(RTL)/checkers/cpt_data_bank_chk.sv \
  $(RTL)/checkers/cpt_fifo_sliced_chk.sv $(RTL)/checkers/cpt_fifo_ram_formal_chk.sv

include $(UNIT_TB)/../unit.mk
