// ============================================================================
// ram_env_1r1w.sv: random reads and masked writes on one dw_ram_1r1w
// ============================================================================

module ram_env_1r1w #(
    parameter int DEPTH = 16,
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
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] wr_mask;

  dw_ram_1r1w #(
      .DEPTH         (DEPTH),
      .WIDTH         (WIDTH),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask)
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

  function automatic logic [WIDTH-1:0] random_mask();
    case (next_rand() % 4)
      0: return '1;
      1: return random_word() & random_word();
      2: return WIDTH'(1) << (next_rand() % WIDTH);
      default: return random_word();
    endcase
  endfunction

  // Model
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expect_data;
  bit expect_valid;
  int reads;
  int collisions;
  int resets;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("[%0t] ram_1r1w %0dx%0d: %s", $time, DEPTH, WIDTH, what);
  endtask

  task automatic check_read();
    if (expect_valid && rd_data !== expect_data)
      fail($sformatf("read data %h, expected %h", rd_data, expect_data));
  endtask

  // One cycle: drive at the falling edge, the model takes the rising edge
  task automatic cycle(bit read, int raddr, bit write, int waddr, logic [WIDTH-1:0] data,
                       logic [WIDTH-1:0] mask);
    rd_en   = read;
    rd_addr = ADDR_W'(raddr);
    wr_en   = write;
    wr_addr = ADDR_W'(waddr);
    wr_data = data;
    wr_mask = mask;
    if (read) begin
      expect_data  = model[raddr];
      expect_valid = 1'b1;
      reads++;
      if (write && raddr == waddr) collisions++;
    end
    if (write) model[waddr] = (model[waddr] & ~mask) | (data & mask);
    @(negedge clk);
    check_read();
  endtask

  initial begin
    int mode;
    int raddr;
    int waddr;

    done = 1'b0;
    errors = 0;
    reads = 0;
    collisions = 0;
    resets = 0;
    expect_valid = 1'b0;
    rst_n = 1'b1;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    wr_mask = '0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fill every word, reading the previous one back beside each write
    for (int address = 0; address < DEPTH; address++) begin
      cycle(address > 0, (address > 0) ? address - 1 : 0, 1'b1, address, random_word(), '1);
    end

    for (int count = 0; count < CYCLES; count++) begin
      raddr = int'(next_rand() % DEPTH);
      waddr = int'(next_rand() % DEPTH);
      mode  = int'(next_rand() % 8);

      // Same-address read and write, back-to-back writes and idle cycles
      if (mode < 3) waddr = raddr;
      if (mode == 7 && count > 100 && (next_rand() % 64) == 0) begin
        // Reset alone after a cycle with no write; contents stay
        cycle(1'b0, 0, 1'b0, 0, '0, '0);
        rst_n = 1'b0;
        resets++;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        cycle(1'b1, raddr, 1'b1, raddr, random_word(), random_mask());
      end else begin
        cycle(mode != 6 && (next_rand() % 8) != 0, raddr, mode != 5, waddr, random_word(),
              random_mask());
      end
    end

    // Read every word back
    for (int address = 0; address < DEPTH; address++) cycle(1'b1, address, 1'b0, 0, '0, '0);

    // Data holds while the read enable is low
    repeat (5) cycle(1'b0, 0, 1'b1, DEPTH - 1, random_word(), '1);

    if (collisions < CYCLES / 10) fail($sformatf("only %0d same-address cycles", collisions));
    $display("ram_1r1w %0dx%0d: %0d reads, %0d same-address, %0d resets, %0d errors", DEPTH, WIDTH,
             reads, collisions, resets, errors);
    done = 1'b1;
  end

endmodule
