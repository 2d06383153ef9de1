// ============================================================================
// dw_re.v: L4 port range checkers appended to the key
// ============================================================================

module dw_re (
    clk,
    rst_n,
    rg_range,
    kb_valid,
    kb_key,
    kb_wide,
    kb_prof,
    kb_len,
    kb_sport,
    kb_dport,
    kb_l4v,
    re_valid,
    re_key,
    re_wide,
    re_prof,
    re_len
);

  `include "dw_acl_defs.vh"

  localparam integer PORT_W = 16;
  localparam integer SPORT_CHECKERS = RG_DPORT_FIRST - RG_SPORT_FIRST;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire [RANGES*RANGE_W-1:0] rg_range;

  input wire kb_valid;
  input wire [KEY_WIDE_W-1:0] kb_key;
  input wire kb_wide;
  input wire [PROF_W-1:0] kb_prof;
  input wire [LEN_W-1:0] kb_len;
  input wire [PORT_W-1:0] kb_sport;
  input wire [PORT_W-1:0] kb_dport;
  input wire kb_l4v;

  output wire re_valid;
  output wire [KEY_WIDE_W-1:0] re_key;
  output wire re_wide;
  output wire [PROF_W-1:0] re_prof;
  output wire [LEN_W-1:0] re_len;

  // ==========================================================================
  // Compare
  // ==========================================================================

  wire [RANGES-1:0] re_hit_s0;

  genvar i;
  generate
    for (i = 0; i < RANGES; i = i + 1) begin : g_checker
      wire [PORT_W-1:0] port;
      wire [PORT_W-1:0] low;
      wire [PORT_W-1:0] high;

      assign port = (i < RG_SPORT_FIRST + SPORT_CHECKERS) ? kb_sport : kb_dport;
      assign low = rg_range[i*RANGE_W+RANGE_LOW_LSB+:PORT_W];
      assign high = rg_range[i*RANGE_W+RANGE_HIGH_LSB+:PORT_W];
      assign re_hit_s0[i] = kb_l4v & (port >= low) & (port <= high);
    end
  endgenerate

  reg re_valid_s1;
  reg [RANGES-1:0] re_hit_s1;
  reg [KEY_WIDE_W-1:0] re_key_s1;
  reg re_wide_s1;
  reg [PROF_W-1:0] re_prof_s1;
  reg [LEN_W-1:0] re_len_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_valid_s1 <= 1'b0;
    end else begin
      re_valid_s1 <= kb_valid;
    end
  end

  always @(posedge clk) begin
    if (kb_valid) begin
      re_hit_s1  <= re_hit_s0;
      re_key_s1  <= kb_key;
      re_wide_s1 <= kb_wide;
      re_prof_s1 <= kb_prof;
      re_len_s1  <= kb_len;
    end
  end

  // ==========================================================================
  // Append hits
  // ==========================================================================

  wire [KEY_WIDE_W-1:0] re_hit_narrow_s1;
  wire [KEY_WIDE_W-1:0] re_hit_wide_s1;

  assign re_hit_narrow_s1 = {
    {(KEY_WIDE_W - K4_RANGE_LSB - RANGES) {1'b0}}, re_hit_s1, {K4_RANGE_LSB{1'b0}}
  };
  assign re_hit_wide_s1 = {re_hit_s1, {K6_RANGE_LSB{1'b0}}};

  reg re_valid_s2;
  reg [KEY_WIDE_W-1:0] re_key_s2;
  reg re_wide_s2;
  reg [PROF_W-1:0] re_prof_s2;
  reg [LEN_W-1:0] re_len_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_valid_s2 <= 1'b0;
    end else begin
      re_valid_s2 <= re_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (re_valid_s1) begin
      re_key_s2  <= re_key_s1 | (re_wide_s1 ? re_hit_wide_s1 : re_hit_narrow_s1);
      re_wide_s2 <= re_wide_s1;
      re_prof_s2 <= re_prof_s1;
      re_len_s2  <= re_len_s1;
    end
  end

  assign re_valid = re_valid_s2;
  assign re_key   = re_key_s2;
  assign re_wide  = re_wide_s2;
  assign re_prof  = re_prof_s2;
  assign re_len   = re_len_s2;

endmodule
