// ============================================================================
// tb_ro.sv: result output testbench with credit and backpressure
// ============================================================================

module tb_ro;

  `include "dw_acl_defs.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int RO_LATENCY = 1;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SEED = 32'h00c0_ffee;

  typedef logic [RS_DATA_W-1:0] res_t;

  typedef struct {
    int   due;
    res_t data;
  } flight_t;

  typedef struct {
    int   pushed;
    res_t data;
  } queued_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk;
  logic rst_n;
  logic kb_accept;
  logic at_res_valid;
  res_t at_res_data;
  logic ro_credit_ok;
  logic m_rs_tvalid;
  logic m_rs_tready;
  res_t m_rs_tdata;

  dw_ro u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .kb_accept   (kb_accept),
      .at_res_valid(at_res_valid),
      .at_res_data (at_res_data),
      .ro_credit_ok(ro_credit_ok),
      .m_rs_tvalid (m_rs_tvalid),
      .m_rs_tready (m_rs_tready),
      .m_rs_tdata  (m_rs_tdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Lookup pipeline and result model
  // ==========================================================================

  int cycle;
  int errors;
  int pipe_latency;
  flight_t flight_q[$];
  queued_t result_q[$];
  int outstanding;
  int max_outstanding;
  int accepted;
  int popped;
  int sequence_number;
  int latency_checks;
  int dropped;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic res_t new_result();
    res_t data;
    for (int k = 0; k < RS_DATA_W; k += 32) data[k+:32] = $urandom();
    data[31:0] = sequence_number;
    sequence_number++;
    return data;
  endfunction

  // One cycle: check the outputs against the model, then drive the inputs.
  // Every output read here is a register output, stable after the edge.
  task automatic step(input logic lk_valid, input logic sink_ready);
    logic accept;
    logic pop;
    flight_t f;
    queued_t q;

    // Credit as the spec defines it
    if (ro_credit_ok !== (outstanding < RES_DEPTH)) begin
      errors++;
      if (errors < 20)
        $display(
            "ERROR cycle %0d: credit flag %b with %0d outstanding", cycle, ro_credit_ok, outstanding
        );
    end

    // Results in order, with the empty-FIFO path exactly one cycle
    if (m_rs_tvalid) begin
      if (result_q.size() == 0) begin
        errors++;
        $display("ERROR cycle %0d: result with none expected", cycle);
      end else if (m_rs_tdata !== result_q[0].data) begin
        errors++;
        if (errors < 20)
          $display("ERROR cycle %0d: result %h, expected %h", cycle, m_rs_tdata, result_q[0].data);
      end
    end
    if (result_q.size() == 1 && result_q[0].pushed == cycle - RO_LATENCY) begin
      latency_checks++;
      if (!m_rs_tvalid) begin
        errors++;
        $display("ERROR cycle %0d: result into an empty FIFO not out after %0d cycle", cycle,
                 RO_LATENCY);
      end
    end

    pop = m_rs_tvalid && sink_ready;
    accept = lk_valid && ro_credit_ok;

    if (pop && result_q.size() != 0) begin
      void'(result_q.pop_front());
      popped++;
      outstanding--;
    end
    if (accept) begin
      f.due  = cycle + pipe_latency;
      f.data = new_result();
      flight_q.push_back(f);
      accepted++;
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
    end

    at_res_valid = 1'b0;
    at_res_data  = new_result();
    if (flight_q.size() != 0 && flight_q[0].due == cycle) begin
      f = flight_q.pop_front();
      at_res_valid = 1'b1;
      at_res_data = f.data;
      q.pushed = cycle;
      q.data = f.data;
      result_q.push_back(q);
    end

    kb_accept   = accept;
    m_rs_tready = sink_ready;
    @(posedge clk);
    #1;
  endtask

  task automatic run(input int cycles, input int valid_pct, input int ready_pct);
    for (int i = 0; i < cycles; i++) begin
      step($urandom_range(0, 99) < valid_pct, $urandom_range(0, 99) < ready_pct);
    end
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((outstanding != 0 || flight_q.size() != 0) && guard < 4 * RES_DEPTH + 256) begin
      step(1'b0, 1'b1);
      guard++;
    end
    if (outstanding != 0) begin
      errors++;
      $display("ERROR cycle %0d: %0d results never left", cycle, outstanding);
    end
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    kb_accept = 1'b0;
    at_res_valid = 1'b0;
    m_rs_tready = 1'b1;
    repeat (3) begin
      @(posedge clk);
      #1;
      if (m_rs_tvalid !== 1'b0) begin
        errors++;
        $display("ERROR cycle %0d: result valid in reset", cycle);
      end
    end
    dropped += outstanding;
    flight_q.delete();
    result_q.delete();
    outstanding = 0;
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  initial begin : main
    int start_accepted;
    int depths[3];
    process::self().srandom(SEED);
    cycle = 0;
    errors = 0;
    accepted = 0;
    popped = 0;
    sequence_number = 0;
    max_outstanding = 0;
    latency_checks = 0;
    dropped = 0;
    depths = '{8, 72, 126};
    pipe_latency = 72;
    reset_block();

    // Full rate with the sink always ready: every offered lookup is taken
    start_accepted = accepted;
    run(3000, 100, 100);
    if (accepted - start_accepted != 3000) begin
      errors++;
      $display("ERROR: %0d of 3000 lookups taken at full rate", accepted - start_accepted);
    end
    drain();

    // Single results into an empty FIFO
    for (int i = 0; i < 20; i++) begin
      step(1'b1, 1'b1);
      repeat (pipe_latency + 4) step(1'b0, 1'b1);
    end

    // Random backpressure at several pipeline depths
    foreach (depths[i]) begin
      pipe_latency = depths[i];
      run(5000, 90, 50);
      run(5000, 50, 90);
      run(3000, 100, 10);
      drain();
    end

    // Long stall: the credit fills the FIFO exactly and never past it
    pipe_latency = 72;
    max_outstanding = 0;
    run(600, 100, 0);
    if (max_outstanding != RES_DEPTH) begin
      errors++;
      $display("ERROR: %0d outstanding under a long stall, expected %0d", max_outstanding,
               RES_DEPTH);
    end
    run(2000, 100, 100);
    run(2000, 100, 70);
    drain();

    // Reset in mid-traffic with a part-full FIFO
    run(300, 100, 20);
    reset_block();
    run(3000, 80, 60);
    drain();

    $display("accepted %0d, delivered %0d, dropped by reset %0d", accepted, popped, dropped);
    $display("empty-path checks %0d, most outstanding %0d", latency_checks, max_outstanding);
    if (accepted != popped + dropped) begin
      errors++;
      $display("ERROR: results lost");
    end
    if (latency_checks < 20) begin
      errors++;
      $display("ERROR: empty-FIFO path checked only %0d times", latency_checks);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
