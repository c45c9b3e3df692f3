# ---------------------------------------------------------------------------
# config.mk : OpenROAD flow configuration for ASAP7
# ---------------------------------------------------------------------------
# DESIGN_NAME picks the top: sk_top, or one unit for unit-by-unit runs.
# SK_SPARSE=1 reads the sparse build's file list and sets the top's SPARSE
# parameter, which units without it ignore.

SK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

SK_SPARSE ?= 0
SK_FILES  := $(if $(filter 1,$(SK_SPARSE)),sk_sparse.f,sk_dense.f)

export PLATFORM         = asap7
export DESIGN_NAME     ?= sk_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# ===========================================================================
# Sources
# ===========================================================================
export VERILOG_FILES        = $(addprefix $(SK_ROOT)/,$(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(SK_ROOT)/rtl/$(SK_FILES)))
export VERILOG_INCLUDE_DIRS = $(SK_ROOT)/rtl
export VERILOG_DEFINES      = -D SK_ASAP7_MACROS
export SDC_FILE             = $(SK_ROOT)/syn/constraints.sdc
ifeq ($(SK_SPARSE),1)
export VERILOG_TOP_PARAMS   = SPARSE 1
endif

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
# Floorplan and placement
# ===========================================================================
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# ===========================================================================
# RAM macros
# ===========================================================================
# Every macro that the RAM wrappers can choose
SK_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 \
            fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
            fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(SK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(SK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
