# ============================================================================
# config.mk: ORFS setup for a reduced build of the block
# ============================================================================

# The block's own settings, with the reduced config added to the defines.
# NETLIST_CFG names the config (proof for dw_acl_cfg_proof.vh), and the
# build work folder is kept per config.
include $(dir $(lastword $(MAKEFILE_LIST)))../top/config.mk

NETLIST_CFG ?= proof
NETLIST_DEFINE := DW_ACL_CFG_$(shell echo $(NETLIST_CFG) | tr a-z A-Z)

export DESIGN_NICKNAME = acl_$(NETLIST_CFG)
export VERILOG_DEFINES = -DDW_ASAP7_MACROS -D$(NETLIST_DEFINE)
