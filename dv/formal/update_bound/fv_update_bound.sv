// ============================================================================
// fv_update_bound.sv: update token wait under full lookup load
// ============================================================================

module fv_update_bound (
    input wire        clk,
    input wire [11:0] lk_key,
    input wire        cmd_go,
    input wire [ 1:0] cmd_kind,
    input wire        cmd_actonly,
    input wire [ 2:0] cmd_rid,
    input wire [ 2:0] cmd_prio,
    input wire [11:0] cmd_value,
    input wire [11:0] cmd_mask,
    input wire [ 3:0] cmd_action
);

  localparam integer RIDS = 8;
  localparam integer KEY_W = 12;

  // ==========================================================================
  // Reset and environment
  // ==========================================================================

  reg rst_done = 1'b0;

  always @(posedge clk) rst_done <= 1'b1;

  wire tok_valid;
  wire tok_ready;
  wire tok_verify;

  fv_update_env #(
      .RID_LIMIT(RIDS),
      .CMD_GAP  (0),
      .LK_ALWAYS(1),
      .KEY_W    (KEY_W)
  ) u_env (
      .clk            (clk),
      .rst_n          (rst_done),
      .lk_offer       (1'b1),
      .lk_key         (lk_key),
      .cmd_go         (cmd_go),
      .cmd_kind       (cmd_kind),
      .cmd_actonly    (cmd_actonly),
      .cmd_rid        (cmd_rid),
      .cmd_prio       ({13'd0, cmd_prio}),
      .cmd_value      (cmd_value),
      .cmd_mask       (cmd_mask),
      .cmd_action     ({60'd0, cmd_action}),
      .preload_done   (),
      .program_done   (),
      .lk_accept      (),
      .res_valid      (),
      .res_data       (),
      .cmd_offer_first(),
      .cmd_first      (),
      .cmd_inflight   (),
      .cmd_rule       (),
      .cpl_fire       (),
      .cpl_data       (),
      .tok_valid      (tok_valid),
      .tok_ready      (tok_ready),
      .tok_verify     (tok_verify),
      .model_live     (),
      .model_prio     (),
      .model_value    (),
      .model_mask     (),
      .model_action   (),
      .next_live      (),
      .next_prio      (),
      .next_value     (),
      .next_mask      (),
      .next_action    ()
  );

  // ==========================================================================
  // Token wait
  // ==========================================================================

  // Slots an update token has waited. A read-verified column write waits
  // for an empty slot instead and is not counted.
  localparam integer TOKEN_WAIT_MAX = 4;

  reg [2:0] token_wait_q;

  always @(posedge clk) begin
    if (!rst_done || !tok_valid || tok_ready || tok_verify) begin
      token_wait_q <= 3'd0;
    end else if (token_wait_q != 3'd7) begin
      token_wait_q <= token_wait_q + 3'd1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // token wait under lookups in every cycle
  always @(posedge clk) begin
    if (rst_done) assert (token_wait_q <= TOKEN_WAIT_MAX);
  end

endmodule
