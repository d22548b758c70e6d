CPT_ROOT := $(abspath .)
export CPT_ROOT
BUILD ?= $(CPT_ROOT)/build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

SIM_F := rtl/cpt_sim.f
CHECKERS := $(sort $(wildcard rtl/checkers/*.sv))

.PHONY: all lint lint-verilator lint-slang lint-checkers elab test test-model test-top test-init-seeds test-units model synth synth-unit pnr gl-reset gl-test formal formal-long mutants mutants-refresh mutants-draw coverage coverage-report clean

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

test: test-model test-units test-top test-init-seeds

test-model:
	$(PYTHON) -m pytest -q dv/model

test-units:
	$(MAKE) -C dv/units

test-top:
	$(MAKE) -C dv/tests RUN_XFAIL=1

# the same build from other random initial states, on the modules that lean on reset and traffic
INIT_SEEDS ?= libeccio maestrale scirocco
INIT_SEED_MODULES ?= test_reset test_registers test_errors test_mix

# the seeds run side by side on the one build, which is made first
test-init-seeds:
	$(MAKE) --no-print-directory -C dv/tests build
	@$(MAKE) --no-print-directory -k -j $(words $(INIT_SEEDS)) $(addprefix init-seed-,$(INIT_SEEDS))

init-seed-%:
	@mkdir -p $(BUILD)
	@status=0; $(MAKE) --no-print-directory -C dv/tests INIT_SEED=$* MODULES="$(INIT_SEED_MODULES)" TEST_JOBS=2 \
	  > $(BUILD)/init_seed_$*.log 2>&1 || status=$$?; \
	  echo "random initial state seed $*"; cat $(BUILD)/init_seed_$*.log; exit $$status

# make test with the random and soak tests at their full lengths, outside CI, on the same
# build and result folders as make test
.PHONY: test-long
test-long:
	CPT_TEST_LENGTH=long $(MAKE) --no-print-directory test

model:
	bash model/murphi/run.sh

# FORMAL_JOBS proofs side by side. FORMAL_TIMEOUT only guards against a hung solver, and a proof
# that reaches it fails. cpt_fill:prove (abc pdr) took 67 to 141 s alone but up to 2,337 s on a
# heavily loaded machine, so the guard is about 2.3 times that
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 5400
formal:
	FORMAL_BUILD=$(BUILD)/formal FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) bash formal/run.sh

# the proofs of formal/long.txt, outside CI
formal-long:
	FORMAL_BUILD=$(BUILD)/formal FORMAL_SET=long FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) bash formal/run.sh

# every unit alone (SYN_JOBS at once), the top with the units as black boxes, then
# OpenSTA on the linked netlist. a unit whose sources are unchanged keeps its netlist.
SYN_JOBS ?= 3
synth:
	SYN_JOBS=$(SYN_JOBS) $(PYTHON) syn/synth_block.py

# one unit as the top, for example make synth-unit UNIT=cpt_tag, or one run of PNR_RUNS
UNIT ?=

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT, for example UNIT=cpt_tag" >&2; exit 1; }
	@top=$$(echo "$(UNIT)" | sed 's/:.*//'); params=$$(echo "$(UNIT)" | sed -n 's/^[^:]*://p' | sed 's/,/ /g; s/=/ /g'); \
	  CPT_UNIT=$${top#*/} CPT_PARAMS="$$params" CPT_RUN=$$(echo "$(UNIT)" | sed 's|/|-|; s/[:=,]/_/g') bash syn/run_synth.sh

# layout, one run at a time. a run is a unit, unit:PARAM=value,... for a reduced size, or
# unit/module:PARAM=value,... for one part of a unit with the parameters it has in the unit
# the queue widths are PD_W of cpt_rec.vh and PQ_W of cpt_addr and must follow them
PNR_RUNS ?= cpt_rst_sync cpt_req cpt_axi cpt_ret cpt_desc cpt_probe \
  cpt_filt/cpt_filt_term:EXP_W=8,MANT_W=23,KEEP_SUBNORMAL=0,LOW_W=17 cpt_cube/cpt_cube_cross \
  cpt_cube/cpt_fifo_ram:DEPTH=32,WIDTH=916 cpt_aniso/cpt_aniso_centre cpt_aniso/cpt_aniso_lane \
  cpt_aniso/cpt_aniso_delay:WIDTH=1024 \
  cpt_data/cpt_fifo_sliced:DEPTH=192,WIDTH=1149,SLICES=3 cpt_data/cpt_data_bank \
  cpt_addr/cpt_addr_probe_fold cpt_addr/cpt_fifo_sliced:DEPTH=8,WIDTH=2049,SLICES=3 \
  cpt_tag/cpt_tag_bank cpt_fmt/cpt_fmt_texel

# PNR_STA_ONLY=1 only times the runs that are already laid out
PNR_STA_ONLY ?= 0
pnr:
	@status=0; for run in $(PNR_RUNS); do \
	  top=$${run%%:*}; params=$$(echo "$${run#$$top}" | sed 's/^://; s/,/ /g; s/=/ /g'); \
	  CPT_UNIT=$${top#*/} CPT_PARAMS="$$params" CPT_RUN=$$(echo $$run | sed 's|/|-|; s/[:=,]/_/g') \
	    PNR_STA_ONLY=$(PNR_STA_ONLY) bash syn/run_pnr.sh || status=1; \
	done; exit $$status

# gate-level runs in Icarus on the netlist of make synth, whole or one unit in place of its rtl
# (GL_UNIT=cpt_ret). GL_SYN_BUILD takes the netlists of another synthesis build
GL_UNIT ?= cpt_top
GL_SYN_BUILD ?=

# from unknown state through reset
gl-reset:
	GL_UNIT=$(GL_UNIT) GL_SYN_BUILD=$(GL_SYN_BUILD) bash syn/gl_reset.sh

# test_gl_stream
gl-test:
	GL_UNIT=$(GL_UNIT) GL_SYN_BUILD=$(GL_SYN_BUILD) bash syn/gl_test.sh

# MUTANT_ARGS takes --jobs and --update
MUTANT_ARGS ?=

mutants:
	$(PYTHON) scripts/mutants.py run $(MUTANT_ARGS)

mutants-refresh:
	$(PYTHON) scripts/mutants.py refresh

# only adds rows, for example MUTANT_UNITS=tag,probe MUTANT_COUNT=4
MUTANT_UNITS ?=
MUTANT_COUNT ?= 2
mutants-draw:
	$(PYTHON) scripts/mutants.py draw --units "$(MUTANT_UNITS)" --count $(MUTANT_COUNT) --seed "capraia mutants draw $(MUTANT_UNITS)"

# every test once, then the line, branch and cover-point report of those runs
coverage:
	@status=0; $(MAKE) --no-print-directory test || status=$$?; \
	  $(MAKE) --no-print-directory coverage-report || status=1; exit $$status

coverage-report:
	$(PYTHON) scripts/coverage.py --build $(BUILD)

clean:
	rm -rf $(BUILD)
