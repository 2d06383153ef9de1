# ============================================================================
# keep.tcl: keep every unit, row and stage as its own module
# ============================================================================

# The 16 rows and 768 stages are one module each, mapped once. Flattening
# stops at every unit boundary so that the timing run can replace the rows
# by their extracted model.
setattr -mod -set keep_hierarchy 1 dw_bv_stage dw_bv_row
setattr -mod -set keep_hierarchy 1 dw_kb dw_re dw_ss dw_bv dw_pr dw_at dw_ro dw_sh dw_ue dw_rg
setattr -mod -set keep_hierarchy 1 dw_ct* dw_sr*
