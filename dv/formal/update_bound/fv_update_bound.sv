// ============================================================================
// fv_update_bound.sv: update completion time under full lookup load
// ============================================================================

module fv_update_bound #(
    parameter integer PRELOAD   = 0,
    parameter integer FREE_CMDS = -1,
    parameter integer LIMIT     = 392
) (
    input wire        clk,
    input wire [ 1:0] cmd_kind,
    input wire        cmd_actonly,
    input wire [ 3:0] cmd_rid,
    input wire [ 4:0] cmd_prio,
    input wire [11:0] cmd_value,
    input wire [11:0] cmd_mask,
    input wire [ 3:0] cmd_action
);

  localparam integer RID_BITS = 4;
  localparam integer KEY_W = 12;

  // LIMIT is the update limit of the proof build (392 cycles from the first
  // command beat) or a tighter bound that implies it with a shallower
  // depth. With LIMIT 0 only the token wait is checked.
  localparam integer ELAPSED_W = 9;

  // Slots an update token may wait for a slot
  localparam integer TOKEN_WAIT_MAX = 4;

  // ==========================================================================
  // Reset and environment
  // ==========================================================================

  reg rst_done = 1'b0;

  always @(posedge clk) rst_done <= 1'b1;

  wire cmd_first;
  wire cmd_inflight;
  wire cpl_fire;
  wire [255:0] cpl_data;
  wire tok_valid;
  wire tok_ready;
  wire tok_verify;

  fv_update_env #(
      .RID_BITS (RID_BITS),
      .CMD_GAP  (0),
      .KEY_W    (KEY_W),
      .TIES     (1),
      .PRELOAD  (PRELOAD),
      .FREE_CMDS(FREE_CMDS)
  ) u_env (
      .clk         (clk),
      .rst_n       (rst_done),
      .lk_key      ({KEY_W{1'b0}}),
      .cmd_kind    (cmd_kind),
      .cmd_actonly (cmd_actonly),
      .cmd_rid     (cmd_rid),
      .cmd_prio    ({11'd0, cmd_prio}),
      .cmd_value   (cmd_value),
      .cmd_mask    (cmd_mask),
      .cmd_action  ({60'd0, cmd_action}),
      .lk_live     (),
      .pre_count   (),
      .lk_accept   (),
      .res_valid   (),
      .res_data    (),
      .cmd_first   (cmd_first),
      .cmd_inflight(cmd_inflight),
      .cmd_rule    (),
      .cpl_fire    (cpl_fire),
      .cpl_data    (cpl_data),
      .restore_move(),
      .tok_valid   (tok_valid),
      .tok_ready   (tok_ready),
      .tok_verify  (tok_verify),
      .model_live  (),
      .model_prio  (),
      .model_value (),
      .model_mask  (),
      .model_action(),
      .next_live   (),
      .next_prio   (),
      .next_value  (),
      .next_mask   (),
      .next_action ()
  );

  // ==========================================================================
  // Completion time
  // ==========================================================================

  // Cycles since the first beat of the command in flight, saturating
  reg [ELAPSED_W-1:0] elapsed_q;
  reg waiting_q;

  always @(posedge clk) begin
    if (!rst_done) begin
      elapsed_q <= {ELAPSED_W{1'b0}};
      waiting_q <= 1'b0;
    end else begin
      if (cmd_first) begin
        elapsed_q <= {{(ELAPSED_W - 1) {1'b0}}, 1'b1};
      end else if (elapsed_q != {ELAPSED_W{1'b1}}) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      if (cmd_first) waiting_q <= 1'b1;
      else if (cpl_fire) waiting_q <= 1'b0;
    end
  end

  // Slots an update token has waited. A read-verified column write waits
  // for an empty slot instead and is not counted.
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

  // every command completes within the limit, and is done
  generate
    if (LIMIT != 0) begin : g_limit
      always @(posedge clk) begin
        if (rst_done) begin
          assert (!(waiting_q && (elapsed_q > LIMIT)));
          if (cpl_fire) assert (cpl_data[15:8] == 8'h00);
        end
      end
    end
  endgenerate

  // token wait under lookups in every cycle
  always @(posedge clk) begin
    if (rst_done) assert (token_wait_q <= TOKEN_WAIT_MAX);
  end

endmodule
