// ============================================================================
// dw_ram_1p_asap7.v: single-port RAM tiled on ASAP7 SRAM macros
// ============================================================================

module dw_ram_1p_asap7 (
    clk,
    rst_n,
    rd_en,
    wr_en,
    addr,
    wr_data,
    rd_data
);

  parameter DEPTH = 256;
  parameter WIDTH = 32;

  // SRAM kinds
  localparam KIND_64X21 = 0;
  localparam KIND_64X25 = 1;
  localparam KIND_64X28 = 2;
  localparam KIND_128X64 = 3;
  localparam KIND_256X32 = 4;
  localparam KIND_256X34 = 5;
  localparam KIND_64X256 = 6;
  localparam KIND_256X256 = 7;
  localparam KIND_2048X39 = 8;
  localparam KIND_COUNT = KIND_2048X39 + 1;

  function integer kind_words;
    input integer kind;
    begin
      case (kind)
        KIND_128X64:  kind_words = 128;
        KIND_256X32:  kind_words = 256;
        KIND_256X34:  kind_words = 256;
        KIND_256X256: kind_words = 256;
        KIND_2048X39: kind_words = 2048;
        default:      kind_words = 64;
      endcase
    end
  endfunction

  function integer kind_bits;
    input integer kind;
    begin
      case (kind)
        KIND_64X21:   kind_bits = 21;
        KIND_64X25:   kind_bits = 25;
        KIND_64X28:   kind_bits = 28;
        KIND_128X64:  kind_bits = 64;
        KIND_256X32:  kind_bits = 32;
        KIND_256X34:  kind_bits = 34;
        KIND_2048X39: kind_bits = 39;
        default:      kind_bits = 256;
      endcase
    end
  endfunction

  // Macro outline area in units of 0.01 square microns
  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        KIND_64X21:   kind_area = 6171;
        KIND_64X25:   kind_area = 7866;
        KIND_64X28:   kind_area = 8778;
        KIND_128X64:  kind_area = 36115;
        KIND_256X32:  kind_area = 35112;
        KIND_256X34:  kind_area = 37506;
        KIND_64X256:  kind_area = 155610;
        KIND_256X256: kind_area = 279300;
        default:      kind_area = 338698;
      endcase
    end
  endfunction

  `include "dw_asap7_tiling.vh"

  input wire clk;
  input wire rst_n;
  input wire rd_en;
  input wire wr_en;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wr_data;
  output wire [WIDTH-1:0] rd_data;

  wire ram_access;
  wire [TILE_ADDR_W-1:0] ram_tile_addr;
  wire [BANK_W-1:0] ram_bank;
  reg [BANK_W-1:0] ram_rd_bank_q;
  wire [PAD_W-1:0] ram_pad_wdata;
  wire [BANKS*PAD_W-1:0] ram_bank_rdata;
  wire [PAD_W-1:0] ram_sel_rdata;

  assign ram_access = rd_en | wr_en;

  // Address split
  generate
    if (ADDR_W > TILE_ADDR_W) begin : g_banked
      assign ram_tile_addr = addr[TILE_ADDR_W-1:0];
      assign ram_bank = addr[ADDR_W-1:TILE_ADDR_W];
    end else if (ADDR_W == TILE_ADDR_W) begin : g_exact
      assign ram_tile_addr = addr;
      assign ram_bank = 1'b0;
    end else begin : g_short
      assign ram_tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
      assign ram_bank = 1'b0;
    end

    if (PAD_W > WIDTH) begin : g_pad
      assign ram_pad_wdata = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
    end else begin : g_no_pad
      assign ram_pad_wdata = wr_data;
    end
  endgenerate

  // Macro tiles
  genvar bank;
  genvar column;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = bank;
      wire ram_tile_ce = ram_access & (ram_bank == BANK_ID);

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        dw_asap7_sram_tile #(
            .WORDS(TILE_WORDS),
            .BITS (TILE_BITS)
        ) u_tile (
            .clk  (clk),
            .ce   (ram_tile_ce),
            .we   (wr_en),
            .addr (ram_tile_addr),
            .wdata(ram_pad_wdata[column*TILE_BITS+:TILE_BITS]),
            .rdata(ram_bank_rdata[bank*PAD_W+column*TILE_BITS+:TILE_BITS])
        );
      end
    end
  endgenerate

  // Read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_rd_bank_q <= {BANK_W{1'b0}};
    else if (ram_access) ram_rd_bank_q <= ram_bank;
  end

  assign ram_sel_rdata = ram_bank_rdata[ram_rd_bank_q*PAD_W+:PAD_W];
  assign rd_data = ram_sel_rdata[WIDTH-1:0];

endmodule
