// ============================================================================
// fv_update_atomic.sv: lookups during updates see old or new table
// ============================================================================

module fv_update_atomic (
    input wire        clk,
    input wire [11:0] lk_key,
    input wire        lk_watch
);

  localparam integer RIDS = 8;
  localparam integer KEY_W = 12;
  localparam integer ANSWER_W = 1 + 3 + 64;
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

  wire lk_accept;
  wire res_valid;
  wire [127:0] res_data;
  wire cmd_offer_first;
  wire cmd_first;
  wire cmd_inflight;
  wire cmd_rule;
  wire program_done;
  wire watch_start;
  wire cpl_fire;
  wire [255:0] cpl_data;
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
      .RID_LIMIT(RIDS),
      .CMD_GAP  (EARLY + 1),
      .LK_ALWAYS(1),
      .KEY_W    (KEY_W),
      .QUIET    (6),
      .PROGRAM  (10)
  ) u_env (
      .clk            (clk),
      .rst_n          (rst_done),
      .lk_offer       (1'b1),
      .lk_key         (watch_start ? lk_key : {KEY_W{1'b0}}),
      .cmd_go         (1'b0),
      .cmd_kind       (2'd0),
      .cmd_actonly    (1'b0),
      .cmd_rid        (3'd0),
      .cmd_prio       (16'd0),
      .cmd_value      (12'd0),
      .cmd_mask       (12'd0),
      .cmd_action     (64'd0),
      .preload_done   (),
      .program_done   (program_done),
      .lk_accept      (lk_accept),
      .res_valid      (res_valid),
      .res_data       (res_data),
      .cmd_offer_first(cmd_offer_first),
      .cmd_first      (cmd_first),
      .cmd_inflight   (cmd_inflight),
      .cmd_rule       (cmd_rule),
      .cpl_fire       (cpl_fire),
      .cpl_data       (cpl_data),
      .tok_valid      (),
      .tok_ready      (),
      .tok_verify     (),
      .model_live     (model_live),
      .model_prio     (model_prio),
      .model_value    (model_value),
      .model_mask     (model_mask),
      .model_action   (model_action),
      .next_live      (next_live),
      .next_prio      (next_prio),
      .next_value     (next_value),
      .next_mask      (next_mask),
      .next_action    (next_action)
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
    reg [2:0] best_rid;
    reg [63:0] best_action;
    begin
      found = 1'b0;
      best_prio = 16'd0;
      best_rid = 3'd0;
      best_action = 64'd0;
      for (rid = 0; rid < RIDS; rid = rid + 1) begin
        if (live[rid] && (((key ^ value[rid*KEY_W+:KEY_W]) & mask[rid*KEY_W+:KEY_W]) == 0) &&
            (!found || (prio[rid*16+:16] > best_prio))) begin
          found = 1'b1;
          best_prio = prio[rid*16+:16];
          best_rid = rid[2:0];
          best_action = action[rid*64+:64];
        end
      end
      answer = {found, best_rid, best_action};
    end
  endfunction

  function automatic [0:0] agrees(input [127:0] result, input [ANSWER_W-1:0] wanted);
    reg hit;
    begin
      hit = wanted[ANSWER_W-1];
      agrees = (result[80] == hit) && (result[81] == !hit) && !result[82] && !result[83] &&
          (result[75:64] == (hit ? {9'd0, wanted[66:64]} : 12'd0)) &&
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

  // Lookups are offered in every cycle once the quiet inserts are done. One
  // of them is watched in a trace, and the others carry key 0. Lookups
  // change no table, so their keys cannot change the watched result.
  assign watch_start = lk_accept && lk_watch && !watch_used_q;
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
  // Properties
  // ==========================================================================

  // old or new table
  always @(posedge clk) begin
    if (rst_done && watch_done)
      assert (agrees(res_data, watch_old_q) || agrees(res_data, watch_next_q));
  end

  // one result per lookup, and every legal command is done
  always @(posedge clk) begin
    if (rst_done) begin
      assert (!(res_valid && (out_q == {OUT_W{1'b0}})));
      if (cpl_fire) assert (cpl_data[15:8] == 8'h00);
    end
  end

  // The program has ended by this cycle, so the depth covers all of it
  localparam integer PROGRAM_END = 600;

  reg [9:0] cycle_q = 10'd0;

  always @(posedge clk) begin
    if (cycle_q != 10'h3ff) cycle_q <= cycle_q + 10'd1;
    if (cycle_q == PROGRAM_END) assert (program_done);
  end

endmodule
