// ============================================================================
// dw_ue_pred.v: last valid rule ahead of a position
// ============================================================================

module dw_ue_pred (
    clk,
    rst_n,
    pd_start,
    pd_rows,
    pd_row,
    pd_slot,
    pd_excl_en,
    pd_excl_row,
    pd_excl_slot,
    sh_occ_bits,
    pd_occ_row_err,
    pd_done,
    pd_found,
    pd_found_row,
    pd_found_slot,
    pd_err
);

  `include "dw_acl_defs.vh"

  localparam [1:0] PD_IDLE = 2'd0;
  localparam [1:0] PD_ROW = 2'd1;
  localparam [1:0] PD_LOAD = 2'd2;
  localparam [1:0] PD_ENC = 2'd3;

  localparam integer LAST_ROW_INDEX = ROWS - 1;
  localparam integer LAST_SLOT_INDEX = SLOTS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_W-1:0];
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_INDEX[SLOT_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire pd_start;
  input wire [ROWS-1:0] pd_rows;
  input wire [ROW_W-1:0] pd_row;
  input wire [SLOT_W-1:0] pd_slot;
  input wire pd_excl_en;
  input wire [ROW_W-1:0] pd_excl_row;
  input wire [SLOT_W-1:0] pd_excl_slot;
  input wire [POSITIONS-1:0] sh_occ_bits;
  input wire [ROWS-1:0] pd_occ_row_err;

  output reg pd_done;
  output reg pd_found;
  output reg [ROW_W-1:0] pd_found_row;
  output reg [SLOT_W-1:0] pd_found_slot;
  output reg pd_err;

  // ==========================================================================
  // Request
  // ==========================================================================

  reg [1:0] pd_state_q;
  reg [ROWS-1:0] pd_rows_q;
  reg [ROW_W-1:0] pd_row_q;
  reg [SLOT_W-1:0] pd_slot_q;
  reg pd_excl_en_q;
  reg [ROW_W-1:0] pd_excl_row_q;
  reg [SLOT_W-1:0] pd_excl_slot_q;

  // Valid rules of a row, the old copy of a modified rule taken out
  function automatic [SLOTS-1:0] occ_row;
    input [ROW_W-1:0] row;
    reg [SLOTS-1:0] bits;
    begin
      bits = sh_occ_bits[row*SLOTS+:SLOTS];
      if (pd_excl_en_q && (row == pd_excl_row_q)) bits[pd_excl_slot_q] = 1'b0;
      occ_row = bits;
    end
  endfunction

  // ==========================================================================
  // Same row below the slot, then the last earlier row with a rule
  // ==========================================================================

  reg [SLOTS-1:0] pd_same;
  reg [ROWS-1:0] pd_before;
  integer scan_slot;
  integer scan_row;

  always @(*) begin
    pd_same = occ_row(pd_row_q);
    for (scan_slot = 0; scan_slot < SLOTS; scan_slot = scan_slot + 1)
    if (scan_slot[SLOT_W-1:0] >= pd_slot_q) pd_same[scan_slot] = 1'b0;
    for (scan_row = 0; scan_row < ROWS; scan_row = scan_row + 1)
    pd_before[scan_row] = pd_rows_q[scan_row] & (scan_row[ROW_W-1:0] < pd_row_q) &
        (|occ_row(scan_row[ROW_W-1:0]));
  end

  reg [SLOTS-1:0] pd_bits_q;
  reg [ROWS-1:0] pd_before_q;
  wire [SLOTS-1:0] pd_bits_rev;
  wire [ROWS-1:0] pd_before_rev;
  wire pd_bits_any;
  wire [SLOT_W-1:0] pd_bits_rev_index;
  wire pd_before_any;
  wire [ROW_W-1:0] pd_before_rev_index;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < SLOTS; bit_index = bit_index + 1) begin : g_slot_rev
      assign pd_bits_rev[bit_index] = pd_bits_q[SLOTS-1-bit_index];
    end
    for (bit_index = 0; bit_index < ROWS; bit_index = bit_index + 1) begin : g_row_rev
      assign pd_before_rev[bit_index] = pd_before_q[ROWS-1-bit_index];
    end
  endgenerate

  dw_ue_penc #(
      .WIDTH(SLOTS)
  ) u_enc_slot (
      .bits (pd_bits_rev),
      .any  (pd_bits_any),
      .index(pd_bits_rev_index)
  );

  dw_ue_penc #(
      .WIDTH(ROWS)
  ) u_enc_row (
      .bits (pd_before_rev),
      .any  (pd_before_any),
      .index(pd_before_rev_index)
  );

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_state_q <= PD_IDLE;
      pd_rows_q <= {ROWS{1'b0}};
      pd_row_q <= {ROW_W{1'b0}};
      pd_slot_q <= {SLOT_W{1'b0}};
      pd_excl_en_q <= 1'b0;
      pd_excl_row_q <= {ROW_W{1'b0}};
      pd_excl_slot_q <= {SLOT_W{1'b0}};
      pd_bits_q <= {SLOTS{1'b0}};
      pd_before_q <= {ROWS{1'b0}};
      pd_done <= 1'b0;
      pd_found <= 1'b0;
      pd_found_row <= {ROW_W{1'b0}};
      pd_found_slot <= {SLOT_W{1'b0}};
      pd_err <= 1'b0;
    end else begin
      pd_done <= 1'b0;

      // The search reads the free bitmap words of the profile's rows, and a
      // double-bit error in one of them is kept until the result
      if ((pd_state_q != PD_IDLE) && (|(pd_occ_row_err & pd_rows_q))) pd_err <= 1'b1;

      case (pd_state_q)
        PD_IDLE: begin
          if (pd_start) begin
            pd_rows_q <= pd_rows;
            pd_row_q <= pd_row;
            pd_slot_q <= pd_slot;
            pd_excl_en_q <= pd_excl_en;
            pd_excl_row_q <= pd_excl_row;
            pd_excl_slot_q <= pd_excl_slot;
            pd_err <= 1'b0;
            pd_state_q <= PD_ROW;
          end
        end

        PD_ROW: begin
          pd_bits_q   <= pd_same;
          pd_before_q <= pd_before;
          pd_state_q  <= PD_LOAD;
        end

        // A hit in the same row ends the search, else the earlier row is read
        PD_LOAD: begin
          if (pd_bits_any) begin
            pd_done <= 1'b1;
            pd_found <= 1'b1;
            pd_found_row <= pd_row_q;
            pd_found_slot <= LAST_SLOT - pd_bits_rev_index;
            pd_state_q <= PD_IDLE;
          end else begin
            pd_found <= pd_before_any;
            pd_found_row <= LAST_ROW - pd_before_rev_index;
            pd_bits_q <= occ_row(LAST_ROW - pd_before_rev_index);
            pd_state_q <= PD_ENC;
          end
        end

        PD_ENC: begin
          pd_done <= 1'b1;
          pd_found_slot <= LAST_SLOT - pd_bits_rev_index;
          pd_state_q <= PD_IDLE;
        end

        default: pd_state_q <= PD_IDLE;
      endcase
    end
  end

endmodule
