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

# units stay separate modules so that area and timing can be reported per unit.
# slang names every module after its instance path, so the names are built from that.
CPT_UNITS = rst_sync req desc aniso probe addr tag data fmt filt ret axi
export SYNTH_HIERARCHICAL = 1
ifeq ($(CPT_UNIT),)
export SYNTH_KEEP_MODULES = $(foreach u,$(CPT_UNITS),cpt_$(u)$$cpt_top.u_$(u))
endif

# ram macros behind the cpt_ram wrappers
CPT_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach m,$(CPT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(CPT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=
