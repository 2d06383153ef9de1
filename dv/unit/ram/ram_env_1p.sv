// ============================================================================
// ram_env_1p.sv: random reads and writes on one dw_ram_1p
// ============================================================================

module ram_env_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter int MACRO_MIN_BITS = 4097,
    parameter int CYCLES = 20000,
    parameter logic [31:0] SEED = 32'h1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic rst_n;
  logic rd_en;
  logic wr_en;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] rd_data;

  dw_ram_1p #(
      .DEPTH         (DEPTH),
      .WIDTH         (WIDTH),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rd_en),
      .wr_en  (wr_en),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  // Random source
  logic [31:0] rand_state = SEED;

  function automatic logic [31:0] next_rand();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'(next_rand());
    return word;
  endfunction

  // Model
  logic [WIDTH-1:0] model[DEPTH];
  bit known[DEPTH];
  logic [WIDTH-1:0] expect_data;
  bit expect_valid;
  int reads;
  int writes;
  int resets;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("[%0t] ram_1p %0dx%0d: %s", $time, DEPTH, WIDTH, what);
  endtask

  // Every access reads the old word; the output holds between accesses
  task automatic cycle(bit read, bit write, int address, logic [WIDTH-1:0] data);
    rd_en   = read;
    wr_en   = write;
    addr    = ADDR_W'(address);
    wr_data = data;
    if (read || write) begin
      expect_data  = model[address];
      expect_valid = known[address];
    end
    if (read) reads++;
    if (write) begin
      model[address] = data;
      known[address] = 1'b1;
      writes++;
    end
    @(negedge clk);
    if (expect_valid && rd_data !== expect_data)
      fail($sformatf("read data %h, expected %h", rd_data, expect_data));
  endtask

  initial begin
    int mode;
    int address;

    done = 1'b0;
    errors = 0;
    reads = 0;
    writes = 0;
    resets = 0;
    expect_valid = 1'b0;
    foreach (known[i]) known[i] = 1'b0;
    rst_n = 1'b1;
    rd_en = 1'b0;
    wr_en = 1'b0;
    addr = '0;
    wr_data = '0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int word = 0; word < DEPTH; word++) cycle(1'b0, 1'b1, word, random_word());

    for (int count = 0; count < CYCLES; count++) begin
      address = int'(next_rand() % DEPTH);
      mode = int'(next_rand() % 8);
      if (mode == 7 && count > 100 && (next_rand() % 64) == 0) begin
        // Reset alone after a cycle with no write; contents stay
        cycle(1'b0, 1'b0, 0, '0);
        rst_n = 1'b0;
        resets++;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        cycle(1'b1, 1'b0, address, '0);
      end else begin
        cycle(mode < 4 || mode == 6, mode >= 3 && mode != 7, address, random_word());
      end
    end

    for (int word = 0; word < DEPTH; word++) cycle(1'b1, 1'b0, word, '0);

    if (reads < CYCLES / 4 || writes < CYCLES / 4) fail("too few accesses");
    $display("ram_1p %0dx%0d: %0d reads, %0d writes, %0d resets, %0d errors", DEPTH, WIDTH, reads,
             writes, resets, errors);
    done = 1'b1;
  end

endmodule
