// ============================================================================
// dw_ue_cpl.v: completion stream, token entry tracking and statistics
// ============================================================================

module dw_ue_cpl (
    clk,
    rst_n,
    cp_load,
    cp_resend,
    cp_ntok,
    cp_move,
    cp_erase,
    cp_moves,
    cp_op,
    cp_status,
    cp_tag,
    cp_rid,
    cp_pos,
    cp_prio,
    cp_prof,
    cp_wide,
    cp_act,
    cp_beats,
    cp_data,
    cp_age,
    cp_pred,
    cp_predv,
    cp_free,
    cp_busy,
    ue_tok_valid,
    ue_tok_ready,
    m_cpl_tvalid,
    m_cpl_tready,
    m_cpl_tdata,
    m_cpl_tlast,
    ue_cpl_event,
    ue_cpl_refused,
    ue_cpl_moves,
    ue_cpl_latency
);

  `include "dw_acl_defs.vh"

  localparam integer BEAT_W = 192;
  localparam integer DATA_BEATS = 4;
  // Queued tokens lead entered ones by at most two programs plus the entry
  // delay, far inside half the counter range.
  localparam integer SEQ_W = 10;
  localparam integer NTOK_W = 5;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire cp_load;
  input wire cp_resend;
  input wire [NTOK_W-1:0] cp_ntok;
  input wire cp_move;
  input wire cp_erase;
  input wire [CPL_MOVES_W-1:0] cp_moves;
  input wire [CMD_OP_W-1:0] cp_op;
  input wire [7:0] cp_status;
  input wire [CMD_TAG_W-1:0] cp_tag;
  input wire [CMD_RID_W-1:0] cp_rid;
  input wire [CPL_POS_W-1:0] cp_pos;
  input wire [PRIO_W-1:0] cp_prio;
  input wire [PROF_W-1:0] cp_prof;
  input wire cp_wide;
  input wire [ACT_W-1:0] cp_act;
  input wire [2:0] cp_beats;
  input wire [DATA_BEATS*BEAT_W-1:0] cp_data;
  input wire [15:0] cp_age;
  input wire [CPL_PRED_W-1:0] cp_pred;
  input wire cp_predv;
  output wire cp_free;
  output wire cp_busy;

  input wire ue_tok_valid;
  input wire ue_tok_ready;

  output reg m_cpl_tvalid;
  input wire m_cpl_tready;
  output reg [CMD_DATA_W-1:0] m_cpl_tdata;
  output wire m_cpl_tlast;

  output reg ue_cpl_event;
  output reg ue_cpl_refused;
  output reg [CPL_MOVES_W-1:0] ue_cpl_moves;
  output reg [15:0] ue_cpl_latency;

  // ==========================================================================
  // Token entry count
  // ==========================================================================

  reg [SEQ_W-1:0] cp_queued_q;
  reg [SEQ_W-1:0] cp_entered_q;
  reg [TOK_ENTRY_CYCLES-1:0] cp_entry_pipe_q;
  wire cp_tok_hs;

  assign cp_tok_hs = ue_tok_valid & ue_tok_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_queued_q <= {SEQ_W{1'b0}};
      cp_entered_q <= {SEQ_W{1'b0}};
      cp_entry_pipe_q <= {TOK_ENTRY_CYCLES{1'b0}};
    end else begin
      if (cp_load || cp_move || cp_erase || cp_resend)
        cp_queued_q <= cp_queued_q + {{(SEQ_W - NTOK_W) {1'b0}}, cp_ntok};
      cp_entry_pipe_q <= {cp_entry_pipe_q[TOK_ENTRY_CYCLES-2:0], cp_tok_hs};
      if (cp_entry_pipe_q[TOK_ENTRY_CYCLES-1]) cp_entered_q <= cp_entered_q + 1'b1;
    end
  end

  // ==========================================================================
  // Completion register
  // ==========================================================================

  reg cp_full_q;
  reg [SEQ_W-1:0] cp_target_q;
  reg [CMD_DATA_W-1:0] cp_header_q;
  reg [DATA_BEATS*BEAT_W-1:0] cp_data_q;
  reg [2:0] cp_beats_q;
  reg [2:0] cp_beat_q;
  reg [15:0] cp_age_q;
  reg cp_refused_q;
  wire [SEQ_W-1:0] cp_lag;
  wire cp_entered;
  wire cp_last_hs;

  // Entered once the entry count has reached the target, modulo the counter
  assign cp_lag = cp_entered_q - cp_target_q;
  assign cp_entered = ~cp_lag[SEQ_W-1];
  assign m_cpl_tlast = m_cpl_tvalid & (cp_beat_q == cp_beats_q - 1'b1);
  assign cp_last_hs = m_cpl_tvalid & m_cpl_tready & m_cpl_tlast;
  assign cp_free = ~cp_full_q;
  assign cp_busy = cp_full_q | (cp_queued_q != cp_entered_q);

  // Data beats 1 to 4 take words 0 to 3
  wire [1:0] cp_data_index;

  assign cp_data_index = cp_beat_q[1:0] - 2'd1;

  always @(*) begin
    if (cp_beat_q == 3'd0) m_cpl_tdata = cp_header_q;
    else m_cpl_tdata = {{(CMD_DATA_W - BEAT_W) {1'b0}}, cp_data_q[cp_data_index*BEAT_W+:BEAT_W]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_full_q <= 1'b0;
      cp_target_q <= {SEQ_W{1'b0}};
      cp_header_q <= {CMD_DATA_W{1'b0}};
      cp_data_q <= {(DATA_BEATS * BEAT_W) {1'b0}};
      cp_beats_q <= 3'd1;
      cp_beat_q <= 3'd0;
      cp_age_q <= 16'd0;
      cp_refused_q <= 1'b0;
      m_cpl_tvalid <= 1'b0;
    end else begin
      if (cp_load) begin
        cp_full_q <= 1'b1;
        cp_target_q <= cp_queued_q + {{(SEQ_W - NTOK_W) {1'b0}}, cp_ntok};
        cp_header_q <= {CMD_DATA_W{1'b0}};
        cp_header_q[CPL_OP_LSB+:CMD_OP_W] <= cp_op;
        cp_header_q[CPL_STATUS_LSB+:8] <= cp_status;
        cp_header_q[CPL_TAG_LSB+:CMD_TAG_W] <= cp_tag;
        cp_header_q[CPL_RID_LSB+:CMD_RID_W] <= cp_rid;
        cp_header_q[CPL_MOVES_LSB+:CPL_MOVES_W] <= cp_moves;
        cp_header_q[CPL_POS_LSB+:CPL_POS_W] <= cp_pos;
        cp_header_q[CPL_PRIO_LSB+:PRIO_W] <= cp_prio;
        cp_header_q[CPL_PROF_LSB+:PROF_W] <= cp_prof;
        cp_header_q[CPL_WIDE] <= cp_wide;
        cp_header_q[CPL_ACT_LSB+:ACT_W] <= cp_act;
        cp_header_q[CPL_PRED_LSB+:CPL_PRED_W] <= cp_pred;
        cp_header_q[CPL_PRED_VALID] <= cp_predv;
        cp_data_q <= cp_data;
        cp_beats_q <= cp_beats;
        cp_beat_q <= 3'd0;
        cp_age_q <= (cp_age == 16'hFFFF) ? cp_age : cp_age + 16'd1;
        cp_refused_q <= (cp_status != ST_OK);
      end else if (cp_full_q && !m_cpl_tvalid) begin
        if (cp_entered) m_cpl_tvalid <= 1'b1;
        if (cp_age_q != 16'hFFFF) cp_age_q <= cp_age_q + 16'd1;
      end else if (m_cpl_tvalid && m_cpl_tready) begin
        if (m_cpl_tlast) begin
          m_cpl_tvalid <= 1'b0;
          cp_full_q <= 1'b0;
        end else begin
          cp_beat_q <= cp_beat_q + 3'd1;
        end
      end
    end
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_cpl_event   <= 1'b0;
      ue_cpl_refused <= 1'b0;
      ue_cpl_latency <= 16'd0;
      ue_cpl_moves   <= {CPL_MOVES_W{1'b0}};
    end else begin
      ue_cpl_event <= cp_last_hs;
      if (cp_last_hs) begin
        ue_cpl_refused <= cp_refused_q;
        ue_cpl_latency <= cp_age_q;
        ue_cpl_moves   <= cp_header_q[CPL_MOVES_LSB+:CPL_MOVES_W];
      end
    end
  end

endmodule
