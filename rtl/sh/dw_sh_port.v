// ============================================================================
// dw_sh_port.v: shadow record port sharing and write-back
// ============================================================================

module dw_sh_port (
    clk,
    rst_n,
    init_en,
    ue_rec_en,
    ue_rec_key_we,
    ue_rec_meta_we,
    ue_rec_addr,
    ue_rec_value,
    ue_rec_mask,
    ue_rec_meta,
    pt_eng_rd_valid,
    pt_eng_ret,
    rb_rd_req,
    rb_rd_addr,
    pt_rb_gnt,
    pt_rb_rd_valid,
    mt_req,
    mt_raw_we,
    mt_addr,
    mt_raw_key,
    mt_raw_meta,
    pt_mt_gnt,
    pt_mt_rd_valid,
    pt_mt_ret,
    mt_rd_mark,
    pt_en,
    pt_key_we,
    pt_meta_we,
    pt_raw_we,
    pt_addr,
    pt_value,
    pt_mask,
    pt_meta,
    pt_raw_key,
    pt_raw_meta,
    rec_rd_valid,
    rec_rd_addr,
    rec_rd_value,
    rec_rd_mask,
    rec_rd_meta,
    rec_rd_sec,
    rec_rd_ded,
    rec_ev_drop,
    pt_wb_hold,
    rec_rd_free,
    ms_req,
    ms_addr,
    ms_gnt,
    ms_ret
);

  `include "dw_acl_defs.vh"

  // Physical banks, and the two row parities that the engine and the
  // maintenance side address
  localparam integer BANKS = SH_PBANKS;
  localparam integer SIDES = 2;
  localparam integer META_CW = SH_META_W + SH_META_CHK_W;

  // Queued engine request: side enables, banks, write enables, address and
  // data
  localparam integer EQ_W = 3 * SIDES + BANKS + SH_ADDR_W + 2 * SIDES * KEY_BITS + SIDES * SH_META_W;
  localparam integer EQ_DEPTH = 4;
  localparam integer EQ_COUNT_W = $clog2(EQ_DEPTH + 1);

  // Owner of a read in flight
  localparam integer OWN_W = 3;
  localparam [OWN_W-1:0] OWN_NONE = 3'd0;
  localparam [OWN_W-1:0] OWN_ENGINE = 3'd1;
  localparam [OWN_W-1:0] OWN_REPAIR = 3'd2;
  localparam [OWN_W-1:0] OWN_MAINT = 3'd3;
  localparam [OWN_W-1:0] OWN_SCAN = 3'd4;

  // The engine takes the port one cycle in this many while repair asks
  localparam [1:0] YIELD_SLOT = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire init_en;

  input wire [SIDES-1:0] ue_rec_en;
  input wire [SIDES-1:0] ue_rec_key_we;
  input wire [SIDES-1:0] ue_rec_meta_we;
  input wire [SH_ADDR_W-1:0] ue_rec_addr;
  input wire [SIDES*KEY_BITS-1:0] ue_rec_value;
  input wire [SIDES*KEY_BITS-1:0] ue_rec_mask;
  input wire [SIDES*SH_META_W-1:0] ue_rec_meta;
  output wire pt_eng_rd_valid;
  output wire [BANKS-1:0] pt_eng_ret;


  input wire [BANKS-1:0] rb_rd_req;
  input wire [BANKS*SH_ADDR_W-1:0] rb_rd_addr;
  output reg [BANKS-1:0] pt_rb_gnt;
  output wire [BANKS-1:0] pt_rb_rd_valid;

  input wire [SIDES-1:0] mt_req;
  input wire [SIDES-1:0] mt_raw_we;
  input wire [SIDES*SH_ADDR_W-1:0] mt_addr;
  input wire [SIDES*SH_KEY_W-1:0] mt_raw_key;
  input wire [SIDES*META_CW-1:0] mt_raw_meta;
  output reg [SIDES-1:0] pt_mt_gnt;
  output reg [SIDES-1:0] pt_mt_rd_valid;
  output wire [BANKS-1:0] pt_mt_ret;
  input wire [SIDES-1:0] mt_rd_mark;


  output reg [BANKS-1:0] pt_en;
  output reg [BANKS-1:0] pt_key_we;
  output reg [BANKS-1:0] pt_meta_we;
  output reg [BANKS-1:0] pt_raw_we;
  output reg [BANKS*SH_ADDR_W-1:0] pt_addr;
  output reg [BANKS*KEY_BITS-1:0] pt_value;
  output reg [BANKS*KEY_BITS-1:0] pt_mask;
  output reg [BANKS*SH_META_W-1:0] pt_meta;
  output reg [BANKS*SH_KEY_W-1:0] pt_raw_key;
  output reg [BANKS*META_CW-1:0] pt_raw_meta;


  input wire [BANKS-1:0] rec_rd_valid;
  input wire [BANKS*SH_ADDR_W-1:0] rec_rd_addr;
  input wire [BANKS*KEY_BITS-1:0] rec_rd_value;
  input wire [BANKS*KEY_BITS-1:0] rec_rd_mask;
  input wire [BANKS*SH_META_W-1:0] rec_rd_meta;
  input wire [BANKS-1:0] rec_rd_sec;
  input wire [BANKS-1:0] rec_rd_ded;
  input wire [BANKS-1:0] rec_ev_drop;
  output wire [BANKS-1:0] pt_wb_hold;
  input wire [BANKS-1:0] rec_rd_free;

  input wire [BANKS-1:0] ms_req;
  input wire [BANKS*SH_ADDR_W-1:0] ms_addr;
  output reg [BANKS-1:0] ms_gnt;
  output wire [BANKS-1:0] ms_ret;

  // ==========================================================================
  // Engine request queue
  // ==========================================================================

  // The engine issues each request for one cycle and never waits for a
  // write, so requests that cannot go at once are queued in order. Its reads
  // are answered by pt_eng_rd_valid whenever they are served.
  //
  // Every request is registered with its banks before it reaches the grants.
  // The engine forms the record address from the pair bindings, and that
  // path through the bank selection and the grants into the lost marks of
  // the record banks did not meet the clock.
  reg [BANKS-1:0] in_banks;
  reg ein_valid_q;
  reg [EQ_W-1:0] ein_q;
  integer k;

  always @(*) begin
    for (k = 0; k < BANKS; k = k + 1) begin
      in_banks[k] = ue_rec_en[k%SIDES] & (sh_pbank(ue_rec_addr, k[0]) == k[SH_PBANK_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ein_valid_q <= 1'b0;
    else ein_valid_q <= |ue_rec_en;
  end

  always @(posedge clk) begin
    ein_q <= {
      ue_rec_meta,
      ue_rec_mask,
      ue_rec_value,
      ue_rec_addr,
      ue_rec_meta_we,
      ue_rec_key_we,
      in_banks,
      ue_rec_en
    };
  end

  wire [EQ_W-1:0] eq_live;
  wire [EQ_W-1:0] eq_head;
  wire eq_head_valid;
  wire [EQ_W-1:0] eq_cur;
  wire eq_cur_valid;
  wire eq_live_valid;
  wire eq_push;
  wire eq_pop;
  wire eq_in_ready;
  // The queue depth is checked by an assertion, not read here
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EQ_COUNT_W-1:0] eq_count;
  reg [BANKS-1:0] pt_eng_wr;
  wire eq_full;
  wire [SIDES-1:0] eng_sides;
  /* verilator lint_restore */
  reg [BANKS-1:0] pt_wb;
  reg eng_ok;

  assign eq_live_valid = ein_valid_q;
  assign eq_live = ein_q;
  assign eq_cur_valid = eq_head_valid | eq_live_valid;
  assign eq_cur = eq_head_valid ? eq_head : eq_live;
  assign eq_push = eq_live_valid & (eq_head_valid | ~eng_ok);
  assign eq_pop = eq_head_valid & eng_ok;
  assign eq_full = ~eq_in_ready;

  dw_fifo_sync #(
      .DEPTH(EQ_DEPTH),
      .WIDTH(EQ_W)
  ) u_eng_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eq_push),
      .in_ready (eq_in_ready),
      .in_data  (eq_live),
      .out_valid(eq_head_valid),
      .out_ready(eq_pop),
      .out_data (eq_head),
      .count    (eq_count)
  );

  wire [BANKS-1:0] eng_banks;
  wire [SIDES-1:0] eng_key_we;
  wire [SIDES-1:0] eng_meta_we;
  wire [SH_ADDR_W-1:0] eng_addr;
  wire [SIDES*KEY_BITS-1:0] eng_value;
  wire [SIDES*KEY_BITS-1:0] eng_mask;
  wire [SIDES*SH_META_W-1:0] eng_meta;
  wire eng_write;

  assign {eng_meta, eng_mask, eng_value, eng_addr, eng_meta_we, eng_key_we, eng_banks, eng_sides} =
      eq_cur;
  assign eng_write = |(eng_key_we | eng_meta_we);

  // Maintenance requests by bank
  reg [BANKS-1:0] mt_bank_req;

  always @(*) begin
    for (k = 0; k < BANKS; k = k + 1) begin
      mt_bank_req[k] = mt_req[k%SIDES] &
          (sh_pbank(mt_addr[(k%SIDES)*SH_ADDR_W+:SH_ADDR_W], k[0]) == k[SH_PBANK_W-1:0]);
    end
  end

  // ==========================================================================
  // Grants
  // ==========================================================================

  reg [1:0] yield_count_q;
  reg eng_prio_q;
  reg [BANKS-1:0] kill_q;
  reg [BANKS-1:0] rd_s1_q;
  reg [BANKS*SH_ADDR_W-1:0] rd_addr_s1_q;
  reg [OWN_W*BANKS-1:0] own_s1_q;
  reg [OWN_W*BANKS-1:0] own_s2_q;
  wire yield;
  wire [BANKS-1:0] uk_new;
  reg [BANKS-1:0] wr_now;
  reg [BANKS-1:0] kill_next;
  reg [OWN_W*BANKS-1:0] own_s0;
  reg [BANKS-1:0] mt_bank_gnt;
  reg [BANKS-1:0] uk_v_q;
  reg [BANKS*SH_ADDR_W-1:0] uk_addr_q;
  reg [BANKS-1:0] uk_go;
  reg [BANKS-1:0] uk_kill;
  reg [BANKS-1:0] uk_late;
  reg [SH_META_W-1:0] uk_meta;
  integer b;
  integer side;

  assign yield = (yield_count_q == YIELD_SLOT) | eng_prio_q;

  always @(*) begin
    // A corrected record goes back in the cycle it is returned, unless a
    // write reached the same record after the read or its report was dropped
    pt_wb = rec_rd_valid & rec_rd_sec & ~rec_rd_ded & ~kill_q & ~rec_ev_drop;
    uk_go = uk_v_q & ~pt_wb & {BANKS{~init_en}};
    uk_meta = {SH_META_W{1'b0}};
    uk_meta[SH_STATE_LSB+:SH_STATE_W] = SH_UNKNOWN;

    // Write-backs and unknown marks, then the engine, the rebuilds, the map
    // scan and the maintenance side
    eng_ok = eq_cur_valid & ~init_en & ~|(eng_banks & (pt_wb | uk_go)) &
        (yield | ~|(eng_banks & rb_rd_req));
    pt_rb_gnt = rb_rd_req & ~pt_wb & ~uk_go & ~({BANKS{eng_ok}} & eng_banks) & {BANKS{~init_en}};
    ms_gnt = ms_req & ~pt_wb & ~uk_go & ~({BANKS{eq_cur_valid}} & eng_banks) & ~rb_rd_req &
        {BANKS{~init_en}};
    mt_bank_gnt = mt_bank_req & ~pt_wb & ~uk_go & ~({BANKS{eq_cur_valid}} & eng_banks) &
        ~rb_rd_req & ~ms_req & {BANKS{~init_en}};
    pt_mt_gnt = {SIDES{1'b0}};

    for (b = 0; b < BANKS; b = b + 1) begin
      side = b % SIDES;
      if (mt_bank_gnt[b]) pt_mt_gnt[side] = 1'b1;
      pt_raw_key[b*SH_KEY_W+:SH_KEY_W] = mt_raw_key[side*SH_KEY_W+:SH_KEY_W];
      pt_raw_meta[b*META_CW+:META_CW] = mt_raw_meta[side*META_CW+:META_CW];
      pt_en[b] = 1'b0;
      pt_key_we[b] = 1'b0;
      pt_meta_we[b] = 1'b0;
      pt_raw_we[b] = 1'b0;
      pt_eng_wr[b] = 1'b0;
      own_s0[b*OWN_W+:OWN_W] = OWN_NONE;
      pt_addr[b*SH_ADDR_W+:SH_ADDR_W] = rec_rd_addr[b*SH_ADDR_W+:SH_ADDR_W];
      pt_value[b*KEY_BITS+:KEY_BITS] = rec_rd_value[b*KEY_BITS+:KEY_BITS];
      pt_mask[b*KEY_BITS+:KEY_BITS] = rec_rd_mask[b*KEY_BITS+:KEY_BITS];
      pt_meta[b*SH_META_W+:SH_META_W] = rec_rd_meta[b*SH_META_W+:SH_META_W];
      if (pt_wb[b]) begin
        pt_en[b] = 1'b1;
        pt_key_we[b] = 1'b1;
        pt_meta_we[b] = 1'b1;
      end else if (uk_go[b]) begin
        pt_en[b] = 1'b1;
        pt_key_we[b] = 1'b1;
        pt_meta_we[b] = 1'b1;
        pt_addr[b*SH_ADDR_W+:SH_ADDR_W] = uk_addr_q[b*SH_ADDR_W+:SH_ADDR_W];
        pt_value[b*KEY_BITS+:KEY_BITS] = {KEY_BITS{1'b0}};
        pt_mask[b*KEY_BITS+:KEY_BITS] = {KEY_BITS{1'b0}};
        pt_meta[b*SH_META_W+:SH_META_W] = uk_meta;
      end else if (eng_ok && eng_banks[b]) begin
        pt_en[b] = 1'b1;
        pt_key_we[b] = eng_key_we[side];
        pt_meta_we[b] = eng_meta_we[side];
        pt_eng_wr[b] = eng_key_we[side] | eng_meta_we[side];
        own_s0[b*OWN_W+:OWN_W] = eng_write ? OWN_NONE : OWN_ENGINE;
        pt_addr[b*SH_ADDR_W+:SH_ADDR_W] = eng_addr;
        pt_value[b*KEY_BITS+:KEY_BITS] = eng_value[side*KEY_BITS+:KEY_BITS];
        pt_mask[b*KEY_BITS+:KEY_BITS] = eng_mask[side*KEY_BITS+:KEY_BITS];
        pt_meta[b*SH_META_W+:SH_META_W] = eng_meta[side*SH_META_W+:SH_META_W];
      end else if (pt_rb_gnt[b]) begin
        pt_en[b] = 1'b1;
        own_s0[b*OWN_W+:OWN_W] = OWN_REPAIR;
        pt_addr[b*SH_ADDR_W+:SH_ADDR_W] = rb_rd_addr[b*SH_ADDR_W+:SH_ADDR_W];
      end else if (ms_gnt[b]) begin
        pt_en[b] = 1'b1;
        own_s0[b*OWN_W+:OWN_W] = OWN_SCAN;
        pt_addr[b*SH_ADDR_W+:SH_ADDR_W] = ms_addr[b*SH_ADDR_W+:SH_ADDR_W];
      end else if (mt_bank_gnt[b]) begin
        pt_en[b] = 1'b1;
        pt_raw_we[b] = mt_raw_we[side];
        own_s0[b*OWN_W+:OWN_W] = mt_raw_we[side] ? OWN_NONE : OWN_MAINT;
        pt_addr[b*SH_ADDR_W+:SH_ADDR_W] = mt_addr[side*SH_ADDR_W+:SH_ADDR_W];
      end

      wr_now[b] = pt_en[b] & (pt_key_we[b] | pt_meta_we[b] | pt_raw_we[b]) & ~pt_wb[b];

      // A mark waiting for its cycle is dropped by any other write of its
      // record, which is newer
      uk_kill[b] = uk_v_q[b] & wr_now[b] & ~uk_go[b] &
          (uk_addr_q[b*SH_ADDR_W+:SH_ADDR_W] == pt_addr[b*SH_ADDR_W+:SH_ADDR_W]);
      uk_late[b] = wr_now[b] &
          (rec_rd_addr[b*SH_ADDR_W+:SH_ADDR_W] == pt_addr[b*SH_ADDR_W+:SH_ADDR_W]);
      kill_next[b] = rd_s1_q[b] & wr_now[b] &
          (rd_addr_s1_q[b*SH_ADDR_W+:SH_ADDR_W] == pt_addr[b*SH_ADDR_W+:SH_ADDR_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yield_count_q <= 2'd0;
      eng_prio_q <= 1'b0;
      kill_q <= {BANKS{1'b0}};
      rd_s1_q <= {BANKS{1'b0}};
      own_s1_q <= {(OWN_W * BANKS) {1'b0}};
      own_s2_q <= {(OWN_W * BANKS) {1'b0}};
      uk_v_q <= {BANKS{1'b0}};
    end else begin
      yield_count_q <= yield_count_q + 1'b1;
      if (eng_ok) eng_prio_q <= 1'b0;
      else if ((yield_count_q == YIELD_SLOT) && eq_cur_valid) eng_prio_q <= 1'b1;
      kill_q   <= kill_next;
      rd_s1_q  <= pt_en & ~pt_key_we & ~pt_meta_we & ~pt_raw_we & {BANKS{~init_en}};
      own_s1_q <= own_s0;
      own_s2_q <= own_s1_q;
      uk_v_q   <= (uk_v_q & ~uk_go & ~uk_kill) | uk_new;
    end
  end

  // A rebuild, placement-word rebuild or scrub read that finds a lost record
  // at a position that holds no valid rule marks the record unknown in a
  // later cycle. Any write of the record after the read drops the mark, so
  // the mark never lands on a record newer than the lost one it read.
  always @(posedge clk) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      if (uk_new[b]) uk_addr_q[b*SH_ADDR_W+:SH_ADDR_W] <= rec_rd_addr[b*SH_ADDR_W+:SH_ADDR_W];
    end
  end

  always @(posedge clk) begin
    rd_addr_s1_q <= pt_addr;
  end

  // ==========================================================================
  // Read return
  // ==========================================================================

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_ret
      assign pt_rb_rd_valid[bank] = rec_rd_valid[bank] &
          (own_s2_q[bank*OWN_W+:OWN_W] == OWN_REPAIR);
      assign pt_mt_ret[bank] = rec_rd_valid[bank] & (own_s2_q[bank*OWN_W+:OWN_W] == OWN_MAINT);
      assign ms_ret[bank] = rec_rd_valid[bank] & (own_s2_q[bank*OWN_W+:OWN_W] == OWN_SCAN);
    end
  endgenerate

  assign pt_wb_hold = pt_rb_rd_valid & rb_rd_req & ~rec_rd_ded;
  reg [BANKS-1:0] mt_mark_ret;

  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) mt_mark_ret[b] = pt_mt_ret[b] & mt_rd_mark[b%SIDES];
  end

  assign uk_new = (pt_rb_rd_valid | mt_mark_ret) & rec_rd_ded & rec_rd_free & ~kill_q & ~uk_late;

  always @(*) begin
    pt_mt_rd_valid = {SIDES{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      if (pt_mt_ret[b]) pt_mt_rd_valid[b%SIDES] = 1'b1;
    end
  end

  // Both banks of an engine read are served in one cycle
  wire [BANKS-1:0] eng_ret;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_eng_ret
      assign eng_ret[bank] = rec_rd_valid[bank] & (own_s2_q[bank*OWN_W+:OWN_W] == OWN_ENGINE);
    end
  endgenerate

  assign pt_eng_rd_valid = |eng_ret;
  assign pt_eng_ret = eng_ret;

endmodule
