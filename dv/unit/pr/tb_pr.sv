// ============================================================================
// tb_pr.sv: priority resolver testbench against a linear-scan model
// ============================================================================

module tb_pr;

  `include "dw_acl_defs.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int LATENCY = 3;
  localparam int RANDOM_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SEED = 32'h5eed_0a11;

  typedef logic [ROWS*SLOTS-1:0] vec_t;
  typedef logic [SIDE_W-1:0] side_t;

  typedef struct {
    int due;
    logic hit;
    int pos;
    logic ded;
    side_t side;
  } expect_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk;
  logic rst_n;
  vec_t bv_out_vec;
  logic [ROWS-1:0] bv_out_ded;
  side_t bv_out_side;
  logic pr_out_hit;
  logic [POS_W-1:0] pr_out_pos;
  logic pr_out_ded;
  side_t pr_out_side;

  dw_pr u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .bv_out_vec (bv_out_vec),
      .bv_out_ded (bv_out_ded),
      .bv_out_side(bv_out_side),
      .pr_out_hit (pr_out_hit),
      .pr_out_pos (pr_out_pos),
      .pr_out_ded (pr_out_ded),
      .pr_out_side(pr_out_side)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Rows in order, then slots. A wide pair matches on its even row only when
  // both rows have the slot's bit.
  function automatic void model(input vec_t vec, input logic [ROWS-1:0] ded, input side_t side,
                                output logic hit, output int pos, output logic ded_out);
    logic [ROWS-1:0] mask;
    logic [PAIRS-1:0] wide;
    logic both;
    mask = side[SD_ROWMASK+:ROWS];
    wide = side[SD_WIDE+:PAIRS];
    hit = 1'b0;
    pos = 0;
    ded_out = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      if (mask[r] && ded[r]) ded_out = 1'b1;
    end
    for (int r = 0; r < ROWS && !hit; r++) begin
      if (!mask[r]) continue;
      if (wide[r/2] && (r % 2 == 1)) continue;
      for (int s = 0; s < SLOTS; s++) begin
        both = vec[r*SLOTS+s];
        if (wide[r/2]) both = both & vec[(r+1)*SLOTS+s];
        if (both) begin
          hit = 1'b1;
          pos = r * SLOTS + s;
          break;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  int cycle;
  int errors;
  int checks;
  expect_t expect_q[$];
  int hit_count;
  int miss_count;
  int ded_count;
  int wide_hit_count;
  int row_hits[ROWS];
  bit slot_seen[POSITIONS];

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (!rst_n) begin
      if (pr_out_hit !== 1'b0 || pr_out_ded !== 1'b0 || pr_out_side !== '0) begin
        errors++;
        $display("ERROR cycle %0d: outputs not cleared in reset", cycle);
      end
    end else if (expect_q.size() != 0 && expect_q[0].due == cycle) begin
      expect_t e;
      e = expect_q.pop_front();
      checks++;
      if (pr_out_hit !== e.hit || pr_out_ded !== e.ded || pr_out_side !== e.side ||
          (e.hit && pr_out_pos !== POS_W'(e.pos))) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR cycle %0d: hit %b pos %0d ded %b, expected hit %b pos %0d ded %b%s",
              cycle,
              pr_out_hit,
              pr_out_pos,
              pr_out_ded,
              e.hit,
              e.pos,
              e.ded,
              (pr_out_side !== e.side) ? ", sideband differs" : ""
          );
      end
      if (e.hit) begin
        hit_count++;
        row_hits[e.pos/SLOTS]++;
        slot_seen[e.pos] = 1'b1;
        if (e.side[SD_WIDE+(e.pos/SLOTS)/2]) wide_hit_count++;
      end else begin
        miss_count++;
      end
      if (e.ded) ded_count++;
    end else if (expect_q.size() != 0 && expect_q[0].due < cycle) begin
      errors++;
      $display("ERROR cycle %0d: expectation due at %0d was skipped", cycle, expect_q[0].due);
      void'(expect_q.pop_front());
    end
  end

  // Present one slot for a cycle and record what must come out LATENCY later
  task automatic drive(input vec_t vec, input logic [ROWS-1:0] ded, input side_t side);
    expect_t e;
    bv_out_vec  = vec;
    bv_out_ded  = ded;
    bv_out_side = side;
    model(vec, ded, side, e.hit, e.pos, e.ded);
    e.side = side;
    e.due  = cycle + LATENCY;
    expect_q.push_back(e);
    @(posedge clk);
    #1;
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic side_t make_side(input logic [PAIRS-1:0] bound, input logic [PAIRS-1:0] wide);
    side_t side;
    int unsigned word;
    for (int k = 0; k < SIDE_W; k++) begin
      if (k % 32 == 0) word = $urandom();
      side[k] = word[k%32];
    end
    side[SD_LK] = $urandom_range(0, 3) != 0;
    for (int p = 0; p < PAIRS; p++) begin
      side[SD_ROWMASK+2*p]   = bound[p];
      side[SD_ROWMASK+2*p+1] = bound[p];
    end
    side[SD_WIDE+:PAIRS] = wide;
    return side;
  endfunction

  function automatic logic [SLOTS-1:0] random_row();
    logic [SLOTS-1:0] row;
    int unsigned word;
    int mode;
    row  = '0;
    mode = $urandom_range(0, 9);
    case (mode)
      0, 1, 2: row = '0;
      3, 4: row[$urandom_range(0, SLOTS-1)] = 1'b1;
      5, 6: for (int k = 0; k < 4; k++) row[$urandom_range(0, SLOTS-1)] = 1'b1;
      7, 8: begin
        for (int k = 0; k < SLOTS; k++) begin
          if (k % 32 == 0) word = (mode == 7) ? ($urandom() & $urandom() & $urandom()) : $urandom();
          row[k] = word[k%32];
        end
      end
      default: row = '1;
    endcase
    return row;
  endfunction

  function automatic vec_t random_vec();
    vec_t vec;
    logic [SLOTS-1:0] shared;
    for (int r = 0; r < ROWS; r++) vec[r*SLOTS+:SLOTS] = random_row();
    // Give wide pairs a fair chance of a common slot
    for (int p = 0; p < PAIRS; p++) begin
      if ($urandom_range(0, 1) == 1) begin
        shared = random_row();
        vec[2*p*SLOTS+:SLOTS] |= shared;
        vec[(2*p+1)*SLOTS+:SLOTS] |= shared;
      end
    end
    return vec;
  endfunction

  function automatic logic [ROWS-1:0] random_ded();
    logic [ROWS-1:0] ded;
    ded = '0;
    if ($urandom_range(0, 7) == 0) ded[$urandom_range(0, ROWS-1)] = 1'b1;
    if ($urandom_range(0, 31) == 0) ded[$urandom_range(0, ROWS-1)] = 1'b1;
    return ded;
  endfunction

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
    vec_t vec;
    logic [ROWS-1:0] ded;
    logic [PAIRS-1:0] all_pairs;
    side_t side;

    process::self().srandom(SEED);
    cycle = 0;
    errors = 0;
    checks = 0;
    all_pairs = '1;
    rst_n = 1'b0;
    bv_out_vec = '0;
    bv_out_ded = '0;
    bv_out_side = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Every slot of every row, narrow pairs, alone and with noise above it
    for (int r = 0; r < ROWS; r++) begin
      for (int s = 0; s < SLOTS; s++) begin
        vec = '0;
        vec[r*SLOTS+s] = 1'b1;
        drive(vec, '0, make_side(all_pairs, '0));
        for (int k = s + 1; k < SLOTS; k++) vec[r*SLOTS+k] = 1'($urandom_range(0, 1));
        for (int k = (r + 1) * SLOTS; k < ROWS * SLOTS; k++) vec[k] = 1'($urandom_range(0, 1));
        drive(vec, '0, make_side(all_pairs, '0));
      end
    end

    // Every slot of every wide pair: both halves, even only, odd only
    for (int p = 0; p < PAIRS; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        vec = '0;
        vec[2*p*SLOTS+s] = 1'b1;
        vec[(2*p+1)*SLOTS+s] = 1'b1;
        drive(vec, '0, make_side(all_pairs, all_pairs));
        vec[2*p*SLOTS+s] = 1'b0;
        drive(vec, '0, make_side(all_pairs, all_pairs));
        vec[2*p*SLOTS+s] = 1'b1;
        vec[(2*p+1)*SLOTS+s] = 1'b0;
        drive(vec, '0, make_side(all_pairs, all_pairs));
      end
    end

    // Row masks: a hit in a pair outside the mask is ignored
    for (int p = 0; p < PAIRS; p++) begin
      vec = '1;
      drive(vec, '0, make_side(all_pairs & ~(PAIRS'(1) << p), '0));
      drive(vec, '0, make_side(PAIRS'(1) << p, '0));
      drive(vec, '0, make_side(PAIRS'(1) << p, PAIRS'(1) << p));
      drive(vec, '0, make_side('0, '0));
    end

    // DED on each row, inside and outside the mask, narrow and wide
    for (int r = 0; r < ROWS; r++) begin
      ded = ROWS'(1) << r;
      drive('0, ded, make_side(all_pairs, '0));
      drive('1, ded, make_side(all_pairs, all_pairs));
      drive('1, ded, make_side(all_pairs & ~(PAIRS'(1) << (r / 2)), PAIRS'($urandom())));
      drive('1, ded, make_side(PAIRS'(1) << (r / 2), PAIRS'(1) << (r / 2)));
    end

    // Random vectors, masks, widths and DEDs on every cycle
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      drive(random_vec(), random_ded(), make_side(PAIRS'($urandom()), PAIRS'($urandom())));
    end

    // Reset in mid-traffic: everything in flight is dropped
    for (int i = 0; i < 2; i++)
    drive(random_vec(), random_ded(), make_side(PAIRS'($urandom()), PAIRS'($urandom())));
    expect_q.delete();
    rst_n = 1'b0;
    bv_out_vec = '1;
    bv_out_ded = '1;
    bv_out_side = '1;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int i = 0; i < 200; i++) begin
      drive(random_vec(), random_ded(), make_side(PAIRS'($urandom()), PAIRS'($urandom())));
    end

    bv_out_side = '0;
    repeat (LATENCY + 2) @(posedge clk);
    #1;

    // Summary
    for (int r = 0; r < ROWS; r++) begin
      if (row_hits[r] == 0) begin
        errors++;
        $display("ERROR: row %0d never won", r);
      end
    end
    for (int k = 0; k < POSITIONS; k++) begin
      if (!slot_seen[k]) begin
        errors++;
        $display("ERROR: position %0d never won", k);
        break;
      end
    end
    if (expect_q.size() != 0) begin
      errors++;
      $display("ERROR: %0d expected outputs never checked", expect_q.size());
    end
    $display("checks %0d, hits %0d (wide %0d), misses %0d, ded %0d", checks, hit_count,
             wide_hit_count, miss_count, ded_count);
    if (errors == 0 && checks > RANDOM_CYCLES) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
