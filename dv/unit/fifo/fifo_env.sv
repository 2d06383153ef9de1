// ============================================================================
// fifo_env.sv: random traffic and queue model for one FIFO
// ============================================================================

module fifo_env #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32,
    parameter int USE_RAM = 0,
    parameter int CYCLES = 20000,
    parameter logic [31:0] SEED = 32'h1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PHASE_CYCLES = 400;

  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  dw_fifo_sync #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .USE_RAM(USE_RAM)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // Random source
  logic [31:0] rand_state = SEED;

  function automatic logic [31:0] next_rand();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic bit chance(int percent);
    return (next_rand() % 100) < percent;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'(next_rand());
    return word;
  endfunction

  // Queue model and checks
  logic [WIDTH-1:0] model[$];
  int pushes;
  int pops;
  int resets;
  int hungry_cycles;
  bit first_after_reset;
  bit pushed_into_empty;
  bit drain_phase;

  task automatic fail(string what);
    errors++;
    if (errors <= 10)
      $display("[%0t] fifo D%0d W%0d RAM%0d: %s", $time, DEPTH, WIDTH, USE_RAM, what);
  endtask

  task automatic check_outputs();
    if (int'(count) != model.size()) fail($sformatf("count %0d, model %0d", count, model.size()));
    if (in_ready != (!first_after_reset && model.size() < DEPTH))
      fail($sformatf("in_ready %0b with %0d entries", in_ready, model.size()));
    if (out_valid) begin
      if (model.size() == 0) fail("out_valid while the model is empty");
      else if (out_data !== model[0])
        fail($sformatf("out_data %h, expected %h", out_data, model[0]));
    end
    if (USE_RAM == 0 && out_valid != (model.size() != 0))
      fail($sformatf("out_valid %0b with %0d entries", out_valid, model.size()));
    if (pushed_into_empty && !out_valid)
      fail("push into an empty FIFO not at the output a cycle later");
    if (drain_phase && model.size() != 0 && !out_valid) fail("bubble while draining");
    hungry_cycles = (model.size() != 0 && !out_valid) ? hungry_cycles + 1 : 0;
    if (hungry_cycles > 2) fail("entry not at the output within two cycles");
  endtask

  initial begin
    int in_percent;
    int out_percent;
    int phase_left;
    bit push;
    bit pop;

    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    resets = 0;
    hungry_cycles = 0;
    pushed_into_empty = 1'b0;
    drain_phase = 1'b0;
    phase_left = 0;
    in_percent = 50;
    out_percent = 50;
    rst_n = 1'b1;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;

    // Falling edge at time 1 so the asynchronous reset takes effect before the first clock
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    first_after_reset = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Reset in mid-traffic
      if (cycle > 100 && chance(1) && chance(5)) begin
        rst_n = 1'b0;
        resets++;
        model.delete();
        hungry_cycles = 0;
        pushed_into_empty = 1'b0;
        #1;
        if (in_ready || out_valid || count != '0) fail("outputs active in reset");
        repeat (1 + next_rand() % 3) @(negedge clk);
        rst_n = 1'b1;
        first_after_reset = 1'b1;
        // Offer a word in the first cycle after reset
        in_valid = 1'b1;
        in_data = random_word();
      end

      check_outputs();

      // Traffic phases: random mixes, then fill, then drain
      if (phase_left == 0) begin
        phase_left = PHASE_CYCLES;
        case (next_rand() % 6)
          0: begin
            in_percent  = 100;
            out_percent = 0;
          end
          1: begin
            in_percent  = 0;
            out_percent = 100;
          end
          default: begin
            in_percent  = 10 + 30 * (next_rand() % 4);
            out_percent = 10 + 30 * (next_rand() % 4);
          end
        endcase
      end
      phase_left--;
      drain_phase = (in_percent == 0 && out_percent == 100 && phase_left < PHASE_CYCLES - 2);

      // Drive the next cycle; a word offered stays until taken, as on AXI4-Stream
      if (!(in_valid && !in_ready && !first_after_reset)) begin
        in_valid = chance(in_percent);
        in_data  = random_word();
      end
      out_ready = chance(out_percent);

      push = in_valid && in_ready;
      pop = out_valid && out_ready;
      pushed_into_empty = push && model.size() == 0;
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(in_data);
        pushes++;
      end
      first_after_reset = 1'b0;
      @(negedge clk);
    end

    in_valid  = 1'b0;
    out_ready = 1'b0;
    if (pops < CYCLES / 10) fail($sformatf("only %0d words passed", pops));
    $display("fifo D%0d W%0d RAM%0d: %0d pushes, %0d pops, %0d resets, %0d errors", DEPTH, WIDTH,
             USE_RAM, pushes, pops, resets, errors);
    done = 1'b1;
  end

endmodule
