// ============================================================================
// dw_sh_bind.sv: binds the rule shadow checkers
// ============================================================================

bind dw_sh_port dw_sh_port_chk #(
    .BANKS(BANKS)
) u_port_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_en    (init_en),
    .write_back (pt_wb | uk_go),
    .engine_gnt (pt_en & ~pt_wb & ~uk_go & ~pt_rb_gnt & ~ms_gnt & ~mt_bank_gnt),
    .repair_req (rb_rd_req),
    .repair_gnt (pt_rb_gnt),
    .scan_gnt   (ms_gnt),
    .maint_gnt  (mt_bank_gnt),
    .queue_push (eq_push),
    .queue_full (eq_full),
    .engine_wait(eq_cur_valid & ~eng_ok),
    .yield_count(yield_count_q)
);

bind dw_sh_map dw_sh_map_chk #(
    .RID_W(RID_W)
) u_map_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_en      (init_en),
    .engine_go    (eng_go),
    .write_back_go(wb_go),
    .maint_go     (mt_go),
    .wb_pend      (wb_pend_q),
    .wb_new       (wb_new_q),
    .wb_rids      ({wb_rid_q[1], wb_rid_q[0]}),
    .sec_new      (map_sec_new),
    .ev_valid     (map_ev_valid),
    .ev_ded       (map_ev_ded)
);

bind dw_sh_evt dw_sh_evt_chk #(
    .SOURCES (EV_SOURCES),
    .FIELDS_W(EV_W)
) u_evt_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .taken     (ev_take),
    .holding   (ev_v_q),
    .out_src   (ev_out_src_q),
    .out_valid (sh_err_valid),
    .out_ready (sh_err_ready),
    .out_fields({sh_err_ded, sh_err_table, sh_err_syndrome, sh_err_addr})
);

bind dw_sh_hold dw_sh_hold_chk u_hold_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .hold_busy        (hd_busy),
    .engine_map_answer(map_rd_valid | ue_hold_req),
    .engine_index_load(ue_sh_pi_ld_en),
    .answer           (sh_map_rd_valid | hd_hold_done),
    .open_words       (hd_open)
);

bind dw_sh_view dw_sh_view_chk #(
    .BANKS(BANKS)
) u_view_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .returned(vw_ret),
    .selected(vw_sel)
);

bind dw_sh_fix dw_sh_fix_chk #(
    .DEPTH(MW_DEPTH),
    .RID_W(RID_W)
) u_fix_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .listed      (mw_v_q),
    .running     (mw_run_q),
    .rids        ({mw_rid_q[3], mw_rid_q[2], mw_rid_q[1], mw_rid_q[0]}),
    .report      (map_ev_valid & map_ev_ded),
    .report_rid  (map_ev_rid),
    .push        (mw_push),
    .hold_want   (hd_map_want),
    .engine_write(ue_map_wr),
    .engine_rid  (ue_sh_map_rid),
    .scan_write  (fs_map_req & fs_map_gnt),
    .scan_rid    (fs_map_rid)
);

bind dw_sh_inj dw_sh_inj_chk u_inj_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rec_read(ij_rec_rd & ij_rec_gnt),
    .rec_write(ij_rec_we & ij_rec_gnt),
    .rec_written(pt_wr[ij_rec_pbank] & (pt_addr[ij_rec_pbank*SH_ADDR_W+:SH_ADDR_W] == ij_rec_addr)),
    .map_read((ij_q == IJ_MAP_RD) & ij_map_gnt),
    .map_write(ij_map_we & ij_map_gnt),
    .map_written(map_wr_any & (map_wr_rid == ij_map_rid))
);

bind dw_sh_fix dw_sh_bound_chk #(
    .Rows    (ROWS),
    .OccWords(OCC_WORDS)
) u_bound_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .occ_ded        (occ_ded),
    .ue_sh_pb_wr_en (ue_sh_pb_wr_en),
    .ue_sh_pb_wr_row(ue_sh_pb_wr_row),
    .pb_redo_q      (pb_redo_q)
);

bind dw_sh dw_sh_lost_chk u_lost_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .uk_new      (u_port.uk_new),
    .rd_addr     (rec_rd_addr),
    .rd_mded     (rec_rd_mded),
    .rd_meta     (rec_rd_meta),
    .mt_ret      (pt_mt_ret),
    .mt_owner    (u_mnt.mo_s2_q),
    .fix_idle    (u_mnt.u_fix.fs_q == 3'd0),
    .fix_restart (u_mnt.u_fix.fs_read_end & (u_mnt.u_fix.fs_redo_q | u_mnt.u_fix.fs_restart)),
    .occ_bits    (sh_occ_bits),
    .occ_ded     (sh_occ_ded),
    .pb_wr_en    (ue_sh_pb_wr_en),
    .pb_wr_row   (ue_sh_pb_wr_row),
    .pb_wr_unk   (ue_sh_pb_wr_unk),
    .pb_fx_en    (pb_fx_en),
    .pb_fx_row   (pb_fx_row),
    .pb_ded      (sh_pb_ded),
    .pi_fx_wr    (u_mnt.u_fix.fs_pi_wr),
    .occ_fx_en   (occ_fx_en),
    .occ_fx_word (occ_fx_word),
    .occ_fx_data (occ_fx_data),
    .occ_wr_en   (ue_sh_occ_wr_en),
    .occ_wr_pos  (ue_sh_occ_wr_pos),
    .occ_wr_value(ue_sh_occ_wr_value),
    .sweep_state (u_mnt.u_fix.sw_q),
    .sweep_word  (u_mnt.u_fix.sw_word_q),
    .map_wr_en   (u_map.map_wr_en),
    .map_wr_raw  (u_map.mt_go & u_map.mt_map_raw_we),
    .map_wr_rid  (u_map.map_addr),
    .map_wr_entry(u_map.map_wr_entry)
);
