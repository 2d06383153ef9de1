// ============================================================================
// dw_sh.v: rule shadow, rule ID map and placement tables
// ============================================================================

module dw_sh (
    clk,
    rst_n,
    sh_init_done,
    ue_sh_rec_en,
    ue_sh_rec_key_we,
    ue_sh_rec_meta_we,
    ue_sh_rec_addr,
    ue_sh_rec_value,
    ue_sh_rec_mask,
    ue_sh_rec_meta,
    sh_rec_rd_valid,
    sh_rec_rd_value,
    sh_rec_rd_mask,
    sh_rec_rd_meta,
    sh_rec_rd_sec,
    sh_rec_rd_ded,
    ue_sh_map_en,
    ue_sh_map_we,
    ue_sh_map_rid,
    ue_sh_map_data,
    sh_map_rd_valid,
    sh_map_rd_data,
    sh_map_rd_sec,
    sh_map_rd_ded,
    ue_sh_pi_wr_en,
    ue_sh_pi_wr_pos,
    ue_sh_pi_wr_prio,
    ue_sh_pi_ld_en,
    ue_sh_pi_ld_row,
    sh_pi_row_prio,
    sh_pi_row_sec,
    sh_pi_row_ded,
    ue_sh_pb_wr_en,
    ue_sh_pb_wr_row,
    ue_sh_pb_wr_high,
    ue_sh_pb_wr_low,
    sh_pb_high,
    sh_pb_low,
    sh_pb_sec,
    sh_pb_ded,
    ue_sh_occ_wr_en,
    ue_sh_occ_wr_pos,
    ue_sh_occ_wr_value,
    sh_occ_bits,
    sh_occ_sec,
    sh_occ_ded
);

  `include "dw_acl_defs.vh"

  localparam integer INIT_STEPS = (SH_BANK_DEPTH > RULE_IDS) ? SH_BANK_DEPTH : RULE_IDS;
  localparam integer INIT_W = $clog2(INIT_STEPS + 1);
  localparam integer INIT_LAST_STEP = INIT_STEPS - 1;
  localparam [INIT_W-1:0] INIT_LAST = INIT_LAST_STEP[INIT_W-1:0];
  localparam integer OCC_WORDS = POSITIONS / VAL_DATA_W;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  output reg sh_init_done;

  input wire [1:0] ue_sh_rec_en;
  input wire [1:0] ue_sh_rec_key_we;
  input wire [1:0] ue_sh_rec_meta_we;
  input wire [SH_ADDR_W-1:0] ue_sh_rec_addr;
  input wire [2*KEY_BITS-1:0] ue_sh_rec_value;
  input wire [2*KEY_BITS-1:0] ue_sh_rec_mask;
  input wire [2*SH_META_W-1:0] ue_sh_rec_meta;
  output wire sh_rec_rd_valid;
  output wire [2*KEY_BITS-1:0] sh_rec_rd_value;
  output wire [2*KEY_BITS-1:0] sh_rec_rd_mask;
  output wire [2*SH_META_W-1:0] sh_rec_rd_meta;
  output wire [1:0] sh_rec_rd_sec;
  output wire [1:0] sh_rec_rd_ded;

  input wire ue_sh_map_en;
  input wire ue_sh_map_we;
  input wire [RID_W-1:0] ue_sh_map_rid;
  input wire [RM_DATA_W-1:0] ue_sh_map_data;
  output wire sh_map_rd_valid;
  output wire [RM_DATA_W-1:0] sh_map_rd_data;
  output wire sh_map_rd_sec;
  output wire sh_map_rd_ded;

  input wire ue_sh_pi_wr_en;
  input wire [POS_W-1:0] ue_sh_pi_wr_pos;
  input wire [PRIO_W-1:0] ue_sh_pi_wr_prio;
  input wire ue_sh_pi_ld_en;
  input wire [ROW_W-1:0] ue_sh_pi_ld_row;
  output wire [SLOTS*PRIO_W-1:0] sh_pi_row_prio;
  output wire [SLOTS-1:0] sh_pi_row_sec;
  output wire [SLOTS-1:0] sh_pi_row_ded;

  input wire ue_sh_pb_wr_en;
  input wire [ROW_W-1:0] ue_sh_pb_wr_row;
  input wire [PRIO_W-1:0] ue_sh_pb_wr_high;
  input wire [PRIO_W-1:0] ue_sh_pb_wr_low;
  output wire [ROWS*PRIO_W-1:0] sh_pb_high;
  output wire [ROWS*PRIO_W-1:0] sh_pb_low;
  output wire [ROWS-1:0] sh_pb_sec;
  output wire [ROWS-1:0] sh_pb_ded;

  input wire ue_sh_occ_wr_en;
  input wire [POS_W-1:0] ue_sh_occ_wr_pos;
  input wire ue_sh_occ_wr_value;
  output wire [POSITIONS-1:0] sh_occ_bits;
  output wire [OCC_WORDS-1:0] sh_occ_sec;
  output wire [OCC_WORDS-1:0] sh_occ_ded;

  // ==========================================================================
  // Init sequencer
  // ==========================================================================

  // Clears every record and map entry, one address of each per cycle. The
  // register tables reset to zero words, which carry zero check bits.
  reg [INIT_W-1:0] sh_init_count_q;
  wire sh_init_en;

  assign sh_init_en = ~sh_init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_init_count_q <= {INIT_W{1'b0}};
      sh_init_done <= 1'b0;
    end else if (sh_init_en) begin
      sh_init_count_q <= sh_init_count_q + 1'b1;
      if (sh_init_count_q == INIT_LAST) sh_init_done <= 1'b1;
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================

  dw_sh_rec u_rec (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_en     (sh_init_en),
      .init_addr   (sh_init_count_q[SH_ADDR_W-1:0]),
      .rec_en      (ue_sh_rec_en),
      .rec_key_we  (ue_sh_rec_key_we),
      .rec_meta_we (ue_sh_rec_meta_we),
      .rec_addr    (ue_sh_rec_addr),
      .rec_wr_value(ue_sh_rec_value),
      .rec_wr_mask (ue_sh_rec_mask),
      .rec_wr_meta (ue_sh_rec_meta),
      .rec_rd_valid(sh_rec_rd_valid),
      .rec_rd_value(sh_rec_rd_value),
      .rec_rd_mask (sh_rec_rd_mask),
      .rec_rd_meta (sh_rec_rd_meta),
      .rec_rd_sec  (sh_rec_rd_sec),
      .rec_rd_ded  (sh_rec_rd_ded)
  );

  dw_sh_map u_map (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_en     (sh_init_en),
      .init_rid    (sh_init_count_q[RID_W-1:0]),
      .map_en      (ue_sh_map_en),
      .map_we      (ue_sh_map_we),
      .map_rid     (ue_sh_map_rid),
      .map_wr_data (ue_sh_map_data),
      .map_rd_valid(sh_map_rd_valid),
      .map_rd_data (sh_map_rd_data),
      .map_rd_sec  (sh_map_rd_sec),
      .map_rd_ded  (sh_map_rd_ded)
  );

  dw_sh_prio u_prio (
      .clk        (clk),
      .rst_n      (rst_n),
      .pi_wr_en   (ue_sh_pi_wr_en),
      .pi_wr_pos  (ue_sh_pi_wr_pos),
      .pi_wr_prio (ue_sh_pi_wr_prio),
      .pi_ld_en   (ue_sh_pi_ld_en),
      .pi_ld_row  (ue_sh_pi_ld_row),
      .pi_row_prio(sh_pi_row_prio),
      .pi_row_sec (sh_pi_row_sec),
      .pi_row_ded (sh_pi_row_ded),
      .pb_wr_en   (ue_sh_pb_wr_en),
      .pb_wr_row  (ue_sh_pb_wr_row),
      .pb_wr_high (ue_sh_pb_wr_high),
      .pb_wr_low  (ue_sh_pb_wr_low),
      .pb_high    (sh_pb_high),
      .pb_low     (sh_pb_low),
      .pb_sec     (sh_pb_sec),
      .pb_ded     (sh_pb_ded)
  );

  dw_sh_occ u_occ (
      .clk         (clk),
      .rst_n       (rst_n),
      .occ_wr_en   (ue_sh_occ_wr_en),
      .occ_wr_pos  (ue_sh_occ_wr_pos),
      .occ_wr_value(ue_sh_occ_wr_value),
      .occ_bits    (sh_occ_bits),
      .occ_sec     (sh_occ_sec),
      .occ_ded     (sh_occ_ded)
  );

endmodule
