// ============================================================================
// dw_rg_hold.v: key type holds of BINDs in flight
// ============================================================================

module dw_rg_hold (
    clk,
    rst_n,
    s_cmd_tvalid,
    s_cmd_tready,
    s_cmd_tdata,
    s_cmd_tlast,
    m_cpl_tvalid,
    m_cpl_tready,
    m_cpl_tdata,
    m_cpl_tlast,
    ue_bind_state,
    hold_prof
);

  // Each module uses a part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Three BINDs at most lie between a first beat and a valid completion:
  // one in the completion register, one in the engine and one in the
  // command buffer.
  localparam integer DEPTH = 4;
  localparam integer INDEX_W = 2;
  localparam integer COUNT_W = INDEX_W + 1;
  localparam [CMD_PAIR_W:0] PAIR_LIMIT_CMD = PAIRS[CMD_PAIR_W:0];

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  /* verilator lint_off UNUSEDSIGNAL */
  // only the header fields of a BIND are read
  input wire s_cmd_tvalid;
  input wire s_cmd_tready;
  input wire [CMD_DATA_W-1:0] s_cmd_tdata;
  input wire s_cmd_tlast;
  input wire m_cpl_tvalid;
  input wire m_cpl_tready;
  input wire [CMD_DATA_W-1:0] m_cpl_tdata;
  input wire m_cpl_tlast;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire [PAIRS*BIND_W-1:0] ue_bind_state;

  output reg [PROFILES-1:0] hold_prof;

  // ==========================================================================
  // First beats and new completions
  // ==========================================================================

  reg hd_cmd_open_q;
  reg hd_cpl_seen_q;
  wire hd_cmd_hs;
  wire hd_push;
  wire hd_pop;
  wire hd_unbind;
  wire [CMD_PAIR_W-1:0] hd_cmd_pair;
  wire hd_pair_ok;
  wire [PAIR_W-1:0] hd_pair;
  wire [PROF_W-1:0] hd_cmd_prof;

  assign hd_cmd_hs = s_cmd_tvalid & s_cmd_tready;
  assign hd_push = hd_cmd_hs & ~hd_cmd_open_q & (s_cmd_tdata[CMD_OP_LSB+:CMD_OP_W] == OP_BIND);
  assign hd_pop = m_cpl_tvalid & ~hd_cpl_seen_q & (m_cpl_tdata[CPL_OP_LSB+:CMD_OP_W] == OP_BIND);

  assign hd_unbind = s_cmd_tdata[CMD_UNBIND];
  assign hd_cmd_pair = s_cmd_tdata[CMD_PAIR_LSB+:CMD_PAIR_W];
  assign hd_pair_ok = {1'b0, hd_cmd_pair} < PAIR_LIMIT_CMD;
  assign hd_pair = hd_cmd_pair[PAIR_W-1:0];
  assign hd_cmd_prof = s_cmd_tdata[CMD_PROF_LSB+:PROF_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_cmd_open_q <= 1'b0;
      hd_cpl_seen_q <= 1'b0;
    end else begin
      if (hd_cmd_hs) hd_cmd_open_q <= ~s_cmd_tlast;
      hd_cpl_seen_q <= m_cpl_tvalid & ~(m_cpl_tready & m_cpl_tlast);
    end
  end

  // ==========================================================================
  // Held profile of a new BIND
  // ==========================================================================

  reg [DEPTH-1:0] hd_valid_q;
  reg [DEPTH-1:0] hd_held_q;
  reg [DEPTH*PROF_W-1:0] hd_prof_q;
  reg [DEPTH*PAIR_W-1:0] hd_pair_q;
  reg [DEPTH-1:0] hd_bound_q;

  reg hd_new_held;
  reg [PROF_W-1:0] hd_new_prof;
  reg hd_new_bound;
  integer entry;

  // A bind holds the profile it names. An unbind holds the profile that its
  // pair will be bound to when it runs, which is the newest BIND of the pair
  // still in flight or else the engine's binding.
  always @(*) begin
    hd_new_bound = ~hd_unbind;
    hd_new_prof  = hd_cmd_prof;
    hd_new_held  = ~hd_unbind;
    if (hd_unbind) begin
      hd_new_held = hd_pair_ok & ue_bind_state[hd_pair*BIND_W+BD_BOUND];
      hd_new_prof = ue_bind_state[hd_pair*BIND_W+BD_PROF_LSB+:PROF_W];
    end
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (hd_unbind && hd_valid_q[entry] && (hd_pair_q[entry*PAIR_W+:PAIR_W] == hd_pair)) begin
        hd_new_held = hd_pair_ok & hd_bound_q[entry];
        hd_new_prof = hd_prof_q[entry*PROF_W+:PROF_W];
      end
    end
  end

  // ==========================================================================
  // In-flight list, oldest first
  // ==========================================================================

  reg [COUNT_W-1:0] hd_count_q;
  wire [COUNT_W-1:0] hd_slot;
  wire [INDEX_W-1:0] hd_index;
  wire hd_store;

  assign hd_slot  = hd_count_q - {{(COUNT_W - 1) {1'b0}}, hd_pop};
  assign hd_index = hd_slot[INDEX_W-1:0];

  // A push into a full list is dropped, and the checker reports it
  assign hd_store = hd_push & ~hd_slot[INDEX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_count_q <= {COUNT_W{1'b0}};
      hd_valid_q <= {DEPTH{1'b0}};
      hd_held_q  <= {DEPTH{1'b0}};
      hd_prof_q  <= {(DEPTH * PROF_W) {1'b0}};
      hd_pair_q  <= {(DEPTH * PAIR_W) {1'b0}};
      hd_bound_q <= {DEPTH{1'b0}};
    end else if (hd_push || hd_pop) begin
      hd_count_q <= hd_slot + {{(COUNT_W - 1) {1'b0}}, hd_store};
      if (hd_pop) begin
        hd_valid_q <= {1'b0, hd_valid_q[DEPTH-1:1]};
        hd_held_q  <= {1'b0, hd_held_q[DEPTH-1:1]};
        hd_prof_q  <= {{PROF_W{1'b0}}, hd_prof_q[DEPTH*PROF_W-1:PROF_W]};
        hd_pair_q  <= {{PAIR_W{1'b0}}, hd_pair_q[DEPTH*PAIR_W-1:PAIR_W]};
        hd_bound_q <= {1'b0, hd_bound_q[DEPTH-1:1]};
      end
      if (hd_store) begin
        hd_valid_q[hd_index] <= 1'b1;
        hd_held_q[hd_index] <= hd_new_held;
        hd_prof_q[hd_index*PROF_W+:PROF_W] <= hd_new_prof;
        hd_pair_q[hd_index*PAIR_W+:PAIR_W] <= hd_pair;
        hd_bound_q[hd_index] <= hd_new_bound;
      end
    end
  end

  // ==========================================================================
  // Held profiles
  // ==========================================================================

  integer held_entry;
  integer held_prof;

  always @(*) begin
    hold_prof = {PROFILES{1'b0}};
    for (held_entry = 0; held_entry < DEPTH; held_entry = held_entry + 1) begin
      for (held_prof = 0; held_prof < PROFILES; held_prof = held_prof + 1) begin
        if (hd_valid_q[held_entry] && hd_held_q[held_entry] &&
            (hd_prof_q[held_entry*PROF_W+:PROF_W] == held_prof[PROF_W-1:0]))
          hold_prof[held_prof] = 1'b1;
      end
    end
  end

endmodule
