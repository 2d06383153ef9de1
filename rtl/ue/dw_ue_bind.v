// ============================================================================
// dw_ue_bind.v: engine pair bindings with check bits
// ============================================================================

module dw_ue_bind (
    clk,
    rst_n,
    bd_wr_en,
    bd_wr_pair,
    bd_wr_value,
    bd_resend_take,
    bd_resend_pair,
    rg_bind_inj_ue,
    rg_inj_addr,
    rg_inj_bit0,
    rg_inj_bit1,
    rg_inj_two,
    ss_bind_pick,
    ss_bind_copy,
    ss_bind_copy_ok,
    ss_bind_written,
    ue_bind_state,
    ue_bind_lost,
    ue_bind_err_valid,
    ue_bind_err_ded,
    ue_bind_err_syndrome,
    ue_bind_err_addr
);

  `include "dw_acl_defs.vh"

  localparam integer INJ_POS_W = 16;
  localparam integer FLIGHT_W = 3;
  localparam integer ENGINE_ADDR_BIT = 16;

  localparam integer BIND_CHK_W = dw_chk_w(BIND_W);
  localparam integer BIND_CW_W = BIND_W + BIND_CHK_W;
  localparam [BIND_CW_W-1:0] BIND_CW_ONE = 1;
  localparam [FLIGHT_W-1:0] FLIGHT_MAX = {FLIGHT_W{1'b1}};
  localparam [LOG_ADDR_W-1:0] ENGINE_ADDR_ONE = 1;
  localparam [LOG_ADDR_W-1:0] BIND_EVENT_BASE =
      {{(LOG_ADDR_W - AXIL_ADDR_W) {1'b0}}, REG_BIND_BASE} | (ENGINE_ADDR_ONE << ENGINE_ADDR_BIT);

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire bd_wr_en;
  input wire [PAIR_W-1:0] bd_wr_pair;
  input wire [BIND_W-1:0] bd_wr_value;
  input wire bd_resend_take;
  input wire [PAIR_W-1:0] bd_resend_pair;

  input wire rg_bind_inj_ue;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the pair field of the BIND offset is read
  input wire [LOG_ADDR_W-1:0] rg_inj_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [INJ_POS_W-1:0] rg_inj_bit0;
  input wire [INJ_POS_W-1:0] rg_inj_bit1;
  input wire rg_inj_two;

  input wire ss_bind_pick;
  input wire [PAIRS*BIND_W-1:0] ss_bind_copy;
  input wire [PAIRS-1:0] ss_bind_copy_ok;
  input wire [PAIRS-1:0] ss_bind_written;

  output wire [PAIRS*BIND_W-1:0] ue_bind_state;
  output wire [PAIRS-1:0] ue_bind_lost;
  output wire ue_bind_err_valid;
  output wire ue_bind_err_ded;
  output wire [LOG_SYN_W-1:0] ue_bind_err_syndrome;
  output wire [LOG_ADDR_W-1:0] ue_bind_err_addr;

  // ==========================================================================
  // Write and injection
  // ==========================================================================

  wire [BIND_CHK_W-1:0] bd_wr_chk;
  wire [PAIR_W-1:0] bd_inj_pair;
  wire [BIND_CW_W-1:0] bd_inj_flip;

  dw_secded_enc #(
      .DATA_W(BIND_W)
  ) u_wr_enc (
      .data (bd_wr_value),
      .check(bd_wr_chk)
  );

  // A bit named twice flips nothing, and positions past the code word flip
  // nothing
  assign bd_inj_pair = rg_inj_addr[2+:PAIR_W];
  assign bd_inj_flip = (BIND_CW_ONE << rg_inj_bit0) ^
      ({BIND_CW_W{rg_inj_two}} & (BIND_CW_ONE << rg_inj_bit1));

  // ==========================================================================
  // Binding words
  // ==========================================================================

  wire [PAIRS-1:0] bd_written;
  wire [PAIRS-1:0] bd_inj;
  wire [PAIRS-1:0] bd_touch;
  wire [PAIRS-1:0] bd_single;
  wire [PAIRS-1:0] bd_double;
  wire [PAIRS*BIND_CHK_W-1:0] bd_syndrome;
  wire [PAIRS-1:0] bd_source_ok;
  wire [PAIRS-1:0] bd_rebuild;
  reg [PAIRS-1:0] bd_reported_q;
  wire [PAIRS-1:0] bd_wb;
  wire [PAIRS-1:0] bd_ded_take;

  genvar p;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      localparam [PAIR_W-1:0] PAIR_ID = p;

      reg [BIND_W-1:0] bd_data_q;
      reg [BIND_CHK_W-1:0] bd_chk_q;
      reg [FLIGHT_W-1:0] bd_flight_q;
      wire [BIND_W-1:0] bd_value;
      wire [BIND_CHK_W-1:0] bd_value_chk;
      wire [BIND_W-1:0] bd_copy;
      wire [BIND_CHK_W-1:0] bd_copy_chk;
      wire [BIND_CW_W-1:0] bd_base;
      wire bd_sent;

      assign bd_written[p] = bd_wr_en & (bd_wr_pair == PAIR_ID);
      assign bd_inj[p] = rg_bind_inj_ue & (bd_inj_pair == PAIR_ID);
      assign bd_touch[p] = bd_written[p] | bd_inj[p];
      assign bd_copy = ss_bind_copy[p*BIND_W+:BIND_W];

      dw_secded_dec #(
          .DATA_W(BIND_W)
      ) u_dec (
          .data_in     (bd_data_q),
          .check_in    (bd_chk_q),
          .data_out    (bd_value),
          .syndrome    (bd_syndrome[p*BIND_CHK_W+:BIND_CHK_W]),
          .single_error(bd_single[p]),
          .double_error(bd_double[p])
      );

      dw_secded_enc #(
          .DATA_W(BIND_W)
      ) u_wb_enc (
          .data (bd_value),
          .check(bd_value_chk)
      );

      dw_secded_enc #(
          .DATA_W(BIND_W)
      ) u_copy_enc (
          .data (bd_copy),
          .check(bd_copy_chk)
      );

      // Bind tokens of the pair not yet applied to the lookup copy. Every
      // write here and every resend sends one, so the lookup copy holds this
      // copy's value once the count is back at zero. The engine has at most
      // three in flight, well inside the count.
      assign bd_sent = bd_written[p] | (bd_resend_take & (bd_resend_pair == PAIR_ID));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bd_flight_q <= {FLIGHT_W{1'b0}};
        end else if (bd_sent && !ss_bind_written[p]) begin
          if (bd_flight_q != FLIGHT_MAX) bd_flight_q <= bd_flight_q + 1'b1;
        end else if (!bd_sent && ss_bind_written[p]) begin
          if (bd_flight_q != {FLIGHT_W{1'b0}}) bd_flight_q <= bd_flight_q - 1'b1;
        end
      end

      assign bd_source_ok[p] = ss_bind_copy_ok[p] & (bd_flight_q == {FLIGHT_W{1'b0}});
      assign bd_rebuild[p] = bd_double[p] & bd_source_ok[p] & bd_reported_q[p];

      // A write wins over an injection in the same cycle, which then flips
      // bits of the written word
      assign bd_base = bd_written[p] ? {bd_wr_chk, bd_wr_value} : {bd_chk_q, bd_data_q};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bd_data_q <= {BIND_W{1'b0}};
          bd_chk_q  <= {BIND_CHK_W{1'b0}};
        end else if (bd_touch[p]) begin
          {bd_chk_q, bd_data_q} <= bd_base ^ (bd_inj[p] ? bd_inj_flip : {BIND_CW_W{1'b0}});
        end else if (bd_rebuild[p]) begin
          bd_data_q <= bd_copy;
          bd_chk_q  <= bd_copy_chk;
        end else if (bd_wb[p]) begin
          bd_data_q <= bd_value;
          bd_chk_q  <= bd_value_chk;
        end
      end

      // Readers see the lookup copy in place of a damaged word as soon as
      // that copy can stand in for it
      assign ue_bind_state[p*BIND_W+:BIND_W] = (bd_double[p] & bd_source_ok[p]) ? bd_copy :
          bd_value;
    end
  endgenerate

  assign ue_bind_lost = bd_double & ~bd_source_ok;

  // ==========================================================================
  // Error reports
  // ==========================================================================

  wire [PAIRS-1:0] bd_ded_req;
  wire [PAIRS-1:0] bd_sec_req;

  // One report per cycle, a double-bit error first. The lookup copy reports
  // first, and an error not taken is found again next cycle, because its
  // write-back or rebuild waits for the report.
  assign bd_ded_req = bd_double & ~bd_reported_q & ~bd_touch;
  assign bd_sec_req = bd_single & ~bd_touch;

  // Events carry the BIND offset of the pair with the engine copy bit set
  dw_secded_pick #(
      .WORDS    (PAIRS),
      .INDEX_W  (PAIR_W),
      .CHECK_W  (BIND_CHK_W),
      .SYN_W    (LOG_SYN_W),
      .ADDR_W   (LOG_ADDR_W),
      .ADDR_BASE(BIND_EVENT_BASE)
  ) u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .sec_req     (bd_sec_req),
      .ded_req     (bd_ded_req),
      .grant       (~ss_bind_pick),
      .syndrome    (bd_syndrome),
      .wb_select   (bd_wb),
      .ded_select  (bd_ded_take),
      .err_valid   (ue_bind_err_valid),
      .err_ded     (ue_bind_err_ded),
      .err_syndrome(ue_bind_err_syndrome),
      .err_addr    (ue_bind_err_addr)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_reported_q <= {PAIRS{1'b0}};
    end else begin
      bd_reported_q <= (bd_reported_q | bd_ded_take) & bd_double & ~bd_touch & ~bd_rebuild;
    end
  end

endmodule
