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
    $(ROW_REPO)/rtl/common/dw_ram_col.v \
    $(ROW_REPO)/rtl/bv/dw_bv_stage.v \
    $(ROW_REPO)/rtl/bv/dw_bv_valid.v \
    $(ROW_REPO)/rtl/bv/dw_bv_row.v \
    $(ROW_REPO)/rtl/pr/dw_pr_tree.v \
    $(ROW_REPO)/rtl/pr/dw_pr.v \
    $(ROW_REPO)/syn/row/dw_syn_row.v

export VERILOG_INCLUDE_DIRS = $(ROW_REPO)/rtl/include $(ROW_REPO)/rtl/bv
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
# Corners
# ----------------------------------------------------------------------------

# The row holds no macros, because the stage words are registers
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)
