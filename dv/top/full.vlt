// ============================================================================
// full.vlt: Verilator controls of the full-size testbench
// ============================================================================

`verilator_config

// Keep one copy of the stage code for all 768 stages. Inlined, every row
// carries 48 copies, which no instruction cache holds.
no_inline -module "dw_bv_stage"
