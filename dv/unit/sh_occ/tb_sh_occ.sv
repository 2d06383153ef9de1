// ============================================================================
// tb_sh_occ.sv: occupancy bitmap correction, write-back and loss marks
// ============================================================================

module tb_sh_occ;

  `include "dw_acl_defs.vh"

  localparam int SEED = 32'h0cc0_5eed;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int TRAFFIC_CYCLES = 20000;
  localparam int OCC_WORDS = POSITIONS / VAL_DATA_W;
  localparam int OCC_W = VAL_DATA_W + VAL_CHK_W;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic occ_wr_en = 1'b0;
  logic [POS_W-1:0] occ_wr_pos = '0;
  logic occ_wr_value = 1'b0;
  logic [POSITIONS-1:0] occ_bits;
  logic [OCC_WORDS-1:0] occ_sec;
  logic [OCC_WORDS-1:0] occ_ded;
  localparam int OCC_WORD_W = (OCC_WORDS > 1) ? $clog2(OCC_WORDS) : 1;
  logic occ_fx_en = 1'b0;
  logic [OCC_WORD_W-1:0] occ_fx_word = '0;
  logic [VAL_DATA_W-1:0] occ_fx_data = '0;
  logic occ_inj_en = 1'b0;
  logic [OCC_WORD_W-1:0] occ_inj_word = '0;
  logic [OCC_W-1:0] occ_inj_flip = '0;
  logic [OCC_WORDS-1:0] occ_wb;
  logic [OCC_WORDS*VAL_CHK_W-1:0] occ_syndrome;

  always #5 clk = ~clk;

  dw_sh_occ u_occ (
      .clk         (clk),
      .rst_n       (rst_n),
      .occ_wr_en   (occ_wr_en),
      .occ_wr_pos  (occ_wr_pos),
      .occ_wr_value(occ_wr_value),
      .occ_bits    (occ_bits),
      .occ_sec     (occ_sec),
      .occ_ded     (occ_ded),
      .occ_fx_en   (occ_fx_en),
      .occ_fx_word (occ_fx_word),
      .occ_fx_data (occ_fx_data),
      .occ_inj_en  (occ_inj_en),
      .occ_inj_word(occ_inj_word),
      .occ_inj_flip(occ_inj_flip),
      .occ_wb      (occ_wb),
      .occ_wb_take (occ_wb),
      .occ_syndrome(occ_syndrome)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  logic [POSITIONS-1:0] m_bits;
  bit m_lost[OCC_WORDS];
  bit [OCC_WORDS-1:0] m_sec_now;

  int cycle = 0;
  int errors = 0;
  int sec_checked = 0;
  int ded_checked = 0;
  int write_beside_sec = 0;
  int lost_writes = 0;
  int rebuilds = 0;
  int port_flips = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic void model_reset();
    m_bits = '0;
    foreach (m_lost[i]) m_lost[i] = 1'b0;
    m_sec_now = '0;
  endfunction

  // Every word that is not lost must read its model bits, and only the
  // words hit in this cycle may show an error
  task automatic check_outputs(string where);
    for (int w = 0; w < OCC_WORDS; w++) begin
      if (occ_ded[w] !== m_lost[w]) begin
        fail($sformatf("%s: occ_ded[%0d] = %b, expected %b", where, w, occ_ded[w], m_lost[w]));
      end
      if (m_lost[w]) continue;
      if (occ_sec[w] !== m_sec_now[w]) begin
        fail($sformatf("%s: occ_sec[%0d] = %b, expected %b", where, w, occ_sec[w], m_sec_now[w]));
      end
      if (occ_bits[w*VAL_DATA_W+:VAL_DATA_W] !== m_bits[w*VAL_DATA_W+:VAL_DATA_W]) begin
        fail($sformatf(
             "%s: word %0d = %0x, expected %0x",
             where,
             w,
             occ_bits[w*VAL_DATA_W+:VAL_DATA_W],
             m_bits[w*VAL_DATA_W+:VAL_DATA_W]
             ));
      end
    end
  endtask

  // Code bits count the data bits first, then the check bits
  task automatic flip(int word, int code_bit);
    u_occ.occ_mem_q[word*OCC_W+code_bit] = ~u_occ.occ_mem_q[word*OCC_W+code_bit];
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================

  task automatic run(int cycles, int write_rate, int sec_rate, int ded_rate);
    for (int n = 0; n < cycles; n++) begin
      int word;
      int bit0;
      int bit1;
      int pos;

      @(negedge clk);
      cycle++;
      m_sec_now = '0;
      check_outputs("settled");

      occ_wr_en = $urandom_range(0, 99) < write_rate;
      pos = $urandom_range(0, POSITIONS - 1);
      occ_wr_pos = POS_W'(pos);
      occ_wr_value = 1'($urandom_range(0, 1));

      if ($urandom_range(0, 999) < sec_rate) begin
        word = ($urandom_range(0, 1) == 1) ? pos / VAL_DATA_W : $urandom_range(0, OCC_WORDS - 1);
        if (!m_lost[word]) begin
          flip(word, $urandom_range(0, OCC_W - 1));
          m_sec_now[word] = 1'b1;
          sec_checked++;
          if (occ_wr_en && pos / VAL_DATA_W == word) write_beside_sec++;
        end
      end else if ($urandom_range(0, 999) < ded_rate) begin
        word = $urandom_range(0, OCC_WORDS - 1);
        if (!m_lost[word]) begin
          bit0 = $urandom_range(0, OCC_W - 1);
          bit1 = (bit0 + $urandom_range(1, OCC_W - 1)) % OCC_W;
          flip(word, bit0);
          flip(word, bit1);
          m_lost[word] = 1'b1;
          ded_checked++;
        end
      end

      #1;
      check_outputs("after injection");

      if (occ_wr_en) begin
        if (m_lost[pos/VAL_DATA_W]) lost_writes++;
        m_bits[pos] = occ_wr_value;
      end

      // A rebuild of a lost word from the records, which hold the model bits;
      // it is refused when the engine writes the same word in that cycle
      occ_fx_en = 1'b0;
      if ($urandom_range(0, 99) < 20) begin
        word = $urandom_range(0, OCC_WORDS - 1);
        if (m_lost[word]) begin
          occ_fx_en   = 1'b1;
          occ_fx_word = OCC_WORD_W'(word);
          occ_fx_data = m_bits[word*VAL_DATA_W+:VAL_DATA_W];
          if (!(occ_wr_en && pos / VAL_DATA_W == word)) begin
            m_lost[word] = 1'b0;
            rebuilds++;
          end
        end
      end
    end
  endtask

  task automatic apply_reset(int hold);
    @(negedge clk);
    rst_n = 1'b0;
    occ_wr_en = 1'b0;
    occ_fx_en = 1'b0;
    repeat (hold) begin
      @(negedge clk);
      if (occ_bits !== '0 || occ_sec !== '0 || occ_ded !== '0) fail("bitmap not clear in reset");
    end
    rst_n = 1'b1;
    model_reset();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    void'($urandom(SEED));
    model_reset();
    apply_reset(3);

    run(TRAFFIC_CYCLES, 60, 0, 0);
    run(TRAFFIC_CYCLES, 60, 100, 0);
    run(TRAFFIC_CYCLES, 80, 300, 0);

    // every code bit of one word, one per cycle, so each must have been
    // written back before the next lands
    for (int b = 0; b < OCC_W; b++) begin
      @(negedge clk);
      cycle++;
      m_sec_now = '0;
      check_outputs("before code bit sweep");
      occ_wr_en = 1'b0;
      flip(0, b);
      m_sec_now[0] = 1'b1;
      sec_checked++;
      #1;
      check_outputs($sformatf("code bit %0d", b));
    end

    // Injection through the port: the flip lands at the clock edge and is
    // written back in the next cycle
    occ_wr_en = 1'b0;
    occ_fx_en = 1'b0;
    for (int n = 0; n < 2 * OCC_W; n++) begin
      int word;
      word = n % OCC_WORDS;
      @(negedge clk);
      cycle++;
      m_sec_now = '0;
      check_outputs("before port injection");
      if (!m_lost[word]) begin
        occ_inj_en   = 1'b1;
        occ_inj_word = OCC_WORD_W'(word);
        occ_inj_flip = OCC_W'(1) << (n % OCC_W);
        @(negedge clk);
        cycle++;
        occ_inj_en = 1'b0;
        m_sec_now[word] = 1'b1;
        check_outputs("after port injection");
        if (!occ_wb[word]) fail("port injection not written back");
        port_flips++;
      end
    end
    @(negedge clk);
    m_sec_now = '0;

    run(TRAFFIC_CYCLES, 60, 50, 5);
    apply_reset(2);
    run(100, 100, 0, 0);
    run(TRAFFIC_CYCLES, 60, 50, 5);

    $display("single-bit errors %0d (%0d beside a write to the word), double-bit errors %0d",
             sec_checked, write_beside_sec, ded_checked);
    $display("writes to lost words %0d", lost_writes);
    if (sec_checked < 1000) fail("too few single-bit errors");
    if (write_beside_sec < 50) fail("too few single-bit errors beside a write");
    if (ded_checked < 4) fail("too few double-bit errors");
    if (lost_writes < 10) fail("too few writes to lost words");
    $display("rebuilt words %0d, port injections %0d", rebuilds, port_flips);
    if (rebuilds < 4) fail("too few rebuilt words");
    if (port_flips < OCC_W) fail("too few port injections");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG_CYCLES * 10);
    $display("ERROR watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
