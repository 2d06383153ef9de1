// ============================================================================
// dw_ue_pair_chk.sv: BIND check of the pair's free bitmap words
// ============================================================================

module dw_ue_pair_chk #(
    parameter int         Slots     = 32,
    parameter int         WordW     = 32,
    parameter int         OccWords  = 4,
    parameter int         PairW     = 1,
    parameter logic [4:0] BindState = 5'd6,
    parameter logic [4:0] HoldState = 5'd23,
    parameter logic [2:0] ProgBind  = 3'd5,
    parameter logic [7:0] NotEmpty  = 8'h05
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         4:0] ex_state_q,
    input logic [         2:0] ex_prog_q,
    input logic [         7:0] ex_status_q,
    input logic [   PairW-1:0] ex_pair,
    input logic [OccWords-1:0] sh_occ_ded,
    input logic [OccWords-1:0] sh_occ_err
);

  // Free bitmap words of the command's pair
  logic [OccWords-1:0] pair_words;
  logic pair_ded;
  logic pair_err;
  logic decide;

  always_comb begin
    for (int word = 0; word < OccWords; word++)
    pair_words[word] = ((word * WordW) / (2 * Slots)) == int'(ex_pair);
  end

  assign pair_ded = |(sh_occ_ded & pair_words);
  assign pair_err = |(sh_occ_err & pair_words);
  assign decide   = (ex_state_q == BindState);

  // Decision cycles
  a_bind_waits_rebuild :
  assert property (@(posedge clk) disable iff (!rst_n) decide && pair_err |=> ex_state_q == HoldState)
  else $error("BIND decided while a free bitmap word of its pair awaits its rebuild");

  a_bind_refused_damaged :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && pair_ded && !pair_err |=> ex_prog_q != ProgBind && ex_status_q == NotEmpty)
  else $error("BIND accepted over a free bitmap word of its pair with a double-bit error");

  c_bind_hold :
  cover property (@(posedge clk) disable iff (!rst_n) decide && pair_err);

  c_bind_lost_word :
  cover property (@(posedge clk) disable iff (!rst_n) decide && pair_ded && !pair_err);

endmodule
