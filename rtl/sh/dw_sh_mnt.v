// ============================================================================
// dw_sh_mnt.v: shadow-side scrub, rebuild and injection
// ============================================================================

module dw_sh_mnt (
    clk,
    rst_n,
    mt_active,
    sr_sh_scrub_go,
    sh_scrub_done,
    sr_sh_inj_go,
    sr_sh_inj_table,
    sr_sh_inj_addr,
    sr_sh_inj_bit0,
    sr_sh_inj_bit1,
    sr_sh_inj_two,
    sh_inj_done,
    mt_req,
    mt_raw_we,
    mt_addr,
    mt_raw_key,
    mt_raw_meta,
    pt_mt_gnt,
    pt_mt_rd_valid,
    pt_wr,
    pt_addr,
    rec_rd_meta,
    rec_rd_mded,
    rec_rd_free,
    mt_rd_mark,
    rec_rd_raw_key,
    rec_rd_raw_meta,
    mt_map_req,
    mt_map_we,
    mt_map_raw_we,
    mt_map_rid,
    mt_map_data,
    mt_map_raw,
    map_mt_gnt,
    map_mt_rd_valid,
    map_rd_raw,
    map_rd_data,
    map_rd_ded,
    map_ev_valid,
    map_ev_ded,
    map_ev_rid,
    map_wr_any,
    map_wr_rid,
    ue_sh_map_en,
    ue_sh_map_we,
    ue_sh_map_rid,
    pi_fx_en,
    pi_fx_pos,
    pi_fx_prio,
    pi_inj_en,
    pi_inj_pos,
    pi_inj_flip,
    pi_sc_pos,
    pi_sc_prio,
    pi_sc_sec,
    pi_sc_ded,
    pi_sc_syndrome,
    ue_sh_pi_ld_en,
    ue_sh_pi_ld_row,
    pi_row_prio,
    pi_row_sec,
    pi_row_ded,
    pi_row_syndrome,
    ue_sh_pi_wr_en,
    ue_sh_pi_wr_pos,
    pb_fx_en,
    pb_fx_row,
    pb_fx_high,
    pb_fx_low,
    pb_inj_en,
    pb_inj_row,
    pb_inj_flip,
    pb_ded,
    pb_unk,
    ue_sh_pb_wr_en,
    ue_sh_pb_wr_row,
    occ_fx_en,
    occ_fx_word,
    occ_fx_data,
    occ_inj_en,
    occ_inj_word,
    occ_inj_flip,
    occ_ded,
    ue_sh_occ_wr_en,
    ue_sh_occ_wr_pos,
    ue_sh_occ_wr_value,
    pb_new,
    occ_new,
    pb_take,
    occ_take,
    row_fall,
    occ_fall,
    pb_wait,
    occ_wait,
    fs_pi_fail,
    fs_pi_fail_pos,
    fs_place_busy,
    ld_mask,
    ld_ded_found,
    pi_ev_take,
    pi_ev_valid,
    pi_ev_ded,
    pi_ev_pos,
    pi_ev_syndrome,
    ms_req,
    ms_addr,
    ms_gnt,
    ms_ret,
    ms_meta,
    ms_ded,
    hd_map_rid,
    hd_map_want,
    fs_map_pend,
    fs_map_wr,
    fs_map_wr_rid,
    fs_map_wr_data
);

  `include "dw_acl_defs.vh"

  localparam integer BANKS = 2;
  localparam integer META_CW = SH_META_W + SH_META_CHK_W;
  localparam integer MAP_W = RM_DATA_W + RM_CHK_W;
  localparam integer PI_W = PRIO_W + PI_CHK_W;
  localparam integer PB_CHK_W = dw_chk_w(2 * PRIO_W);
  localparam integer PB_W = 2 * PRIO_W + PB_CHK_W;
  localparam integer OCC_WORDS = POSITIONS / VAL_DATA_W;
  localparam integer OCC_WORD_W = (OCC_WORDS > 1) ? $clog2(OCC_WORDS) : 1;
  localparam integer OCC_W = VAL_DATA_W + VAL_CHK_W;
  localparam integer INJ_BIT_W = 16;
  localparam integer DEPTH_W = SH_ADDR_W + 1;
  localparam [DEPTH_W-1:0] DEPTH_END = SH_BANK_DEPTH[DEPTH_W-1:0];
  localparam [RID_W:0] RID_END = RULE_IDS[RID_W:0];
  localparam [POS_W:0] POS_END = POSITIONS[POS_W:0];

  // Owner of a maintenance read in flight
  localparam [1:0] MO_NONE = 2'd0;
  localparam [1:0] MO_FIX = 2'd1;
  localparam [1:0] MO_SCRUB = 2'd2;
  localparam [1:0] MO_INJ = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire mt_active;

  input wire sr_sh_scrub_go;
  output reg sh_scrub_done;
  input wire sr_sh_inj_go;
  input wire [ERR_TABLE_W-1:0] sr_sh_inj_table;
  input wire [LOG_ADDR_W-1:0] sr_sh_inj_addr;
  input wire [INJ_BIT_W-1:0] sr_sh_inj_bit0;
  input wire [INJ_BIT_W-1:0] sr_sh_inj_bit1;
  input wire sr_sh_inj_two;
  output wire sh_inj_done;

  output reg [BANKS-1:0] mt_req;
  output reg [BANKS-1:0] mt_raw_we;
  output reg [BANKS*SH_ADDR_W-1:0] mt_addr;
  output wire [BANKS*SH_KEY_W-1:0] mt_raw_key;
  output wire [BANKS*META_CW-1:0] mt_raw_meta;
  input wire [BANKS-1:0] pt_mt_gnt;
  input wire [BANKS-1:0] pt_mt_rd_valid;
  input wire [SH_PBANKS-1:0] pt_wr;
  input wire [SH_PBANKS*SH_ADDR_W-1:0] pt_addr;
  input wire [BANKS*SH_META_W-1:0] rec_rd_meta;
  input wire [BANKS-1:0] rec_rd_mded;
  input wire [BANKS-1:0] rec_rd_free;
  output wire [BANKS-1:0] mt_rd_mark;
  input wire [BANKS*SH_KEY_W-1:0] rec_rd_raw_key;
  input wire [BANKS*META_CW-1:0] rec_rd_raw_meta;

  output reg mt_map_req;
  output reg mt_map_we;
  output reg mt_map_raw_we;
  output reg [RID_W-1:0] mt_map_rid;
  output reg [RM_DATA_W-1:0] mt_map_data;
  output wire [MAP_W-1:0] mt_map_raw;
  input wire map_mt_gnt;
  input wire map_mt_rd_valid;
  input wire [MAP_W-1:0] map_rd_raw;
  input wire [RM_DATA_W-1:0] map_rd_data;
  input wire map_rd_ded;
  input wire map_ev_valid;
  input wire map_ev_ded;
  input wire [RID_W-1:0] map_ev_rid;
  input wire map_wr_any;
  input wire [RID_W-1:0] map_wr_rid;
  input wire ue_sh_map_en;
  input wire ue_sh_map_we;
  input wire [RID_W-1:0] ue_sh_map_rid;

  output reg pi_fx_en;
  output reg [POS_W-1:0] pi_fx_pos;
  output reg [PRIO_W-1:0] pi_fx_prio;
  output wire pi_inj_en;
  output wire [POS_W-1:0] pi_inj_pos;
  output wire [PI_W-1:0] pi_inj_flip;
  output wire [POS_W-1:0] pi_sc_pos;
  input wire [PRIO_W-1:0] pi_sc_prio;
  input wire pi_sc_sec;
  input wire pi_sc_ded;
  input wire [PI_CHK_W-1:0] pi_sc_syndrome;
  input wire ue_sh_pi_ld_en;
  input wire [ROW_W-1:0] ue_sh_pi_ld_row;
  input wire [SLOTS*PRIO_W-1:0] pi_row_prio;
  input wire [SLOTS-1:0] pi_row_sec;
  input wire [SLOTS-1:0] pi_row_ded;
  input wire [SLOTS*PI_CHK_W-1:0] pi_row_syndrome;
  input wire ue_sh_pi_wr_en;
  input wire [POS_W-1:0] ue_sh_pi_wr_pos;

  output wire pb_fx_en;
  output wire [ROW_W-1:0] pb_fx_row;
  output wire [PRIO_W-1:0] pb_fx_high;
  output wire [PRIO_W-1:0] pb_fx_low;
  output wire pb_inj_en;
  output wire [ROW_W-1:0] pb_inj_row;
  output wire [PB_W-1:0] pb_inj_flip;
  input wire [ROWS-1:0] pb_ded;
  input wire [ROWS-1:0] pb_unk;
  input wire ue_sh_pb_wr_en;
  input wire [ROW_W-1:0] ue_sh_pb_wr_row;

  output wire occ_fx_en;
  output wire [OCC_WORD_W-1:0] occ_fx_word;
  output wire [VAL_DATA_W-1:0] occ_fx_data;
  output wire occ_inj_en;
  output wire [OCC_WORD_W-1:0] occ_inj_word;
  output wire [OCC_W-1:0] occ_inj_flip;
  input wire [OCC_WORDS-1:0] occ_ded;
  input wire ue_sh_occ_wr_en;
  // Only the word index of an occupancy write is needed
  /* verilator lint_save */
  input wire [POS_W-1:0] ue_sh_occ_wr_pos;
  /* verilator lint_restore */
  input wire ue_sh_occ_wr_value;

  output wire [ROWS-1:0] pb_new;
  output wire [OCC_WORDS-1:0] occ_new;
  input wire [ROWS-1:0] pb_take;
  input wire [OCC_WORDS-1:0] occ_take;
  input wire [ROWS-1:0] row_fall;
  input wire [OCC_WORDS-1:0] occ_fall;
  output wire [ROWS-1:0] pb_wait;
  output wire [OCC_WORDS-1:0] occ_wait;
  output wire fs_pi_fail;
  output wire [POS_W-1:0] fs_pi_fail_pos;
  output wire fs_place_busy;
  input wire [SLOTS-1:0] ld_mask;
  output wire ld_ded_found;
  input wire pi_ev_take;
  output reg pi_ev_valid;
  output reg pi_ev_ded;
  output reg [POS_W-1:0] pi_ev_pos;
  output reg [PI_CHK_W-1:0] pi_ev_syndrome;

  output wire [SH_PBANKS-1:0] ms_req;
  output wire [SH_PBANKS*SH_ADDR_W-1:0] ms_addr;
  input wire [SH_PBANKS-1:0] ms_gnt;
  input wire [SH_PBANKS-1:0] ms_ret;
  input wire [SH_PBANKS*SH_META_W-1:0] ms_meta;
  input wire [SH_PBANKS-1:0] ms_ded;
  input wire [RID_W-1:0] hd_map_rid;
  input wire hd_map_want;
  output wire fs_map_pend;
  output wire fs_map_wr;
  output wire [RID_W-1:0] fs_map_wr_rid;
  output wire [RM_DATA_W-1:0] fs_map_wr_data;

  integer b;

  // Scrub walk
  reg sc_on_q;
  reg [DEPTH_W-1:0] sc_rec_q[0:BANKS-1];
  reg [RID_W:0] sc_map_q;
  reg [POS_W:0] sc_pi_q;
  reg [BANKS-1:0] sc_req;
  wire sc_map_req;
  wire sc_pi_go;
  wire sc_end;

  // Port grants and read owners
  reg [2*BANKS-1:0] mo_s0;
  reg [BANKS-1:0] fs_gnt;
  reg [BANKS-1:0] sc_gnt;
  reg ij_rec_gnt;
  reg fs_map_gnt;
  reg sw_map_gnt;
  reg sc_map_gnt;
  reg ij_map_gnt;
  reg [BANKS-1:0] sel_fs;
  reg [BANKS-1:0] sel_sc;
  reg [BANKS-1:0] sel_ij;
  reg sel_fs_map;
  reg sel_sw_map;
  reg sel_sc_map;
  reg sel_ij_map;
  reg [2*BANKS-1:0] mo_s1_q;
  reg [2*BANKS-1:0] mo_s2_q;

  // ==========================================================================
  // Priority index row loads and scrub reads
  // ==========================================================================

  localparam integer LD_DATA_W = PI_CHK_W + PRIO_W;

  reg pi_wr_d1_q;
  reg [POS_W-1:0] pi_wr_pos_d1_q;
  reg pi_ld_q;
  reg [ROW_W-1:0] pi_ld_row_q;
  reg sc_pi_v_q;
  reg [POS_W-1:0] sc_pi_pos_q;
  reg [PRIO_W-1:0] sc_pi_prio_q;
  reg sc_pi_sec_q;
  reg sc_pi_ded_q;
  reg [PI_CHK_W-1:0] sc_pi_syn_q;

  // Loaded row, first stage: the lowest corrected and the lowest damaged
  // entry. The choice is registered before it reaches the report queue and
  // the rebuild queue, because the row decoders and the pick take a cycle.
  wire [SLOTS*LD_DATA_W-1:0] ld_row_data;
  wire [SLOTS-1:0] ld_ded_flags;
  wire ld_sec_hit;
  wire ld_ded_hit;
  wire [SLOT_W-1:0] ld_sec_index;
  wire [SLOT_W-1:0] ld_ded_index;
  wire [LD_DATA_W-1:0] ld_sec_word;
  // Only the syndrome of a damaged entry is reported
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LD_DATA_W-1:0] ld_ded_word;
  /* verilator lint_restore */
  wire ld_sec_written;

  genvar ld_slot;
  generate
    for (ld_slot = 0; ld_slot < SLOTS; ld_slot = ld_slot + 1) begin : g_ld_data
      assign ld_row_data[ld_slot*LD_DATA_W+:LD_DATA_W] = {
        pi_row_syndrome[ld_slot*PI_CHK_W+:PI_CHK_W], pi_row_prio[ld_slot*PRIO_W+:PRIO_W]
      };
    end
  endgenerate

  assign ld_ded_flags = pi_row_ded & ~ld_mask;

  dw_sh_first #(
      .WIDTH (SLOTS),
      .DATA_W(LD_DATA_W)
  ) u_ld_sec_first (
      .fs_flags(pi_row_sec),
      .fs_data (ld_row_data),
      .fs_any  (ld_sec_hit),
      .fs_index(ld_sec_index),
      .fs_word (ld_sec_word)
  );

  dw_sh_first #(
      .WIDTH (SLOTS),
      .DATA_W(LD_DATA_W)
  ) u_ld_ded_first (
      .fs_flags(ld_ded_flags),
      .fs_data (ld_row_data),
      .fs_any  (ld_ded_hit),
      .fs_index(ld_ded_index),
      .fs_word (ld_ded_word)
  );

  // Loaded row, second stage
  reg ld_sec_any_q;
  reg ld_ded_any_q;
  reg ld_sec_stale_q;
  reg [ROW_W-1:0] ld_row_q;
  reg [SLOT_W-1:0] ld_sec_slot_q;
  reg [SLOT_W-1:0] ld_ded_slot_q;
  reg [PI_CHK_W-1:0] ld_sec_syn_q;
  reg [PI_CHK_W-1:0] ld_ded_syn_q;
  reg [PRIO_W-1:0] ld_sec_prio_q;

  // Index writes issued now and in the cycle before, which a read has not
  // yet seen: the engine's, rebuilds and write-backs, and injections
  reg pi_fx_d1_q;
  reg pi_inj_d1_q;
  reg [POS_W-1:0] pi_fx_pos_d1_q;
  reg [POS_W-1:0] pi_inj_pos_d1_q;
  wire [5:0] wr_en;
  wire [6*POS_W-1:0] wr_pos;

  assign wr_en = {ue_sh_pi_wr_en, pi_fx_en, pi_inj_en, pi_wr_d1_q, pi_fx_d1_q, pi_inj_d1_q};
  assign wr_pos = {
    ue_sh_pi_wr_pos, pi_fx_pos, pi_inj_pos, pi_wr_pos_d1_q, pi_fx_pos_d1_q, pi_inj_pos_d1_q
  };

  function automatic entry_written;
    input [5:0] en;
    input [6*POS_W-1:0] pos;
    input [POS_W-1:0] target;
    integer w;
    begin
      entry_written = 1'b0;
      for (w = 0; w < 6; w = w + 1) begin
        if (en[w] && (pos[w*POS_W+:POS_W] == target)) entry_written = 1'b1;
      end
    end
  endfunction

  // A write of a corrected entry in its read cycle or since makes its
  // write-back stale. A load result is registered in between, so its writes
  // are gathered over two stages.
  wire [POS_W-1:0] ld_sec_pos;
  wire [POS_W-1:0] ld_wb_pos;
  wire ld_wb_written;
  wire sc_wb_written;

  assign ld_sec_pos = {pi_ld_row_q, ld_sec_index};
  assign ld_wb_pos = {ld_row_q, ld_sec_slot_q};
  assign ld_sec_written = entry_written(wr_en, wr_pos, ld_sec_pos);
  assign ld_wb_written = entry_written(wr_en & 6'b111000, wr_pos, ld_wb_pos);
  assign sc_wb_written = entry_written(wr_en, wr_pos, sc_pi_pos_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_sec_any_q   <= 1'b0;
      ld_ded_any_q   <= 1'b0;
      ld_sec_stale_q <= 1'b0;
    end else begin
      ld_sec_any_q   <= pi_ld_q & ld_sec_hit;
      ld_ded_any_q   <= pi_ld_q & ld_ded_hit;
      ld_sec_stale_q <= ld_sec_written;
    end
  end

  always @(posedge clk) begin
    ld_row_q <= pi_ld_row_q;
    ld_sec_slot_q <= ld_sec_index;
    ld_ded_slot_q <= ld_ded_index;
    {ld_sec_syn_q, ld_sec_prio_q} <= ld_sec_word;
    ld_ded_syn_q <= ld_ded_word[PRIO_W+:PI_CHK_W];
  end

  assign ld_ded_found = ld_ded_any_q;

  // A scrub read first, else the first error of a loaded row
  always @(*) begin
    pi_ev_valid = (sc_pi_v_q & (sc_pi_sec_q | sc_pi_ded_q)) | ld_sec_any_q | ld_ded_any_q;
    if (sc_pi_v_q && (sc_pi_sec_q || sc_pi_ded_q)) begin
      pi_ev_ded = sc_pi_ded_q;
      pi_ev_pos = sc_pi_pos_q;
      pi_ev_syndrome = sc_pi_syn_q;
    end else if (ld_ded_any_q) begin
      pi_ev_ded = 1'b1;
      pi_ev_pos = {ld_row_q, ld_ded_slot_q};
      pi_ev_syndrome = ld_ded_syn_q;
    end else begin
      pi_ev_ded = 1'b0;
      pi_ev_pos = {ld_row_q, ld_sec_slot_q};
      pi_ev_syndrome = ld_sec_syn_q;
    end
  end

  always @(posedge clk) begin
    pi_ld_row_q <= ue_sh_pi_ld_row;
    pi_wr_pos_d1_q <= ue_sh_pi_wr_pos;
    pi_fx_pos_d1_q <= pi_fx_pos;
    pi_inj_pos_d1_q <= pi_inj_pos;
    sc_pi_pos_q <= sc_pi_q[POS_W-1:0];
    sc_pi_prio_q <= pi_sc_prio;
    sc_pi_sec_q <= pi_sc_sec;
    sc_pi_ded_q <= pi_sc_ded;
    sc_pi_syn_q <= pi_sc_syndrome;
  end

  // ==========================================================================
  // Placement word rebuild
  // ==========================================================================

  wire [BANKS-1:0] fs_req;
  wire [BANKS*SH_ADDR_W-1:0] fs_addr;
  wire [BANKS-1:0] fs_rd_valid;
  wire [BANKS-1:0] fs_bank_busy;
  wire fs_map_req;
  wire [RID_W-1:0] fs_map_rid;
  wire [RM_DATA_W-1:0] fs_map_data;
  wire fs_pi_wr;
  wire [POS_W-1:0] fs_pi_pos;
  wire [PRIO_W-1:0] fs_pi_prio;
  wire sw_map_req;
  wire [RID_W-1:0] sw_map_rid;

  assign fs_pi_fail_pos = fs_pi_pos;

  dw_sh_fix u_fix (
      .clk               (clk),
      .rst_n             (rst_n),
      .mt_active         (mt_active),
      .pb_ded            (pb_ded),
      .pb_unk            (pb_unk),
      .occ_ded           (occ_ded),
      .pb_new            (pb_new),
      .occ_new           (occ_new),
      .pb_take           (pb_take),
      .occ_take          (occ_take),
      .row_fall          (row_fall),
      .occ_fall          (occ_fall),
      .pb_wait           (pb_wait),
      .occ_wait          (occ_wait),
      .fs_place_busy     (fs_place_busy),
      .ld_ded_any        (ld_ded_any_q),
      .ld_ded_pos        ({ld_row_q, ld_ded_slot_q}),
      .sc_ded            (sc_pi_v_q & sc_pi_ded_q),
      .sc_ded_pos        (sc_pi_pos_q),
      .map_ev_valid      (map_ev_valid),
      .map_ev_ded        (map_ev_ded),
      .map_ev_rid        (map_ev_rid),
      .ue_sh_pi_wr_en    (ue_sh_pi_wr_en),
      .ue_sh_pi_wr_pos   (ue_sh_pi_wr_pos),
      .ue_sh_pb_wr_en    (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row   (ue_sh_pb_wr_row),
      .ue_sh_map_en      (ue_sh_map_en),
      .ue_sh_map_we      (ue_sh_map_we),
      .ue_sh_map_rid     (ue_sh_map_rid),
      .ue_sh_occ_wr_en   (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos  (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value(ue_sh_occ_wr_value),
      .fs_req            (fs_req),
      .fs_addr           (fs_addr),
      .fs_gnt            (fs_gnt),
      .fs_rd_valid       (fs_rd_valid),
      .fs_bank_busy      (fs_bank_busy),
      .rec_rd_meta       (rec_rd_meta),
      .rec_rd_mded       (rec_rd_mded),
      .rec_rd_free       (rec_rd_free),
      .fs_map_req        (fs_map_req),
      .fs_map_rid        (fs_map_rid),
      .fs_map_data       (fs_map_data),
      .fs_map_gnt        (fs_map_gnt),
      .fs_pi_wr          (fs_pi_wr),
      .fs_pi_pos         (fs_pi_pos),
      .fs_pi_prio        (fs_pi_prio),
      .fs_pi_fail        (fs_pi_fail),
      .pb_fx_en          (pb_fx_en),
      .pb_fx_row         (pb_fx_row),
      .pb_fx_high        (pb_fx_high),
      .pb_fx_low         (pb_fx_low),
      .occ_fx_en         (occ_fx_en),
      .occ_fx_word       (occ_fx_word),
      .occ_fx_data       (occ_fx_data),
      .ms_req            (ms_req),
      .ms_addr           (ms_addr),
      .ms_gnt            (ms_gnt),
      .ms_ret            (ms_ret),
      .ms_meta           (ms_meta),
      .ms_ded            (ms_ded),
      .hd_map_rid        (hd_map_rid),
      .hd_map_want       (hd_map_want),
      .fs_map_pend       (fs_map_pend),
      .sw_map_req        (sw_map_req),
      .sw_map_rid        (sw_map_rid),
      .sw_map_gnt        (sw_map_gnt),
      .map_sw_valid      (map_mt_rd_valid),
      .map_sw_data       (map_rd_data),
      .map_sw_ded        (map_rd_ded)
  );

  assign fs_map_wr = fs_map_req & fs_map_gnt;
  assign fs_map_wr_rid = fs_map_rid;
  assign fs_map_wr_data = fs_map_data;

  // ==========================================================================
  // Injection
  // ==========================================================================

  wire ij_rec_own;
  wire ij_rec_rd;
  wire ij_rec_we;
  wire ij_rec_bank;
  wire [SH_ADDR_W-1:0] ij_rec_addr;
  wire [SH_KEY_W-1:0] ij_raw_key;
  wire [META_CW-1:0] ij_raw_meta;
  wire ij_rec_ret;
  wire ij_map_own;
  wire ij_map_we;
  wire ij_map_wait;
  wire [RID_W-1:0] ij_map_rid;

  dw_sh_inj u_inj (
      .clk            (clk),
      .rst_n          (rst_n),
      .sr_sh_inj_go   (sr_sh_inj_go),
      .sr_sh_inj_table(sr_sh_inj_table),
      .sr_sh_inj_addr (sr_sh_inj_addr),
      .sr_sh_inj_bit0 (sr_sh_inj_bit0),
      .sr_sh_inj_bit1 (sr_sh_inj_bit1),
      .sr_sh_inj_two  (sr_sh_inj_two),
      .sh_inj_done    (sh_inj_done),
      .ij_rec_own     (ij_rec_own),
      .ij_rec_rd      (ij_rec_rd),
      .ij_rec_we      (ij_rec_we),
      .ij_rec_bank    (ij_rec_bank),
      .ij_rec_addr    (ij_rec_addr),
      .ij_raw_key     (ij_raw_key),
      .ij_raw_meta    (ij_raw_meta),
      .ij_rec_gnt     (ij_rec_gnt),
      .ij_rec_ret     (ij_rec_ret),
      .rec_rd_raw_key (rec_rd_raw_key),
      .rec_rd_raw_meta(rec_rd_raw_meta),
      .pt_wr          (pt_wr),
      .pt_addr        (pt_addr),
      .ij_map_own     (ij_map_own),
      .ij_map_we      (ij_map_we),
      .ij_map_wait    (ij_map_wait),
      .ij_map_rid     (ij_map_rid),
      .ij_map_raw     (mt_map_raw),
      .ij_map_gnt     (ij_map_gnt),
      .map_mt_rd_valid(map_mt_rd_valid),
      .map_rd_raw     (map_rd_raw),
      .map_wr_any     (map_wr_any),
      .map_wr_rid     (map_wr_rid),
      .pi_inj_en      (pi_inj_en),
      .pi_inj_pos     (pi_inj_pos),
      .pi_inj_flip    (pi_inj_flip),
      .pb_inj_en      (pb_inj_en),
      .pb_inj_row     (pb_inj_row),
      .pb_inj_flip    (pb_inj_flip),
      .occ_inj_en     (occ_inj_en),
      .occ_inj_word   (occ_inj_word),
      .occ_inj_flip   (occ_inj_flip)
  );

  assign mt_raw_key = {BANKS{ij_raw_key}};
  assign mt_raw_meta = {BANKS{ij_raw_meta}};

  // ==========================================================================
  // Scrub
  // ==========================================================================

  assign sc_map_req = sc_on_q & (sc_map_q != RID_END);
  assign sc_pi_go = sc_on_q & (sc_pi_q != POS_END);
  assign pi_sc_pos = sc_pi_q[POS_W-1:0];
  assign sc_end = sc_on_q & (sc_rec_q[0] == DEPTH_END) & (sc_rec_q[1] == DEPTH_END) &
      (sc_map_q == RID_END) & (sc_pi_q == POS_END);

  // ==========================================================================
  // Record and map port requests
  // ==========================================================================

  always @(*) begin
    mt_req = {BANKS{1'b0}};
    mt_raw_we = {BANKS{1'b0}};
    mt_addr = fs_addr;
    sel_fs = {BANKS{1'b0}};
    sel_sc = {BANKS{1'b0}};
    sel_ij = {BANKS{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      sc_req[b] = sc_on_q & (sc_rec_q[b] != DEPTH_END);
      if (ij_rec_own && (ij_rec_bank == b[0])) begin
        mt_req[b] = ij_rec_rd | ij_rec_we;
        mt_raw_we[b] = ij_rec_we;
        mt_addr[b*SH_ADDR_W+:SH_ADDR_W] = ij_rec_addr;
        sel_ij[b] = 1'b1;
      end else if (fs_req[b]) begin
        mt_req[b] = 1'b1;
        sel_fs[b] = 1'b1;
      end else if (sc_req[b] && !fs_bank_busy[b]) begin
        mt_req[b] = 1'b1;
        mt_addr[b*SH_ADDR_W+:SH_ADDR_W] = sc_rec_q[b][SH_ADDR_W-1:0];
        sel_sc[b] = 1'b1;
      end
    end

    mt_map_req = 1'b0;
    mt_map_we = 1'b0;
    mt_map_raw_we = 1'b0;
    mt_map_rid = sc_map_q[RID_W-1:0];
    mt_map_data = fs_map_data;
    sel_fs_map = 1'b0;
    sel_sw_map = 1'b0;
    sel_sc_map = 1'b0;
    sel_ij_map = 1'b0;
    if (ij_map_own) begin
      mt_map_req = 1'b1;
      mt_map_raw_we = ij_map_we;
      mt_map_rid = ij_map_rid;
      sel_ij_map = 1'b1;
    end else if (fs_map_req) begin
      mt_map_req = 1'b1;
      mt_map_we  = 1'b1;
      mt_map_rid = fs_map_rid;
      sel_fs_map = 1'b1;
    end else if (sw_map_req && !ij_map_wait) begin
      mt_map_req = 1'b1;
      mt_map_rid = sw_map_rid;
      sel_sw_map = 1'b1;
    end else if (sc_map_req && !ij_map_wait) begin
      mt_map_req = 1'b1;
      sel_sc_map = 1'b1;
    end
  end

  // Grants of the requests above
  always @(*) begin
    fs_gnt = pt_mt_gnt & sel_fs;
    sc_gnt = pt_mt_gnt & sel_sc;
    ij_rec_gnt = |(pt_mt_gnt & sel_ij);
    fs_map_gnt = map_mt_gnt & sel_fs_map;
    sw_map_gnt = map_mt_gnt & sel_sw_map;
    sc_map_gnt = map_mt_gnt & sel_sc_map;
    ij_map_gnt = map_mt_gnt & sel_ij_map;
  end

  // Owner of each read, for its return two cycles later
  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      mo_s0[b*2+:2] = MO_NONE;
      if (fs_gnt[b]) mo_s0[b*2+:2] = MO_FIX;
      else if (sc_gnt[b]) mo_s0[b*2+:2] = MO_SCRUB;
      else if (ij_rec_gnt && (ij_rec_bank == b[0]) && ij_rec_rd) mo_s0[b*2+:2] = MO_INJ;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_s1_q <= {(2 * BANKS) {1'b0}};
      mo_s2_q <= {(2 * BANKS) {1'b0}};
    end else begin
      mo_s1_q <= mo_s0;
      mo_s2_q <= mo_s1_q;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_ret
      assign fs_rd_valid[bank] = pt_mt_rd_valid[bank] & (mo_s2_q[bank*2+:2] == MO_FIX);
    end
  endgenerate

  assign ij_rec_ret = pt_mt_rd_valid[ij_rec_bank] & (mo_s2_q[ij_rec_bank*2+:2] == MO_INJ);

  // Rebuild and scrub reads mark a lost record of a free position unknown.
  // An injection read does not, so an injection changes only the bits it
  // names.
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_mark
      assign mt_rd_mark[bank] = (mo_s2_q[bank*2+:2] == MO_FIX) | (mo_s2_q[bank*2+:2] == MO_SCRUB);
    end
  endgenerate

  // ==========================================================================
  // Scrub walk and index write-backs
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < BANKS; b = b + 1) sc_rec_q[b] <= DEPTH_END;
      sc_on_q <= 1'b0;
      sc_map_q <= RID_END;
      sc_pi_q <= POS_END;
      sh_scrub_done <= 1'b0;
      pi_ld_q <= 1'b0;
      pi_wr_d1_q <= 1'b0;
      pi_fx_d1_q <= 1'b0;
      pi_inj_d1_q <= 1'b0;
      sc_pi_v_q <= 1'b0;
      pi_fx_en <= 1'b0;
      pi_fx_pos <= {POS_W{1'b0}};
      pi_fx_prio <= {PRIO_W{1'b0}};
    end else begin
      sh_scrub_done <= 1'b0;
      pi_ld_q <= ue_sh_pi_ld_en;
      pi_wr_d1_q <= ue_sh_pi_wr_en;
      pi_fx_d1_q <= pi_fx_en;
      pi_inj_d1_q <= pi_inj_en;
      sc_pi_v_q <= sc_pi_go;

      if (sr_sh_scrub_go && mt_active) begin
        sc_on_q  <= 1'b1;
        sc_map_q <= {(RID_W + 1) {1'b0}};
        sc_pi_q  <= {(POS_W + 1) {1'b0}};
        for (b = 0; b < BANKS; b = b + 1) sc_rec_q[b] <= {DEPTH_W{1'b0}};
      end else begin
        for (b = 0; b < BANKS; b = b + 1) if (sc_gnt[b]) sc_rec_q[b] <= sc_rec_q[b] + 1'b1;
        if (sc_map_gnt) sc_map_q <= sc_map_q + 1'b1;
        if (sc_pi_go) sc_pi_q <= sc_pi_q + 1'b1;
        if (sc_end) begin
          sc_on_q <= 1'b0;
          sh_scrub_done <= 1'b1;
        end
      end

      // A rebuilt entry first, then the corrected entry whose report was
      // taken unless the entry was written in the read cycle or since. A
      // corrected entry that was not reported stays for a later read to find.
      pi_fx_en <= 1'b0;
      if (fs_pi_wr) begin
        pi_fx_en   <= 1'b1;
        pi_fx_pos  <= fs_pi_pos;
        pi_fx_prio <= fs_pi_prio;
      end else if (sc_pi_v_q && sc_pi_sec_q && !sc_pi_ded_q && pi_ev_take && !sc_wb_written) begin
        pi_fx_en   <= 1'b1;
        pi_fx_pos  <= sc_pi_pos_q;
        pi_fx_prio <= sc_pi_prio_q;
      end else if (ld_sec_any_q && !ld_ded_any_q && pi_ev_take && !ld_sec_stale_q &&
                   !(sc_pi_v_q && (sc_pi_sec_q || sc_pi_ded_q)) && !ld_wb_written) begin
        pi_fx_en   <= 1'b1;
        pi_fx_pos  <= {ld_row_q, ld_sec_slot_q};
        pi_fx_prio <= ld_sec_prio_q;
      end
    end
  end

endmodule
