UNIT_TB := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT := fifo
COCOTB_TOPLEVEL := fifo_bench
COCOTB_TEST_MODULES := test_fifo
UNIT_SOURCES = $(UNIT_TB)/fifo_bench.sv $(RTL)/checkers/cpt_fifo_ram_formal_chk.sv $(RTL)/checkers/cpt_fifo_sliced_chk.sv

include $(UNIT_TB)/../unit.mk
