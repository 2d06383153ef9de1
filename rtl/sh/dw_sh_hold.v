// ============================================================================
// dw_sh_hold.v: placement hold behind the rule ID map answer
// ============================================================================

module dw_sh_hold (
    clk,
    rst_n,
    map_rd_valid,
    map_rd_data,
    map_rd_sec,
    map_rd_ded,
    sh_map_rd_valid,
    sh_map_rd_data,
    sh_map_rd_sec,
    sh_map_rd_ded,
    ue_sh_pi_ld_en,
    ue_sh_pi_ld_row,
    hd_ld_en,
    hd_ld_row,
    hd_ld_mask,
    ld_ded_found,
    pi_row_ded,
    ue_hold_req,
    hd_hold_done,
    hd_pi_err,
    hd_pb_err,
    hd_occ_err,
    fs_place_busy,
    pb_ded,
    occ_ded,
    rec_lost,
    rec_lost_fall,
    row_fall,
    occ_fall,
    pb_wait,
    occ_wait,
    fs_pi_fail,
    fs_pi_fail_pos,
    ue_sh_pi_wr_en,
    ue_sh_pi_wr_pos,
    occ_fx_en,
    hd_busy,
    map_rd_rid,
    hd_map_rid,
    hd_map_want,
    fs_map_pend,
    fs_map_wr,
    fs_map_wr_rid,
    fs_map_wr_data,
    ue_sh_map_en,
    ue_sh_map_we,
    ue_sh_map_rid,
    ue_sh_map_data
);

  `include "dw_acl_defs.vh"

  localparam integer BANKS = 2;
  localparam integer OCC_WORDS = POSITIONS / VAL_DATA_W;
  localparam integer LAST_ROW_INDEX = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_W-1:0];

  localparam [1:0] HD_IDLE = 2'd0;
  localparam [1:0] HD_SWEEP = 2'd1;
  localparam [1:0] HD_DRAIN = 2'd2;
  localparam [1:0] HD_WAIT = 2'd3;

  // Cycles after the last row load before the wait looks at the fix queue.
  // A damaged entry found by that load is in the queue 3 cycles after it.
  localparam [1:0] DRAIN_CYCLES = 2'd2;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire map_rd_valid;
  input wire [RM_DATA_W-1:0] map_rd_data;
  input wire map_rd_sec;
  input wire map_rd_ded;
  output reg sh_map_rd_valid;
  output reg [RM_DATA_W-1:0] sh_map_rd_data;
  output reg sh_map_rd_sec;
  output reg sh_map_rd_ded;

  input wire ue_sh_pi_ld_en;
  input wire [ROW_W-1:0] ue_sh_pi_ld_row;
  output wire hd_ld_en;
  output wire [ROW_W-1:0] hd_ld_row;
  output reg [SLOTS-1:0] hd_ld_mask;
  input wire ld_ded_found;
  input wire [SLOTS-1:0] pi_row_ded;
  input wire ue_hold_req;
  output reg hd_hold_done;
  output wire [SLOTS-1:0] hd_pi_err;
  output wire [ROWS-1:0] hd_pb_err;
  output wire [OCC_WORDS-1:0] hd_occ_err;
  input wire fs_place_busy;

  input wire [ROWS-1:0] pb_ded;
  input wire [OCC_WORDS-1:0] occ_ded;
  input wire [BANKS*SH_BANK_DEPTH-1:0] rec_lost;
  input wire [BANKS*SH_BANK_DEPTH-1:0] rec_lost_fall;
  output reg [ROWS-1:0] row_fall;
  output reg [OCC_WORDS-1:0] occ_fall;
  input wire [ROWS-1:0] pb_wait;
  input wire [OCC_WORDS-1:0] occ_wait;
  input wire fs_pi_fail;
  input wire [POS_W-1:0] fs_pi_fail_pos;
  input wire ue_sh_pi_wr_en;
  input wire [POS_W-1:0] ue_sh_pi_wr_pos;
  input wire occ_fx_en;
  output wire hd_busy;

  input wire [RID_W-1:0] map_rd_rid;
  output reg [RID_W-1:0] hd_map_rid;
  output wire hd_map_want;
  input wire fs_map_pend;
  input wire fs_map_wr;
  input wire [RID_W-1:0] fs_map_wr_rid;
  input wire [RM_DATA_W-1:0] fs_map_wr_data;
  input wire ue_sh_map_en;
  input wire ue_sh_map_we;
  input wire [RID_W-1:0] ue_sh_map_rid;
  input wire [RM_DATA_W-1:0] ue_sh_map_data;

  // ==========================================================================
  // Lost records by position
  // ==========================================================================

  reg [POSITIONS-1:0] pos_lost;
  reg [POSITIONS-1:0] pos_fall;
  reg [ROWS-1:0] row_fall_d;
  reg [OCC_WORDS-1:0] occ_fall_d;
  integer row;
  integer slot;
  integer word;

  always @(*) begin
    for (row = 0; row < ROWS; row = row + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        pos_lost[row*SLOTS+slot] = rec_lost[(row%2)*SH_BANK_DEPTH+(row/2)*SLOTS+slot];
        pos_fall[row*SLOTS+slot] = rec_lost_fall[(row%2)*SH_BANK_DEPTH+(row/2)*SLOTS+slot];
      end
      row_fall_d[row] = |pos_fall[row*SLOTS+:SLOTS];
    end
    for (word = 0; word < OCC_WORDS; word = word + 1) begin
      occ_fall_d[word] = |pos_fall[word*VAL_DATA_W+:VAL_DATA_W];
    end
  end

  // Lost marks that fell, gathered through a register because the path from
  // the marks of all eight banks through the rebuild choice and the bank
  // grants back into the marks did not meet the clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_fall <= {ROWS{1'b0}};
      occ_fall <= {OCC_WORDS{1'b0}};
    end else begin
      row_fall <= row_fall_d;
      occ_fall <= occ_fall_d;
    end
  end

  // ==========================================================================
  // Index entries that wait on a lost record
  // ==========================================================================

  // An entry whose rebuild failed on a lost meta word of a position that may
  // hold a valid rule is not loaded into the rebuild queue again until the
  // record is written, a free bitmap word is rebuilt or the engine writes
  // the entry. The mark only lives under a lost mark.
  reg [POSITIONS-1:0] pi_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi_wait_q <= {POSITIONS{1'b0}};
    end else begin
      if (occ_fx_en) pi_wait_q <= {POSITIONS{1'b0}};
      else pi_wait_q <= pi_wait_q & pos_lost;
      if (ue_sh_pi_wr_en) pi_wait_q[ue_sh_pi_wr_pos] <= 1'b0;
      if (fs_pi_fail && !occ_fx_en && !(ue_sh_pi_wr_en && (ue_sh_pi_wr_pos == fs_pi_fail_pos)))
        pi_wait_q[fs_pi_fail_pos] <= pos_lost[fs_pi_fail_pos];
    end
  end

  // ==========================================================================
  // Check status of the engine's placement reads
  // ==========================================================================

  // A double-bit error that a rebuild will clear stops placement. A word
  // whose rebuild waits on a lost record shows only in the raw flags, and
  // the engine refuses a command that reads it.
  reg [SLOTS-1:0] hd_ld_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hd_ld_wait_q <= {SLOTS{1'b0}};
    else if (hd_ld_en) hd_ld_wait_q <= pi_wait_q[hd_ld_row*SLOTS+:SLOTS];
  end

  assign hd_pi_err  = pi_row_ded & ~hd_ld_wait_q;
  assign hd_pb_err  = pb_ded & ~pb_wait;
  assign hd_occ_err = occ_ded & ~occ_wait;

  // ==========================================================================
  // Sweep and wait
  // ==========================================================================

  // The engine reads the rule ID map first in every command and places the
  // rule only after the answer, so the answer is held until every placement
  // word is whole. The index is swept through the row load register, which
  // the engine leaves alone while it waits, to find damaged entries first.
  // The engine asks for the same hold again when a placement read finds a
  // double-bit error, and is answered on hd_hold_done.
  reg [1:0] hd_state_q;
  reg hd_map_q;
  reg [ROW_W-1:0] hd_row_q;
  reg [1:0] hd_drain_q;
  reg hd_sweep_ld_q;
  reg hd_sweep_err_q;
  reg hd_found_q;
  reg hd_scan_seen_q;
  wire hd_sweep_ld;
  wire hd_open;
  wire hd_ue_map_wr;

  assign hd_sweep_ld = (hd_state_q == HD_SWEEP);
  assign hd_ld_en = ue_sh_pi_ld_en | hd_sweep_ld;
  assign hd_ld_row = ue_sh_pi_ld_en ? ue_sh_pi_ld_row : hd_row_q;
  // A damaged map entry of the command's rule ID also holds the answer
  // until its scan ends, so the command is answered from the rebuilt entry
  // instead of with a lost record
  assign hd_open = fs_place_busy | (|hd_pb_err) | (|hd_occ_err) |
      (hd_map_q & sh_map_rd_ded & (fs_map_pend | ~hd_scan_seen_q));

  // A damaged entry that found the scan list full asks for a place until it
  // is listed. Once its scan has been listed it is not asked for again, so
  // a scan that meets a lost record ends the hold with the entry damaged.
  assign hd_map_want = hd_busy & hd_map_q & sh_map_rd_ded & ~fs_map_pend & ~hd_scan_seen_q;
  assign hd_ue_map_wr = ue_sh_map_en & ue_sh_map_we & (ue_sh_map_rid == hd_map_rid);
  assign hd_busy = (hd_state_q != HD_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_state_q <= HD_IDLE;
      hd_row_q <= {ROW_W{1'b0}};
      hd_drain_q <= 2'd0;
      hd_sweep_ld_q <= 1'b0;
      hd_sweep_err_q <= 1'b0;
      hd_found_q <= 1'b0;
      hd_scan_seen_q <= 1'b0;
      hd_ld_mask <= {SLOTS{1'b0}};
      hd_map_q <= 1'b0;
      sh_map_rd_valid <= 1'b0;
      hd_hold_done <= 1'b0;
    end else begin
      hd_sweep_ld_q <= hd_sweep_ld & ~ue_sh_pi_ld_en;
      hd_sweep_err_q <= hd_sweep_ld_q;
      hd_ld_mask <= hd_ld_en ? pi_wait_q[hd_ld_row*SLOTS+:SLOTS] : {SLOTS{1'b0}};
      sh_map_rd_valid <= 1'b0;
      hd_hold_done <= 1'b0;
      if (hd_sweep_err_q && ld_ded_found) hd_found_q <= 1'b1;
      if (hd_busy && fs_map_pend) hd_scan_seen_q <= 1'b1;

      case (hd_state_q)
        HD_IDLE: begin
          if (map_rd_valid || ue_hold_req) begin
            hd_map_q       <= map_rd_valid;
            hd_row_q       <= {ROW_W{1'b0}};
            hd_found_q     <= 1'b0;
            hd_scan_seen_q <= 1'b0;
            hd_state_q     <= HD_SWEEP;
          end
        end

        HD_SWEEP: begin
          hd_row_q <= hd_row_q + 1'b1;
          if (hd_row_q == LAST_ROW) begin
            hd_drain_q <= DRAIN_CYCLES;
            hd_state_q <= HD_DRAIN;
          end
        end

        HD_DRAIN: begin
          hd_drain_q <= hd_drain_q - 1'b1;
          if (hd_drain_q == 2'd1) hd_state_q <= HD_WAIT;
        end

        default: begin
          if (!hd_open) begin
            if (hd_found_q) begin
              hd_row_q   <= {ROW_W{1'b0}};
              hd_found_q <= 1'b0;
              hd_state_q <= HD_SWEEP;
            end else begin
              sh_map_rd_valid <= hd_map_q;
              hd_hold_done <= ~hd_map_q;
              hd_state_q <= HD_IDLE;
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (map_rd_valid && (hd_state_q == HD_IDLE)) begin
      sh_map_rd_data <= map_rd_data;
      sh_map_rd_sec  <= map_rd_sec;
      sh_map_rd_ded  <= map_rd_ded;
      hd_map_rid     <= map_rd_rid;
    end else if (hd_busy && hd_map_q && hd_ue_map_wr) begin
      sh_map_rd_data <= ue_sh_map_data;
      sh_map_rd_sec  <= 1'b0;
      sh_map_rd_ded  <= 1'b0;
    end else if (hd_busy && hd_map_q && fs_map_wr && (fs_map_wr_rid == hd_map_rid)) begin
      sh_map_rd_data <= fs_map_wr_data;
      sh_map_rd_sec  <= 1'b0;
      sh_map_rd_ded  <= 1'b0;
    end
  end

endmodule
