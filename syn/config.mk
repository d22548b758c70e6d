CPT_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7

# CPT_UNIT names one unit to synthesize as the top, for make synth-unit
CPT_UNIT ?=
ifeq ($(CPT_UNIT),)
export DESIGN_NAME = cpt_top
else
export DESIGN_NAME = $(CPT_UNIT)
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES = $(filter %.v,$(subst $${CPT_ROOT},$(CPT_ROOT),$(file < $(CPT_ROOT)/rtl/cpt_top.f)))
export VERILOG_INCLUDE_DIRS = $(CPT_ROOT)/rtl/include
export SDC_FILE = $(CPT_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# one area mapping pass instead of the flow's five timing passes. the timing script
# spent 86% of a unit's synthesis in abc and did not fit the block in two hours on a
# shared machine (cpt_tag and cpt_filt each needed more than three hours)
export ABC_AREA = 1

# every unit is synthesized alone (make synth-unit, and each unit of make synth), and
# make synth then maps the top's own logic with the units as black boxes
CPT_UNIT_MODULES = cpt_rst_sync cpt_req cpt_cube cpt_desc cpt_aniso cpt_probe cpt_addr \
  cpt_tag cpt_data cpt_fmt cpt_filt cpt_ret cpt_axi
ifeq ($(CPT_UNIT),)
export SYNTH_HIERARCHICAL = 0
export SYNTH_BLACKBOXES = $(CPT_UNIT_MODULES)
else
export SYNTH_HIERARCHICAL = 1
endif

# ram macros behind the cpt_ram wrappers
CPT_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(CPT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(CPT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# layout, make pnr
export CORE_UTILIZATION ?= 40
export TNS_END_PERCENT = 100
