// ============================================================================
// dw_sh_bind.sv: binds the rule shadow checkers
// ============================================================================

bind dw_sh_rec dw_sh_port_chk u_rec_port_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_en   (init_en),
    .engine_en (rec_en),
    .write_back(rec_wb)
);

bind dw_sh_map dw_sh_port_chk u_map_port_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_en   (init_en),
    .engine_en ({1'b0, map_en}),
    .write_back({1'b0, map_wb})
);
