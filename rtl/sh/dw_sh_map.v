// ============================================================================
// dw_sh_map.v: rule ID map with SECDED
// ============================================================================

module dw_sh_map (
    clk,
    rst_n,
    init_en,
    init_rid,
    map_en,
    map_we,
    map_rid,
    map_wr_data,
    map_rd_valid,
    map_rd_data,
    map_rd_sec,
    map_rd_ded,
    mt_map_req,
    mt_map_we,
    mt_map_raw_we,
    mt_map_rid,
    mt_map_data,
    mt_map_raw,
    map_mt_gnt,
    map_mt_rd_valid,
    map_rd_raw,
    map_ev_valid,
    map_ev_ded,
    map_ev_rid,
    map_ev_syndrome,
    map_ev_drop,
    map_wr_any,
    map_wr_rid
);

  `include "dw_acl_defs.vh"

  localparam integer MAP_W = RM_DATA_W + RM_CHK_W;

  // Largest RAM part in entries
  localparam integer MAP_PART_MAX = 512;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire init_en;
  input wire [RID_W-1:0] init_rid;

  input wire map_en;
  input wire map_we;
  input wire [RID_W-1:0] map_rid;
  input wire [RM_DATA_W-1:0] map_wr_data;

  output reg map_rd_valid;
  output reg [RM_DATA_W-1:0] map_rd_data;
  output reg map_rd_sec;
  output reg map_rd_ded;

  input wire mt_map_req;
  input wire mt_map_we;
  input wire mt_map_raw_we;
  input wire [RID_W-1:0] mt_map_rid;
  input wire [RM_DATA_W-1:0] mt_map_data;
  input wire [MAP_W-1:0] mt_map_raw;
  output wire map_mt_gnt;
  output reg map_mt_rd_valid;
  output reg [MAP_W-1:0] map_rd_raw;

  output reg map_ev_valid;
  output reg map_ev_ded;
  output reg [RID_W-1:0] map_ev_rid;
  output reg [RM_CHK_W-1:0] map_ev_syndrome;
  input wire map_ev_drop;
  output wire map_wr_any;
  output wire [RID_W-1:0] map_wr_rid;

  // ==========================================================================
  // Port sharing
  // ==========================================================================

  // The engine owns the port whenever it asks. A corrected entry waits in one
  // of two write-back registers for a free cycle, so an error read while
  // another write-back waits is held too. A write-back is dropped when the
  // entry is written first or when the report stage drops its report, so a
  // later read finds it. A single-bit error that finds both registers in use
  // is not reported, and a later read finds it.
  localparam integer WB_SLOTS = 2;

  reg [WB_SLOTS-1:0] wb_pend_q;
  reg [WB_SLOTS-1:0] wb_new_q;
  reg [RID_W-1:0] wb_rid_q[0:WB_SLOTS-1];
  reg [RM_DATA_W-1:0] wb_data_q[0:WB_SLOTS-1];
  wire [WB_SLOTS-1:0] wb_cancel;
  wire [WB_SLOTS-1:0] wb_ready;
  wire wb_sel;
  wire wb_go;
  wire eng_go;
  wire mt_go;
  wire eng_rd;
  wire mt_rd;
  wire map_wr_en;
  wire [RID_W-1:0] map_addr;
  wire [RID_W-1:0] map_req_addr;
  reg [RM_DATA_W-1:0] map_wr_entry;
  wire [RM_CHK_W-1:0] map_wr_chk;
  wire [MAP_W-1:0] map_wr_word;
  wire [MAP_W-1:0] map_rd_word;
  wire [RM_DATA_W-1:0] map_data_s1;
  wire [RM_CHK_W-1:0] map_syndrome_s1;
  wire map_sec_s1;
  wire map_ded_s1;

  assign eng_go = ~init_en & map_en;
  assign wb_cancel = wb_new_q & {WB_SLOTS{map_ev_drop}};
  assign wb_ready = wb_pend_q & ~wb_cancel;
  assign wb_sel = ~wb_ready[0];
  assign wb_go = ~init_en & ~map_en & (|wb_ready);
  assign mt_go = ~init_en & ~map_en & ~(|wb_pend_q) & mt_map_req;
  assign map_mt_gnt = mt_go;
  assign eng_rd = eng_go & ~map_we;
  assign mt_rd = mt_go & ~mt_map_we & ~mt_map_raw_we;
  assign map_wr_en = init_en | (eng_go & map_we) | wb_go | (mt_go & (mt_map_we | mt_map_raw_we));
  assign map_req_addr = eng_go ? map_rid : (wb_go ? wb_rid_q[wb_sel] : mt_map_rid);
  assign map_addr = init_en ? init_rid : map_req_addr;
  assign map_wr_any = map_wr_en & ~init_en;
  assign map_wr_rid = map_req_addr;

  always @(*) begin
    if (init_en) map_wr_entry = {RM_DATA_W{1'b0}};
    else if (eng_go) map_wr_entry = map_wr_data;
    else if (wb_go) map_wr_entry = wb_data_q[wb_sel];
    else map_wr_entry = mt_map_data;
  end

  dw_secded_enc #(
      .DATA_W(RM_DATA_W)
  ) u_enc (
      .data (map_wr_entry),
      .check(map_wr_chk)
  );

  assign map_wr_word = (mt_go & mt_map_raw_we) ? mt_map_raw : {map_wr_chk, map_wr_entry};

  // Parts of at most 512 entries, one request copy each
  wire map_rd_en;

  assign map_rd_en = eng_rd | mt_rd;

  dw_ram_1p_split #(
      .DEPTH   (RULE_IDS),
      .WIDTH   (MAP_W),
      .PART_MAX(MAP_PART_MAX)
  ) u_ram (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr_en  (init_en),
      .clr_addr(init_rid),
      .rd_en   (map_rd_en),
      .wr_en   (map_wr_en),
      .addr    (map_req_addr),
      .wr_data (map_wr_word),
      .rd_data (map_rd_word)
  );

  dw_secded_dec #(
      .DATA_W(RM_DATA_W)
  ) u_dec (
      .data_in     (map_rd_word[RM_DATA_W-1:0]),
      .check_in    (map_rd_word[RM_DATA_W+:RM_CHK_W]),
      .data_out    (map_data_s1),
      .syndrome    (map_syndrome_s1),
      .single_error(map_sec_s1),
      .double_error(map_ded_s1)
  );

  // ==========================================================================
  // Corrected read data
  // ==========================================================================

  reg map_eng_s1;
  reg map_mt_s1;
  reg [RID_W-1:0] map_rid_s1;
  wire map_wr_other;
  wire map_sec_rd;
  wire map_sec_dup;
  wire map_sec_new;
  wire [WB_SLOTS-1:0] wb_clear;
  wire [WB_SLOTS-1:0] wb_keep;
  wire [WB_SLOTS-1:0] wb_avail;
  wire [WB_SLOTS-1:0] wb_alloc;

  // A write to the entry after its read makes the corrected copy stale
  assign map_wr_other = map_wr_en & ~init_en & ~wb_go;

  genvar slot;
  generate
    for (slot = 0; slot < WB_SLOTS; slot = slot + 1) begin : g_slot
      wire slot_out;
      wire slot_written;
      assign slot_out = wb_go & (wb_sel == (slot != 0));
      assign slot_written = wb_pend_q[slot] & map_wr_other & (map_addr == wb_rid_q[slot]);
      assign wb_clear[slot] = slot_out | wb_cancel[slot] | slot_written;
      // A register whose write-back goes out now also corrects a new read
      // of its entry
      assign wb_keep[slot] = wb_pend_q[slot] & ~wb_cancel[slot] & ~slot_written &
          (wb_rid_q[slot] == map_rid_s1);
      assign wb_avail[slot] = ~wb_pend_q[slot] | wb_clear[slot];
    end
  endgenerate

  // A single-bit error of an entry with no write-back waiting takes the
  // first free register
  assign map_sec_rd = (map_eng_s1 | map_mt_s1) & map_sec_s1 & ~map_ded_s1 &
      ~(map_wr_other & (map_addr == map_rid_s1));
  assign map_sec_dup = |wb_keep;
  assign map_sec_new = map_sec_rd & ~map_sec_dup;
  assign wb_alloc = {WB_SLOTS{map_sec_new}} & wb_avail &
      (~wb_avail + {{(WB_SLOTS - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_eng_s1 <= 1'b0;
      map_mt_s1 <= 1'b0;
      map_rd_valid <= 1'b0;
      map_mt_rd_valid <= 1'b0;
      map_rd_data <= {RM_DATA_W{1'b0}};
      map_rd_sec <= 1'b0;
      map_rd_ded <= 1'b0;
      map_ev_valid <= 1'b0;
      map_ev_ded <= 1'b0;
      wb_pend_q <= {WB_SLOTS{1'b0}};
      wb_new_q <= {WB_SLOTS{1'b0}};
    end else begin
      map_eng_s1 <= eng_rd;
      map_mt_s1 <= mt_rd;
      map_rd_valid <= map_eng_s1;
      map_mt_rd_valid <= map_mt_s1;
      if (map_eng_s1 || map_mt_s1) begin
        map_rd_data <= map_data_s1;
        map_rd_sec  <= map_sec_s1;
        map_rd_ded  <= map_ded_s1;
      end
      map_ev_valid <= (map_eng_s1 | map_mt_s1) & (map_sec_s1 | map_ded_s1) &
          ~(map_sec_new & ~(|wb_avail));
      map_ev_ded <= map_ded_s1;
      wb_new_q <= wb_alloc;
      wb_pend_q <= (wb_pend_q & ~wb_clear) | wb_alloc;
    end
  end

  integer fill;

  always @(posedge clk) begin
    map_rid_s1 <= map_addr;
    if (map_eng_s1 || map_mt_s1) begin
      map_rd_raw <= map_rd_word;
      map_ev_rid <= map_rid_s1;
      map_ev_syndrome <= map_syndrome_s1;
    end
    for (fill = 0; fill < WB_SLOTS; fill = fill + 1) begin
      if (wb_alloc[fill]) begin
        wb_rid_q[fill]  <= map_rid_s1;
        wb_data_q[fill] <= map_data_s1;
      end
    end
  end

endmodule
