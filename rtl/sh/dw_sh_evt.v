// ============================================================================
// dw_sh_evt.v: shadow-side error reports, one per cycle
// ============================================================================

module dw_sh_evt (
    clk,
    rst_n,
    mt_active,
    rec_rd_addr,
    rec_ev_valid,
    rec_ev_ded,
    rec_ev_word,
    rec_ev_syndrome,
    map_ev_valid,
    map_ev_ded,
    map_ev_rid,
    map_ev_syndrome,
    pi_ev_valid,
    pi_ev_ded,
    pi_ev_pos,
    pi_ev_syndrome,
    pb_wb,
    pb_new,
    pb_syndrome,
    occ_wb,
    occ_new,
    occ_syndrome,
    sh_err_valid,
    sh_err_ded,
    sh_err_table,
    sh_err_syndrome,
    sh_err_addr,
    sh_err_ready,
    sh_shadow_lost,
    rec_ev_drop,
    map_ev_drop,
    pi_ev_take,
    pb_take,
    occ_take,
    pb_wb_take,
    occ_wb_take
);

  `include "dw_acl_defs.vh"

  localparam integer BANKS = SH_PBANKS;
  localparam integer SYN_W = (SH_KW_CHK_W > SH_META_CHK_W) ? SH_KW_CHK_W : SH_META_CHK_W;
  localparam integer PB_CHK_W = dw_chk_w(2 * PRIO_W);
  localparam integer OCC_WORDS = POSITIONS / VAL_DATA_W;
  localparam integer OCC_WORD_W = (OCC_WORDS > 1) ? $clog2(OCC_WORDS) : 1;

  // Event sources, in report order
  // Record banks first, then the rule ID map, the priority index, the row
  // bounds and the free bitmaps
  localparam integer EV_MAP = BANKS;
  localparam integer EV_PRIO = BANKS + 1;
  localparam integer EV_BOUNDS = BANKS + 2;
  localparam integer EV_FREE = BANKS + 3;
  localparam integer EV_SOURCES = BANKS + 4;
  localparam integer EV_SRC_W = $clog2(EV_SOURCES);
  localparam integer EV_W = 1 + ERR_TABLE_W + LOG_SYN_W + LOG_ADDR_W;

  // Log address fields of the placement tables
  localparam integer LA_BOUNDS_BIT = 16;
  localparam integer LA_FREE_BIT = 17;
  localparam integer LA_ROW_BIT = 18;
  localparam integer VWORD_SHIFT = (VWORDS > 1) ? VWORD_W : 0;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire mt_active;

  input wire [BANKS*SH_ADDR_W-1:0] rec_rd_addr;
  input wire [BANKS-1:0] rec_ev_valid;
  input wire [BANKS-1:0] rec_ev_ded;
  input wire [BANKS*3-1:0] rec_ev_word;
  input wire [BANKS*SYN_W-1:0] rec_ev_syndrome;
  input wire map_ev_valid;
  input wire map_ev_ded;
  input wire [RID_W-1:0] map_ev_rid;
  input wire [RM_CHK_W-1:0] map_ev_syndrome;
  input wire pi_ev_valid;
  input wire pi_ev_ded;
  input wire [POS_W-1:0] pi_ev_pos;
  input wire [PI_CHK_W-1:0] pi_ev_syndrome;
  input wire [ROWS-1:0] pb_wb;
  input wire [ROWS-1:0] pb_new;
  input wire [ROWS*PB_CHK_W-1:0] pb_syndrome;
  input wire [OCC_WORDS-1:0] occ_wb;
  input wire [OCC_WORDS-1:0] occ_new;
  input wire [OCC_WORDS*VAL_CHK_W-1:0] occ_syndrome;

  output reg sh_err_valid;
  output reg sh_err_ded;
  output reg [ERR_TABLE_W-1:0] sh_err_table;
  output reg [LOG_SYN_W-1:0] sh_err_syndrome;
  output reg [LOG_ADDR_W-1:0] sh_err_addr;
  input wire sh_err_ready;
  output reg sh_shadow_lost;
  output reg [BANKS-1:0] rec_ev_drop;
  output reg map_ev_drop;
  output reg pi_ev_take;
  output reg [ROWS-1:0] pb_take;
  output reg [OCC_WORDS-1:0] occ_take;
  output reg [ROWS-1:0] pb_wb_take;
  output reg [OCC_WORDS-1:0] occ_wb_take;

  // ==========================================================================
  // Sources
  // ==========================================================================

  integer i;
  integer b;

  // One holding register per source; an event that finds its register full
  // is dropped, and the word is found again by a later read or scrub. The
  // report register holds its report until the report queue takes it, and
  // its source takes no other event until then, so a report once taken from
  // its source is never lost.
  reg [EV_SOURCES-1:0] ev_v_q;
  reg [EV_W-1:0] ev_q[0:EV_SOURCES-1];
  reg [EV_SOURCES-1:0] ev_in;
  reg [EV_W-1:0] ev_in_data[0:EV_SOURCES-1];
  reg [EV_SOURCES-1:0] ev_out;
  reg [EV_SOURCES-1:0] ev_take;
  reg ev_pick_any;
  reg ev_out_free;
  reg [EV_SRC_W-1:0] ev_out_src_q;
  reg [EV_SOURCES-1:0] ev_out_held;
  reg [EV_SOURCES-1:0] ev_room;
  reg [EV_SRC_W-1:0] ev_pick;
  reg pb_wb_any;
  reg [ROW_W-1:0] pb_wb_row;
  wire occ_wb_any;
  wire [OCC_WORD_W-1:0] occ_wb_word;
  wire [VAL_CHK_W:0] occ_wb_data;
  reg [LOG_ADDR_W-1:0] addr_tmp;
  // Word indexes are shifted whole and cut to the row
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [OCC_WORD_W-1:0] occ_wb_shift;
  /* verilator lint_restore */

  // Lowest free bitmap word to report, as a tree because its take feeds the
  // bitmap write-back in the same cycle
  wire [OCC_WORDS*(VAL_CHK_W+1)-1:0] occ_wb_flat;

  genvar occ_index;
  generate
    for (occ_index = 0; occ_index < OCC_WORDS; occ_index = occ_index + 1) begin : g_occ_flat
      assign occ_wb_flat[occ_index*(VAL_CHK_W+1)+:VAL_CHK_W+1] = {
        occ_new[occ_index], occ_syndrome[occ_index*VAL_CHK_W+:VAL_CHK_W]
      };
    end
  endgenerate

  dw_sh_first #(
      .WIDTH (OCC_WORDS),
      .DATA_W(VAL_CHK_W + 1)
  ) u_occ_first (
      .fs_flags(occ_wb | occ_new),
      .fs_data (occ_wb_flat),
      .fs_any  (occ_wb_any),
      .fs_index(occ_wb_word),
      .fs_word (occ_wb_data)
  );

  always @(*) begin
    pb_wb_any = 1'b0;
    pb_wb_row = {ROW_W{1'b0}};
    for (i = ROWS - 1; i >= 0; i = i - 1) begin
      if (pb_wb[i] || pb_new[i]) begin
        pb_wb_any = 1'b1;
        pb_wb_row = i[ROW_W-1:0];
      end
    end
    for (i = 0; i < EV_SOURCES; i = i + 1) ev_in_data[i] = {EV_W{1'b0}};

    // Record banks
    for (b = 0; b < BANKS; b = b + 1) begin
      ev_in[b] = rec_ev_valid[b];
      addr_tmp = {LOG_ADDR_W{1'b0}};
      addr_tmp[23] = b[0];
      addr_tmp[3+:SH_ADDR_W] = rec_rd_addr[b*SH_ADDR_W+:SH_ADDR_W];
      addr_tmp[2:0] = rec_ev_word[b*3+:3];
      ev_in_data[b] = {
        rec_ev_ded[b],
        ET_SHADOW,
        {{(LOG_SYN_W - SYN_W) {1'b0}}, rec_ev_syndrome[b*SYN_W+:SYN_W]},
        addr_tmp
      };
    end

    // Rule ID map
    ev_in[EV_MAP] = map_ev_valid;
    ev_in_data[EV_MAP] = {
      map_ev_ded,
      ET_RIDMAP,
      {{(LOG_SYN_W - RM_CHK_W) {1'b0}}, map_ev_syndrome},
      {{(LOG_ADDR_W - RID_W) {1'b0}}, map_ev_rid}
    };

    // Priority index
    ev_in[EV_PRIO] = pi_ev_valid;
    ev_in_data[EV_PRIO] = {
      pi_ev_ded,
      ET_PRIO,
      {{(LOG_SYN_W - PI_CHK_W) {1'b0}}, pi_ev_syndrome},
      {{(LOG_ADDR_W - POS_W) {1'b0}}, pi_ev_pos}
    };

    // Row bounds: a write-back, or a double-bit error seen for the first time
    ev_in[EV_BOUNDS] = pb_wb_any;
    addr_tmp = {LOG_ADDR_W{1'b0}};
    addr_tmp[LA_BOUNDS_BIT] = 1'b1;
    addr_tmp[LA_ROW_BIT+:ROW_W] = pb_wb_row;
    ev_in_data[EV_BOUNDS] = {
      pb_new[pb_wb_row],
      ET_PRIO,
      {{(LOG_SYN_W - PB_CHK_W) {1'b0}}, pb_syndrome[pb_wb_row*PB_CHK_W+:PB_CHK_W]},
      addr_tmp
    };

    // Free bitmaps
    ev_in[EV_FREE] = occ_wb_any;
    addr_tmp = {LOG_ADDR_W{1'b0}};
    addr_tmp[LA_FREE_BIT] = 1'b1;
    occ_wb_shift = occ_wb_word >> VWORD_SHIFT;
    addr_tmp[LA_ROW_BIT+:ROW_W] = occ_wb_shift[ROW_W-1:0];
    if (VWORDS > 1) addr_tmp[VWORD_W-1:0] = occ_wb_word[VWORD_W-1:0];
    ev_in_data[EV_FREE] = {
      occ_wb_data[VAL_CHK_W],
      ET_PRIO,
      {{(LOG_SYN_W - VAL_CHK_W) {1'b0}}, occ_wb_data[VAL_CHK_W-1:0]},
      addr_tmp
    };

    ev_pick_any = 1'b0;
    ev_pick = {EV_SRC_W{1'b0}};
    for (i = EV_SOURCES - 1; i >= 0; i = i - 1) begin
      if (ev_v_q[i]) begin
        ev_pick_any = 1'b1;
        ev_pick = i[EV_SRC_W-1:0];
      end
    end
    ev_out_free = ~sh_err_valid | sh_err_ready;
    ev_out = {EV_SOURCES{1'b0}};
    if (ev_pick_any && ev_out_free) ev_out[ev_pick] = 1'b1;
    ev_out_held = {EV_SOURCES{1'b0}};
    if (!ev_out_free) ev_out_held[ev_out_src_q] = 1'b1;
    ev_room = (~ev_v_q | ev_out) & ~ev_out_held;

    // Events taken and dropped this cycle. A single-bit error is written
    // back only once its report is taken, so a dropped report leaves the
    // error in place for a later read to find.
    ev_take = {EV_SOURCES{mt_active}} & ev_in & ev_room;
    for (b = 0; b < BANKS; b = b + 1) rec_ev_drop[b] = ev_in[b] & ~ev_room[b];
    map_ev_drop = ev_in[EV_MAP] & ~ev_take[EV_MAP];
    pi_ev_take = ev_take[EV_PRIO];
    pb_take = {ROWS{1'b0}};
    occ_take = {OCC_WORDS{1'b0}};
    pb_wb_take = {ROWS{1'b0}};
    occ_wb_take = {OCC_WORDS{1'b0}};
    if (ev_take[EV_BOUNDS]) begin
      pb_take[pb_wb_row] = pb_new[pb_wb_row];
      pb_wb_take[pb_wb_row] = pb_wb[pb_wb_row];
    end
    if (ev_take[EV_FREE]) begin
      occ_take[occ_wb_word] = occ_new[occ_wb_word];
      occ_wb_take[occ_wb_word] = occ_wb[occ_wb_word];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < EV_SOURCES; i = i + 1) ev_v_q[i] <= 1'b0;
      sh_err_valid <= 1'b0;
      sh_err_ded <= 1'b0;
      sh_err_table <= {ERR_TABLE_W{1'b0}};
      sh_err_syndrome <= {LOG_SYN_W{1'b0}};
      sh_err_addr <= {LOG_ADDR_W{1'b0}};
      ev_out_src_q <= {EV_SRC_W{1'b0}};
      sh_shadow_lost <= 1'b0;
    end else begin
      sh_shadow_lost <= |(rec_ev_valid & rec_ev_ded & ~rec_ev_drop);
      if (ev_out_free) sh_err_valid <= ev_pick_any;
      if (ev_pick_any && ev_out_free) begin
        {sh_err_ded, sh_err_table, sh_err_syndrome, sh_err_addr} <= ev_q[ev_pick];
        ev_out_src_q <= ev_pick;
      end
      for (i = 0; i < EV_SOURCES; i = i + 1) begin
        if (ev_take[i]) ev_v_q[i] <= 1'b1;
        else if (ev_out[i]) ev_v_q[i] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < EV_SOURCES; i = i + 1) begin
      if (ev_in[i] && ev_room[i]) ev_q[i] <= ev_in_data[i];
    end
  end

endmodule
