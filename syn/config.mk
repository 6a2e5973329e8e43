# ============================================================================
# config.mk : OpenROAD flow settings for the ASAP7 builds
# ============================================================================

DPF_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
DPF_BUILD ?= 0

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM           = asap7
export DESIGN_NAME        = dpf_build
export DESIGN_NICKNAME    = dpf_b$(DPF_BUILD)
export VERILOG_FILES     := $(addprefix $(DPF_ROOT)/,$(shell cat $(DPF_ROOT)/rtl/dpf.f) syn/dpf_build.sv)
export VERILOG_DEFINES    = -D DPF_ASAP7_RAM
export VERILOG_TOP_PARAMS = Build $(DPF_BUILD)
export SDC_FILE           = $(DPF_ROOT)/syn/dpf.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE    :=

# The speed script runs five resynthesis rounds per module and takes hours on
# the combiner and the arbiter, so map with the area script
export ABC_AREA           = 1

# The update queue's age matrix unrolls past slang's default limit at 16 entries
export SYNTH_SLANG_ARGS   = --unroll-limit=100000

# ----------------------------------------------------------------------------
# RAM macros and corners
# ----------------------------------------------------------------------------

DPF_MACROS = $(notdir $(basename $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef $(PLATFORM_DIR)/lef/fakeregfile_*.lef)))

export ADDITIONAL_LEFS    = $(foreach m,$(DPF_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(DPF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*
