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
    rec_raw_we,
    rec_addr,
    rec_wr_value,
    rec_wr_mask,
    rec_wr_meta,
    rec_wr_raw_key,
    rec_wr_raw_meta,
    rec_rd_valid,
    rec_rd_addr,
    rec_rd_value,
    rec_rd_mask,
    rec_rd_meta,
    rec_rd_raw_key,
    rec_rd_raw_meta,
    rec_rd_sec,
    rec_rd_ded,
    rec_rd_mded,
    rec_ev_valid,
    rec_ev_ded,
    rec_ev_word,
    rec_ev_syndrome,
    rec_ev_drop,
    rec_lost,
    rec_lost_fall
);

  `include "dw_acl_defs.vh"

  localparam integer BANKS = SH_PBANKS;
  localparam integer META_CW = SH_META_W + SH_META_CHK_W;
  localparam integer SYN_W = (SH_KW_CHK_W > SH_META_CHK_W) ? SH_KW_CHK_W : SH_META_CHK_W;

  // Largest key RAM part in records
  localparam integer KEY_PART_MAX = 256;

  // Word index of the meta word in error reports
  localparam [2:0] META_INDEX = 3'd7;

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
  input wire [BANKS-1:0] rec_raw_we;
  input wire [BANKS*SH_ADDR_W-1:0] rec_addr;
  input wire [BANKS*KEY_BITS-1:0] rec_wr_value;
  input wire [BANKS*KEY_BITS-1:0] rec_wr_mask;
  input wire [BANKS*SH_META_W-1:0] rec_wr_meta;
  input wire [BANKS*SH_KEY_W-1:0] rec_wr_raw_key;
  input wire [BANKS*META_CW-1:0] rec_wr_raw_meta;

  output reg [BANKS-1:0] rec_rd_valid;
  output reg [BANKS*SH_ADDR_W-1:0] rec_rd_addr;
  output reg [BANKS*KEY_BITS-1:0] rec_rd_value;
  output reg [BANKS*KEY_BITS-1:0] rec_rd_mask;
  output reg [BANKS*SH_META_W-1:0] rec_rd_meta;
  output reg [BANKS*SH_KEY_W-1:0] rec_rd_raw_key;
  output reg [BANKS*META_CW-1:0] rec_rd_raw_meta;
  output reg [BANKS-1:0] rec_rd_sec;
  output reg [BANKS-1:0] rec_rd_ded;
  output reg [BANKS-1:0] rec_rd_mded;
  output reg [BANKS-1:0] rec_ev_valid;
  output reg [BANKS-1:0] rec_ev_ded;
  output reg [BANKS*3-1:0] rec_ev_word;
  output reg [BANKS*SYN_W-1:0] rec_ev_syndrome;
  input wire [BANKS-1:0] rec_ev_drop;
  output wire [2*SH_BANK_DEPTH-1:0] rec_lost;
  output wire [2*SH_BANK_DEPTH-1:0] rec_lost_fall;

  // ==========================================================================
  // Banks
  // ==========================================================================

  wire [BANKS-1:0] rec_rd_s0;
  reg [BANKS-1:0] rec_rd_s1;
  reg [BANKS*SH_ADDR_W-1:0] rec_addr_s1;
  wire [BANKS*KEY_BITS-1:0] rec_value_s1;
  wire [BANKS*KEY_BITS-1:0] rec_mask_s1;
  wire [BANKS*SH_META_W-1:0] rec_meta_s1;
  wire [BANKS*SH_KEY_W-1:0] rec_raw_key_s1;
  wire [BANKS*META_CW-1:0] rec_raw_meta_s1;
  wire [BANKS-1:0] rec_sec_s1;
  wire [BANKS-1:0] rec_ded_s1;
  wire [BANKS-1:0] rec_mded_s1;
  reg [BANKS-1:0] rec_ev_s1;
  reg [BANKS-1:0] rec_ev_ded_s1;
  reg [BANKS*3-1:0] rec_ev_word_s1;
  reg [BANKS*SYN_W-1:0] rec_ev_syn_s1;
  wire [BANKS-1:0] rec_known_s1;
  wire [BANKS*SH_PDEPTH-1:0] rec_lost_bank;
  wire [BANKS*SH_PDEPTH-1:0] rec_fall_bank;

  genvar bank;
  genvar kword;
  genvar stage;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [SH_PADDR_W-1:0] ram_addr;
      wire key_wr_en;
      wire meta_wr_en;
      wire rd_en;
      wire [SH_KEY_W-1:0] key_wr_word;
      wire [SH_KEY_W-1:0] key_enc_word;
      wire [SH_KEY_W-1:0] key_rd_word;
      wire [SH_META_W-1:0] meta_wr_data;
      wire [SH_META_CHK_W-1:0] meta_wr_chk;
      wire [META_CW-1:0] meta_rd_word;
      wire [SH_KWORDS-1:0] key_sec;
      wire [SH_KWORDS-1:0] key_ded;
      wire [SH_KWORDS*SH_KW_CHK_W-1:0] key_syn;
      wire meta_sec;
      wire meta_ded;
      wire [SH_META_CHK_W-1:0] meta_syn;
      wire [KEY_BITS-1:0] wr_value;
      wire [KEY_BITS-1:0] wr_mask;

      // Init writes zeros everywhere; a raw write stores a code word as given
      assign ram_addr = sh_paddr(init_en ? init_addr : rec_addr[bank*SH_ADDR_W+:SH_ADDR_W]);
      assign key_wr_en = init_en | (rec_en[bank] & (rec_key_we[bank] | rec_raw_we[bank]));
      assign meta_wr_en = init_en | (rec_en[bank] & (rec_meta_we[bank] | rec_raw_we[bank]));
      assign rd_en = ~init_en & rec_en[bank] & ~rec_key_we[bank] & ~rec_meta_we[bank] &
          ~rec_raw_we[bank];
      assign rec_rd_s0[bank] = rd_en;
      assign wr_value = rec_wr_value[bank*KEY_BITS+:KEY_BITS];
      assign wr_mask = rec_wr_mask[bank*KEY_BITS+:KEY_BITS];
      assign meta_wr_data = init_en ? {SH_META_W{1'b0}} : rec_wr_meta[bank*SH_META_W+:SH_META_W];
      assign key_wr_word = (rec_raw_we[bank] & ~init_en) ?
          rec_wr_raw_key[bank*SH_KEY_W+:SH_KEY_W] : key_enc_word;

      // Key words
      for (kword = 0; kword < SH_KWORDS; kword = kword + 1) begin : g_kword
        wire [SH_KW_DATA_W-1:0] wr_data;
        wire [ SH_KW_CHK_W-1:0] wr_chk;
        wire [SH_KW_DATA_W-1:0] rd_data;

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

        assign key_enc_word[kword*SH_KW_W+:SH_KW_W] = {wr_chk, wr_data};

        dw_secded_dec #(
            .DATA_W(SH_KW_DATA_W)
        ) u_key_dec (
            .data_in     (key_rd_word[kword*SH_KW_W+:SH_KW_DATA_W]),
            .check_in    (key_rd_word[kword*SH_KW_W+SH_KW_DATA_W+:SH_KW_CHK_W]),
            .data_out    (rd_data),
            .syndrome    (key_syn[kword*SH_KW_CHK_W+:SH_KW_CHK_W]),
            .single_error(key_sec[kword]),
            .double_error(key_ded[kword])
        );
      end

      // Key parts of at most 256 records, one request copy each
      dw_ram_1p_split #(
          .DEPTH   (SH_PDEPTH),
          .WIDTH   (SH_KEY_W),
          .PART_MAX(KEY_PART_MAX)
      ) u_key_ram (
          .clk     (clk),
          .rst_n   (rst_n),
          .clr_en  (init_en),
          .clr_addr(sh_paddr(init_addr)),
          .rd_en   (rd_en),
          .wr_en   (key_wr_en),
          .addr    (sh_paddr(rec_addr[bank*SH_ADDR_W+:SH_ADDR_W])),
          .wr_data (key_wr_word),
          .rd_data (key_rd_word)
      );

      // Meta word
      dw_secded_enc #(
          .DATA_W(SH_META_W)
      ) u_meta_enc (
          .data (meta_wr_data),
          .check(meta_wr_chk)
      );

      dw_ram_1p #(
          .DEPTH(SH_PDEPTH),
          .WIDTH(META_CW)
      ) u_meta_ram (
          .clk(clk),
          .rst_n(rst_n),
          .rd_en(rd_en),
          .wr_en(meta_wr_en),
          .addr(ram_addr),
          .wr_data((rec_raw_we[bank] & ~init_en) ? rec_wr_raw_meta[bank*META_CW+:META_CW] :
                                                   {meta_wr_chk, meta_wr_data}),
          .rd_data(meta_rd_word)
      );

      dw_secded_dec #(
          .DATA_W(SH_META_W)
      ) u_meta_dec (
          .data_in     (meta_rd_word[SH_META_W-1:0]),
          .check_in    (meta_rd_word[SH_META_W+:SH_META_CHK_W]),
          .data_out    (rec_meta_s1[bank*SH_META_W+:SH_META_W]),
          .syndrome    (meta_syn),
          .single_error(meta_sec),
          .double_error(meta_ded)
      );

      assign rec_sec_s1[bank] = meta_sec | (|key_sec);
      assign rec_ded_s1[bank] = meta_ded | (|key_ded);
      assign rec_mded_s1[bank] = meta_ded;
      assign rec_raw_key_s1[bank*SH_KEY_W+:SH_KEY_W] = key_rd_word;
      assign rec_raw_meta_s1[bank*META_CW+:META_CW] = meta_rd_word;

      // Lost marks
      // A record with a double-bit error is reported by the first read that
      // finds it and then marked, so later reads of the same damage stay
      // silent. Any write of the record ends the mark, and a report that the
      // event stage drops ends it too, so the next read reports again.
      reg [SH_PDEPTH-1:0] lost_q;
      reg [SH_PDEPTH-1:0] lost_d;
      wire [SH_PADDR_W-1:0] addr_s1;
      wire [SH_PADDR_W-1:0] addr_s2;
      wire lost_s1;
      wire write_now;
      wire write_same;
      wire mark_set;
      wire mark_heal;
      wire mark_undo;

      assign addr_s1 = sh_paddr(rec_addr_s1[bank*SH_ADDR_W+:SH_ADDR_W]);
      assign addr_s2 = sh_paddr(rec_rd_addr[bank*SH_ADDR_W+:SH_ADDR_W]);
      assign lost_s1 = lost_q[addr_s1];
      assign write_now = key_wr_en | meta_wr_en;
      assign write_same = write_now & (ram_addr == addr_s1);
      assign mark_set = rec_rd_s1[bank] & rec_ded_s1[bank] & ~lost_s1 & ~write_same;
      assign mark_heal = rec_rd_s1[bank] & ~rec_ded_s1[bank] & lost_s1;
      assign mark_undo = rec_ev_valid[bank] & rec_ev_ded[bank] & rec_ev_drop[bank];
      assign rec_known_s1[bank] = rec_ded_s1[bank] & lost_s1;
      assign rec_lost_bank[bank*SH_PDEPTH+:SH_PDEPTH] = lost_q;
      assign rec_fall_bank[bank*SH_PDEPTH+:SH_PDEPTH] = lost_q & ~lost_d;

      always @(*) begin
        lost_d = lost_q;
        if (mark_set) lost_d[addr_s1] = 1'b1;
        if (mark_heal) lost_d[addr_s1] = 1'b0;
        if (mark_undo) lost_d[addr_s2] = 1'b0;
        if (write_now) lost_d[ram_addr] = 1'b0;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) lost_q <= {SH_PDEPTH{1'b0}};
        else lost_q <= lost_d;
      end

      // One report per record read: its first uncorrectable word, else its
      // first corrected one
      integer k;
      always @(*) begin
        rec_ev_s1[bank] = 1'b0;
        rec_ev_ded_s1[bank] = 1'b0;
        rec_ev_word_s1[bank*3+:3] = 3'd0;
        rec_ev_syn_s1[bank*SYN_W+:SYN_W] = {SYN_W{1'b0}};
        if (meta_sec || meta_ded) begin
          rec_ev_s1[bank] = 1'b1;
          rec_ev_ded_s1[bank] = meta_ded;
          rec_ev_word_s1[bank*3+:3] = META_INDEX;
          rec_ev_syn_s1[bank*SYN_W+:SYN_W] = {{(SYN_W - SH_META_CHK_W) {1'b0}}, meta_syn};
        end
        for (k = SH_KWORDS - 1; k >= 0; k = k - 1) begin
          if (key_sec[k] && !(rec_ev_ded_s1[bank] && rec_ev_s1[bank])) begin
            rec_ev_s1[bank] = 1'b1;
            rec_ev_ded_s1[bank] = 1'b0;
            rec_ev_word_s1[bank*3+:3] = k[2:0];
            rec_ev_syn_s1[bank*SYN_W+:SYN_W] = {
              {(SYN_W - SH_KW_CHK_W) {1'b0}}, key_syn[k*SH_KW_CHK_W+:SH_KW_CHK_W]
            };
          end
        end
        for (k = SH_KWORDS - 1; k >= 0; k = k - 1) begin
          if (key_ded[k]) begin
            rec_ev_s1[bank] = 1'b1;
            rec_ev_ded_s1[bank] = 1'b1;
            rec_ev_word_s1[bank*3+:3] = k[2:0];
            rec_ev_syn_s1[bank*SYN_W+:SYN_W] = {
              {(SYN_W - SH_KW_CHK_W) {1'b0}}, key_syn[k*SH_KW_CHK_W+:SH_KW_CHK_W]
            };
          end
        end
      end
    end
  endgenerate

  // Lost marks by row parity and record address
  // The slots of one pair keep their order in one bank, so the marks are
  // gathered a pair at a time. One generate block per record made the Yosys
  // reader evaluate the bank functions 4,096 times at full size.
  genvar parity;
  genvar pair;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_lost_parity
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_lost_pair
        localparam integer PAIR_BASE = pair * SLOTS;
        localparam [SH_ADDR_W-1:0] PAIR_ADDR = PAIR_BASE[SH_ADDR_W-1:0];
        localparam [SH_PBANK_W-1:0] LOST_BANK = sh_pbank(PAIR_ADDR, parity);
        localparam [SH_PADDR_W-1:0] LOST_ADDR = sh_paddr(PAIR_ADDR);
        localparam [SH_PBANK_W+SH_PADDR_W-1:0] LOST_INDEX = {LOST_BANK, LOST_ADDR};
        assign rec_lost[parity*SH_BANK_DEPTH+pair*SLOTS+:SLOTS] = rec_lost_bank[LOST_INDEX+:SLOTS];
        assign rec_lost_fall[parity*SH_BANK_DEPTH+pair*SLOTS+:SLOTS] =
            rec_fall_bank[LOST_INDEX+:SLOTS];
      end
    end
  endgenerate

  // ==========================================================================
  // Corrected read data
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_rd_s1 <= {BANKS{1'b0}};
      rec_rd_valid <= {BANKS{1'b0}};
      rec_rd_sec <= {BANKS{1'b0}};
      rec_rd_ded <= {BANKS{1'b0}};
      rec_rd_mded <= {BANKS{1'b0}};
      rec_ev_valid <= {BANKS{1'b0}};
    end else begin
      rec_rd_s1 <= rec_rd_s0;
      rec_rd_valid <= rec_rd_s1;
      rec_rd_sec <= rec_sec_s1 & rec_rd_s1;
      rec_rd_ded <= rec_ded_s1 & rec_rd_s1;
      rec_rd_mded <= rec_mded_s1 & rec_rd_s1;
      rec_ev_valid <= rec_ev_s1 & rec_rd_s1 & ~rec_known_s1;
    end
  end

  integer b;
  always @(posedge clk) begin
    rec_addr_s1 <= rec_addr;
    for (b = 0; b < BANKS; b = b + 1) begin
      if (rec_rd_s1[b]) begin
        rec_rd_addr[b*SH_ADDR_W+:SH_ADDR_W] <= rec_addr_s1[b*SH_ADDR_W+:SH_ADDR_W];
        rec_rd_value[b*KEY_BITS+:KEY_BITS] <= rec_value_s1[b*KEY_BITS+:KEY_BITS];
        rec_rd_mask[b*KEY_BITS+:KEY_BITS] <= rec_mask_s1[b*KEY_BITS+:KEY_BITS];
        rec_rd_meta[b*SH_META_W+:SH_META_W] <= rec_meta_s1[b*SH_META_W+:SH_META_W];
        rec_rd_raw_key[b*SH_KEY_W+:SH_KEY_W] <= rec_raw_key_s1[b*SH_KEY_W+:SH_KEY_W];
        rec_rd_raw_meta[b*META_CW+:META_CW] <= rec_raw_meta_s1[b*META_CW+:META_CW];
        rec_ev_ded[b] <= rec_ev_ded_s1[b];
        rec_ev_word[b*3+:3] <= rec_ev_word_s1[b*3+:3];
        rec_ev_syndrome[b*SYN_W+:SYN_W] <= rec_ev_syn_s1[b*SYN_W+:SYN_W];
      end
    end
  end

endmodule
