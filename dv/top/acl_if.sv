// ============================================================================
// acl_if.sv: testbench interfaces for the four block ports
// ============================================================================

// ============================================================================
// Clock, reset and cycle count
// ============================================================================

interface acl_sys_if (
    input logic clk
);
  logic   rst_n;
  logic   irq;
  longint cycle;
endinterface

// ============================================================================
// Lookup input stream
// ============================================================================

interface acl_lk_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [511:0] tdata;
  logic [ 17:0] tuser;
endinterface

// ============================================================================
// Result output stream
// ============================================================================

interface acl_rs_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
endinterface

// ============================================================================
// Command and completion streams
// ============================================================================

interface acl_cmd_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic         tlast;
endinterface

// ============================================================================
// AXI4-Lite register port
// ============================================================================

interface acl_axil_if (
    input logic clk
);
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
endinterface
