# ============================================================================
# config.mk: ORFS setup for one full-size row on ASAP7
# ============================================================================

ROW_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM        = asap7
export DESIGN_NAME     = dw_syn_row
export DESIGN_NICKNAME = row

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

export VERILOG_FILES = \
    $(ROW_REPO)/rtl/common/dw_secded_enc.v \
    $(ROW_REPO)/rtl/common/dw_secded_dec.v \
    $(ROW_REPO)/rtl/common/dw_ram_1r1w.v \
    $(ROW_REPO)/rtl/common/asap7/dw_asap7_regfile_tile.v \
    $(ROW_REPO)/rtl/common/asap7/dw_ram_1r1w_asap7.v \
    $(ROW_REPO)/rtl/bv/dw_bv_stage.v \
    $(ROW_REPO)/rtl/bv/dw_bv_valid.v \
    $(ROW_REPO)/rtl/bv/dw_bv_row.v \
    $(ROW_REPO)/rtl/pr/dw_pr_tree.v \
    $(ROW_REPO)/rtl/pr/dw_pr.v \
    $(ROW_REPO)/syn/row/dw_syn_row.v

export VERILOG_INCLUDE_DIRS = $(ROW_REPO)/rtl/include $(ROW_REPO)/rtl/bv $(ROW_REPO)/rtl/common/asap7
export VERILOG_DEFINES      = -DDW_ASAP7_MACROS
export SDC_FILE             = $(ROW_REPO)/syn/row/constraint.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# The Yosys Verilog reader keeps one stage module for all 48 instances, where
# the slang reader made one copy per instance and mapped each on its own.
export SYNTH_ARGS             = -noabc

# Cells are mapped with the area script, as in the block synthesis.
export ABC_AREA               = 1
export ADDER_MAP_FILE         =
export SYNTH_CANONICALIZE_TCL = $(ROW_REPO)/syn/row/keep.tcl

# ----------------------------------------------------------------------------
# Macros and corners
# ----------------------------------------------------------------------------

ROW_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(ROW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ROW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
