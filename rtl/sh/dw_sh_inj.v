// ============================================================================
// dw_sh_inj.v: shadow-side error injection
// ============================================================================

module dw_sh_inj (
    clk,
    rst_n,
    sr_sh_inj_go,
    sr_sh_inj_table,
    sr_sh_inj_addr,
    sr_sh_inj_bit0,
    sr_sh_inj_bit1,
    sr_sh_inj_two,
    sh_inj_done,
    ij_rec_own,
    ij_rec_rd,
    ij_rec_we,
    ij_rec_bank,
    ij_rec_addr,
    ij_raw_key,
    ij_raw_meta,
    ij_rec_gnt,
    ij_rec_ret,
    rec_rd_raw_key,
    rec_rd_raw_meta,
    pt_wr,
    pt_addr,
    ij_map_own,
    ij_map_we,
    ij_map_wait,
    ij_map_rid,
    ij_map_raw,
    ij_map_gnt,
    map_mt_rd_valid,
    map_rd_raw,
    map_wr_any,
    map_wr_rid,
    pi_inj_en,
    pi_inj_pos,
    pi_inj_flip,
    pb_inj_en,
    pb_inj_row,
    pb_inj_flip,
    occ_inj_en,
    occ_inj_word,
    occ_inj_flip
);

  `include "dw_acl_defs.vh"

  localparam integer BANKS = 2;
  localparam integer META_CW = SH_META_W + SH_META_CHK_W;
  localparam integer MAP_W = RM_DATA_W + RM_CHK_W;
  localparam integer PI_W = PRIO_W + PI_CHK_W;
  localparam integer PB_CHK_W = dw_chk_w(2 * PRIO_W);
  localparam integer PB_W = 2 * PRIO_W + PB_CHK_W;
  localparam integer OCC_WORDS = POSITIONS / VAL_DATA_W;
  localparam integer OCC_WORD_W = (OCC_WORDS > 1) ? $clog2(OCC_WORDS) : 1;
  localparam integer OCC_W = VAL_DATA_W + VAL_CHK_W;
  localparam integer INJ_BIT_W = 16;
  localparam integer FLIP_W = SH_KEY_W + META_CW;

  localparam [2:0] IJ_IDLE = 3'd0;
  localparam [2:0] IJ_REC_RD = 3'd1;
  localparam [2:0] IJ_REC_WAIT = 3'd2;
  localparam [2:0] IJ_REC_WR = 3'd3;
  localparam [2:0] IJ_MAP_RD = 3'd4;
  localparam [2:0] IJ_MAP_WAIT = 3'd5;
  localparam [2:0] IJ_MAP_WR = 3'd6;
  localparam [2:0] IJ_DONE = 3'd7;

  localparam [2:0] META_INDEX = 3'd7;

  localparam integer LA_BOUNDS_BIT = 16;
  localparam integer LA_FREE_BIT = 17;
  localparam integer LA_ROW_BIT = 18;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire sr_sh_inj_go;
  input wire [ERR_TABLE_W-1:0] sr_sh_inj_table;
  input wire [LOG_ADDR_W-1:0] sr_sh_inj_addr;
  input wire [INJ_BIT_W-1:0] sr_sh_inj_bit0;
  input wire [INJ_BIT_W-1:0] sr_sh_inj_bit1;
  input wire sr_sh_inj_two;
  output reg sh_inj_done;

  output wire ij_rec_own;
  output wire ij_rec_rd;
  output wire ij_rec_we;
  output reg ij_rec_bank;
  output reg [SH_ADDR_W-1:0] ij_rec_addr;
  output wire [SH_KEY_W-1:0] ij_raw_key;
  output wire [META_CW-1:0] ij_raw_meta;
  input wire ij_rec_gnt;
  input wire ij_rec_ret;
  input wire [BANKS*SH_KEY_W-1:0] rec_rd_raw_key;
  input wire [BANKS*META_CW-1:0] rec_rd_raw_meta;
  input wire [SH_PBANKS-1:0] pt_wr;
  input wire [SH_PBANKS*SH_ADDR_W-1:0] pt_addr;

  output wire ij_map_own;
  output wire ij_map_we;
  output wire ij_map_wait;
  output reg [RID_W-1:0] ij_map_rid;
  output wire [MAP_W-1:0] ij_map_raw;
  input wire ij_map_gnt;
  input wire map_mt_rd_valid;
  input wire [MAP_W-1:0] map_rd_raw;
  input wire map_wr_any;
  input wire [RID_W-1:0] map_wr_rid;

  output reg pi_inj_en;
  output reg [POS_W-1:0] pi_inj_pos;
  output reg [PI_W-1:0] pi_inj_flip;
  output reg pb_inj_en;
  output reg [ROW_W-1:0] pb_inj_row;
  output reg [PB_W-1:0] pb_inj_flip;
  output reg occ_inj_en;
  output reg [OCC_WORD_W-1:0] occ_inj_word;
  output reg [OCC_W-1:0] occ_inj_flip;

  // ==========================================================================
  // Flip patterns
  // ==========================================================================

  // Bit positions count the data bits, then the check bits, of each word
  function automatic [FLIP_W-1:0] flip_of;
    input [INJ_BIT_W-1:0] bit0;
    input [INJ_BIT_W-1:0] bit1;
    input two;
    input integer width;
    integer k;
    begin
      flip_of = {FLIP_W{1'b0}};
      for (k = 0; k < FLIP_W; k = k + 1) begin
        if (k < width) begin
          if (bit0 == k[INJ_BIT_W-1:0]) flip_of[k] = ~flip_of[k];
          if (two && (bit1 == k[INJ_BIT_W-1:0])) flip_of[k] = ~flip_of[k];
        end
      end
    end
  endfunction

  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [OCC_WORD_W-1:0] occ_word_of;
    input [ROW_W-1:0] row;
    input [VWORD_W-1:0] vword;
    reg [ROW_W+VWORD_W-1:0] index;
    begin
      index = (VWORDS > 1) ? {row, vword} : {{VWORD_W{1'b0}}, row};
      occ_word_of = index[OCC_WORD_W-1:0];
    end
  endfunction
  /* verilator lint_restore */

  reg [2:0] ij_q;
  reg [2:0] ij_word_q;
  reg [INJ_BIT_W-1:0] ij_bit0_q;
  reg [INJ_BIT_W-1:0] ij_bit1_q;
  reg ij_two_q;
  reg ij_race_q;
  reg [SH_KEY_W-1:0] ij_key_q;
  reg [META_CW-1:0] ij_meta_q;
  reg [MAP_W-1:0] ij_map_q;

  // Flip patterns are as wide as the widest code word and cut to each table
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FLIP_W-1:0] key_word_flip;
  reg [FLIP_W-1:0] meta_flip;
  reg [FLIP_W-1:0] map_flip;
  reg [FLIP_W-1:0] pb_flip;
  reg [FLIP_W-1:0] occ_flip;
  reg [FLIP_W-1:0] pi_flip;
  /* verilator lint_restore */
  reg [SH_KEY_W-1:0] key_flip;
  integer i;

  always @(*) begin
    key_word_flip = flip_of(ij_bit0_q, ij_bit1_q, ij_two_q, SH_KW_W);
    meta_flip = flip_of(ij_bit0_q, ij_bit1_q, ij_two_q, META_CW);
    map_flip = flip_of(ij_bit0_q, ij_bit1_q, ij_two_q, MAP_W);
    pb_flip = flip_of(sr_sh_inj_bit0, sr_sh_inj_bit1, sr_sh_inj_two, PB_W);
    occ_flip = flip_of(sr_sh_inj_bit0, sr_sh_inj_bit1, sr_sh_inj_two, OCC_W);
    pi_flip = flip_of(sr_sh_inj_bit0, sr_sh_inj_bit1, sr_sh_inj_two, PI_W);
    key_flip = {SH_KEY_W{1'b0}};
    for (i = 0; i < SH_KWORDS; i = i + 1) begin
      if (ij_word_q == i[2:0]) key_flip[i*SH_KW_W+:SH_KW_W] = key_word_flip[SH_KW_W-1:0];
    end
  end

  // ==========================================================================
  // Record and map requests
  // ==========================================================================

  wire ij_rec_race;
  wire [SH_PBANK_W-1:0] ij_rec_pbank;
  wire ij_map_race;
  wire ij_map_ret;
  reg [1:0] ij_map_rd_q;

  // A copy made stale by a write after its raw read is never written. The
  // sequencer reads the word again, so the flip lands on the newer word.
  assign ij_rec_own = (ij_q == IJ_REC_RD) | (ij_q == IJ_REC_WAIT) | (ij_q == IJ_REC_WR);
  assign ij_rec_rd = (ij_q == IJ_REC_RD);
  assign ij_rec_we = (ij_q == IJ_REC_WR) & ~ij_race_q;
  assign ij_raw_key = ij_key_q ^ key_flip;
  assign ij_raw_meta = ij_meta_q ^ (meta_flip[META_CW-1:0] & {META_CW{ij_word_q == META_INDEX}});

  assign ij_map_own = (ij_q == IJ_MAP_RD) | ij_map_we;
  assign ij_map_we = (ij_q == IJ_MAP_WR) & ~ij_race_q;
  assign ij_map_wait = (ij_q == IJ_MAP_WAIT);
  assign ij_map_raw = ij_map_q ^ map_flip[MAP_W-1:0];

  // Writes of the word by any other user, write-backs included
  assign ij_rec_pbank = sh_pbank(ij_rec_addr, ij_rec_bank);
  assign ij_rec_race = pt_wr[ij_rec_pbank] & ~ij_rec_gnt &
      (pt_addr[ij_rec_pbank*SH_ADDR_W+:SH_ADDR_W] == ij_rec_addr);
  assign ij_map_race = map_wr_any & ~ij_map_gnt & (map_wr_rid == ij_map_rid);

  // Scrub reads of the map return on the same valid, and one granted just
  // before the injection's read returns first, so only the return two cycles
  // after the injection's own grant is taken
  assign ij_map_ret = map_mt_rd_valid & ij_map_rd_q[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ij_map_rd_q <= 2'b00;
    else ij_map_rd_q <= {ij_map_rd_q[0], (ij_q == IJ_MAP_RD) & ij_map_gnt};
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ij_q <= IJ_IDLE;
      ij_race_q <= 1'b0;
      ij_rec_bank <= 1'b0;
      ij_rec_addr <= {SH_ADDR_W{1'b0}};
      ij_word_q <= 3'b000;
      ij_map_rid <= {RID_W{1'b0}};
      ij_bit0_q <= {INJ_BIT_W{1'b0}};
      ij_bit1_q <= {INJ_BIT_W{1'b0}};
      ij_two_q <= 1'b0;
      ij_key_q <= {SH_KEY_W{1'b0}};
      ij_meta_q <= {META_CW{1'b0}};
      ij_map_q <= {MAP_W{1'b0}};
      sh_inj_done <= 1'b0;
      pi_inj_en <= 1'b0;
      pi_inj_pos <= {POS_W{1'b0}};
      pi_inj_flip <= {PI_W{1'b0}};
      pb_inj_en <= 1'b0;
      pb_inj_row <= {ROW_W{1'b0}};
      pb_inj_flip <= {PB_W{1'b0}};
      occ_inj_en <= 1'b0;
      occ_inj_word <= {OCC_WORD_W{1'b0}};
      occ_inj_flip <= {OCC_W{1'b0}};
    end else begin
      pi_inj_en   <= 1'b0;
      pb_inj_en   <= 1'b0;
      occ_inj_en  <= 1'b0;
      sh_inj_done <= 1'b0;

      case (ij_q)
        IJ_IDLE: begin
          if (sr_sh_inj_go) begin
            ij_bit0_q   <= sr_sh_inj_bit0;
            ij_bit1_q   <= sr_sh_inj_bit1;
            ij_two_q    <= sr_sh_inj_two;
            ij_rec_bank <= sr_sh_inj_addr[23];
            ij_rec_addr <= sr_sh_inj_addr[3+:SH_ADDR_W];
            ij_word_q   <= sr_sh_inj_addr[2:0];
            ij_map_rid  <= sr_sh_inj_addr[RID_W-1:0];
            if (sr_sh_inj_table == ET_SHADOW) ij_q <= IJ_REC_RD;
            else if (sr_sh_inj_table == ET_RIDMAP) ij_q <= IJ_MAP_RD;
            else begin
              if (sr_sh_inj_addr[LA_BOUNDS_BIT]) begin
                pb_inj_en   <= 1'b1;
                pb_inj_row  <= sr_sh_inj_addr[LA_ROW_BIT+:ROW_W];
                pb_inj_flip <= pb_flip[PB_W-1:0];
              end else if (sr_sh_inj_addr[LA_FREE_BIT]) begin
                occ_inj_en <= 1'b1;
                occ_inj_word <= occ_word_of(
                    sr_sh_inj_addr[LA_ROW_BIT+:ROW_W], sr_sh_inj_addr[VWORD_W-1:0]
                );
                occ_inj_flip <= occ_flip[OCC_W-1:0];
              end else begin
                pi_inj_en   <= 1'b1;
                pi_inj_pos  <= sr_sh_inj_addr[POS_W-1:0];
                pi_inj_flip <= pi_flip[PI_W-1:0];
              end
              ij_q <= IJ_DONE;
            end
          end
        end
        IJ_REC_RD: begin
          ij_race_q <= 1'b0;
          if (ij_rec_gnt) ij_q <= IJ_REC_WAIT;
        end
        IJ_REC_WAIT: begin
          if (ij_rec_race) ij_race_q <= 1'b1;
          if (ij_rec_ret) begin
            ij_key_q <= rec_rd_raw_key[ij_rec_bank*SH_KEY_W+:SH_KEY_W];
            ij_meta_q <= rec_rd_raw_meta[ij_rec_bank*META_CW+:META_CW];
            ij_q <= IJ_REC_WR;
          end
        end
        IJ_REC_WR: begin
          if (ij_race_q || ij_rec_race) ij_q <= IJ_REC_RD;
          else if (ij_rec_gnt) ij_q <= IJ_DONE;
        end
        IJ_MAP_RD: begin
          ij_race_q <= 1'b0;
          if (ij_map_gnt) ij_q <= IJ_MAP_WAIT;
        end
        IJ_MAP_WAIT: begin
          if (ij_map_race) ij_race_q <= 1'b1;
          if (ij_map_ret) begin
            ij_map_q <= map_rd_raw;
            ij_q <= IJ_MAP_WR;
          end
        end
        IJ_MAP_WR: begin
          if (ij_race_q || ij_map_race) ij_q <= IJ_MAP_RD;
          else if (ij_map_gnt) ij_q <= IJ_DONE;
        end
        default: begin
          sh_inj_done <= 1'b1;
          ij_q <= IJ_IDLE;
        end
      endcase
    end
  end

endmodule
