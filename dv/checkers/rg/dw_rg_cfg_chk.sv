// ============================================================================
// dw_rg_cfg_chk.sv: protected configuration register checks
// ============================================================================

module dw_rg_cfg_chk #(
    parameter int SPAN     = 128,
    parameter int ADDR_W   = 24,
    parameter int PROFILES = 16,
    parameter int RANGES   = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic [    SPAN-1:0] word_wr,
    input logic [    SPAN-1:0] word_inj,
    input logic [    SPAN-1:0] word_wb,
    input logic [    SPAN-1:0] word_bad,
    input logic                wr_en,
    input logic                wr_hold,
    input logic                ev_valid,
    input logic [  ADDR_W-1:0] ev_addr,
    input logic [PROFILES-1:0] cfg_bad,
    input logic                stage_bad,
    input logic                hi_write,
    input logic                wr_error
);

  localparam int RANGE_FIRST = 'h100;
  localparam int RANGE_LAST = 'h17C;
  localparam int PROF_FIRST = 'h400;
  localparam int PROF_LAST = 'h5FC;
  localparam int STAGE_ADDR = 'h600;
  localparam int FIRST_MISS = RANGES + PROFILES;

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(word_wr))
  else $error("two configuration registers written in one cycle");

  a_one_injection :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(word_inj))
  else $error("two configuration registers injected in one cycle");

  a_one_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(word_wb))
  else $error("two write-backs in one cycle");

  a_write_back_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (word_wb & (word_wr | word_inj)) == '0)
  else $error("write-back collides with a write or an injection");

  a_no_write_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wr_hold |-> !wr_en)
  else $error("register write while a damage mark is held");

  a_event_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid |-> (int'(ev_addr) >= RANGE_FIRST && int'(ev_addr) <= RANGE_LAST) ||
                   (int'(ev_addr) >= PROF_FIRST && int'(ev_addr) <= PROF_LAST) ||
                   int'(ev_addr) == STAGE_ADDR)
  else $error("configuration error event with address 0x%06h", ev_addr);

  a_range_damage_everywhere :
  assert property (@(posedge clk) disable iff (!rst_n) |word_bad[RANGES-1:0] |-> &cfg_bad)
  else $error("damaged range checker leaves a profile unmarked");

  a_damaged_stage_not_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_bad && hi_write |-> wr_error && word_wr[FIRST_MISS+:2*PROFILES] == '0)
  else $error("high half committed a damaged staged low half");

  c_stage_refusal :
  cover property (@(posedge clk) disable iff (!rst_n) stage_bad && hi_write);

  c_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) word_wb != '0);

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(wr_hold));

endmodule
