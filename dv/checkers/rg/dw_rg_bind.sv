// ============================================================================
// dw_rg_bind.sv: binds the register block checkers
// ============================================================================

bind dw_rg dw_axil_slave_chk #(
    .ADDR_W         (AXIL_ADDR_W),
    .DATA_W         (AXIL_DATA_W),
    .MAX_OUTSTANDING(1)
) u_axil_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr (s_axil_awaddr),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .wdata  (s_axil_wdata),
    .wstrb  (s_axil_wstrb),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .bresp  (s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .araddr (s_axil_araddr),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp)
);

bind dw_rg dw_rg_chk #(
    .IRQ_W   (IRQ_W),
    .PROFILES(PROFILES)
) u_rg_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .irq        (irq),
    .irq_raw    (rg_irq_raw_q),
    .irq_enable (rg_irq_enable_q),
    .wr_en      (rg_wr_en),
    .inj_go     (rg_inj_go_q),
    .cfg_bad    (rg_cfg_bad),
    .cfg_ev     (rg_cfg_ev_valid),
    .bind_ev    (rg_bind_ev_valid_q[1]),
    .unit_inj_go(rg_inj_go),
    .inj_busy   (rg_inj_busy_q),
    .inj_done   (rg_inj_done),
    .inj_fields ({rg_inj_table_q, rg_inj_two_q, rg_inj_addr_q, rg_inj_bits_q}),
    .snap_go    (rg_snap_go),
    .snap_busy  (u_snap.snap_busy_q),
    .snap_done  (ct_snap_done),
    .snap_fields({rg_snap_clear, u_snap.snap_rid_q})
);

bind dw_rg_cfg dw_rg_cfg_chk #(
    .SPAN    (SPAN),
    .ADDR_W  (LOG_ADDR_W),
    .PROFILES(PROFILES),
    .RANGES  (RANGES)
) u_cfg_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .word_wr  (cfg_word_wr),
    .word_inj (cfg_word_inj),
    .word_wb  (cfg_word_wb),
    .word_bad (cfg_word_bad),
    .wr_en    (cfg_wr_en),
    .wr_hold  (cfg_wr_hold),
    .ev_valid (cfg_ev_valid),
    .ev_addr  (cfg_ev_addr),
    .cfg_bad  (rg_cfg_bad),
    .stage_bad(cfg_stage_bad),
    .hi_write (cfg_wr_en & (cfg_wr_is_miss_hi | cfg_wr_is_fail_hi)),
    .wr_error (cfg_wr_error)
);

bind dw_rg_err dw_rg_err_chk #(
    .TABLES (ERR_TABLES),
    .COUNT_W(COUNT_W),
    .DROP_W (DROP_W)
) u_err_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .err_valid    (err_valid),
    .err_ded      (err_ded),
    .drop_sec     (err_drop_sec),
    .drop_ded     (err_drop_ded),
    .counter_write(err_wr_counter),
    .sec_count    (err_sec_count),
    .ded_count    (err_ded_count),
    .log_push     (err_log_push),
    .dropped      (err_drop_q),
    .irq_overflow (err_irq_overflow)
);

bind dw_rg dw_rg_hold_chk #(
    .DEPTH   (4),
    .COUNT_W (3),
    .PROFILES(PROFILES),
    .PAIRS   (PAIRS),
    .PAIR_W  (PAIR_W),
    .PROF_W  (PROF_W),
    .BIND_W  (BIND_W)
) u_hold_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (u_hold.hd_push),
    .pop       (u_hold.hd_pop),
    .count     (u_hold.hd_count_q),
    .valid     (u_hold.hd_valid_q),
    .cmd_hs    (u_hold.hd_cmd_hs),
    .cmd_open  (u_hold.hd_cmd_open_q),
    .cpl_valid (m_cpl_tvalid),
    .cpl_ready (m_cpl_tready),
    .cpl_last  (m_cpl_tlast),
    .hold      (rg_hold_prof),
    .cpl_status(m_cpl_tdata[CPL_STATUS_LSB+:8]),
    .head_pair (u_hold.hd_pair_q[PAIR_W-1:0]),
    .head_prof (u_hold.hd_prof_q[PROF_W-1:0]),
    .head_bound(u_hold.hd_bound_q[0]),
    .bind_state(ue_bind_state),
    .prof_ctrl (rg_prof_ctrl),
    .cfg_bad   (rg_cfg_bad),
    .bind_bad  (ss_bind_bad)
);
