// ============================================================================
// dw_sr_inj.v: error injection tokens and shadow hand-off
// ============================================================================

module dw_sr_inj (
    clk,
    rst_n,
    acl_init_done,
    rg_inj_go,
    rg_inj_table,
    rg_inj_addr,
    rg_inj_bit0,
    rg_inj_bit1,
    rg_inj_two,
    in_tok_valid,
    in_tok_ready,
    in_tok_data,
    sr_sh_inj_go,
    sr_sh_inj_table,
    sr_sh_inj_addr,
    sr_sh_inj_bit0,
    sr_sh_inj_bit1,
    sr_sh_inj_two,
    sh_inj_done,
    sr_inj_done
);

  `include "dw_acl_defs.vh"
  `include "dw_sr_defs.vh"

  localparam integer STAGE_LAST_INDEX = STAGES - 1;
  localparam [STAGE_W-1:0] STAGE_LAST = STAGE_LAST_INDEX[STAGE_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire acl_init_done;

  input wire rg_inj_go;
  input wire [ERR_TABLE_W-1:0] rg_inj_table;
  input wire [LOG_ADDR_W-1:0] rg_inj_addr;
  input wire [INJ_BIT_IN_W-1:0] rg_inj_bit0;
  input wire [INJ_BIT_IN_W-1:0] rg_inj_bit1;
  input wire rg_inj_two;

  output wire in_tok_valid;
  input wire in_tok_ready;
  output reg [TOK_W-1:0] in_tok_data;

  output reg sr_sh_inj_go;
  output reg [ERR_TABLE_W-1:0] sr_sh_inj_table;
  output reg [LOG_ADDR_W-1:0] sr_sh_inj_addr;
  output reg [INJ_BIT_IN_W-1:0] sr_sh_inj_bit0;
  output reg [INJ_BIT_IN_W-1:0] sr_sh_inj_bit1;
  output reg sr_sh_inj_two;
  input wire sh_inj_done;
  output reg sr_inj_done;

  // ==========================================================================
  // Address check
  // ==========================================================================

  // Fields of the log address of each table. Any other bit set, or a stage
  // past the last, names no word and the injection does nothing.
  function automatic [LOG_ADDR_W-1:0] field_mask;
    input [ERR_TABLE_W-1:0] table_id;
    begin
      field_mask = {LOG_ADDR_W{1'b0}};
      case (table_id)
        ET_ARRAY: begin
          field_mask[LA_ROW_LSB+:ROW_W]     = {ROW_W{1'b1}};
          field_mask[LA_STAGE_LSB+:STAGE_W] = {STAGE_W{1'b1}};
          field_mask[LA_WORD_LSB+:WORD_W]   = {WORD_W{1'b1}};
        end
        ET_VALID: begin
          field_mask[LA_ROW_LSB+:ROW_W]    = {ROW_W{1'b1}};
          field_mask[LA_WORD_LSB+:VWORD_W] = (VWORDS > 1) ? {VWORD_W{1'b1}} : {VWORD_W{1'b0}};
        end
        default: field_mask[LA_POS_LSB+:POS_W] = {POS_W{1'b1}};
      endcase
    end
  endfunction

  // Bit positions wider than the token field become a position past every
  // code word, which flips nothing
  function automatic [WB_BIT_W-1:0] bit_field;
    input [INJ_BIT_IN_W-1:0] position;
    begin
      if (position[INJ_BIT_IN_W-1:WB_BIT_W] != {(INJ_BIT_IN_W - WB_BIT_W) {1'b0}})
        bit_field = {WB_BIT_W{1'b1}};
      else bit_field = position[WB_BIT_W-1:0];
    end
  endfunction

  wire in_table_tok;
  wire in_table_sh;
  wire in_addr_ok;

  assign in_table_tok = (rg_inj_table == ET_ARRAY) | (rg_inj_table == ET_VALID) |
      (rg_inj_table == ET_ACTION);
  assign in_table_sh = (rg_inj_table == ET_SHADOW) | (rg_inj_table == ET_RIDMAP) |
      (rg_inj_table == ET_PRIO);
  assign in_addr_ok = ((rg_inj_addr & ~field_mask(
      rg_inj_table
  )) == {LOG_ADDR_W{1'b0}}) &
      ((rg_inj_table != ET_ARRAY) | (rg_inj_addr[LA_STAGE_LSB+:STAGE_W] <= STAGE_LAST));

  // ==========================================================================
  // Injection token
  // ==========================================================================

  // The token is shown to the scheduler as soon as it is made. The
  // scheduler alone finds or forces the pair of empty slots that an array
  // injection needs, so its count of slots waited starts here.
  reg  in_busy_q;
  wire in_accept;

  assign in_tok_valid = in_busy_q & acl_init_done;
  assign in_accept = in_tok_valid & in_tok_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_busy_q    <= 1'b0;
      sr_sh_inj_go <= 1'b0;
      sr_inj_done  <= 1'b0;
    end else begin
      sr_sh_inj_go <= rg_inj_go & in_table_sh;
      sr_inj_done  <= in_accept | sh_inj_done | (rg_inj_go & in_table_tok & ~in_addr_ok);

      if (rg_inj_go && in_table_tok && in_addr_ok && !in_busy_q) in_busy_q <= 1'b1;
      else if (in_accept) in_busy_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rg_inj_go && in_table_sh) begin
      sr_sh_inj_table <= rg_inj_table;
      sr_sh_inj_addr  <= rg_inj_addr;
      sr_sh_inj_bit0  <= rg_inj_bit0;
      sr_sh_inj_bit1  <= rg_inj_bit1;
      sr_sh_inj_two   <= rg_inj_two;
    end
  end

  always @(posedge clk) begin
    if (rg_inj_go && in_table_tok && !in_busy_q) begin
      in_tok_data <= {TOK_W{1'b0}};
      in_tok_data[TOK_KIND_W-1:0] <= TK_INJ;
      in_tok_data[TI_TABLE+:ERR_TABLE_W] <= rg_inj_table;
      if (rg_inj_table == ET_ACTION) begin
        in_tok_data[TI_POS+:POS_W] <= rg_inj_addr[LA_POS_LSB+:POS_W];
      end else begin
        in_tok_data[TI_ROW+:ROW_W]   <= rg_inj_addr[LA_ROW_LSB+:ROW_W];
        in_tok_data[TI_WORD+:WORD_W] <= rg_inj_addr[LA_WORD_LSB+:WORD_W];
        if (rg_inj_table == ET_ARRAY)
          in_tok_data[TI_STAGE+:STAGE_W] <= rg_inj_addr[LA_STAGE_LSB+:STAGE_W];
      end
      in_tok_data[TI_BIT0+:WB_BIT_W] <= bit_field(rg_inj_bit0);
      in_tok_data[TI_BIT1+:WB_BIT_W] <= bit_field(rg_inj_bit1);
      in_tok_data[TI_TWO] <= rg_inj_two;
    end
  end

endmodule
