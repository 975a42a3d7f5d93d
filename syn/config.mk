# =============================================================================
# config.mk : OpenROAD flow configuration by unit
# =============================================================================

SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------

# UNIT picks the block. Without it the whole core is built (large build).
UNIT ?=

LARGE_PARAMS := LANES 16 DMEM_WORDS 1024 AXI_DATA_W 512 DMEM_MACRO 1

UNIT_TOP_               := ils_vdsp
UNIT_TOP_bank_arb       := ils_bank_arb
UNIT_TOP_bank_arb4      := ils_bank_arb
UNIT_TOP_sfu            := ils_sfu
UNIT_TOP_cmac           := ils_cmac
UNIT_TOP_fma            := ils_fma
UNIT_TOP_cmac_elem32    := ils_cmac_elem
UNIT_TOP_cmac_elem16    := ils_cmac_elem
UNIT_TOP_vrf            := ils_vrf
UNIT_TOP_acc            := ils_acc
UNIT_TOP_fetch          := ils_fetch
UNIT_TOP_pmem           := ils_pmem
UNIT_TOP_issue          := ils_issue
UNIT_TOP_axi_slave      := ils_axi_slave
UNIT_TOP_axi_slave4     := ils_axi_slave
UNIT_TOP_csr            := ils_csr
UNIT_TOP_debug          := ils_debug
UNIT_TOP_permute        := ils_permute
UNIT_TOP_permute4       := ils_permute
UNIT_TOP_lsu            := ils_lsu
UNIT_TOP_dmem           := ils_dmem
UNIT_TOP_mmse           := ils_mmse
UNIT_TOP_mmse_chan      := ils_mmse_chan
UNIT_TOP_mmse_hbuf      := ils_mmse_hbuf
UNIT_TOP_mmse_gram      := ils_mmse_gram
UNIT_TOP_mmse_inv       := ils_mmse_inv
UNIT_TOP_mmse_weight    := ils_mmse_weight
UNIT_TOP_mmse_apply     := ils_mmse_apply
UNIT_TOP_mmse_csr       := ils_mmse_csr

UNIT_PARAMS_            := $(LARGE_PARAMS)
UNIT_PARAMS_bank_arb    := LANES 16 DMEM_WORDS 1024
UNIT_PARAMS_bank_arb4   := LANES 4 DMEM_WORDS 1024
UNIT_PARAMS_fma         := FMT 0 PROD_DELAY 2
UNIT_PARAMS_cmac_elem32 := FMT 0
UNIT_PARAMS_cmac_elem16 := FMT 1
UNIT_PARAMS_vrf         := READ_PORTS 5 WRITE_PORTS 3
UNIT_PARAMS_pmem        := AXI_DATA_W 512
UNIT_PARAMS_issue       := LANES 16
UNIT_PARAMS_axi_slave   := LANES 16 DMEM_WORDS 1024 AXI_DATA_W 512
UNIT_PARAMS_axi_slave4  := LANES 4 DMEM_WORDS 1024 AXI_DATA_W 128
UNIT_PARAMS_csr         := LANES 16 DMEM_WORDS 1024 AXI_DATA_W 512
UNIT_PARAMS_permute     := LANES 16
UNIT_PARAMS_permute4    := LANES 4
UNIT_PARAMS_lsu         := DMEM_WORDS 1024
UNIT_PARAMS_dmem        := DMEM_WORDS 1024 USE_MACRO 1
# Four rows of the MMSE apply array keep its logic depth at a size that
# synthesizes on one machine. The weight banks and every other unit are full.
UNIT_PARAMS_mmse        := HBUF_MACRO 1 APPLY_ROWS 4
UNIT_PARAMS_mmse_hbuf   := USE_MACRO 1
UNIT_PARAMS_mmse_apply  := ARRAY_ROWS 4

UNIT_MACROS_            := fakeram7_256x32 fakeram_256x128
UNIT_MACROS_pmem        := fakeram_256x128
UNIT_MACROS_dmem        := fakeram7_256x32
UNIT_MACROS_mmse        := fakeram7_64x256 fakeregfile_64x64
UNIT_MACROS_mmse_inv    := fakeregfile_64x64
UNIT_MACROS_mmse_hbuf   := fakeram7_64x256

# Blocks with macros start emptier, so the rows beside the macros stay usable.
# Blocks with wide ports are sized by their pins, because the die edge must
# hold every pin at two tracks apart on M4 and M5.
UNIT_UTIL_              := 40
UNIT_UTIL_bank_arb      := 5
UNIT_UTIL_bank_arb4     := 20
UNIT_UTIL_axi_slave     := 25
UNIT_UTIL_axi_slave4    := 25
UNIT_UTIL_pmem          := 30
UNIT_UTIL_dmem          := 30

ifeq ($(origin UNIT_TOP_$(UNIT)),undefined)
  $(error config.mk: unknown UNIT '$(UNIT)')
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM           = asap7
export DESIGN_NAME        = $(UNIT_TOP_$(UNIT))
export DESIGN_NICKNAME    = $(if $(UNIT),ils_$(UNIT),ils_vdsp)

# The MMSE detector and its units have their own file list.
FILE_LIST                 = $(if $(filter mmse%,$(UNIT)),ils_mmse.f,ils_vdsp.f)
export VERILOG_FILES      = $(addprefix $(REPO_DIR)/,$(shell grep -v '^\s*$$' $(REPO_DIR)/rtl/$(FILE_LIST)))
export SDC_FILE           = $(SYN_DIR)/constraint.sdc

export VERILOG_TOP_PARAMS = $(UNIT_PARAMS_$(UNIT))

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# The whole core keeps the lane hierarchy. Every instance of the lane is
# pointed at one lane module before synthesis. The lane is kept by its size,
# because SYNTH_KEEP_MODULES would stop the size pass from looking inside it
# and flatten every unit of the lane. A unit is flattened.
ifeq ($(UNIT),)
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/share_lanes.tcl
endif
# The MMSE detector and its units keep their submodules, so cells and paths
# are reported by unit. Equal copies of a module (the inversion lanes and
# their FMAs, the apply rows) share one module.
# Its inversion micro-op table, weight staging rows and output FIFO are flop
# arrays or constants with more read ports than any macro offers, so arrays
# past the 4,096-bit guard are allowed there and become flops. The inversion
# entries and B halves are register-file macros.
ifneq ($(filter mmse%,$(UNIT)),)
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/share_modules.tcl
export SYNTH_MEMORY_MAX_BITS = 524288
endif

# Other jobs share the machine, so synthesis takes at most four cores.
export NUM_CORES         := $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))

# -----------------------------------------------------------------------------
# Memory macros
# -----------------------------------------------------------------------------

UNIT_MACROS               = $(UNIT_MACROS_$(UNIT))
export ADDITIONAL_LEFS    = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS    = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY    = fake.*
# The program memory macros are placed wider apart, because a 2 um halo
# once left a channel between two of them too narrow for the power grid.
UNIT_HALO_              := 2 2
UNIT_HALO_pmem          := 5 5
export MACRO_PLACE_HALO   = $(or $(UNIT_HALO_$(UNIT)),$(UNIT_HALO_))

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------

export CORE_UTILIZATION   = $(or $(UNIT_UTIL_$(UNIT)),$(UNIT_UTIL_))
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.60

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

# Slack by corner and unrouted nets, read by the layout check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_report.tcl
