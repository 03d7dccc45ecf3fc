# =============================================================================
# config.mk : OpenROAD flow configuration of the intra engine
# =============================================================================

# DY_ROOT is the repository root and DY_VARIANT the build (8b or 10b). DY_UNIT
# names the module to synthesize, which is the variant top when it is empty.
# A run sets its top parameters (VERILOG_TOP_PARAMS) and SYNTH_HIERARCHICAL
# on the flow's command line.
DY_VARIANT ?= 10b
DY_UNIT    ?=
DY_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
DY_ROOT    ?= $(abspath $(DY_SYN_DIR)/..)

export PLATFORM           = asap7
export DESIGN_NAME        = $(if $(DY_UNIT),$(DY_UNIT),dy_imd_$(DY_VARIANT))
export DESIGN_NICKNAME    = $(DESIGN_NAME)

export VERILOG_FILES      = $(addprefix $(DY_ROOT)/,$(shell cat $(DY_ROOT)/rtl/dy_imd_$(DY_VARIANT).f))
export SDC_FILE           = $(DY_SYN_DIR)/constraint.sdc

# =============================================================================
# Synthesis
# =============================================================================

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Adders left to ABC
export ADDER_MAP_FILE     =

# Black boxes of the part runs lose their instance parameters
export SYNTH_CANONICALIZE_TCL = $(DY_SYN_DIR)/blackbox_params.tcl

# =============================================================================
# Macros
# =============================================================================

# Every shape that the RAM wrappers can choose
DY_MACROS = fakeram7_256x256 \
            fakeram7_64x256 \
            fakeram_256x128 \
            fakeram_256x64 \
            fakeram7_128x64 \
            fakeram7_256x32 \
            fakeram7_2048x39 \
            fakeregfile_128x64 \
            fakeregfile_64x64 \
            fakeregfile_32x46

export ADDITIONAL_LEFS    = $(foreach macro,$(DY_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS    = $(foreach macro,$(DY_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2

# =============================================================================
# Corners
# =============================================================================

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and layout
# =============================================================================

# A layout run sets CORE_UTILIZATION per unit on the flow's command line
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY_LB_ADDON ?= 0.20
export SKIP_LAST_GASP     = 1

# Clock tree
# The clock pin sits at the middle of the bottom edge, and the tree is built
# from BUFx12f in clusters of up to 30 sinks. The platform's BUFx24 and the
# smaller clusters give about 60 ps more insertion delay, which the hold
# checks of the input ports' minimum delays then charge to hold buffers.
export PRE_IO_PLACEMENT_TCL = $(DY_SYN_DIR)/pnr_pins.tcl
export CTS_BUF_LIST         = BUFx12f_ASAP7_75t_R
export CTS_CLUSTER_SIZE     = 30
export CTS_CLUSTER_DIAMETER = 80
