// ============================================================================
// dw_ram_1r1w_asap7.v: 1R1W RAM tiled on ASAP7 register files
// ============================================================================

module dw_ram_1r1w_asap7 (
    clk,
    rst_n,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data,
    wr_mask
);

  parameter DEPTH = 16;
  parameter WIDTH = 256;
  parameter WR_REGISTERED = 0;

  // Register file kinds
  localparam KIND_32X46 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND_128X64 = 2;
  localparam KIND_COUNT = KIND_128X64 + 1;

  function integer kind_words;
    input integer kind;
    begin
      case (kind)
        KIND_32X46: kind_words = 32;
        KIND_64X64: kind_words = 64;
        default:    kind_words = 128;
      endcase
    end
  endfunction

  function integer kind_bits;
    input integer kind;
    begin
      case (kind)
        KIND_32X46: kind_bits = 46;
        default:    kind_bits = 64;
      endcase
    end
  endfunction

  // Macro outline area in units of 0.01 square microns
  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        KIND_32X46: kind_area = 10214;
        KIND_64X64: kind_area = 23408;
        default:    kind_area = 28090;
      endcase
    end
  endfunction

  `include "dw_asap7_tiling.vh"

  input wire clk;
  input wire rst_n;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire [WIDTH-1:0] wr_mask;

  reg ram_wr_en_q;
  reg [ADDR_W-1:0] ram_wr_addr_q;
  reg [WIDTH-1:0] ram_wr_data_q;
  reg [WIDTH-1:0] ram_wr_mask_q;
  wire ram_wr_clk;
  wire [TILE_ADDR_W-1:0] ram_tile_raddr;
  wire [TILE_ADDR_W-1:0] ram_tile_waddr;
  wire [BANK_W-1:0] ram_rd_bank;
  wire [BANK_W-1:0] ram_wr_bank;
  reg [BANK_W-1:0] ram_rd_bank_q;
  wire [PAD_W-1:0] ram_pad_wdata;
  wire [PAD_W-1:0] ram_pad_wmask;
  wire [BANKS*PAD_W-1:0] ram_bank_rdata;
  wire [PAD_W-1:0] ram_sel_rdata;

  // --------------------------------------------------------------------------
  // Write port
  // --------------------------------------------------------------------------

  // The write is registered and the macros take it on the falling edge, half
  // a cycle after the read of the same edge. A same-address read therefore
  // always returns the old word, whatever the macro does on a collision. With
  // WR_REGISTERED the flops of the caller stand in for these registers, and
  // its decode between them and the macro pins gets half a cycle.
  assign ram_wr_clk = ~clk;

  generate
    if (WR_REGISTERED == 0) begin : g_wr_regs
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ram_wr_en_q <= 1'b0;
        else ram_wr_en_q <= wr_en;
      end

      always @(posedge clk) begin
        if (wr_en) begin
          ram_wr_addr_q <= wr_addr;
          ram_wr_data_q <= wr_data;
          ram_wr_mask_q <= wr_mask;
        end
      end
    end else begin : g_wr_caller
      always @(*) begin
        ram_wr_en_q   = wr_en;
        ram_wr_addr_q = wr_addr;
        ram_wr_data_q = wr_data;
        ram_wr_mask_q = wr_mask;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Address split
  // --------------------------------------------------------------------------

  generate
    if (ADDR_W > TILE_ADDR_W) begin : g_banked
      assign ram_tile_raddr = rd_addr[TILE_ADDR_W-1:0];
      assign ram_tile_waddr = ram_wr_addr_q[TILE_ADDR_W-1:0];
      assign ram_rd_bank = rd_addr[ADDR_W-1:TILE_ADDR_W];
      assign ram_wr_bank = ram_wr_addr_q[ADDR_W-1:TILE_ADDR_W];
    end else if (ADDR_W == TILE_ADDR_W) begin : g_exact
      assign ram_tile_raddr = rd_addr;
      assign ram_tile_waddr = ram_wr_addr_q;
      assign ram_rd_bank = 1'b0;
      assign ram_wr_bank = 1'b0;
    end else begin : g_short
      assign ram_tile_raddr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      assign ram_tile_waddr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, ram_wr_addr_q};
      assign ram_rd_bank = 1'b0;
      assign ram_wr_bank = 1'b0;
    end

    if (PAD_W > WIDTH) begin : g_pad
      assign ram_pad_wdata = {{(PAD_W - WIDTH) {1'b0}}, ram_wr_data_q};
      assign ram_pad_wmask = {{(PAD_W - WIDTH) {1'b0}}, ram_wr_mask_q};
    end else begin : g_no_pad
      assign ram_pad_wdata = ram_wr_data_q;
      assign ram_pad_wmask = ram_wr_mask_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Macro tiles
  // --------------------------------------------------------------------------

  genvar bank;
  genvar column;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = bank;
      wire ram_tile_ren = rd_en & (ram_rd_bank == BANK_ID);
      wire ram_tile_wen = ram_wr_en_q & (ram_wr_bank == BANK_ID);

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        dw_asap7_regfile_tile #(
            .WORDS(TILE_WORDS),
            .BITS (TILE_BITS)
        ) u_tile (
            .rclk (clk),
            .ren  (ram_tile_ren),
            .raddr(ram_tile_raddr),
            .rdata(ram_bank_rdata[bank*PAD_W+column*TILE_BITS+:TILE_BITS]),
            .wclk (ram_wr_clk),
            .wen  (ram_tile_wen),
            .waddr(ram_tile_waddr),
            .wdata(ram_pad_wdata[column*TILE_BITS+:TILE_BITS]),
            .wmask(ram_pad_wmask[column*TILE_BITS+:TILE_BITS])
        );
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_rd_bank_q <= {BANK_W{1'b0}};
    else if (rd_en) ram_rd_bank_q <= ram_rd_bank;
  end

  assign ram_sel_rdata = ram_bank_rdata[ram_rd_bank_q*PAD_W+:PAD_W];
  assign rd_data = ram_sel_rdata[WIDTH-1:0];

endmodule
