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
    map_rd_ded
);

  `include "dw_acl_defs.vh"

  localparam integer MAP_W = RM_DATA_W + RM_CHK_W;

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

  // ==========================================================================
  // Entry RAM
  // ==========================================================================

  wire map_rd_s0;
  reg map_rd_s1;
  wire map_wr_en;
  wire [RID_W-1:0] map_addr;
  wire [RM_DATA_W-1:0] map_wr_entry;
  wire [RM_CHK_W-1:0] map_wr_chk;
  wire [MAP_W-1:0] map_rd_word;
  wire [RM_DATA_W-1:0] map_data_s1;
  // Only the error kind leaves this table, not the syndrome
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RM_CHK_W-1:0] map_syndrome_s1;
  /* verilator lint_restore */
  wire map_sec_s1;
  wire map_ded_s1;

  reg [RID_W-1:0] map_rid_s1;
  reg [RID_W-1:0] map_rd_rid_q;
  wire map_wb;

  // A corrected single-bit error is written back in the cycle the entry is
  // returned, which the engine leaves free
  assign map_wb = map_rd_valid & map_rd_sec & ~map_rd_ded;
  assign map_rd_s0 = ~init_en & ~map_wb & map_en & ~map_we;
  assign map_wr_en = init_en | map_wb | (map_en & map_we);
  assign map_addr = init_en ? init_rid : (map_wb ? map_rd_rid_q : map_rid);
  assign map_wr_entry = init_en ? {RM_DATA_W{1'b0}} : (map_wb ? map_rd_data : map_wr_data);

  dw_secded_enc #(
      .DATA_W(RM_DATA_W)
  ) u_enc (
      .data (map_wr_entry),
      .check(map_wr_chk)
  );

  dw_ram_1p #(
      .DEPTH(RULE_IDS),
      .WIDTH(MAP_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (map_rd_s0),
      .wr_en  (map_wr_en),
      .addr   (map_addr),
      .wr_data({map_wr_chk, map_wr_entry}),
      .rd_data(map_rd_word)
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

  always @(posedge clk) begin
    map_rid_s1 <= map_rid;
    if (map_rd_s1) map_rd_rid_q <= map_rid_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rd_s1 <= 1'b0;
      map_rd_valid <= 1'b0;
      map_rd_data <= {RM_DATA_W{1'b0}};
      map_rd_sec <= 1'b0;
      map_rd_ded <= 1'b0;
    end else begin
      map_rd_s1 <= map_rd_s0;
      map_rd_valid <= map_rd_s1;
      if (map_rd_s1) begin
        map_rd_data <= map_data_s1;
        map_rd_sec  <= map_sec_s1;
        map_rd_ded  <= map_ded_s1;
      end
    end
  end

endmodule
