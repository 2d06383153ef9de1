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
    input logic [PROFILES-1:0] cfg_bad
);

  localparam int RANGE_FIRST = 'h100;
  localparam int RANGE_LAST = 'h17C;
  localparam int PROF_FIRST = 'h400;
  localparam int PROF_LAST = 'h5FC;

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
                   (int'(ev_addr) >= PROF_FIRST && int'(ev_addr) <= PROF_LAST))
  else $error("configuration error event with address 0x%06h", ev_addr);

  a_range_damage_everywhere :
  assert property (@(posedge clk) disable iff (!rst_n) |word_bad[RANGES-1:0] |-> &cfg_bad)
  else $error("damaged range checker leaves a profile unmarked");

  c_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) word_wb != '0);

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(wr_hold));

endmodule
