// ============================================================================
// dw_ue_cmd.v: command packet collection
// ============================================================================

module dw_ue_cmd (
    clk,
    rst_n,
    acl_init_done,
    s_cmd_tvalid,
    s_cmd_tready,
    s_cmd_tdata,
    s_cmd_tlast,
    cm_valid,
    cm_take,
    cm_header,
    cm_beats,
    cm_data,
    cm_age,
    cm_busy
);

  `include "dw_acl_defs.vh"

  localparam integer BEAT_W = 192;
  localparam integer DATA_BEATS = 4;
  localparam [2:0] BEATS_MAX = 3'd7;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire acl_init_done;

  input wire s_cmd_tvalid;
  output reg s_cmd_tready;
  input wire [CMD_DATA_W-1:0] s_cmd_tdata;
  input wire s_cmd_tlast;

  output reg cm_valid;
  input wire cm_take;
  output reg [CMD_DATA_W-1:0] cm_header;
  output reg [2:0] cm_beats;
  output reg [DATA_BEATS*BEAT_W-1:0] cm_data;
  output reg [15:0] cm_age;
  output wire cm_busy;

  // ==========================================================================
  // Beat capture
  // ==========================================================================

  // A packet longer than five beats keeps its first five and a saturated
  // count, which the engine refuses as malformed.
  reg cm_open_q;
  wire cm_hs;
  wire [1:0] cm_data_index;

  assign cm_hs = s_cmd_tvalid & s_cmd_tready;
  assign cm_busy = cm_open_q | cm_valid;
  assign cm_data_index = cm_beats[1:0] - 2'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_cmd_tready <= 1'b0;
      cm_open_q <= 1'b0;
      cm_valid <= 1'b0;
      cm_header <= {CMD_DATA_W{1'b0}};
      cm_beats <= 3'd0;
      cm_data <= {(DATA_BEATS * BEAT_W) {1'b0}};
      cm_age <= 16'd0;
    end else begin
      // Ready drops on the last beat and returns once the engine has the packet
      s_cmd_tready <= acl_init_done & ~(cm_hs & s_cmd_tlast) & ~(cm_valid & ~cm_take);

      if (cm_hs) begin
        if (!cm_open_q) begin
          cm_header <= s_cmd_tdata;
          cm_beats <= 3'd1;
          cm_age <= 16'd1;
        end else begin
          if (cm_beats != BEATS_MAX) cm_beats <= cm_beats + 3'd1;
          if (cm_beats <= DATA_BEATS[2:0])
            cm_data[cm_data_index*BEAT_W+:BEAT_W] <= s_cmd_tdata[BEAT_W-1:0];
        end
        cm_open_q <= ~s_cmd_tlast;
        if (s_cmd_tlast) cm_valid <= 1'b1;
      end else if (cm_take) begin
        cm_valid <= 1'b0;
      end

      if ((cm_open_q || cm_valid) && (cm_age != 16'hFFFF)) cm_age <= cm_age + 16'd1;
    end
  end

endmodule
