// ============================================================================
// ue_ports.svh: port names of the update engine harnesses
// ============================================================================

    clk,
    rst_n,
    acl_init_done,
    rg_prof_ctrl,
    s_cmd_tvalid,
    s_cmd_tdata,
    s_cmd_tlast,
    m_cpl_tready,
    ue_tok_ready,
    sr_lock_req,
    ss_bind_lost,
    sh_init_done,
    sh_rec_rd_valid,
    sh_rec_rd_value,
    sh_rec_rd_mask,
    sh_rec_rd_meta,
    sh_rec_rd_ded,
    sh_map_rd_valid,
    sh_map_rd_data,
    sh_map_rd_ded,
    sh_pi_row_prio,
    sh_pb_high,
    sh_pb_low,
    sh_occ_bits
