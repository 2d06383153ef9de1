# ============================================================================
# keep.tcl: keep every stride stage as its own module
# ============================================================================

# Each stage is mapped on its own and flattening stops at its boundary, so the
# row stays within the memory of a shared build machine.
setattr -mod -set keep_hierarchy 1 {dw_bv_stage*}

# The stage words stay a module of their own, so that the statistics give
# their area apart from the correction and the token lane.
setattr -mod -set keep_hierarchy 1 {dw_ram_col*} {$paramod*dw_ram_col*}
