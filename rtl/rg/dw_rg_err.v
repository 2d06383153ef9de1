// ============================================================================
// dw_rg_err.v: per-table error counters and syndrome log
// ============================================================================

module dw_rg_err (
    clk,
    rst_n,
    err_valid,
    err_ded,
    err_syndrome,
    err_addr,
    err_drop_sec,
    err_drop_ded,
    err_wr_en,
    err_wr_addr,
    err_rd_addr,
    err_rd_data,
    err_log_nonempty,
    err_irq_sec,
    err_irq_ded,
    err_irq_overflow
);

  // Each module uses a part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOG_DEPTH = 16;
  localparam integer LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam integer DROP_W = 16;
  localparam integer COUNT_W = 32;
  localparam integer TABLE_IDX_W = $clog2(ERR_TABLES);
  // Events of one cycle that are counted as dropped: a lost log place and
  // up to two unlogged errors of each kind for every table
  localparam integer DROP_NOW_W = $clog2(ERR_TABLES * 5 + 1);

  // Log entry fields
  localparam integer LE_TABLE = 0;
  localparam integer LE_KIND = LE_TABLE + ERR_TABLE_W;
  localparam integer LE_SYN = LE_KIND + 1;
  localparam integer LE_ADDR = LE_SYN + LOG_SYN_W;
  localparam integer LE_W = LE_ADDR + LOG_ADDR_W;

  // ERR[t] pairs of SEC and DED counters
  localparam integer ERR_REGION_LSB = TABLE_IDX_W + 3;
  localparam [AXIL_ADDR_W-1:0] ERR_REGION = REG_ERR_BASE >> ERR_REGION_LSB;

  input wire clk;
  input wire rst_n;

  input wire [ERR_TABLES-1:0] err_valid;
  input wire [ERR_TABLES-1:0] err_ded;
  input wire [ERR_TABLES*LOG_SYN_W-1:0] err_syndrome;
  input wire [ERR_TABLES*LOG_ADDR_W-1:0] err_addr;
  input wire [ERR_TABLES*2-1:0] err_drop_sec;
  input wire [ERR_TABLES*2-1:0] err_drop_ded;

  input wire err_wr_en;
  input wire [AXIL_ADDR_W-1:0] err_wr_addr;
  input wire [AXIL_ADDR_W-1:0] err_rd_addr;
  output reg [AXIL_DATA_W-1:0] err_rd_data;

  output wire err_log_nonempty;
  output reg err_irq_sec;
  output reg err_irq_ded;
  output reg err_irq_overflow;

  // ==========================================================================
  // Error counters
  // ==========================================================================

  wire err_wr_counter;
  wire [TABLE_IDX_W-1:0] err_wr_table;
  wire err_wr_kind_ded;
  wire [ERR_TABLES*COUNT_W-1:0] err_sec_count;
  wire [ERR_TABLES*COUNT_W-1:0] err_ded_count;

  assign err_wr_counter = err_wr_en & ((err_wr_addr >> ERR_REGION_LSB) == ERR_REGION);
  assign err_wr_table = err_wr_addr[ERR_REGION_LSB-1:3];
  assign err_wr_kind_ded = err_wr_addr[2];

  genvar table_index;
  generate
    for (table_index = 0; table_index < ERR_TABLES; table_index = table_index + 1) begin : g_table
      reg [COUNT_W-1:0] sec_count_q;
      reg [COUNT_W-1:0] ded_count_q;
      wire sec_event;
      wire ded_event;
      wire [1:0] sec_events;
      wire [1:0] ded_events;
      wire [COUNT_W:0] sec_sum;
      wire [COUNT_W:0] ded_sum;
      wire sec_clear;
      wire ded_clear;

      assign sec_event = err_valid[table_index] & ~err_ded[table_index];
      assign ded_event = err_valid[table_index] & err_ded[table_index];
      assign sec_events = err_drop_sec[table_index*2+:2];
      assign ded_events = err_drop_ded[table_index*2+:2];
      assign sec_sum = {1'b0, sec_count_q} + {{(COUNT_W - 1) {1'b0}}, sec_events} +
          {{COUNT_W{1'b0}}, sec_event};
      assign ded_sum = {1'b0, ded_count_q} + {{(COUNT_W - 1) {1'b0}}, ded_events} +
          {{COUNT_W{1'b0}}, ded_event};
      assign sec_clear = err_wr_counter & (err_wr_table == table_index) & ~err_wr_kind_ded;
      assign ded_clear = err_wr_counter & (err_wr_table == table_index) & err_wr_kind_ded;

      // A clear and an event in one cycle leave the event counted. The
      // counts saturate.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sec_count_q <= {COUNT_W{1'b0}};
          ded_count_q <= {COUNT_W{1'b0}};
        end else begin
          if (sec_clear)
            sec_count_q <= {{(COUNT_W - 2) {1'b0}}, sec_events} + {{(COUNT_W - 1) {1'b0}}, sec_event};
          else if (sec_sum[COUNT_W]) sec_count_q <= {COUNT_W{1'b1}};
          else sec_count_q <= sec_sum[COUNT_W-1:0];

          if (ded_clear)
            ded_count_q <= {{(COUNT_W - 2) {1'b0}}, ded_events} + {{(COUNT_W - 1) {1'b0}}, ded_event};
          else if (ded_sum[COUNT_W]) ded_count_q <= {COUNT_W{1'b1}};
          else ded_count_q <= ded_sum[COUNT_W-1:0];
        end
      end

      assign err_sec_count[table_index*COUNT_W+:COUNT_W] = sec_count_q;
      assign err_ded_count[table_index*COUNT_W+:COUNT_W] = ded_count_q;
    end
  endgenerate

  // ==========================================================================
  // Syndrome log
  // ==========================================================================

  // The lowest-numbered table wins the log in a cycle with several events.
  // The others are dropped and counted like entries refused by a full log.
  wire err_any;
  wire [TABLE_IDX_W-1:0] err_first;
  wire [ERR_TABLES-1:0] err_first_onehot;
  wire [ERR_TABLES-1:0] err_lost;
  wire [LE_W-1:0] err_entry;
  wire err_log_ready;
  wire err_log_push;
  wire err_log_pop;
  wire err_log_valid;
  wire [LE_W-1:0] err_log_head;
  wire [LOG_COUNT_W-1:0] err_log_count;
  reg [DROP_NOW_W-1:0] err_drop_now;
  reg [DROP_W-1:0] err_drop_q;
  wire [DROP_W:0] err_drop_sum;
  integer drop_index;

  dw_rg_first #(
      .WIDTH(ERR_TABLES)
  ) u_first (
      .first_req  (err_valid),
      .first_found(err_any),
      .first_index(err_first)
  );

  assign err_first_onehot = err_any ? ({{(ERR_TABLES - 1) {1'b0}}, 1'b1} << err_first) :
      {ERR_TABLES{1'b0}};
  assign err_log_push = err_any & err_log_ready;
  assign err_lost = err_valid & ~(err_first_onehot &{ERR_TABLES{err_log_ready}});

  assign err_entry[LE_TABLE+:ERR_TABLE_W] = err_first;
  assign err_entry[LE_KIND] = err_ded[err_first];
  assign err_entry[LE_SYN+:LOG_SYN_W] = err_syndrome[err_first*LOG_SYN_W+:LOG_SYN_W];
  assign err_entry[LE_ADDR+:LOG_ADDR_W] = err_addr[err_first*LOG_ADDR_W+:LOG_ADDR_W];

  assign err_log_pop = err_wr_en & (err_wr_addr[AXIL_ADDR_W-1:2] == REG_LOG_POP[AXIL_ADDR_W-1:2]);

  dw_fifo_sync #(
      .DEPTH  (LOG_DEPTH),
      .WIDTH  (LE_W),
      .USE_RAM(0)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_log_push),
      .in_ready (err_log_ready),
      .in_data  (err_entry),
      .out_valid(err_log_valid),
      .out_ready(err_log_pop),
      .out_data (err_log_head),
      .count    (err_log_count)
  );

  always @(*) begin
    err_drop_now = {DROP_NOW_W{1'b0}};
    for (drop_index = 0; drop_index < ERR_TABLES; drop_index = drop_index + 1) begin
      err_drop_now = err_drop_now + {{(DROP_NOW_W - 1) {1'b0}}, err_lost[drop_index]} +
          {{(DROP_NOW_W - 2) {1'b0}}, err_drop_sec[drop_index*2+:2]} +
          {{(DROP_NOW_W - 2) {1'b0}}, err_drop_ded[drop_index*2+:2]};
    end
  end

  assign err_drop_sum = {1'b0, err_drop_q} + {{(DROP_W + 1 - DROP_NOW_W) {1'b0}}, err_drop_now};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_drop_q <= {DROP_W{1'b0}};
      err_irq_sec <= 1'b0;
      err_irq_ded <= 1'b0;
      err_irq_overflow <= 1'b0;
    end else begin
      err_drop_q <= err_drop_sum[DROP_W] ? {DROP_W{1'b1}} : err_drop_sum[DROP_W-1:0];
      err_irq_sec <= (|(err_valid & ~err_ded)) | (|err_drop_sec);
      err_irq_ded <= (|(err_valid & err_ded)) | (|err_drop_ded);
      err_irq_overflow <= (|err_lost) | (|err_drop_sec) | (|err_drop_ded);
    end
  end

  assign err_log_nonempty = err_log_valid;

  // ==========================================================================
  // Read data
  // ==========================================================================

  wire err_rd_counter;
  wire [TABLE_IDX_W-1:0] err_rd_table;
  wire [AXIL_ADDR_W-3:0] err_rd_word;
  wire [LE_W-1:0] err_rd_head;

  assign err_rd_counter = (err_rd_addr >> ERR_REGION_LSB) == ERR_REGION;
  assign err_rd_table = err_rd_addr[ERR_REGION_LSB-1:3];
  assign err_rd_word = err_rd_addr[AXIL_ADDR_W-1:2];
  assign err_rd_head = err_log_valid ? err_log_head : {LE_W{1'b0}};

  always @(*) begin
    err_rd_data = {AXIL_DATA_W{1'b0}};
    if (err_rd_counter) begin
      err_rd_data = err_rd_addr[2] ? err_ded_count[err_rd_table*COUNT_W+:COUNT_W] :
          err_sec_count[err_rd_table*COUNT_W+:COUNT_W];
    end
    if (err_rd_word == REG_LOG_STATUS[AXIL_ADDR_W-1:2]) begin
      err_rd_data[DROP_W+:DROP_W]  = err_drop_q;
      err_rd_data[LOG_COUNT_W-1:0] = err_log_count;
    end
    if (err_rd_word == REG_LOG_HEAD0[AXIL_ADDR_W-1:2]) begin
      err_rd_data[0+:LE_ADDR] = err_rd_head[0+:LE_ADDR];
    end
    if (err_rd_word == REG_LOG_HEAD1[AXIL_ADDR_W-1:2]) begin
      err_rd_data[0+:LOG_ADDR_W] = err_rd_head[LE_ADDR+:LOG_ADDR_W];
    end
  end

endmodule
