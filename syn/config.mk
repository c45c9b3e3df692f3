# ---------------------------------------------------------------------------
# config.mk : OpenROAD flow configuration for ASAP7
# ---------------------------------------------------------------------------
# DESIGN_NAME picks the top: sk_top, or one unit for unit-by-unit runs.

SK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM         = asap7
export DESIGN_NAME     ?= sk_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# ===========================================================================
# Sources
# ===========================================================================
export VERILOG_FILES        = $(addprefix $(SK_ROOT)/,$(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(SK_ROOT)/rtl/sk_dense.f))
export VERILOG_INCLUDE_DIRS = $(SK_ROOT)/rtl
export VERILOG_DEFINES      = -D SK_ASAP7_MACROS
export SDC_FILE             = $(SK_ROOT)/syn/constraints.sdc

# ===========================================================================
# Synthesis
# ===========================================================================
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# ===========================================================================
# Corners
# ===========================================================================
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ===========================================================================
# RAM macros
# ===========================================================================
SK_MACROS = fakeram7_256x32 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeregfile_64x64

export ADDITIONAL_LEFS  = $(foreach macro,$(SK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(SK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
