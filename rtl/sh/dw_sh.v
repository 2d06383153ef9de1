// ============================================================================
// dw_sh.v: rule shadow, rule ID map and placement tables
// ============================================================================

module dw_sh (
    clk,
    rst_n,
    sh_init_done,
    ue_sh_rec_en,
    ue_sh_rec_key_we,
    ue_sh_rec_meta_we,
    ue_sh_rec_addr,
    ue_sh_rec_value,
    ue_sh_rec_mask,
    ue_sh_rec_meta,
    sh_rec_rd_valid,
    sh_rec_rd_value,
    sh_rec_rd_mask,
    sh_rec_rd_meta,
    sh_rec_rd_sec,
    sh_rec_rd_ded,
    ue_sh_map_en,
    ue_sh_map_we,
    ue_sh_map_rid,
    ue_sh_map_data,
    sh_map_rd_valid,
    sh_map_rd_data,
    sh_map_rd_sec,
    sh_map_rd_ded,
    ue_sh_pi_wr_en,
    ue_sh_pi_wr_pos,
    ue_sh_pi_wr_prio,
    ue_sh_pi_ld_en,
    ue_sh_pi_ld_row,
    sh_pi_row_prio,
    sh_pi_row_sec,
    sh_pi_row_ded,
    sh_pi_row_err,
    ue_sh_hold_req,
    sh_hold_done,
    ue_sh_pb_wr_en,
    ue_sh_pb_wr_row,
    ue_sh_pb_wr_high,
    ue_sh_pb_wr_low,
    ue_sh_pb_wr_unk,
    sh_pb_high,
    sh_pb_low,
    sh_pb_sec,
    sh_pb_ded,
    sh_pb_err,
    ue_sh_occ_wr_en,
    ue_sh_occ_wr_pos,
    ue_sh_occ_wr_value,
    sh_occ_bits,
    sh_occ_sec,
    sh_occ_ded,
    sh_occ_err,
    sr_sh_rd_req,
    sr_sh_rd_addr,
    sh_sr_rd_gnt,
    sh_sr_rd_valid,
    sh_sr_rd_value,
    sh_sr_rd_mask,
    sh_sr_rd_meta,
    sh_sr_rd_ded,
    sh_sr_rd_free,
    sh_err_valid,
    sh_err_ded,
    sh_err_table,
    sh_err_syndrome,
    sh_err_addr,
    sh_err_ready,
    sh_shadow_lost,
    sr_sh_scrub_go,
    sh_scrub_done,
    sr_sh_inj_go,
    sr_sh_inj_table,
    sr_sh_inj_addr,
    sr_sh_inj_bit0,
    sr_sh_inj_bit1,
    sr_sh_inj_two,
    sh_inj_done
);

  `include "dw_acl_defs.vh"

  localparam integer INIT_STEPS = (SH_BANK_DEPTH > RULE_IDS) ? SH_BANK_DEPTH : RULE_IDS;
  localparam integer INIT_W = $clog2(INIT_STEPS + 1);
  localparam integer INIT_LAST_STEP = INIT_STEPS - 1;
  localparam [INIT_W-1:0] INIT_LAST = INIT_LAST_STEP[INIT_W-1:0];
  localparam integer OCC_WORDS = POSITIONS / VAL_DATA_W;
  localparam integer OCC_WORD_W = (OCC_WORDS > 1) ? $clog2(OCC_WORDS) : 1;
  localparam integer OCC_W = VAL_DATA_W + VAL_CHK_W;
  localparam integer BANKS = SH_PBANKS;
  localparam integer SIDES = 2;
  localparam integer META_CW = SH_META_W + SH_META_CHK_W;
  localparam integer SYN_W = (SH_KW_CHK_W > SH_META_CHK_W) ? SH_KW_CHK_W : SH_META_CHK_W;
  localparam integer MAP_W = RM_DATA_W + RM_CHK_W;
  localparam integer PI_W = PRIO_W + PI_CHK_W;
  localparam integer PB_CHK_W = dw_chk_w(2 * PRIO_W);
  localparam integer PB_W = 2 * PRIO_W + PB_CHK_W;
  localparam integer INJ_BIT_W = 16;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  output reg sh_init_done;

  input wire [1:0] ue_sh_rec_en;
  input wire [1:0] ue_sh_rec_key_we;
  input wire [1:0] ue_sh_rec_meta_we;
  input wire [SH_ADDR_W-1:0] ue_sh_rec_addr;
  input wire [2*KEY_BITS-1:0] ue_sh_rec_value;
  input wire [2*KEY_BITS-1:0] ue_sh_rec_mask;
  input wire [2*SH_META_W-1:0] ue_sh_rec_meta;
  output wire sh_rec_rd_valid;
  output wire [2*KEY_BITS-1:0] sh_rec_rd_value;
  output wire [2*KEY_BITS-1:0] sh_rec_rd_mask;
  output wire [2*SH_META_W-1:0] sh_rec_rd_meta;
  output wire [1:0] sh_rec_rd_sec;
  output wire [1:0] sh_rec_rd_ded;

  input wire ue_sh_map_en;
  input wire ue_sh_map_we;
  input wire [RID_W-1:0] ue_sh_map_rid;
  input wire [RM_DATA_W-1:0] ue_sh_map_data;
  output wire sh_map_rd_valid;
  output wire [RM_DATA_W-1:0] sh_map_rd_data;
  output wire sh_map_rd_sec;
  output wire sh_map_rd_ded;

  input wire ue_sh_pi_wr_en;
  input wire [POS_W-1:0] ue_sh_pi_wr_pos;
  input wire [PRIO_W-1:0] ue_sh_pi_wr_prio;
  input wire ue_sh_pi_ld_en;
  input wire [ROW_W-1:0] ue_sh_pi_ld_row;
  output wire [SLOTS*PRIO_W-1:0] sh_pi_row_prio;
  output wire [SLOTS-1:0] sh_pi_row_sec;
  output wire [SLOTS-1:0] sh_pi_row_ded;
  // Double-bit errors that placement waits out, and the hold it asks for
  output wire [SLOTS-1:0] sh_pi_row_err;
  input wire ue_sh_hold_req;
  output wire sh_hold_done;

  input wire ue_sh_pb_wr_en;
  input wire [ROW_W-1:0] ue_sh_pb_wr_row;
  input wire [PRIO_W-1:0] ue_sh_pb_wr_high;
  input wire [PRIO_W-1:0] ue_sh_pb_wr_low;
  input wire ue_sh_pb_wr_unk;
  output wire [ROWS*PRIO_W-1:0] sh_pb_high;
  output wire [ROWS*PRIO_W-1:0] sh_pb_low;
  output wire [ROWS-1:0] sh_pb_sec;
  output wire [ROWS-1:0] sh_pb_ded;
  output wire [ROWS-1:0] sh_pb_err;

  input wire ue_sh_occ_wr_en;
  input wire [POS_W-1:0] ue_sh_occ_wr_pos;
  input wire ue_sh_occ_wr_value;
  output wire [POSITIONS-1:0] sh_occ_bits;
  output wire [OCC_WORDS-1:0] sh_occ_sec;
  output wire [OCC_WORDS-1:0] sh_occ_ded;
  output wire [OCC_WORDS-1:0] sh_occ_err;

  input wire [BANKS-1:0] sr_sh_rd_req;
  input wire [BANKS*SH_ADDR_W-1:0] sr_sh_rd_addr;
  output wire [BANKS-1:0] sh_sr_rd_gnt;
  output wire [BANKS-1:0] sh_sr_rd_valid;
  output wire [BANKS*KEY_BITS-1:0] sh_sr_rd_value;
  output wire [BANKS*KEY_BITS-1:0] sh_sr_rd_mask;
  output wire [BANKS*SH_META_W-1:0] sh_sr_rd_meta;
  output wire [BANKS-1:0] sh_sr_rd_ded;
  output wire [BANKS-1:0] sh_sr_rd_free;

  output wire sh_err_valid;
  output wire sh_err_ded;
  output wire [ERR_TABLE_W-1:0] sh_err_table;
  output wire [LOG_SYN_W-1:0] sh_err_syndrome;
  output wire [LOG_ADDR_W-1:0] sh_err_addr;
  input wire sh_err_ready;
  output wire sh_shadow_lost;

  input wire sr_sh_scrub_go;
  output wire sh_scrub_done;
  input wire sr_sh_inj_go;
  input wire [ERR_TABLE_W-1:0] sr_sh_inj_table;
  input wire [LOG_ADDR_W-1:0] sr_sh_inj_addr;
  input wire [INJ_BIT_W-1:0] sr_sh_inj_bit0;
  input wire [INJ_BIT_W-1:0] sr_sh_inj_bit1;
  input wire sr_sh_inj_two;
  output wire sh_inj_done;

  // ==========================================================================
  // Init sequencer
  // ==========================================================================

  // Clears every record and map entry, one address of each per cycle. The
  // register tables reset to zero words, which carry zero check bits.
  reg [INIT_W-1:0] sh_init_count_q;
  wire sh_init_en;

  assign sh_init_en = ~sh_init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_init_count_q <= {INIT_W{1'b0}};
      sh_init_done <= 1'b0;
    end else if (sh_init_en) begin
      sh_init_count_q <= sh_init_count_q + 1'b1;
      if (sh_init_count_q == INIT_LAST) sh_init_done <= 1'b1;
    end
  end

  // ==========================================================================
  // Record port sharing
  // ==========================================================================

  wire [BANKS-1:0] pt_en;
  wire [BANKS-1:0] pt_key_we;
  wire [BANKS-1:0] pt_meta_we;
  wire [BANKS-1:0] pt_raw_we;
  wire [BANKS*SH_ADDR_W-1:0] pt_addr;
  wire [BANKS*KEY_BITS-1:0] pt_value;
  wire [BANKS*KEY_BITS-1:0] pt_mask;
  wire [BANKS*SH_META_W-1:0] pt_meta;
  wire [BANKS*SH_KEY_W-1:0] pt_raw_key;
  wire [BANKS*META_CW-1:0] pt_raw_meta;


  wire [BANKS-1:0] pt_wr;

  wire [SIDES-1:0] pt_mt_gnt;
  wire [SIDES-1:0] pt_mt_rd_valid;
  wire [BANKS-1:0] pt_mt_ret;
  wire [BANKS-1:0] pt_eng_ret;
  wire [SIDES-1:0] mt_req;
  wire [SIDES-1:0] mt_raw_we;
  wire [SIDES*SH_ADDR_W-1:0] mt_addr;
  wire [SIDES*SH_KEY_W-1:0] mt_raw_key;
  wire [SIDES*META_CW-1:0] mt_raw_meta;

  wire [BANKS-1:0] rec_rd_valid;
  wire [BANKS*SH_ADDR_W-1:0] rec_rd_addr;
  wire [BANKS*KEY_BITS-1:0] rec_rd_value;
  wire [BANKS*KEY_BITS-1:0] rec_rd_mask;
  wire [BANKS*SH_META_W-1:0] rec_rd_meta;
  wire [BANKS*SH_KEY_W-1:0] rec_rd_raw_key;
  wire [BANKS*META_CW-1:0] rec_rd_raw_meta;
  wire [BANKS-1:0] rec_rd_sec;
  wire [BANKS-1:0] rec_rd_ded;
  wire [BANKS-1:0] rec_ev_valid;
  wire [BANKS-1:0] pt_wb_hold;
  wire [BANKS-1:0] evt_rec_drop;
  wire [BANKS-1:0] rec_rd_mded;
  reg [BANKS-1:0] rec_rd_free;
  wire [BANKS-1:0] ms_req;
  wire [BANKS*SH_ADDR_W-1:0] ms_addr;
  wire [BANKS-1:0] ms_gnt;
  wire [BANKS-1:0] ms_ret;
  wire [RID_W-1:0] hd_map_rid;
  wire fs_map_pend;
  wire hd_map_want;
  wire fs_map_wr;
  wire [RID_W-1:0] fs_map_wr_rid;
  wire [RM_DATA_W-1:0] fs_map_wr_data;
  wire [BANKS-1:0] rec_ev_ded;
  wire [BANKS*3-1:0] rec_ev_word;
  wire [BANKS*SYN_W-1:0] rec_ev_syndrome;
  wire [BANKS-1:0] rec_ev_drop;
  wire [2*SH_BANK_DEPTH-1:0] rec_lost;
  wire [2*SH_BANK_DEPTH-1:0] rec_lost_fall;
  wire [SIDES-1:0] mt_rd_mark;

  assign pt_wr = pt_en & (pt_key_we | pt_meta_we | pt_raw_we);

  // A corrected record that a rebuild read while it still asks for the bank
  // is neither reported nor written back, so the rebuild loses no cycle to
  // it. A later read of the record finds the error again.
  assign rec_ev_drop = evt_rec_drop | pt_wb_hold;

  dw_sh_port u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (sh_init_en),
      .ue_rec_en      (ue_sh_rec_en),
      .ue_rec_key_we  (ue_sh_rec_key_we),
      .ue_rec_meta_we (ue_sh_rec_meta_we),
      .ue_rec_addr    (ue_sh_rec_addr),
      .ue_rec_value   (ue_sh_rec_value),
      .ue_rec_mask    (ue_sh_rec_mask),
      .ue_rec_meta    (ue_sh_rec_meta),
      .pt_eng_rd_valid(sh_rec_rd_valid),
      .pt_eng_ret     (pt_eng_ret),

      .rb_rd_req     (sr_sh_rd_req),
      .rb_rd_addr    (sr_sh_rd_addr),
      .pt_rb_gnt     (sh_sr_rd_gnt),
      .pt_rb_rd_valid(sh_sr_rd_valid),
      .mt_req        (mt_req),
      .mt_raw_we     (mt_raw_we),
      .mt_addr       (mt_addr),
      .mt_raw_key    (mt_raw_key),
      .mt_raw_meta   (mt_raw_meta),
      .pt_mt_gnt     (pt_mt_gnt),
      .pt_mt_rd_valid(pt_mt_rd_valid),
      .pt_mt_ret     (pt_mt_ret),
      .mt_rd_mark    (mt_rd_mark),

      .pt_en      (pt_en),
      .pt_key_we  (pt_key_we),
      .pt_meta_we (pt_meta_we),
      .pt_raw_we  (pt_raw_we),
      .pt_addr    (pt_addr),
      .pt_value   (pt_value),
      .pt_mask    (pt_mask),
      .pt_meta    (pt_meta),
      .pt_raw_key (pt_raw_key),
      .pt_raw_meta(pt_raw_meta),

      .rec_rd_valid(rec_rd_valid),
      .rec_rd_addr (rec_rd_addr),
      .rec_rd_value(rec_rd_value),
      .rec_rd_mask (rec_rd_mask),
      .rec_rd_meta (rec_rd_meta),
      .rec_rd_sec  (rec_rd_sec),
      .rec_rd_ded  (rec_rd_ded),
      .rec_ev_drop (rec_ev_drop),
      .pt_wb_hold  (pt_wb_hold),
      .rec_rd_free (rec_rd_free),
      .ms_req      (ms_req),
      .ms_addr     (ms_addr),
      .ms_gnt      (ms_gnt),
      .ms_ret      (ms_ret)
  );

  // Index row loads of the engine and of the placement hold
  wire hd_ld_en;
  wire [ROW_W-1:0] hd_ld_row;
  wire [SLOTS-1:0] hd_ld_mask;
  // Read by the hold checker only
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire hd_busy;
  /* verilator lint_restore */

  // ==========================================================================
  // Tables
  // ==========================================================================

  dw_sh_rec u_rec (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (sh_init_en),
      .init_addr      (sh_init_count_q[SH_ADDR_W-1:0]),
      .rec_en         (pt_en),
      .rec_key_we     (pt_key_we),
      .rec_meta_we    (pt_meta_we),
      .rec_raw_we     (pt_raw_we),
      .rec_addr       (pt_addr),
      .rec_wr_value   (pt_value),
      .rec_wr_mask    (pt_mask),
      .rec_wr_meta    (pt_meta),
      .rec_wr_raw_key (pt_raw_key),
      .rec_wr_raw_meta(pt_raw_meta),
      .rec_rd_valid   (rec_rd_valid),
      .rec_rd_addr    (rec_rd_addr),
      .rec_rd_value   (rec_rd_value),
      .rec_rd_mask    (rec_rd_mask),
      .rec_rd_meta    (rec_rd_meta),
      .rec_rd_raw_key (rec_rd_raw_key),
      .rec_rd_raw_meta(rec_rd_raw_meta),
      .rec_rd_sec     (rec_rd_sec),
      .rec_rd_ded     (rec_rd_ded),
      .rec_rd_mded    (rec_rd_mded),
      .rec_ev_valid   (rec_ev_valid),
      .rec_ev_ded     (rec_ev_ded),
      .rec_ev_word    (rec_ev_word),
      .rec_ev_syndrome(rec_ev_syndrome),
      .rec_ev_drop    (rec_ev_drop),
      .rec_lost       (rec_lost),
      .rec_lost_fall  (rec_lost_fall)
  );

  // Engine reads by row parity
  localparam integer ENG_VIEW_W = 2 * KEY_BITS + SH_META_W + 2;

  wire [BANKS*ENG_VIEW_W-1:0] eng_view_in;
  wire [SIDES*ENG_VIEW_W-1:0] eng_view_out;

  // Maintenance reads by row parity
  localparam integer MT_VIEW_W = SH_META_W + 2 + SH_KEY_W + META_CW;

  wire [BANKS*MT_VIEW_W-1:0] mt_view_in;
  wire [SIDES*MT_VIEW_W-1:0] mt_view_out;
  wire [SIDES*SH_META_W-1:0] mt_rd_meta;
  wire [SIDES-1:0] mt_rd_mded;
  wire [SIDES-1:0] mt_rd_free;
  wire [SIDES*SH_KEY_W-1:0] mt_rd_raw_key;
  wire [SIDES*META_CW-1:0] mt_rd_raw_meta;

  genvar view;
  generate
    for (view = 0; view < BANKS; view = view + 1) begin : g_view_in
      assign eng_view_in[view*ENG_VIEW_W+:ENG_VIEW_W] = {
        rec_rd_ded[view],
        rec_rd_sec[view],
        rec_rd_meta[view*SH_META_W+:SH_META_W],
        rec_rd_mask[view*KEY_BITS+:KEY_BITS],
        rec_rd_value[view*KEY_BITS+:KEY_BITS]
      };
      assign mt_view_in[view*MT_VIEW_W+:MT_VIEW_W] = {
        rec_rd_raw_meta[view*META_CW+:META_CW],
        rec_rd_raw_key[view*SH_KEY_W+:SH_KEY_W],
        rec_rd_free[view],
        rec_rd_mded[view],
        rec_rd_meta[view*SH_META_W+:SH_META_W]
      };
    end

    for (view = 0; view < SIDES; view = view + 1) begin : g_view_out
      assign {
        sh_rec_rd_ded[view],
        sh_rec_rd_sec[view],
        sh_rec_rd_meta[view*SH_META_W+:SH_META_W],
        sh_rec_rd_mask[view*KEY_BITS+:KEY_BITS],
        sh_rec_rd_value[view*KEY_BITS+:KEY_BITS]
      } = eng_view_out[view*ENG_VIEW_W+:ENG_VIEW_W];
      assign {
        mt_rd_raw_meta[view*META_CW+:META_CW],
        mt_rd_raw_key[view*SH_KEY_W+:SH_KEY_W],
        mt_rd_free[view],
        mt_rd_mded[view],
        mt_rd_meta[view*SH_META_W+:SH_META_W]
      } = mt_view_out[view*MT_VIEW_W+:MT_VIEW_W];
    end
  endgenerate

  dw_sh_view #(
      .WIDTH(ENG_VIEW_W)
  ) u_eng_view (
      .clk    (clk),
      .rst_n  (rst_n),
      .vw_ret (pt_eng_ret),
      .vw_data(eng_view_in),
      .vw_out (eng_view_out)
  );

  dw_sh_view #(
      .WIDTH(MT_VIEW_W)
  ) u_mt_view (
      .clk    (clk),
      .rst_n  (rst_n),
      .vw_ret (pt_mt_ret),
      .vw_data(mt_view_in),
      .vw_out (mt_view_out)
  );

  assign sh_sr_rd_value = rec_rd_value;
  assign sh_sr_rd_mask  = rec_rd_mask;
  assign sh_sr_rd_meta  = rec_rd_meta;
  assign sh_sr_rd_ded   = rec_rd_ded;
  assign sh_sr_rd_free  = rec_rd_free;

  // A lost record holds no valid rule when its meta word reads clean with
  // any other state, or, with the meta word lost too, when the occupancy
  // bits of its position and of the even row of its pair are clear and
  // their words clean. The even row is asked too because the odd row of a
  // wide pair keeps no occupancy bit.
  genvar fbank;
  genvar frec;
  generate
    for (fbank = 0; fbank < BANKS; fbank = fbank + 1) begin : g_free
      wire [ SH_PDEPTH-1:0] occ_free;
      wire [SH_PADDR_W-1:0] free_addr;

      for (frec = 0; frec < SH_PDEPTH; frec = frec + 1) begin : g_rec
        localparam integer FROW = fbank + BANKS * (frec / SLOTS);
        localparam integer FPOS = FROW * SLOTS + frec % SLOTS;
        localparam integer FEVEN = (FROW - FROW % 2) * SLOTS + frec % SLOTS;
        assign occ_free[frec] = ~sh_occ_bits[FPOS] & ~sh_occ_bits[FEVEN] &
            ~sh_occ_ded[FPOS/VAL_DATA_W] & ~sh_occ_ded[FEVEN/VAL_DATA_W];
      end

      assign free_addr = sh_paddr(rec_rd_addr[fbank*SH_ADDR_W+:SH_ADDR_W]);

      always @(*) begin
        if (!rec_rd_mded[fbank])
          rec_rd_free[fbank] = (rec_rd_meta[fbank*SH_META_W+SH_STATE_LSB+:SH_STATE_W] != SH_VALID);
        else rec_rd_free[fbank] = occ_free[free_addr];
      end
    end
  endgenerate

  wire mt_map_req;
  wire mt_map_we;
  wire mt_map_raw_we;
  wire [RID_W-1:0] mt_map_rid;
  wire [RM_DATA_W-1:0] mt_map_data;
  wire [MAP_W-1:0] mt_map_raw;
  wire map_mt_gnt;
  wire map_mt_rd_valid;
  wire [MAP_W-1:0] map_rd_raw;
  wire map_ev_valid;
  wire map_ev_ded;
  wire [RID_W-1:0] map_ev_rid;
  wire [RM_CHK_W-1:0] map_ev_syndrome;
  wire map_ev_drop;
  wire map_wr_any;
  wire [RID_W-1:0] map_wr_rid;
  wire map_eng_rd_valid;
  wire [RM_DATA_W-1:0] map_eng_rd_data;
  wire map_eng_rd_sec;
  wire map_eng_rd_ded;

  dw_sh_map u_map (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_en        (sh_init_en),
      .init_rid       (sh_init_count_q[RID_W-1:0]),
      .map_en         (ue_sh_map_en),
      .map_we         (ue_sh_map_we),
      .map_rid        (ue_sh_map_rid),
      .map_wr_data    (ue_sh_map_data),
      .map_rd_valid   (map_eng_rd_valid),
      .map_rd_data    (map_eng_rd_data),
      .map_rd_sec     (map_eng_rd_sec),
      .map_rd_ded     (map_eng_rd_ded),
      .mt_map_req     (mt_map_req),
      .mt_map_we      (mt_map_we),
      .mt_map_raw_we  (mt_map_raw_we),
      .mt_map_rid     (mt_map_rid),
      .mt_map_data    (mt_map_data),
      .mt_map_raw     (mt_map_raw),
      .map_mt_gnt     (map_mt_gnt),
      .map_mt_rd_valid(map_mt_rd_valid),
      .map_rd_raw     (map_rd_raw),
      .map_ev_valid   (map_ev_valid),
      .map_ev_ded     (map_ev_ded),
      .map_ev_rid     (map_ev_rid),
      .map_ev_syndrome(map_ev_syndrome),
      .map_ev_drop    (map_ev_drop),
      .map_wr_any     (map_wr_any),
      .map_wr_rid     (map_wr_rid)
  );

  wire pi_fx_en;
  wire [POS_W-1:0] pi_fx_pos;
  wire [PRIO_W-1:0] pi_fx_prio;
  wire pi_inj_en;
  wire [POS_W-1:0] pi_inj_pos;
  wire [PI_W-1:0] pi_inj_flip;
  wire [POS_W-1:0] pi_sc_pos;
  wire [PRIO_W-1:0] pi_sc_prio;
  wire pi_sc_sec;
  wire pi_sc_ded;
  wire [PI_CHK_W-1:0] pi_sc_syndrome;
  wire [SLOTS*PI_CHK_W-1:0] pi_row_syndrome;
  wire pb_fx_en;
  wire [ROW_W-1:0] pb_fx_row;
  wire [PRIO_W-1:0] pb_fx_high;
  wire [PRIO_W-1:0] pb_fx_low;
  wire pb_inj_en;
  wire [ROW_W-1:0] pb_inj_row;
  wire [PB_W-1:0] pb_inj_flip;
  wire [ROWS-1:0] pb_wb;
  wire [ROWS-1:0] pb_wb_take;
  wire [ROWS*PB_CHK_W-1:0] pb_syndrome;
  wire [ROWS-1:0] pb_raw_ded;
  reg [ROWS-1:0] pb_unk_q;

  dw_sh_prio u_prio (
      .clk            (clk),
      .rst_n          (rst_n),
      .pi_wr_en       (ue_sh_pi_wr_en),
      .pi_wr_pos      (ue_sh_pi_wr_pos),
      .pi_wr_prio     (ue_sh_pi_wr_prio),
      .pi_ld_en       (hd_ld_en),
      .pi_ld_row      (hd_ld_row),
      .pi_row_prio    (sh_pi_row_prio),
      .pi_row_sec     (sh_pi_row_sec),
      .pi_row_ded     (sh_pi_row_ded),
      .pb_wr_en       (ue_sh_pb_wr_en),
      .pb_wr_row      (ue_sh_pb_wr_row),
      .pb_wr_high     (ue_sh_pb_wr_high),
      .pb_wr_low      (ue_sh_pb_wr_low),
      .pb_high        (sh_pb_high),
      .pb_low         (sh_pb_low),
      .pb_sec         (sh_pb_sec),
      .pb_ded         (pb_raw_ded),
      .pi_fx_en       (pi_fx_en),
      .pi_fx_pos      (pi_fx_pos),
      .pi_fx_prio     (pi_fx_prio),
      .pi_inj_en      (pi_inj_en),
      .pi_inj_pos     (pi_inj_pos),
      .pi_inj_flip    (pi_inj_flip),
      .pi_sc_pos      (pi_sc_pos),
      .pi_sc_prio     (pi_sc_prio),
      .pi_sc_sec      (pi_sc_sec),
      .pi_sc_ded      (pi_sc_ded),
      .pi_sc_syndrome (pi_sc_syndrome),
      .pi_row_syndrome(pi_row_syndrome),
      .pb_fx_en       (pb_fx_en),
      .pb_fx_row      (pb_fx_row),
      .pb_fx_high     (pb_fx_high),
      .pb_fx_low      (pb_fx_low),
      .pb_inj_en      (pb_inj_en),
      .pb_inj_row     (pb_inj_row),
      .pb_inj_flip    (pb_inj_flip),
      .pb_wb          (pb_wb),
      .pb_wb_take     (pb_wb_take),
      .pb_syndrome    (pb_syndrome)
  );

  // Unknown row bounds
  // A bound the engine writes as unknown reads as damaged until it is
  // written again, by the engine or by a rebuild. It is no error, so the
  // reports and write-backs see only the stored word.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_unk_q <= {ROWS{1'b0}};
    end else begin
      if (pb_fx_en) pb_unk_q[pb_fx_row] <= 1'b0;
      if (ue_sh_pb_wr_en) pb_unk_q[ue_sh_pb_wr_row] <= ue_sh_pb_wr_unk;
    end
  end

  assign sh_pb_ded = pb_raw_ded | pb_unk_q;

  wire occ_fx_en;
  wire [OCC_WORD_W-1:0] occ_fx_word;
  wire [VAL_DATA_W-1:0] occ_fx_data;
  wire occ_inj_en;
  wire [OCC_WORD_W-1:0] occ_inj_word;
  wire [OCC_W-1:0] occ_inj_flip;
  wire [OCC_WORDS-1:0] occ_wb;
  wire [OCC_WORDS-1:0] occ_wb_take;
  wire [OCC_WORDS*VAL_CHK_W-1:0] occ_syndrome;

  dw_sh_occ u_occ (
      .clk         (clk),
      .rst_n       (rst_n),
      .occ_wr_en   (ue_sh_occ_wr_en),
      .occ_wr_pos  (ue_sh_occ_wr_pos),
      .occ_wr_value(ue_sh_occ_wr_value),
      .occ_bits    (sh_occ_bits),
      .occ_sec     (sh_occ_sec),
      .occ_ded     (sh_occ_ded),
      .occ_fx_en   (occ_fx_en),
      .occ_fx_word (occ_fx_word),
      .occ_fx_data (occ_fx_data),
      .occ_inj_en  (occ_inj_en),
      .occ_inj_word(occ_inj_word),
      .occ_inj_flip(occ_inj_flip),
      .occ_wb      (occ_wb),
      .occ_wb_take (occ_wb_take),
      .occ_syndrome(occ_syndrome)
  );

  // ==========================================================================
  // Scrub, rebuild, injection and error reports
  // ==========================================================================

  wire [ROWS-1:0] pb_new;
  wire [OCC_WORDS-1:0] occ_new;
  wire pi_ev_valid;
  wire pi_ev_ded;
  wire [POS_W-1:0] pi_ev_pos;
  wire [PI_CHK_W-1:0] pi_ev_syndrome;
  wire [ROWS-1:0] pb_take;
  wire [OCC_WORDS-1:0] occ_take;
  wire [ROWS-1:0] row_fall;
  wire [OCC_WORDS-1:0] occ_fall;
  wire [ROWS-1:0] pb_wait;
  wire [OCC_WORDS-1:0] occ_wait;
  wire fs_pi_fail;
  wire [POS_W-1:0] fs_pi_fail_pos;
  wire fs_place_busy;
  wire ld_ded_found;
  wire pi_ev_take;

  dw_sh_mnt u_mnt (
      .clk               (clk),
      .rst_n             (rst_n),
      .mt_active         (sh_init_done),
      .sr_sh_scrub_go    (sr_sh_scrub_go),
      .sh_scrub_done     (sh_scrub_done),
      .sr_sh_inj_go      (sr_sh_inj_go),
      .sr_sh_inj_table   (sr_sh_inj_table),
      .sr_sh_inj_addr    (sr_sh_inj_addr),
      .sr_sh_inj_bit0    (sr_sh_inj_bit0),
      .sr_sh_inj_bit1    (sr_sh_inj_bit1),
      .sr_sh_inj_two     (sr_sh_inj_two),
      .sh_inj_done       (sh_inj_done),
      .mt_req            (mt_req),
      .mt_raw_we         (mt_raw_we),
      .mt_addr           (mt_addr),
      .mt_raw_key        (mt_raw_key),
      .mt_raw_meta       (mt_raw_meta),
      .pt_mt_gnt         (pt_mt_gnt),
      .pt_mt_rd_valid    (pt_mt_rd_valid),
      .pt_wr             (pt_wr),
      .pt_addr           (pt_addr),
      .rec_rd_meta       (mt_rd_meta),
      .rec_rd_mded       (mt_rd_mded),
      .rec_rd_free       (mt_rd_free),
      .mt_rd_mark        (mt_rd_mark),
      .rec_rd_raw_key    (mt_rd_raw_key),
      .rec_rd_raw_meta   (mt_rd_raw_meta),
      .mt_map_req        (mt_map_req),
      .mt_map_we         (mt_map_we),
      .mt_map_raw_we     (mt_map_raw_we),
      .mt_map_rid        (mt_map_rid),
      .mt_map_data       (mt_map_data),
      .mt_map_raw        (mt_map_raw),
      .map_mt_gnt        (map_mt_gnt),
      .map_mt_rd_valid   (map_mt_rd_valid),
      .map_rd_raw        (map_rd_raw),
      .map_rd_data       (map_eng_rd_data),
      .map_rd_ded        (map_eng_rd_ded),
      .map_ev_valid      (map_ev_valid),
      .map_ev_ded        (map_ev_ded),
      .map_ev_rid        (map_ev_rid),
      .map_wr_any        (map_wr_any),
      .map_wr_rid        (map_wr_rid),
      .ue_sh_map_en      (ue_sh_map_en),
      .ue_sh_map_we      (ue_sh_map_we),
      .ue_sh_map_rid     (ue_sh_map_rid),
      .pi_fx_en          (pi_fx_en),
      .pi_fx_pos         (pi_fx_pos),
      .pi_fx_prio        (pi_fx_prio),
      .pi_inj_en         (pi_inj_en),
      .pi_inj_pos        (pi_inj_pos),
      .pi_inj_flip       (pi_inj_flip),
      .pi_sc_pos         (pi_sc_pos),
      .pi_sc_prio        (pi_sc_prio),
      .pi_sc_sec         (pi_sc_sec),
      .pi_sc_ded         (pi_sc_ded),
      .pi_sc_syndrome    (pi_sc_syndrome),
      .ue_sh_pi_ld_en    (hd_ld_en),
      .ue_sh_pi_ld_row   (hd_ld_row),
      .pi_row_prio       (sh_pi_row_prio),
      .pi_row_sec        (sh_pi_row_sec),
      .pi_row_ded        (sh_pi_row_ded),
      .pi_row_syndrome   (pi_row_syndrome),
      .ue_sh_pi_wr_en    (ue_sh_pi_wr_en),
      .ue_sh_pi_wr_pos   (ue_sh_pi_wr_pos),
      .pb_fx_en          (pb_fx_en),
      .pb_fx_row         (pb_fx_row),
      .pb_fx_high        (pb_fx_high),
      .pb_fx_low         (pb_fx_low),
      .pb_inj_en         (pb_inj_en),
      .pb_inj_row        (pb_inj_row),
      .pb_inj_flip       (pb_inj_flip),
      .pb_ded            (pb_raw_ded),
      .pb_unk            (pb_unk_q),
      .ue_sh_pb_wr_en    (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row   (ue_sh_pb_wr_row),
      .occ_fx_en         (occ_fx_en),
      .occ_fx_word       (occ_fx_word),
      .occ_fx_data       (occ_fx_data),
      .occ_inj_en        (occ_inj_en),
      .occ_inj_word      (occ_inj_word),
      .occ_inj_flip      (occ_inj_flip),
      .occ_ded           (sh_occ_ded),
      .ue_sh_occ_wr_en   (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos  (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value(ue_sh_occ_wr_value),
      .pb_new            (pb_new),
      .occ_new           (occ_new),
      .pb_take           (pb_take),
      .occ_take          (occ_take),
      .row_fall          (row_fall),
      .occ_fall          (occ_fall),
      .pb_wait           (pb_wait),
      .occ_wait          (occ_wait),
      .fs_pi_fail        (fs_pi_fail),
      .fs_pi_fail_pos    (fs_pi_fail_pos),
      .fs_place_busy     (fs_place_busy),
      .ld_mask           (hd_ld_mask),
      .ld_ded_found      (ld_ded_found),
      .pi_ev_take        (pi_ev_take),
      .pi_ev_valid       (pi_ev_valid),
      .pi_ev_ded         (pi_ev_ded),
      .pi_ev_pos         (pi_ev_pos),
      .pi_ev_syndrome    (pi_ev_syndrome),
      .ms_req            (ms_req),
      .ms_addr           (ms_addr),
      .ms_gnt            (ms_gnt),
      .ms_ret            (ms_ret),
      .ms_meta           (rec_rd_meta),
      .ms_ded            (rec_rd_ded),
      .hd_map_rid        (hd_map_rid),
      .hd_map_want       (hd_map_want),
      .fs_map_pend       (fs_map_pend),
      .fs_map_wr         (fs_map_wr),
      .fs_map_wr_rid     (fs_map_wr_rid),
      .fs_map_wr_data    (fs_map_wr_data)
  );

  dw_sh_evt u_evt (
      .clk            (clk),
      .rst_n          (rst_n),
      .mt_active      (sh_init_done),
      .rec_rd_addr    (rec_rd_addr),
      .rec_ev_valid   (rec_ev_valid & ~pt_wb_hold),
      .rec_ev_ded     (rec_ev_ded),
      .rec_ev_word    (rec_ev_word),
      .rec_ev_syndrome(rec_ev_syndrome),
      .map_ev_valid   (map_ev_valid),
      .map_ev_ded     (map_ev_ded),
      .map_ev_rid     (map_ev_rid),
      .map_ev_syndrome(map_ev_syndrome),
      .pi_ev_valid    (pi_ev_valid),
      .pi_ev_ded      (pi_ev_ded),
      .pi_ev_pos      (pi_ev_pos),
      .pi_ev_syndrome (pi_ev_syndrome),
      .pb_wb          (pb_wb),
      .pb_new         (pb_new),
      .pb_syndrome    (pb_syndrome),
      .occ_wb         (occ_wb),
      .occ_new        (occ_new),
      .occ_syndrome   (occ_syndrome),
      .sh_err_valid   (sh_err_valid),
      .sh_err_ded     (sh_err_ded),
      .sh_err_table   (sh_err_table),
      .sh_err_syndrome(sh_err_syndrome),
      .sh_err_addr    (sh_err_addr),
      .sh_err_ready   (sh_err_ready),
      .sh_shadow_lost (sh_shadow_lost),
      .rec_ev_drop    (evt_rec_drop),
      .map_ev_drop    (map_ev_drop),
      .pi_ev_take     (pi_ev_take),
      .pb_take        (pb_take),
      .occ_take       (occ_take),
      .pb_wb_take     (pb_wb_take),
      .occ_wb_take    (occ_wb_take)
  );

  // ==========================================================================
  // Placement hold
  // ==========================================================================

  dw_sh_hold u_hold (
      .clk            (clk),
      .rst_n          (rst_n),
      .map_rd_valid   (map_eng_rd_valid),
      .map_rd_data    (map_eng_rd_data),
      .map_rd_sec     (map_eng_rd_sec),
      .map_rd_ded     (map_eng_rd_ded),
      .sh_map_rd_valid(sh_map_rd_valid),
      .sh_map_rd_data (sh_map_rd_data),
      .sh_map_rd_sec  (sh_map_rd_sec),
      .sh_map_rd_ded  (sh_map_rd_ded),
      .ue_sh_pi_ld_en (ue_sh_pi_ld_en),
      .ue_sh_pi_ld_row(ue_sh_pi_ld_row),
      .hd_ld_en       (hd_ld_en),
      .hd_ld_row      (hd_ld_row),
      .hd_ld_mask     (hd_ld_mask),
      .ld_ded_found   (ld_ded_found),
      .pi_row_ded     (sh_pi_row_ded),
      .ue_hold_req    (ue_sh_hold_req),
      .hd_hold_done   (sh_hold_done),
      .hd_pi_err      (sh_pi_row_err),
      .hd_pb_err      (sh_pb_err),
      .hd_occ_err     (sh_occ_err),
      .fs_place_busy  (fs_place_busy),
      .pb_ded         (sh_pb_ded),
      .occ_ded        (sh_occ_ded),
      .rec_lost       (rec_lost),
      .rec_lost_fall  (rec_lost_fall),
      .row_fall       (row_fall),
      .occ_fall       (occ_fall),
      .pb_wait        (pb_wait),
      .occ_wait       (occ_wait),
      .fs_pi_fail     (fs_pi_fail),
      .fs_pi_fail_pos (fs_pi_fail_pos),
      .ue_sh_pi_wr_en (ue_sh_pi_wr_en),
      .ue_sh_pi_wr_pos(ue_sh_pi_wr_pos),
      .occ_fx_en      (occ_fx_en),
      .hd_busy        (hd_busy),
      .map_rd_rid     (map_ev_rid),
      .hd_map_rid     (hd_map_rid),
      .fs_map_pend    (fs_map_pend),
      .fs_map_wr      (fs_map_wr),
      .fs_map_wr_rid  (fs_map_wr_rid),
      .fs_map_wr_data (fs_map_wr_data),
      .hd_map_want    (hd_map_want),
      .ue_sh_map_en   (ue_sh_map_en),
      .ue_sh_map_we   (ue_sh_map_we),
      .ue_sh_map_rid  (ue_sh_map_rid),
      .ue_sh_map_data (ue_sh_map_data)
  );

endmodule
