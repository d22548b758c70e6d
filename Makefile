CPT_ROOT := $(abspath .)
export CPT_ROOT
BUILD ?= $(CPT_ROOT)/build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

SIM_F := rtl/cpt_sim.f
CHECKERS := $(sort $(wildcard rtl/checkers/*.sv))

.PHONY: all lint lint-verilator lint-slang lint-checkers elab test test-model test-top test-units model synth mutants mutants-ci clean

all: lint test elab

lint: lint-verilator lint-slang lint-checkers

lint-verilator:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f $(SIM_F) --top-module cpt_top

lint-slang:
	$(SLANG) -q -f $(SIM_F) --top cpt_top

lint-checkers:
	$(VERILATOR) --lint-only -Wall --assert rtl/lint_waivers.vlt -f $(SIM_F) $(CHECKERS) --top-module cpt_top

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c scripts/elab.tcl

test: test-model test-units test-top

test-model:
	$(PYTHON) -m pytest -q dv/model

test-units:
	$(MAKE) -C dv/units

test-top:
	$(MAKE) -C dv/tests RUN_XFAIL=1

model:
	bash model/murphi/run.sh

synth:
	bash syn/run_synth.sh

mutants:
	$(PYTHON) scripts/mutants.py run

# units with a testbench of their own; the others need a full top-level build per mutant
mutants-ci:
	$(PYTHON) scripts/mutants.py run --units tag

clean:
	rm -rf $(BUILD)
