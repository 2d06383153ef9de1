# ============================================================================
# config.mk: ORFS place and route on ASAP7
# ============================================================================

PNR_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# block is the whole block at the proof size. stage and encoder are one
# full-width array stage and one full-width row encoder.
PNR_DESIGN ?= block

export PLATFORM = asap7

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

ifeq ($(PNR_DESIGN),block)
export DESIGN_NAME      = dw_acl_top
export DESIGN_NICKNAME  = acl_pnr
PNR_LISTS               = rtl/dw_acl.f rtl/common/asap7/asap7.f
export VERILOG_DEFINES  = -DDW_ACL_CFG_PROOF -DDW_ASAP7_MACROS
export CORE_UTILIZATION = 40
# Mapped module by module as in make synth, because the flattened block
# spent over half an hour in the SAT-based resource sharing pass alone
export SYNTH_CANONICALIZE_TCL = $(PNR_REPO)/syn/top/keep.tcl
endif

# The stage holds its words and check bits in registers and has no macros
ifeq ($(PNR_DESIGN),stage)
export DESIGN_NAME      = dw_pnr_stage
export DESIGN_NICKNAME  = stage_pnr
PNR_LISTS               = rtl/common/common.f rtl/bv/bv.f
export VERILOG_DEFINES  =
PNR_WRAPPER             = syn/pnr/dw_pnr_stage.v
export CORE_UTILIZATION = 40
PNR_MACROS              =
endif

ifeq ($(PNR_DESIGN),encoder)
export DESIGN_NAME      = dw_pnr_encoder
export DESIGN_NICKNAME  = encoder_pnr
PNR_LISTS               = rtl/pr/pr.f
export VERILOG_DEFINES  =
PNR_WRAPPER             = syn/pnr/dw_pnr_encoder.v
export CORE_UTILIZATION = 30
endif

# Any other name is one unit of the block at the proof size, for example
# PNR_DESIGN=bv for the array
ifeq ($(DESIGN_NAME),)
ifeq ($(wildcard $(PNR_REPO)/rtl/$(PNR_DESIGN)/$(PNR_DESIGN).f),)
$(error PNR_DESIGN must be block, stage, encoder or a unit folder of rtl)
endif
export DESIGN_NAME      = dw_$(PNR_DESIGN)
export DESIGN_NICKNAME  = $(PNR_DESIGN)_pnr
PNR_LISTS               = rtl/dw_acl.f rtl/common/asap7/asap7.f
export VERILOG_DEFINES  = -DDW_ACL_CFG_PROOF -DDW_ASAP7_MACROS
export CORE_UTILIZATION = 40
endif

# The slot scheduler has 1,135 ports for under 2,000 cells, and at 40% its
# die edge holds only 1,120 pin positions, so its die is sized for the pins.
ifeq ($(PNR_DESIGN),ss)
export CORE_UTILIZATION = 25
endif

PNR_LIST_ITEMS := $(shell $(PNR_REPO)/syn/filelist.sh $(PNR_LISTS))

export VERILOG_FILES        = $(addprefix $(PNR_REPO)/,$(filter-out +%,$(PNR_LIST_ITEMS)) $(PNR_WRAPPER))
export VERILOG_INCLUDE_DIRS = $(addprefix $(PNR_REPO)/,rtl/include $(patsubst +incdir+%,%,$(filter +incdir+%,$(PNR_LIST_ITEMS))))
export SDC_FILE             = $(PNR_REPO)/syn/pnr/constraint.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# ----------------------------------------------------------------------------
# Macros and corners
# ----------------------------------------------------------------------------

PNR_MACROS ?= fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
    fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
    fakeram7_256x32 fakeram7_256x34 fakeram7_64x256 fakeram7_256x256 \
    fakeram7_2048x39

export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
