# ============================================================================
# config.mk: ORFS setup for the full-size block on ASAP7
# ============================================================================

ACL_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM        = asap7
export DESIGN_NAME     = dw_acl_top
export DESIGN_NICKNAME = acl

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

ACL_LIST_ITEMS := $(shell $(ACL_REPO)/syn/filelist.sh rtl/dw_acl.f rtl/common/asap7/asap7.f)

export VERILOG_FILES        = $(addprefix $(ACL_REPO)/,$(filter-out +%,$(ACL_LIST_ITEMS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(ACL_REPO)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(ACL_LIST_ITEMS))))
export VERILOG_DEFINES      = -DDW_ASAP7_MACROS
export SDC_FILE             = $(ACL_REPO)/syn/top/constraint.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# The Yosys Verilog reader keeps one module for every instance of a stage
# and of a row, so each is mapped once. The slang reader copies them.
export SYNTH_ARGS             = -noabc

# Cells are mapped with the area script. Its one choice pass (dch) takes
# most of the mapping time of a large module, and the speed script computes
# choices six times.
export ABC_AREA               = 1
export ADDER_MAP_FILE         =
export SYNTH_CANONICALIZE_TCL = $(ACL_REPO)/syn/top/keep.tcl

# Time stamps on the pass headers of the Yosys logs show where a long
# mapping spends its time
export YOSYS_FLAGS            = -t -v 3

# ----------------------------------------------------------------------------
# Macros and corners
# ----------------------------------------------------------------------------

ACL_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
    fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
    fakeram7_256x32 fakeram7_256x34 fakeram7_64x256 fakeram7_256x256 \
    fakeram7_2048x39

export ADDITIONAL_LEFS = $(foreach macro,$(ACL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ACL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
