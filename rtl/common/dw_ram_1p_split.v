// ============================================================================
// dw_ram_1p_split.v: single-port RAM split into parts
// ============================================================================

module dw_ram_1p_split (
    clk,
    rst_n,
    clr_en,
    clr_addr,
    rd_en,
    wr_en,
    addr,
    wr_data,
    rd_data
);

  parameter DEPTH = 256;
  parameter WIDTH = 32;
  // Largest part in words
  parameter PART_MAX = 256;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam PART_DEPTH = (DEPTH > PART_MAX) ? PART_MAX : DEPTH;
  localparam PARTS = DEPTH / PART_DEPTH;
  localparam PART_W = (PART_DEPTH > 1) ? $clog2(PART_DEPTH) : 1;
  localparam SEL_W = (PARTS > 1) ? $clog2(PARTS) : 1;

  input wire clk;
  input wire rst_n;
  input wire clr_en;
  input wire [ADDR_W-1:0] clr_addr;
  input wire rd_en;
  input wire wr_en;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wr_data;
  output wire [WIDTH-1:0] rd_data;

  // ==========================================================================
  // Parts
  // ==========================================================================

  // Each part takes its request from its own copy, so that no net reaches
  // every macro. The copy stays a module of its own in synthesis, which keeps
  // the copies from being merged back into one. A clear writes a zero word
  // at clr_addr and overrides the request.
  wire [PARTS-1:0] ram_part_hit;
  wire [PARTS*WIDTH-1:0] ram_part_rd_data;

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      wire [PART_W-1:0] part_addr;
      wire [WIDTH-1:0] part_data;
      wire part_rd_en;
      wire part_wr_en;

      dw_req_copy #(
          .ADDR_W(PART_W),
          .DATA_W(WIDTH)
      ) u_copy (
          .rc_init     (clr_en),
          .rc_init_addr(clr_addr[PART_W-1:0]),
          .rc_addr     (addr[PART_W-1:0]),
          .rc_data     (wr_data),
          .rc_hit      (ram_part_hit[part]),
          .rc_rd_en    (rd_en),
          .rc_wr_en    (clr_en | wr_en),
          .rc_ram_addr (part_addr),
          .rc_ram_data (part_data),
          .rc_ram_rd_en(part_rd_en),
          .rc_ram_wr_en(part_wr_en)
      );

      dw_ram_1p #(
          .DEPTH(PART_DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (part_rd_en),
          .wr_en  (part_wr_en),
          .addr   (part_addr),
          .wr_data(part_data),
          .rd_data(ram_part_rd_data[part*WIDTH+:WIDTH])
      );
    end
  endgenerate

  // ==========================================================================
  // Part select
  // ==========================================================================

  generate
    if (PARTS > 1) begin : g_split
      wire [SEL_W-1:0] ram_part_sel;
      reg  [SEL_W-1:0] ram_part_q;

      assign ram_part_sel = clr_en ? clr_addr[ADDR_W-1:PART_W] : addr[ADDR_W-1:PART_W];

      for (part = 0; part < PARTS; part = part + 1) begin : g_hit
        localparam [SEL_W-1:0] PART_INDEX = part;
        assign ram_part_hit[part] = (ram_part_sel == PART_INDEX);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ram_part_q <= {SEL_W{1'b0}};
        else if (rd_en) ram_part_q <= ram_part_sel;
      end

      assign rd_data = ram_part_rd_data[ram_part_q*WIDTH+:WIDTH];
    end else begin : g_whole
      assign ram_part_hit = 1'b1;
      assign rd_data = ram_part_rd_data;
    end
  endgenerate

endmodule
