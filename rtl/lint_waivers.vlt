// ============================================================================
// lint_waivers.vlt: Verilator lint waivers, one reason each
// ============================================================================

`verilator_config

// Common library

// rst_n only drives the write and bank registers of the macro-mapped build
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dw_ram_1r1w.v" -match "*'rst_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dw_ram_1p.v" -match "*'rst_n'*"

// The macro threshold is read only under DW_ASAP7_MACROS
lint_off -rule UNUSEDPARAM -file "*rtl/common/dw_ram_1r1w.v" -match "*'MACRO_MIN_BITS'*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/dw_ram_1p.v" -match "*'MACRO_MIN_BITS'*"

// Padding bits of the last macro column carry no data
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/asap7/dw_ram_1r1w_asap7.v" -match "*'ram_sel_rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/asap7/dw_ram_1p_asap7.v" -match "*'ram_sel_rdata'*"

// The collision check needs each port's time stamp visible to the other port
// within the same time step
lint_off -rule BLKSEQ -file "*rtl/common/asap7/models/dw_asap7_regfile_model.v"

// Shared definitions

// Every module includes the whole set of shared localparams and uses a few
lint_off -rule UNUSEDPARAM -file "*rtl/include/*" -match "*"

// Small modules are inlined into their parents, and the copy of the included
// size function in each then hides the identical copy of the parent
lint_off -rule VARHIDDEN -file "*rtl/include/dw_acl_defs.vh" -match "*'dw_chk_w'*"
lint_off -rule VARHIDDEN -file "*rtl/include/dw_acl_defs.vh" -match "*'sh_pbank'*"
lint_off -rule VARHIDDEN -file "*rtl/include/dw_acl_defs.vh" -match "*'sh_paddr'*"
