// ============================================================================
// dw_fifo_sync.v: synchronous FIFO on registers or the 1R1W RAM wrapper
// ============================================================================

module dw_fifo_sync (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);

  parameter DEPTH = 4;
  parameter WIDTH = 32;
  // 0 keeps the entries in registers, 1 in dw_ram_1r1w behind two output registers
  parameter USE_RAM = 0;

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer FULL_INDEX = DEPTH;
  localparam integer ONE_INDEX = 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST_INDEX[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = FULL_INDEX[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = ONE_INDEX[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [COUNT_W-1:0] count;

  wire fifo_push;
  wire fifo_pop;
  reg [COUNT_W-1:0] fifo_count_q;
  reg [COUNT_W-1:0] fifo_count_next;
  reg fifo_in_ready_q;

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------

  assign fifo_push = in_valid & fifo_in_ready_q;
  assign fifo_pop  = out_valid & out_ready;

  always @(*) begin
    fifo_count_next = fifo_count_q;
    if (fifo_push && !fifo_pop) fifo_count_next = fifo_count_q + COUNT_ONE;
    if (!fifo_push && fifo_pop) fifo_count_next = fifo_count_q - COUNT_ONE;
  end

  // Ready is a register that stays low for the first cycle out of reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= {COUNT_W{1'b0}};
      fifo_in_ready_q <= 1'b0;
    end else begin
      fifo_count_q <= fifo_count_next;
      fifo_in_ready_q <= (fifo_count_next != FULL_COUNT);
    end
  end

  assign in_ready = fifo_in_ready_q;
  assign count = fifo_count_q;

  generate
    if (USE_RAM == 0) begin : g_regs

      // ----------------------------------------------------------------------
      // Register storage
      // ----------------------------------------------------------------------

      reg [WIDTH-1:0] fifo_mem_q[0:DEPTH-1];
      reg [PTR_W-1:0] fifo_wr_ptr_q;
      reg [PTR_W-1:0] fifo_rd_ptr_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_wr_ptr_q <= {PTR_W{1'b0}};
          fifo_rd_ptr_q <= {PTR_W{1'b0}};
        end else begin
          if (fifo_push)
            fifo_wr_ptr_q <= (fifo_wr_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : fifo_wr_ptr_q + 1'b1;
          if (fifo_pop)
            fifo_rd_ptr_q <= (fifo_rd_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : fifo_rd_ptr_q + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (fifo_push) fifo_mem_q[fifo_wr_ptr_q] <= in_data;
      end

      assign out_valid = (fifo_count_q != {COUNT_W{1'b0}});
      assign out_data  = fifo_mem_q[fifo_rd_ptr_q];

    end else begin : g_ram

      // ----------------------------------------------------------------------
      // RAM storage with two output registers
      // ----------------------------------------------------------------------

      reg [PTR_W-1:0] fifo_wr_ptr_q;
      reg [PTR_W-1:0] fifo_rd_ptr_q;
      reg [COUNT_W-1:0] fifo_ram_count_q;
      reg fifo_rd_pending_q;
      wire fifo_bypass;
      wire fifo_ram_wr;
      wire fifo_ram_rd;
      wire [WIDTH-1:0] fifo_ram_rd_data;

      reg [WIDTH-1:0] fifo_head_data_q[0:1];
      reg fifo_head_ptr_q;
      reg [1:0] fifo_head_count_q;
      reg [1:0] fifo_head_count_next;
      wire fifo_head_fill;
      wire fifo_head_slot;
      wire [WIDTH-1:0] fifo_head_fill_data;

      // A push into an empty RAM with a free output register skips the RAM, so
      // a push into an empty FIFO shows at the output on the next cycle.
      assign fifo_bypass = fifo_push && (fifo_ram_count_q == {COUNT_W{1'b0}}) &&
          !fifo_rd_pending_q && ((fifo_head_count_q != 2'd2) || fifo_pop);
      assign fifo_ram_wr = fifo_push & ~fifo_bypass;

      // Output registers
      assign fifo_head_fill = fifo_rd_pending_q | fifo_bypass;
      assign fifo_head_fill_data = fifo_rd_pending_q ? fifo_ram_rd_data : in_data;
      assign fifo_head_slot = fifo_head_ptr_q ^ fifo_head_count_q[0];

      always @(*) begin
        fifo_head_count_next = fifo_head_count_q;
        if (fifo_head_fill && !fifo_pop) fifo_head_count_next = fifo_head_count_q + 2'd1;
        if (!fifo_head_fill && fifo_pop) fifo_head_count_next = fifo_head_count_q - 2'd1;
      end

      // Read ahead only when the returning word is sure of a register
      assign fifo_ram_rd = (fifo_ram_count_q != {COUNT_W{1'b0}}) && (fifo_head_count_next != 2'd2);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_wr_ptr_q <= {PTR_W{1'b0}};
          fifo_rd_ptr_q <= {PTR_W{1'b0}};
          fifo_ram_count_q <= {COUNT_W{1'b0}};
          fifo_rd_pending_q <= 1'b0;
          fifo_head_ptr_q <= 1'b0;
          fifo_head_count_q <= 2'd0;
        end else begin
          if (fifo_ram_wr)
            fifo_wr_ptr_q <= (fifo_wr_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : fifo_wr_ptr_q + 1'b1;
          if (fifo_ram_rd)
            fifo_rd_ptr_q <= (fifo_rd_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : fifo_rd_ptr_q + 1'b1;
          if (fifo_ram_wr && !fifo_ram_rd) fifo_ram_count_q <= fifo_ram_count_q + COUNT_ONE;
          if (!fifo_ram_wr && fifo_ram_rd) fifo_ram_count_q <= fifo_ram_count_q - COUNT_ONE;
          fifo_rd_pending_q <= fifo_ram_rd;
          if (fifo_pop) fifo_head_ptr_q <= ~fifo_head_ptr_q;
          fifo_head_count_q <= fifo_head_count_next;
        end
      end

      always @(posedge clk) begin
        if (fifo_head_fill) fifo_head_data_q[fifo_head_slot] <= fifo_head_fill_data;
      end

      dw_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (fifo_ram_rd),
          .rd_addr(fifo_rd_ptr_q),
          .rd_data(fifo_ram_rd_data),
          .wr_en  (fifo_ram_wr),
          .wr_addr(fifo_wr_ptr_q),
          .wr_data(in_data),
          .wr_mask({WIDTH{1'b1}})
      );

      assign out_valid = (fifo_head_count_q != 2'd0);
      assign out_data  = fifo_head_data_q[fifo_head_ptr_q];

    end
  endgenerate

endmodule
