// ============================================================================
// dw_sh_rec.v: rule shadow record banks with SECDED
// ============================================================================

module dw_sh_rec (
    clk,
    rst_n,
    init_en,
    init_addr,
    rec_en,
    rec_key_we,
    rec_meta_we,
    rec_addr,
    rec_wr_value,
    rec_wr_mask,
    rec_wr_meta,
    rec_rd_valid,
    rec_rd_value,
    rec_rd_mask,
    rec_rd_meta,
    rec_rd_sec,
    rec_rd_ded
);

  `include "dw_acl_defs.vh"

  localparam integer BANKS = 2;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire init_en;
  input wire [SH_ADDR_W-1:0] init_addr;

  input wire [BANKS-1:0] rec_en;
  input wire [BANKS-1:0] rec_key_we;
  input wire [BANKS-1:0] rec_meta_we;
  input wire [SH_ADDR_W-1:0] rec_addr;
  input wire [BANKS*KEY_BITS-1:0] rec_wr_value;
  input wire [BANKS*KEY_BITS-1:0] rec_wr_mask;
  input wire [BANKS*SH_META_W-1:0] rec_wr_meta;

  output reg rec_rd_valid;
  output reg [BANKS*KEY_BITS-1:0] rec_rd_value;
  output reg [BANKS*KEY_BITS-1:0] rec_rd_mask;
  output reg [BANKS*SH_META_W-1:0] rec_rd_meta;
  output reg [BANKS-1:0] rec_rd_sec;
  output reg [BANKS-1:0] rec_rd_ded;

  // ==========================================================================
  // Banks
  // ==========================================================================

  wire [BANKS-1:0] rec_rd_s0;
  reg [BANKS-1:0] rec_rd_s1;
  reg [SH_ADDR_W-1:0] rec_rd_addr_s1;
  reg [SH_ADDR_W-1:0] rec_rd_addr_q;
  wire [BANKS-1:0] rec_wb;

  // A read that corrected a single-bit error writes the corrected record back
  // in the cycle its data is returned, which the engine leaves free
  assign rec_wb = rec_rd_sec & ~rec_rd_ded & {BANKS{rec_rd_valid}};
  wire [BANKS*KEY_BITS-1:0] rec_value_s1;
  wire [BANKS*KEY_BITS-1:0] rec_mask_s1;
  wire [BANKS*SH_META_W-1:0] rec_meta_s1;
  wire [BANKS-1:0] rec_sec_s1;
  wire [BANKS-1:0] rec_ded_s1;

  genvar bank;
  genvar kword;
  genvar stage;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [SH_ADDR_W-1:0] ram_addr;
      wire key_rd_en;
      wire key_wr_en;
      wire meta_rd_en;
      wire meta_wr_en;
      wire [SH_KEY_W-1:0] key_wr_word;
      wire [SH_KEY_W-1:0] key_rd_word;
      wire [SH_META_W-1:0] meta_wr_data;
      wire [SH_META_CHK_W-1:0] meta_wr_chk;
      wire [SH_META_W+SH_META_CHK_W-1:0] meta_rd_word;
      wire [SH_KWORDS-1:0] key_sec;
      wire [SH_KWORDS-1:0] key_ded;
      wire meta_sec;
      wire meta_ded;
      // Only the error kind leaves this table, not the syndrome
      /* verilator lint_save */
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SH_META_CHK_W-1:0] meta_syndrome;
      /* verilator lint_restore */

      // Port control, init writes zeros everywhere
      wire [KEY_BITS-1:0] wr_value;
      wire [KEY_BITS-1:0] wr_mask;

      assign ram_addr = init_en ? init_addr : (rec_wb[bank] ? rec_rd_addr_q : rec_addr);
      assign key_wr_en = init_en | rec_wb[bank] | (rec_en[bank] & rec_key_we[bank]);
      assign meta_wr_en = init_en | rec_wb[bank] | (rec_en[bank] & rec_meta_we[bank]);
      assign key_rd_en = ~init_en & ~rec_wb[bank] & rec_en[bank] & ~rec_key_we[bank] &
          ~rec_meta_we[bank];
      assign meta_rd_en = key_rd_en;
      assign rec_rd_s0[bank] = key_rd_en;
      assign wr_value = rec_wb[bank] ? rec_rd_value[bank*KEY_BITS+:KEY_BITS] :
          rec_wr_value[bank*KEY_BITS+:KEY_BITS];
      assign wr_mask = rec_wb[bank] ? rec_rd_mask[bank*KEY_BITS+:KEY_BITS] :
          rec_wr_mask[bank*KEY_BITS+:KEY_BITS];
      assign meta_wr_data = init_en ? {SH_META_W{1'b0}} :
          (rec_wb[bank] ? rec_rd_meta[bank*SH_META_W+:SH_META_W] :
                          rec_wr_meta[bank*SH_META_W+:SH_META_W]);

      // Key words
      for (kword = 0; kword < SH_KWORDS; kword = kword + 1) begin : g_kword
        wire [SH_KW_DATA_W-1:0] wr_data;
        wire [ SH_KW_CHK_W-1:0] wr_chk;
        wire [SH_KW_DATA_W-1:0] rd_data;
        // Only the error kind leaves this table, not the syndrome
        /* verilator lint_save */
        /* verilator lint_off UNUSEDSIGNAL */
        wire [ SH_KW_CHK_W-1:0] rd_syndrome;
        /* verilator lint_restore */

        for (stage = 0; stage < SH_KW_STAGES; stage = stage + 1) begin : g_stage
          localparam integer KEY_LSB = (kword * SH_KW_STAGES + stage) * STRIDE;
          localparam integer WORD_LSB = 2 * STRIDE * stage;

          assign wr_data[WORD_LSB+:STRIDE] = wr_value[KEY_LSB+:STRIDE] & {STRIDE{~init_en}};
          assign wr_data[WORD_LSB+STRIDE+:STRIDE] = wr_mask[KEY_LSB+:STRIDE] & {STRIDE{~init_en}};
          assign rec_value_s1[bank*KEY_BITS+KEY_LSB+:STRIDE] = rd_data[WORD_LSB+:STRIDE];
          assign rec_mask_s1[bank*KEY_BITS+KEY_LSB+:STRIDE] = rd_data[WORD_LSB+STRIDE+:STRIDE];
        end

        dw_secded_enc #(
            .DATA_W(SH_KW_DATA_W)
        ) u_key_enc (
            .data (wr_data),
            .check(wr_chk)
        );

        assign key_wr_word[kword*SH_KW_W+:SH_KW_W] = {wr_chk, wr_data};

        dw_secded_dec #(
            .DATA_W(SH_KW_DATA_W)
        ) u_key_dec (
            .data_in     (key_rd_word[kword*SH_KW_W+:SH_KW_DATA_W]),
            .check_in    (key_rd_word[kword*SH_KW_W+SH_KW_DATA_W+:SH_KW_CHK_W]),
            .data_out    (rd_data),
            .syndrome    (rd_syndrome),
            .single_error(key_sec[kword]),
            .double_error(key_ded[kword])
        );
      end

      dw_ram_1p #(
          .DEPTH(SH_BANK_DEPTH),
          .WIDTH(SH_KEY_W)
      ) u_key_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (key_rd_en),
          .wr_en  (key_wr_en),
          .addr   (ram_addr),
          .wr_data(key_wr_word),
          .rd_data(key_rd_word)
      );

      // Meta word
      dw_secded_enc #(
          .DATA_W(SH_META_W)
      ) u_meta_enc (
          .data (meta_wr_data),
          .check(meta_wr_chk)
      );

      dw_ram_1p #(
          .DEPTH(SH_BANK_DEPTH),
          .WIDTH(SH_META_W + SH_META_CHK_W)
      ) u_meta_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (meta_rd_en),
          .wr_en  (meta_wr_en),
          .addr   (ram_addr),
          .wr_data({meta_wr_chk, meta_wr_data}),
          .rd_data(meta_rd_word)
      );

      dw_secded_dec #(
          .DATA_W(SH_META_W)
      ) u_meta_dec (
          .data_in     (meta_rd_word[SH_META_W-1:0]),
          .check_in    (meta_rd_word[SH_META_W+:SH_META_CHK_W]),
          .data_out    (rec_meta_s1[bank*SH_META_W+:SH_META_W]),
          .syndrome    (meta_syndrome),
          .single_error(meta_sec),
          .double_error(meta_ded)
      );

      assign rec_sec_s1[bank] = meta_sec | (|key_sec);
      assign rec_ded_s1[bank] = meta_ded | (|key_ded);
    end
  endgenerate

  // ==========================================================================
  // Corrected read data
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_rd_s1 <= {BANKS{1'b0}};
      rec_rd_valid <= 1'b0;
      rec_rd_sec <= {BANKS{1'b0}};
      rec_rd_ded <= {BANKS{1'b0}};
    end else begin
      rec_rd_s1 <= rec_rd_s0;
      rec_rd_valid <= |rec_rd_s1;
      rec_rd_sec <= rec_sec_s1 & rec_rd_s1;
      rec_rd_ded <= rec_ded_s1 & rec_rd_s1;
    end
  end

  always @(posedge clk) begin
    rec_rd_addr_s1 <= rec_addr;
    if (|rec_rd_s1) begin
      rec_rd_addr_q <= rec_rd_addr_s1;
      rec_rd_value  <= rec_value_s1;
      rec_rd_mask   <= rec_mask_s1;
      rec_rd_meta   <= rec_meta_s1;
    end
  end

endmodule
