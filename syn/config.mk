# =============================================================================
# config.mk : OpenROAD flow configuration for the large build
# =============================================================================

SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM           = asap7
export DESIGN_NAME        = ils_vdsp
export DESIGN_NICKNAME    = ils_vdsp

export VERILOG_FILES      = $(addprefix $(REPO_DIR)/,$(shell grep -v '^\s*$$' $(REPO_DIR)/rtl/ils_vdsp.f))
export SDC_FILE           = $(SYN_DIR)/constraint.sdc

# large build
export VERILOG_TOP_PARAMS = LANES 16 DMEM_WORDS 1024 AXI_DATA_W 512 DMEM_MACRO 1

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE     =

# Every lane instance is pointed at one lane module before synthesis. The
# lane is kept by its size, because SYNTH_KEEP_MODULES would stop the size
# pass from looking inside it and flatten every unit of the lane.
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/share_lanes.tcl

# Other jobs share the machine, so synthesis takes at most four cores.
export NUM_CORES         := $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))

# -----------------------------------------------------------------------------
# Memory macros
# -----------------------------------------------------------------------------

export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                            $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                            $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
