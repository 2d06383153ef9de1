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
    rec_ev_drop
);

  `include "dw_acl_defs.vh"

  localparam integer BANKS = 2;
  localparam integer META_CW = SH_META_W + SH_META_CHK_W;

  // Queued engine request: bank enables, write enables, address and data
  localparam integer EQ_W = 3 * BANKS + SH_ADDR_W + 2 * BANKS * KEY_BITS + BANKS * SH_META_W;
  localparam integer EQ_DEPTH = 4;
  localparam integer EQ_COUNT_W = $clog2(EQ_DEPTH + 1);

  // Owner of a read in flight
  localparam [1:0] OWN_NONE = 2'd0;
  localparam [1:0] OWN_ENGINE = 2'd1;
  localparam [1:0] OWN_REPAIR = 2'd2;
  localparam [1:0] OWN_MAINT = 2'd3;

  // The engine takes the port one cycle in this many while repair asks
  localparam [1:0] YIELD_SLOT = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire init_en;

  input wire [BANKS-1:0] ue_rec_en;
  input wire [BANKS-1:0] ue_rec_key_we;
  input wire [BANKS-1:0] ue_rec_meta_we;
  input wire [SH_ADDR_W-1:0] ue_rec_addr;
  input wire [BANKS*KEY_BITS-1:0] ue_rec_value;
  input wire [BANKS*KEY_BITS-1:0] ue_rec_mask;
  input wire [BANKS*SH_META_W-1:0] ue_rec_meta;
  output wire pt_eng_rd_valid;


  input wire [BANKS-1:0] rb_rd_req;
  input wire [BANKS*SH_ADDR_W-1:0] rb_rd_addr;
  output reg [BANKS-1:0] pt_rb_gnt;
  output wire [BANKS-1:0] pt_rb_rd_valid;

  input wire [BANKS-1:0] mt_req;
  input wire [BANKS-1:0] mt_raw_we;
  input wire [BANKS*SH_ADDR_W-1:0] mt_addr;
  input wire [BANKS*SH_KEY_W-1:0] mt_raw_key;
  input wire [BANKS*META_CW-1:0] mt_raw_meta;
  output reg [BANKS-1:0] pt_mt_gnt;
  output wire [BANKS-1:0] pt_mt_rd_valid;


  output reg [BANKS-1:0] pt_en;
  output reg [BANKS-1:0] pt_key_we;
  output reg [BANKS-1:0] pt_meta_we;
  output reg [BANKS-1:0] pt_raw_we;
  output reg [BANKS*SH_ADDR_W-1:0] pt_addr;
  output reg [BANKS*KEY_BITS-1:0] pt_value;
  output reg [BANKS*KEY_BITS-1:0] pt_mask;
  output reg [BANKS*SH_META_W-1:0] pt_meta;
  output wire [BANKS*SH_KEY_W-1:0] pt_raw_key;
  output wire [BANKS*META_CW-1:0] pt_raw_meta;


  input wire [BANKS-1:0] rec_rd_valid;
  input wire [BANKS*SH_ADDR_W-1:0] rec_rd_addr;
  input wire [BANKS*KEY_BITS-1:0] rec_rd_value;
  input wire [BANKS*KEY_BITS-1:0] rec_rd_mask;
  input wire [BANKS*SH_META_W-1:0] rec_rd_meta;
  input wire [BANKS-1:0] rec_rd_sec;
  input wire [BANKS-1:0] rec_rd_ded;
  input wire [BANKS-1:0] rec_ev_drop;

  assign pt_raw_key  = mt_raw_key;
  assign pt_raw_meta = mt_raw_meta;

  // ==========================================================================
  // Engine request queue
  // ==========================================================================

  // The engine issues each request for one cycle and never waits for a
  // write, so requests that cannot go at once are queued in order. Its reads
  // are answered by pt_eng_rd_valid whenever they are served.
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
  /* verilator lint_restore */
  reg [BANKS-1:0] pt_wb;
  reg eng_ok;

  assign eq_live_valid = |ue_rec_en;
  assign eq_live = {
    ue_rec_meta, ue_rec_mask, ue_rec_value, ue_rec_addr, ue_rec_meta_we, ue_rec_key_we, ue_rec_en
  };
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
  wire [BANKS-1:0] eng_key_we;
  wire [BANKS-1:0] eng_meta_we;
  wire [SH_ADDR_W-1:0] eng_addr;
  wire [BANKS*KEY_BITS-1:0] eng_value;
  wire [BANKS*KEY_BITS-1:0] eng_mask;
  wire [BANKS*SH_META_W-1:0] eng_meta;
  wire eng_write;

  assign {eng_meta, eng_mask, eng_value, eng_addr, eng_meta_we, eng_key_we, eng_banks} = eq_cur;
  assign eng_write = |(eng_key_we | eng_meta_we);

  // ==========================================================================
  // Grants
  // ==========================================================================

  reg [1:0] yield_count_q;
  reg eng_prio_q;
  reg [BANKS-1:0] kill_q;
  reg [BANKS-1:0] rd_s1_q;
  reg [BANKS*SH_ADDR_W-1:0] rd_addr_s1_q;
  reg [2*BANKS-1:0] own_s1_q;
  reg [2*BANKS-1:0] own_s2_q;
  wire yield;
  reg [BANKS-1:0] wr_now;
  reg [BANKS-1:0] kill_next;
  reg [2*BANKS-1:0] own_s0;
  integer b;

  assign yield = (yield_count_q == YIELD_SLOT) | eng_prio_q;

  always @(*) begin
    // A corrected record goes back in the cycle it is returned, unless a
    // write reached the same record after the read or its report was dropped
    pt_wb = rec_rd_valid & rec_rd_sec & ~rec_rd_ded & ~kill_q & ~rec_ev_drop;

    eng_ok = eq_cur_valid & ~init_en & ~|(eng_banks & pt_wb) & (yield | ~|(eng_banks & rb_rd_req));
    pt_rb_gnt = rb_rd_req & ~pt_wb & ~({BANKS{eng_ok}} & eng_banks) & {BANKS{~init_en}};
    pt_mt_gnt = mt_req & ~pt_wb & ~({BANKS{eq_cur_valid}} & eng_banks) & ~rb_rd_req &
        {BANKS{~init_en}};

    for (b = 0; b < BANKS; b = b + 1) begin
      pt_en[b] = 1'b0;
      pt_key_we[b] = 1'b0;
      pt_meta_we[b] = 1'b0;
      pt_raw_we[b] = 1'b0;
      pt_eng_wr[b] = 1'b0;
      own_s0[b*2+:2] = OWN_NONE;
      pt_addr[b*SH_ADDR_W+:SH_ADDR_W] = rec_rd_addr[b*SH_ADDR_W+:SH_ADDR_W];
      pt_value[b*KEY_BITS+:KEY_BITS] = rec_rd_value[b*KEY_BITS+:KEY_BITS];
      pt_mask[b*KEY_BITS+:KEY_BITS] = rec_rd_mask[b*KEY_BITS+:KEY_BITS];
      pt_meta[b*SH_META_W+:SH_META_W] = rec_rd_meta[b*SH_META_W+:SH_META_W];
      if (pt_wb[b]) begin
        pt_en[b] = 1'b1;
        pt_key_we[b] = 1'b1;
        pt_meta_we[b] = 1'b1;
      end else if (eng_ok && eng_banks[b]) begin
        pt_en[b] = 1'b1;
        pt_key_we[b] = eng_key_we[b];
        pt_meta_we[b] = eng_meta_we[b];
        pt_eng_wr[b] = eng_key_we[b] | eng_meta_we[b];
        own_s0[b*2+:2] = eng_write ? OWN_NONE : OWN_ENGINE;
        pt_addr[b*SH_ADDR_W+:SH_ADDR_W] = eng_addr;
        pt_value[b*KEY_BITS+:KEY_BITS] = eng_value[b*KEY_BITS+:KEY_BITS];
        pt_mask[b*KEY_BITS+:KEY_BITS] = eng_mask[b*KEY_BITS+:KEY_BITS];
        pt_meta[b*SH_META_W+:SH_META_W] = eng_meta[b*SH_META_W+:SH_META_W];
      end else if (pt_rb_gnt[b]) begin
        pt_en[b] = 1'b1;
        own_s0[b*2+:2] = OWN_REPAIR;
        pt_addr[b*SH_ADDR_W+:SH_ADDR_W] = rb_rd_addr[b*SH_ADDR_W+:SH_ADDR_W];
      end else if (pt_mt_gnt[b]) begin
        pt_en[b] = 1'b1;
        pt_raw_we[b] = mt_raw_we[b];
        own_s0[b*2+:2] = mt_raw_we[b] ? OWN_NONE : OWN_MAINT;
        pt_addr[b*SH_ADDR_W+:SH_ADDR_W] = mt_addr[b*SH_ADDR_W+:SH_ADDR_W];
      end

      wr_now[b] = pt_en[b] & (pt_key_we[b] | pt_meta_we[b] | pt_raw_we[b]) & ~pt_wb[b];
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
      own_s1_q <= {(2 * BANKS) {1'b0}};
      own_s2_q <= {(2 * BANKS) {1'b0}};
    end else begin
      yield_count_q <= yield_count_q + 1'b1;
      if (eng_ok) eng_prio_q <= 1'b0;
      else if ((yield_count_q == YIELD_SLOT) && eq_cur_valid) eng_prio_q <= 1'b1;
      kill_q   <= kill_next;
      rd_s1_q  <= pt_en & ~pt_key_we & ~pt_meta_we & ~pt_raw_we & {BANKS{~init_en}};
      own_s1_q <= own_s0;
      own_s2_q <= own_s1_q;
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
      assign pt_rb_rd_valid[bank] = rec_rd_valid[bank] & (own_s2_q[bank*2+:2] == OWN_REPAIR);
      assign pt_mt_rd_valid[bank] = rec_rd_valid[bank] & (own_s2_q[bank*2+:2] == OWN_MAINT);
    end
  endgenerate

  // Both banks of an engine read are served in one cycle
  wire [BANKS-1:0] eng_ret;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_eng_ret
      assign eng_ret[bank] = rec_rd_valid[bank] & (own_s2_q[bank*2+:2] == OWN_ENGINE);
    end
  endgenerate

  assign pt_eng_rd_valid = |eng_ret;

endmodule
