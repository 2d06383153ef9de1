// ============================================================================
// ram_env_col.sv: random reads, column and word writes on one dw_ram_col
// ============================================================================

module ram_env_col #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 256,
    parameter int CYCLES = 20000,
    parameter logic [31:0] SEED = 32'h1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic col_en;
  logic [INDEX_W-1:0] col_index;
  logic [DEPTH-1:0] col_bits;
  logic word_en;
  logic [ADDR_W-1:0] word_addr;
  logic [WIDTH-1:0] word_mask;
  logic [WIDTH-1:0] word_data;
  logic [WIDTH-1:0] word_flip;

  dw_ram_col #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rd_en    (rd_en),
      .rd_addr  (rd_addr),
      .rd_data  (rd_data),
      .col_en   (col_en),
      .col_index(col_index),
      .col_bits (col_bits),
      .word_en  (word_en),
      .word_addr(word_addr),
      .word_mask(word_mask),
      .word_data(word_data),
      .word_flip(word_flip)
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
      1: return '0;
      2: return WIDTH'(1) << (next_rand() % WIDTH);
      default: return random_word();
    endcase
  endfunction

  // Model
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expect_data;
  bit expect_valid;
  int reads;
  int column_hits;
  int word_hits;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("[%0t] ram_col %0dx%0d: %s", $time, DEPTH, WIDTH, what);
  endtask

  // Write kinds of one cycle
  localparam int NONE = 0;
  localparam int COLUMN = 1;
  localparam int WORD = 2;

  // One cycle: drive at the falling edge, the model takes the rising edge.
  // The read sees the contents before this cycle's write.
  task automatic cycle(bit read, int raddr, int kind, int waddr, int index, logic [DEPTH-1:0] bits,
                       logic [WIDTH-1:0] mask, logic [WIDTH-1:0] data, logic [WIDTH-1:0] flip);
    rd_en = read;
    rd_addr = ADDR_W'(raddr);
    col_en = (kind == COLUMN);
    col_index = INDEX_W'(index);
    col_bits = bits;
    word_en = (kind == WORD);
    word_addr = ADDR_W'(waddr);
    word_mask = mask;
    word_data = data;
    word_flip = flip;
    if (read) begin
      expect_data  = model[raddr];
      expect_valid = 1'b1;
      reads++;
      if (kind == COLUMN && bits[raddr] != model[raddr][index]) column_hits++;
      if (kind == WORD && waddr == raddr) word_hits++;
    end
    if (kind == COLUMN) for (int w = 0; w < DEPTH; w++) model[w][index] = bits[w];
    if (kind == WORD) model[waddr] = ((model[waddr] & ~mask) | (data & mask)) ^ flip;
    @(negedge clk);
    if (expect_valid && rd_data !== expect_data)
      fail($sformatf("read data %h, expected %h", rd_data, expect_data));
  endtask

  initial begin
    int kind;

    done = 1'b0;
    errors = 0;
    reads = 0;
    column_hits = 0;
    word_hits = 0;
    expect_valid = 1'b0;
    rd_en = 1'b0;
    col_en = 1'b0;
    word_en = 1'b0;
    @(negedge clk);

    // Fill every word through the word port
    for (int address = 0; address < DEPTH; address++) begin
      cycle(1'b0, 0, WORD, address, 0, '0, '1, random_word(), '0);
    end

    // Every column inverted in all words at once, beside a read of a word
    // that flips, then read back word by word
    for (int index = 0; index < WIDTH; index++) begin
      logic [DEPTH-1:0] bits;
      for (int w = 0; w < DEPTH; w++) bits[w] = ~model[w][index];
      cycle(1'b1, int'(next_rand() % DEPTH), COLUMN, 0, index, bits, '0, '0, '0);
    end
    for (int address = 0; address < DEPTH; address++)
    cycle(1'b1, address, NONE, 0, 0, '0, '0, '0, '0);

    // A column write and a word write of one word in back-to-back cycles,
    // in both orders, with the word read beside each
    for (int count = 0; count < 4 * DEPTH; count++) begin
      int address = int'(next_rand() % DEPTH);
      int index = int'(next_rand() % WIDTH);
      logic [DEPTH-1:0] bits = DEPTH'(next_rand());
      logic [WIDTH-1:0] mask = random_mask();
      logic [WIDTH-1:0] data = random_word();
      logic [WIDTH-1:0] flip = ((next_rand() % 2) == 0) ? random_mask() : '0;
      if ((count % 2) == 0) begin
        cycle(1'b1, address, COLUMN, 0, index, bits, '0, '0, '0);
        cycle(1'b1, address, WORD, address, 0, '0, mask, data, flip);
      end else begin
        cycle(1'b1, address, WORD, address, 0, '0, mask, data, flip);
        cycle(1'b1, address, COLUMN, 0, index, bits, '0, '0, '0);
      end
      cycle(1'b1, address, NONE, 0, 0, '0, '0, '0, '0);
    end

    for (int count = 0; count < CYCLES; count++) begin
      kind = int'(next_rand() % 3);
      cycle((next_rand() % 8) != 0, int'(next_rand() % DEPTH), kind, int'(next_rand() % DEPTH),
            int'(next_rand() % WIDTH), DEPTH'(next_rand()), random_mask(), random_word(),
            ((next_rand() % 4) == 0) ? random_mask() : '0);
    end

    // Read every word back, then check that data holds while the read
    // enable is low
    for (int address = 0; address < DEPTH; address++)
    cycle(1'b1, address, NONE, 0, 0, '0, '0, '0, '0);
    repeat (5) cycle(1'b0, 0, WORD, DEPTH - 1, 0, '0, '1, random_word(), '0);

    if (column_hits < CYCLES / 20 || word_hits < CYCLES / 100)
      fail($sformatf(
           "only %0d column and %0d word writes beside a read of a changed word",
           column_hits,
           word_hits
           ));
    $display("ram_col %0dx%0d: %0d reads, %0d column and %0d word writes beside a read, %0d errors",
             DEPTH, WIDTH, reads, column_hits, word_hits, errors);
    done = 1'b1;
  end

endmodule
