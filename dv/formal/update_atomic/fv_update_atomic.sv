// ============================================================================
// fv_update_atomic.sv: lookups during updates see old or new table
// ============================================================================

module fv_update_atomic #(
    parameter integer REACH      = 0,
    parameter integer RID_BITS   = 4,
    parameter integer PRELOAD    = 0,
    parameter integer PROGRAM    = 0,
    parameter integer WATCH_FROM = 0,
    parameter integer GAP_FROM   = 0,
    parameter integer LIMIT      = 392,
    parameter integer FREE_CMDS  = -1
) (
    input wire                clk,
    input wire [        11:0] lk_key,
    input wire                lk_watch,
    input wire [         1:0] cmd_kind,
    input wire                cmd_actonly,
    input wire [RID_BITS-1:0] cmd_rid,
    input wire [         4:0] cmd_prio,
    input wire [        11:0] cmd_value,
    input wire [        11:0] cmd_mask,
    input wire [         3:0] cmd_action
);

  localparam integer RIDS = 1 << RID_BITS;
  localparam integer KEY_W = 12;
  localparam integer ANSWER_W = 1 + RID_BITS + 64;
  localparam integer OUT_W = 8;
  localparam integer AGE_W = 5;

  // Window before a command's first beat in which a lookup may already see
  // the command, from the update visibility rules of the datasheet
  localparam integer EARLY = 15;

  // ==========================================================================
  // Reset and environment
  // ==========================================================================

  reg rst_done = 1'b0;

  always @(posedge clk) rst_done <= 1'b1;

  wire [4:0] pre_count;
  wire lk_live;
  wire watch_allowed;
  wire lk_accept;
  wire res_valid;
  wire [127:0] res_data;
  wire cmd_first;
  wire cmd_inflight;
  wire cmd_rule;
  wire cmd_offered;
  wire cmd_pending;
  wire [8:0] cmd_elapsed;
  wire watch_start;
  wire cpl_fire;
  wire [255:0] cpl_data;
  wire restore_move;
  wire [RIDS-1:0] model_live;
  wire [RIDS*16-1:0] model_prio;
  wire [RIDS*KEY_W-1:0] model_value;
  wire [RIDS*KEY_W-1:0] model_mask;
  wire [RIDS*64-1:0] model_action;
  wire [RIDS-1:0] next_live;
  wire [RIDS*16-1:0] next_prio;
  wire [RIDS*KEY_W-1:0] next_value;
  wire [RIDS*KEY_W-1:0] next_mask;
  wire [RIDS*64-1:0] next_action;

  fv_update_env #(
      .RID_BITS (RID_BITS),
      .CMD_GAP  (EARLY + 1),
      .KEY_W    (KEY_W),
      .TIES     (0),
      .PRELOAD  (PRELOAD),
      .PROGRAM  (PROGRAM),
      .GAP_FROM (GAP_FROM),
      .FREE_CMDS(FREE_CMDS)
  ) u_env (
      .clk         (clk),
      .rst_n       (rst_done),
      .lk_key      (watch_start ? lk_key : {KEY_W{1'b0}}),
      .cmd_kind    (cmd_kind),
      .cmd_actonly (cmd_actonly),
      .cmd_rid     (cmd_rid),
      .cmd_prio    ({11'd0, cmd_prio}),
      .cmd_value   (cmd_value),
      .cmd_mask    (cmd_mask),
      .cmd_action  ({60'd0, cmd_action}),
      .lk_live     (lk_live),
      .pre_count   (pre_count),
      .lk_accept   (lk_accept),
      .res_valid   (res_valid),
      .res_data    (res_data),
      .cmd_first   (cmd_first),
      .cmd_inflight(cmd_inflight),
      .cmd_rule    (cmd_rule),
      .cmd_offered (cmd_offered),
      .cmd_pending (cmd_pending),
      .cmd_elapsed (cmd_elapsed),
      .cpl_fire    (cpl_fire),
      .cpl_data    (cpl_data),
      .restore_move(restore_move),
      .tok_valid   (),
      .tok_ready   (),
      .tok_verify  (),
      .model_live  (model_live),
      .model_prio  (model_prio),
      .model_value (model_value),
      .model_mask  (model_mask),
      .model_action(model_action),
      .next_live   (next_live),
      .next_prio   (next_prio),
      .next_value  (next_value),
      .next_mask   (next_mask),
      .next_action (next_action)
  );

  // ==========================================================================
  // Table answers
  // ==========================================================================

  // Priorities in use are distinct, so the highest matching priority gives
  // the first rule in rule order.
  function automatic [ANSWER_W-1:0] answer(
      input [RIDS-1:0] live, input [RIDS*16-1:0] prio, input [RIDS*KEY_W-1:0] value,
      input [RIDS*KEY_W-1:0] mask, input [RIDS*64-1:0] action, input [KEY_W-1:0] key);
    integer rid;
    reg found;
    reg [15:0] best_prio;
    reg [RID_BITS-1:0] best_rid;
    reg [63:0] best_action;
    begin
      found = 1'b0;
      best_prio = 16'd0;
      best_rid = {RID_BITS{1'b0}};
      best_action = 64'd0;
      for (rid = 0; rid < RIDS; rid = rid + 1) begin
        if (live[rid] && (((key ^ value[rid*KEY_W+:KEY_W]) & mask[rid*KEY_W+:KEY_W]) == 0) &&
            (!found || (prio[rid*16+:16] > best_prio))) begin
          found = 1'b1;
          best_prio = prio[rid*16+:16];
          best_rid = rid[RID_BITS-1:0];
          best_action = action[rid*64+:64];
        end
      end
      answer = {found, best_rid, best_action};
    end
  endfunction

  // The miss action of the harness is zero
  function automatic [0:0] agrees(input [127:0] result, input [ANSWER_W-1:0] wanted);
    reg hit;
    begin
      hit = wanted[ANSWER_W-1];
      agrees = (result[80] == hit) && (result[81] == !hit) && !result[82] && !result[83] &&
          (result[75:64] == (hit ? {{(12 - RID_BITS) {1'b0}}, wanted[64+:RID_BITS]} : 12'd0)) &&
          (result[63:0] == (hit ? wanted[63:0] : 64'd0));
    end
  endfunction

  // ==========================================================================
  // Watched lookup
  // ==========================================================================

  reg [OUT_W-1:0] out_q;
  reg watch_q;
  reg watch_used_q;
  reg watch_new_q;
  reg [AGE_W-1:0] watch_age_q;
  reg [OUT_W-1:0] watch_ahead_q;
  reg [KEY_W-1:0] watch_key_q;
  reg [ANSWER_W-1:0] watch_old_q;
  reg [ANSWER_W-1:0] watch_next_q;

  wire watch_late;
  wire rule_first;
  wire rule_inflight;
  wire watch_done;
  wire [KEY_W-1:0] answer_key;
  wire [ANSWER_W-1:0] answer_now;
  wire [ANSWER_W-1:0] answer_next;

  // One lookup at a free cycle, once WATCH_FROM program commands have
  // started, is watched with a free key, and the others carry key 0. Each
  // watched command follows the previous completion by EARLY + 1 cycles, so
  // a lookup lies in the window of at most one command. GAP_FROM must not
  // exceed WATCH_FROM.
  assign watch_allowed = lk_live && (pre_count >= WATCH_FROM);
  assign watch_start = lk_accept && lk_watch && !watch_used_q && watch_allowed;
  assign rule_first = cmd_first && cmd_rule;
  assign rule_inflight = cmd_inflight && cmd_rule;
  assign watch_late = watch_q && !watch_new_q && rule_first && (watch_age_q < EARLY);
  assign watch_done = watch_q && res_valid && (watch_ahead_q == {OUT_W{1'b0}});
  assign answer_key = watch_q ? watch_key_q : lk_key;
  assign answer_now = answer(
      model_live, model_prio, model_value, model_mask, model_action, answer_key
  );
  assign answer_next = answer(next_live, next_prio, next_value, next_mask, next_action, answer_key);

  always @(posedge clk) begin
    if (!rst_done) begin
      out_q         <= {OUT_W{1'b0}};
      watch_q       <= 1'b0;
      watch_used_q  <= 1'b0;
      watch_new_q   <= 1'b0;
      watch_age_q   <= {AGE_W{1'b0}};
      watch_ahead_q <= {OUT_W{1'b0}};
    end else begin
      out_q <= out_q + lk_accept - res_valid;

      if (watch_start) begin
        watch_q       <= 1'b1;
        watch_used_q  <= 1'b1;
        watch_new_q   <= rule_inflight;
        watch_age_q   <= {AGE_W{1'b0}};
        watch_ahead_q <= out_q - res_valid;
        watch_key_q   <= lk_key;
        watch_old_q   <= answer_now;
        watch_next_q  <= rule_inflight ? answer_next : answer_now;
      end else if (watch_q) begin
        if (watch_age_q != {AGE_W{1'b1}}) watch_age_q <= watch_age_q + 1'b1;
        if (watch_late) begin
          watch_new_q  <= 1'b1;
          watch_next_q <= answer_next;
        end
        if (res_valid) watch_ahead_q <= watch_ahead_q - 1'b1;
        if (watch_done) watch_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  // Sticky marks of the cases the bound must contain. Program 0: an insert
  // with a chain of two moves, a full modify with a move, a restoration
  // move, a watched lookup during a command that moves rules, and a watched
  // lookup whose two tables answer differently. Program 1: an insert and a
  // full modify of 15 moves each, a watched lookup during a 15-move command
  // whose two tables answer differently, and a restoration move made while
  // a command is offered or in flight. Move counts come from the
  // completions.
  localparam [7:0] CHAIN_MAX = RIDS - 1;

  reg seen_chain_q;
  reg seen_modify_move_q;
  reg seen_restore_q;
  reg opened_q;
  reg seen_watch_move_q;
  reg seen_split_q;
  reg watch_cmd_q;
  reg seen_insert_long_q;
  reg seen_modify_long_q;
  reg seen_watch_long_q;
  reg seen_restore_wait_q;

  wire cpl_ok;
  wire [7:0] cpl_moves;
  wire [7:0] cpl_op;
  wire watch_split;

  assign cpl_ok = cpl_fire && (cpl_data[15:8] == 8'h00);
  assign cpl_moves = cpl_data[55:48];
  assign cpl_op = cpl_data[7:0];
  assign watch_split = watch_old_q != watch_next_q;

  always @(posedge clk) begin
    if (!rst_done) begin
      seen_chain_q        <= 1'b0;
      seen_modify_move_q  <= 1'b0;
      seen_restore_q      <= 1'b0;
      opened_q            <= 1'b0;
      seen_watch_move_q   <= 1'b0;
      seen_split_q        <= 1'b0;
      watch_cmd_q         <= 1'b0;
      seen_insert_long_q  <= 1'b0;
      seen_modify_long_q  <= 1'b0;
      seen_watch_long_q   <= 1'b0;
      seen_restore_wait_q <= 1'b0;
    end else begin
      if (cpl_ok && watch_allowed && (cpl_op == 8'h01) && (cpl_moves >= 8'd2)) seen_chain_q <= 1'b1;
      if (cpl_ok && watch_allowed && (cpl_op == 8'h03) && (cpl_moves != 8'd0))
        seen_modify_move_q <= 1'b1;
      if (cmd_first && watch_allowed) opened_q <= 1'b1;
      if (restore_move && opened_q) seen_restore_q <= 1'b1;
      if (watch_start && rule_inflight) watch_cmd_q <= 1'b1;
      else if (cpl_fire) watch_cmd_q <= 1'b0;
      if (watch_cmd_q && cpl_ok && (cpl_moves != 8'd0)) seen_watch_move_q <= 1'b1;
      if (watch_done && watch_split) seen_split_q <= 1'b1;

      if (cpl_ok && opened_q && (cpl_op == 8'h01) && (cpl_moves == CHAIN_MAX))
        seen_insert_long_q <= 1'b1;
      if (cpl_ok && opened_q && (cpl_op == 8'h03) && (cpl_moves == CHAIN_MAX))
        seen_modify_long_q <= 1'b1;
      if (watch_cmd_q && cpl_ok && (cpl_moves == CHAIN_MAX) && watch_split)
        seen_watch_long_q <= 1'b1;
      if (restore_move && (cmd_offered || cmd_pending) && opened_q) seen_restore_wait_q <= 1'b1;
    end
  end

  wire reach_short;
  wire reach_long;

  assign reach_short = seen_chain_q && seen_modify_move_q && seen_restore_q && seen_watch_move_q &&
      seen_split_q;
  assign reach_long = seen_insert_long_q && seen_modify_long_q && seen_watch_long_q &&
      watch_used_q && !watch_q && seen_restore_wait_q;

  // ==========================================================================
  // Properties
  // ==========================================================================

  generate
    if (REACH == 0) begin : g_prove
      // old or new table
      always @(posedge clk) begin
        if (rst_done && watch_done)
          assert (agrees(res_data, watch_old_q) || agrees(res_data, watch_next_q));
      end

      // one result per lookup, and every legal command is done in time
      always @(posedge clk) begin
        if (rst_done) begin
          assert (!(res_valid && (out_q == {OUT_W{1'b0}})));
          if (cpl_fire) assert (cpl_data[15:8] == 8'h00);
          if (LIMIT != 0) assert (!(cmd_pending && (cmd_elapsed > LIMIT)));
        end
      end
    end else begin : g_reach
      // Fails exactly when a trace within the depth holds every case
      always @(posedge clk) begin
        if (rst_done) assert (!((PROGRAM == 0) ? reach_short : reach_long));
      end
    end
  endgenerate

endmodule
