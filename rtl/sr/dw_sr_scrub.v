// ============================================================================
// dw_sr_scrub.v: scrub interval timer and table walks
// ============================================================================

module dw_sr_scrub (
    clk,
    rst_n,
    acl_init_done,
    rg_scrub_en,
    rg_scrub_ivl,
    pd_overflow,
    sc_tok_valid,
    sc_tok_ready,
    sc_tok_data,
    sr_sh_scrub_go,
    sh_scrub_done,
    sr_scrub_pass
);

  `include "dw_acl_defs.vh"

  localparam integer IVL_W = 32;
  localparam [IVL_W-1:0] IVL_ONE = 1;
  localparam integer WORD_LAST_INDEX = WORDS - 1;
  localparam [WORD_W-1:0] WORD_LAST = WORD_LAST_INDEX[WORD_W-1:0];
  localparam integer POS_LAST_INDEX = POSITIONS - 1;
  localparam [POS_W-1:0] POS_LAST = POS_LAST_INDEX[POS_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire acl_init_done;

  input wire rg_scrub_en;
  input wire [IVL_W-1:0] rg_scrub_ivl;
  input wire pd_overflow;

  output reg sc_tok_valid;
  input wire sc_tok_ready;
  output reg [TOK_W-1:0] sc_tok_data;

  output reg sr_sh_scrub_go;
  input wire sh_scrub_done;
  output reg sr_scrub_pass;

  // ==========================================================================
  // Interval timer
  // ==========================================================================

  // The first pass starts one interval after initialization. An interval of
  // 0 or 1 runs passes back to back.
  reg sc_loaded_q;
  reg [IVL_W-1:0] sc_elapsed_q;
  wire [IVL_W:0] sc_elapsed_next;
  reg sc_due_q;
  wire sc_run;
  wire sc_expire;
  wire sc_start;
  reg sc_pass_q;

  assign sc_run = acl_init_done & rg_scrub_en;
  // The interval is compared every cycle, so a new SCRUB_IVL value counts
  // from the last pass start at once rather than after the next pass
  assign sc_elapsed_next = {1'b0, sc_elapsed_q} + {1'b0, IVL_ONE};
  assign sc_expire = sc_run & sc_loaded_q & (sc_elapsed_next >= {1'b0, rg_scrub_ivl});
  assign sc_start = sc_run & (sc_due_q | sc_expire) & ~sc_pass_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_loaded_q <= 1'b0;
      sc_elapsed_q <= {IVL_W{1'b0}};
      sc_due_q    <= 1'b0;
    end else begin
      if (sc_run && (!sc_loaded_q || sc_expire)) begin
        sc_loaded_q  <= 1'b1;
        sc_elapsed_q <= {IVL_W{1'b0}};
      end else if (sc_run) begin
        sc_elapsed_q <= sc_elapsed_next[IVL_W-1:0];
      end

      // A pass that comes due while one is running starts when it ends
      if (sc_start) sc_due_q <= 1'b0;
      else if (sc_expire) sc_due_q <= 1'b1;
      else if (!rg_scrub_en) sc_due_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Pass tracking
  // ==========================================================================

  reg sc_need_arr_q;
  reg sc_need_act_q;
  reg sc_need_sh_q;
  reg sc_extra_q;
  reg sc_arr_busy_q;
  reg sc_arr_for_pass_q;
  reg sc_act_busy_q;
  reg [WORD_W-1:0] sc_word_q;
  reg [POS_W-1:0] sc_pos_q;
  wire sc_accept;
  wire sc_arr_last;
  wire sc_act_last;
  wire sc_arr_start;
  wire sc_act_start;
  wire sc_act_wait;

  assign sc_accept = sc_tok_valid & sc_tok_ready;
  assign sc_arr_last = sc_accept & sc_arr_busy_q & (sc_word_q == WORD_LAST);
  assign sc_act_last = sc_accept & ~sc_arr_busy_q & sc_act_busy_q & (sc_pos_q == POS_LAST);

  // Array walks go first, for a pass or after a pending-table overflow. An
  // action scrub read shown and not taken stays on the port, so an array
  // walk starts after it is taken.
  assign sc_act_wait = sc_tok_valid & ~sc_tok_ready & ~sc_arr_busy_q;
  assign sc_arr_start = ~sc_arr_busy_q & ~sc_act_wait & (sc_need_arr_q | sc_extra_q);
  assign sc_act_start = ~sc_arr_busy_q & ~sc_arr_start & ~sc_act_busy_q & sc_need_act_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_pass_q         <= 1'b0;
      sc_need_arr_q     <= 1'b0;
      sc_need_act_q     <= 1'b0;
      sc_need_sh_q      <= 1'b0;
      sc_extra_q        <= 1'b0;
      sc_arr_busy_q     <= 1'b0;
      sc_arr_for_pass_q <= 1'b0;
      sc_act_busy_q     <= 1'b0;
      sc_word_q         <= {WORD_W{1'b0}};
      sc_pos_q          <= {POS_W{1'b0}};
      sr_sh_scrub_go    <= 1'b0;
      sr_scrub_pass     <= 1'b0;
    end else begin
      sr_sh_scrub_go <= sc_start;
      sr_scrub_pass  <= 1'b0;

      if (sc_start) begin
        sc_pass_q     <= 1'b1;
        sc_need_arr_q <= 1'b1;
        sc_need_act_q <= 1'b1;
        sc_need_sh_q  <= 1'b1;
      end else if (sc_pass_q && !sc_need_arr_q && !sc_need_act_q && !sc_need_sh_q) begin
        sc_pass_q     <= 1'b0;
        sr_scrub_pass <= 1'b1;
      end

      if (sh_scrub_done) sc_need_sh_q <= 1'b0;

      if (pd_overflow) sc_extra_q <= 1'b1;

      if (sc_arr_start) begin
        sc_arr_busy_q     <= 1'b1;
        sc_arr_for_pass_q <= sc_need_arr_q;
        sc_word_q         <= {WORD_W{1'b0}};
        if (!pd_overflow) sc_extra_q <= 1'b0;
      end else if (sc_arr_last) begin
        sc_arr_busy_q <= 1'b0;
        if (sc_arr_for_pass_q && !sc_start) sc_need_arr_q <= 1'b0;
      end else if (sc_accept && sc_arr_busy_q) begin
        sc_word_q <= sc_word_q + 1'b1;
      end

      if (sc_act_start) begin
        sc_act_busy_q <= 1'b1;
        sc_pos_q      <= {POS_W{1'b0}};
      end else if (sc_act_last) begin
        sc_act_busy_q <= 1'b0;
        if (!sc_start) sc_need_act_q <= 1'b0;
      end else if (sc_accept && !sc_arr_busy_q) begin
        sc_pos_q <= sc_pos_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Scrub token
  // ==========================================================================

  always @(*) begin
    sc_tok_valid = acl_init_done & (sc_arr_busy_q | sc_act_busy_q);
    sc_tok_data  = {TOK_W{1'b0}};
    if (sc_arr_busy_q) begin
      sc_tok_data[TOK_KIND_W-1:0]  = TK_SCRUB;
      sc_tok_data[TS_WORD+:WORD_W] = sc_word_q;
    end else begin
      sc_tok_data[TOK_KIND_W-1:0] = TK_ASCRUB;
      sc_tok_data[TAS_POS+:POS_W] = sc_pos_q;
    end
  end

endmodule
