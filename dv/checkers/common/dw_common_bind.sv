// ============================================================================
// dw_common_bind.sv: binds the common library checkers
// ============================================================================

bind dw_fifo_sync dw_common_fifo_chk #(
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind dw_ram_1r1w dw_common_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);

bind dw_ram_1p dw_common_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (rd_en),
    .rd_addr(addr),
    .wr_en  (wr_en),
    .wr_addr(addr)
);

bind dw_ram_col dw_common_ram_col_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_col_chk (
    .clk      (clk),
    .rd_en    (rd_en),
    .rd_addr  (rd_addr),
    .col_en   (col_en),
    .word_en  (word_en),
    .word_addr(word_addr)
);
