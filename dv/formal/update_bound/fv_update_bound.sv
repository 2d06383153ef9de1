// ============================================================================
// fv_update_bound.sv: update completion time under full lookup load
// ============================================================================

module fv_update_bound #(
    parameter integer PRELOAD    = 0,
    parameter integer PROGRAM    = 0,
    parameter integer FREE_CMDS  = -1,
    parameter integer FIXED_KEYS = 0,
    parameter integer ONLY_KIND  = -1,
    parameter integer ONLY_RID   = -1,
    parameter integer LATE_CHECK = 0,
    parameter integer LIMIT      = 392,
    parameter integer WATCH_BEAT = 0,
    parameter integer CHECK_BY   = 0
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

  // Slots an update token may wait for a slot
  localparam integer TOKEN_WAIT_MAX = 4;

  // WATCH_BEAT counts first beats from the bind (1) and names the command
  // whose limit the depth must reach. CHECK_BY is the last cycle the depth
  // checks. Both 0 leave the reach check out.

  // ==========================================================================
  // Reset and environment
  // ==========================================================================

  reg rst_done = 1'b0;

  always @(posedge clk) rst_done <= 1'b1;

  wire cmd_first;
  wire cmd_inflight;
  wire cmd_pending;
  wire [8:0] cmd_elapsed;
  wire cpl_fire;
  wire [255:0] cpl_data;
  wire tok_valid;
  wire tok_ready;
  wire tok_verify;
  wire [KEY_W-1:0] free_value;
  wire [KEY_W-1:0] free_mask;
  wire [3:0] free_action;
  wire [1:0] free_kind;
  wire free_actonly;
  wire [RID_BITS-1:0] free_rid;

  // With FIXED_KEYS set, a free command carries a zero value, mask and
  // action, so only its kind, rule ID and priority are free and any effect
  // of those bits on the update time is left out.
  assign free_value = (FIXED_KEYS != 0) ? {KEY_W{1'b0}} : cmd_value;
  assign free_mask = (FIXED_KEYS != 0) ? {KEY_W{1'b0}} : cmd_mask;
  assign free_action = (FIXED_KEYS != 0) ? 4'd0 : cmd_action;

  // ONLY_KIND of 0 to 3 sends only INSERT, DELETE, full MODIFY or
  // action-only MODIFY
  assign free_kind = (ONLY_KIND < 0) ? cmd_kind : (ONLY_KIND == 3) ? 2'd2 : ONLY_KIND[1:0];
  assign free_actonly = (ONLY_KIND < 0) ? cmd_actonly : (ONLY_KIND == 3);

  // A fixed rule ID, for an insert into a profile with one unused ID
  assign free_rid = (ONLY_RID < 0) ? cmd_rid : ONLY_RID[RID_BITS-1:0];

  fv_update_env #(
      .RID_BITS (RID_BITS),
      .CMD_GAP  (0),
      .KEY_W    (KEY_W),
      .TIES     (1),
      .PRELOAD  (PRELOAD),
      .PROGRAM  (PROGRAM),
      .GAP_FROM (0),
      .FREE_CMDS(FREE_CMDS)
  ) u_env (
      .clk         (clk),
      .rst_n       (rst_done),
      .lk_key      ({KEY_W{1'b0}}),
      .cmd_kind    (free_kind),
      .cmd_actonly (free_actonly),
      .cmd_rid     (free_rid),
      .cmd_prio    ({11'd0, cmd_prio}),
      .cmd_value   (free_value),
      .cmd_mask    (free_mask),
      .cmd_action  ({60'd0, free_action}),
      .lk_live     (),
      .pre_count   (),
      .lk_accept   (),
      .res_valid   (),
      .res_data    (),
      .cmd_first   (cmd_first),
      .cmd_inflight(cmd_inflight),
      .cmd_rule    (),
      .cmd_offered (),
      .cmd_pending (cmd_pending),
      .cmd_elapsed (cmd_elapsed),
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
  // Token wait
  // ==========================================================================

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

  // Sticky marks of a refused command and of a token that waited too long
  reg refused_q;
  reg token_late_q;

  always @(posedge clk) begin
    if (!rst_done) begin
      refused_q    <= 1'b0;
      token_late_q <= 1'b0;
    end else begin
      if (cpl_fire && (cpl_data[15:8] != 8'h00)) refused_q <= 1'b1;
      if (token_wait_q > TOKEN_WAIT_MAX) token_late_q <= 1'b1;
    end
  end

  // With LATE_CHECK set, the checks are made once per command, LIMIT + 1
  // cycles after its first beat. A command still pending then breaks the
  // limit just as the check made every cycle would find, and the refusal and
  // token marks are sticky, so only what follows the last such cycle of a
  // run goes unchecked. After a fixed program the first beat of a free
  // command comes at a fixed cycle, and the solver answers one query per
  // command instead of one per step.
  generate
    if (LATE_CHECK != 0) begin : g_late
      always @(posedge clk) begin
        if (rst_done && (cmd_elapsed == LIMIT + 1))
          assert (!cmd_pending && !refused_q && !token_late_q);
      end
    end else begin : g_steps
      // every command completes within the limit, and is done
      if (LIMIT != 0) begin : g_limit
        always @(posedge clk) begin
          if (rst_done) begin
            assert (!(cmd_pending && (cmd_elapsed > LIMIT)));
            if (cpl_fire) assert (cpl_data[15:8] == 8'h00);
          end
        end
      end

      // token wait under lookups in every cycle
      always @(posedge clk) begin
        if (rst_done) assert (token_wait_q <= TOKEN_WAIT_MAX);
      end
    end
  endgenerate

  // ==========================================================================
  // Depth reaches the watched command's limit
  // ==========================================================================

  // The watched command's first beat moves with the engine's timing. A run
  // too short to reach its limit fails here instead of passing unchecked.
  reg [11:0] cycle_q = 12'd0;
  reg [ 5:0] beat_count_q;
  reg        watch_done_q;

  always @(posedge clk) begin
    if (cycle_q != 12'hfff) cycle_q <= cycle_q + 12'd1;
  end

  always @(posedge clk) begin
    if (!rst_done) begin
      beat_count_q <= 6'd0;
      watch_done_q <= 1'b0;
    end else begin
      if (cmd_first && (beat_count_q != 6'h3f)) beat_count_q <= beat_count_q + 6'd1;
      if ((beat_count_q == WATCH_BEAT) && (cmd_elapsed == LIMIT + 1)) watch_done_q <= 1'b1;
      if (beat_count_q > WATCH_BEAT) watch_done_q <= 1'b1;
    end
  end

  generate
    if (WATCH_BEAT != 0) begin : g_reach
      always @(posedge clk) begin
        if (rst_done && (cycle_q == CHECK_BY)) assert (watch_done_q);
      end
    end
  endgenerate

endmodule
