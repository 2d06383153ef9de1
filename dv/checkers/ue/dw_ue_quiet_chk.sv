// ============================================================================
// dw_ue_quiet_chk.sv: restoration ends on an idle table
// ============================================================================

module dw_ue_quiet_chk #(
    parameter int Positions = 128,
    parameter int Blocks = 8,
    parameter logic [2:0] PickState = 3'd0
) (
    input logic       clk,
    input logic       rst_n,
    input logic       rs_clear,
    input logic       rs_idle,
    input logic       rs_want,
    input logic       rs_done,
    input logic [2:0] rs_state_q
);

  localparam int CountW = 32;

  // Datasheet bound: four restoration moves per position of the table after
  // the last command
  localparam int QuietMoves = 4 * Positions;

  // Planning between two moves: a plan of a few cycles for every block that
  // cannot be refilled, up to three walks over the free positions, and moves
  // that wait for a rebuild of their row
  localparam int RebuildWait = 4096;
  localparam int PlanCycles = 8 * Blocks + 4 * Positions + RebuildWait;

  // Moves of one plan, from leaving the pick state to its return, and since
  // the last command
  logic [CountW-1:0] plan_moves_q;
  logic [CountW-1:0] idle_moves_q;
  logic [CountW-1:0] plan_cycles_q;
  logic in_plan_q;

  wire plan_start = !in_plan_q && rs_state_q != PickState;
  wire plan_end = in_plan_q && rs_state_q == PickState;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_moves_q <= '0;
      idle_moves_q <= '0;
      plan_cycles_q <= '0;
      in_plan_q <= 1'b0;
    end else begin
      in_plan_q <= rs_state_q != PickState;
      if (plan_start) plan_moves_q <= '0;
      else if (rs_done) plan_moves_q <= plan_moves_q + 1'b1;
      if (rs_clear) idle_moves_q <= '0;
      else if (rs_done) idle_moves_q <= idle_moves_q + 1'b1;
      if (rs_clear || rs_done || !rs_want) plan_cycles_q <= '0;
      else if (rs_idle) plan_cycles_q <= plan_cycles_q + 1'b1;
    end
  end

  // A walk moves its vacancy one position toward the target per move
  a_plan_moves :
  assert property (@(posedge clk) disable iff (!rst_n) plan_moves_q <= CountW'(Positions))
  else $error("restoration plan of %0d moves", plan_moves_q);

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle_moves_q <= CountW'(QuietMoves))
  else $error("%0d restoration moves since the last command", idle_moves_q);

  // Once the moves are spent, restoration no longer asks for the engine
  a_quiet_want :
  assert property (@(posedge clk) disable iff (!rst_n)
                   idle_moves_q == CountW'(QuietMoves) && !rs_clear |=> !rs_want)
  else $error("restoration wants the engine after %0d moves", QuietMoves);

  a_plan_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) plan_cycles_q <= CountW'(PlanCycles))
  else $error("restoration planned %0d idle cycles without a move", plan_cycles_q);

  c_plan_end :
  cover property (@(posedge clk) disable iff (!rst_n) plan_end && plan_moves_q > 1);

endmodule
