// ============================================================================
// dw_sh_prio.v: priority index and per-row priority bounds
// ============================================================================

module dw_sh_prio (
    clk,
    rst_n,
    pi_wr_en,
    pi_wr_pos,
    pi_wr_prio,
    pi_ld_en,
    pi_ld_row,
    pi_row_prio,
    pi_row_sec,
    pi_row_ded,
    pb_wr_en,
    pb_wr_row,
    pb_wr_high,
    pb_wr_low,
    pb_high,
    pb_low,
    pb_sec,
    pb_ded,
    pi_fx_en,
    pi_fx_pos,
    pi_fx_prio,
    pi_inj_en,
    pi_inj_pos,
    pi_inj_flip,
    pi_sc_pos,
    pi_sc_prio,
    pi_sc_sec,
    pi_sc_ded,
    pi_sc_syndrome,
    pi_row_syndrome,
    pb_fx_en,
    pb_fx_row,
    pb_fx_high,
    pb_fx_low,
    pb_inj_en,
    pb_inj_row,
    pb_inj_flip,
    pb_wb,
    pb_wb_take,
    pb_syndrome
);

  `include "dw_acl_defs.vh"

  localparam integer PI_W = PRIO_W + PI_CHK_W;
  localparam integer PB_DATA_W = 2 * PRIO_W;
  localparam integer PB_CHK_W = dw_chk_w(PB_DATA_W);
  localparam integer PB_W = PB_DATA_W + PB_CHK_W;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire pi_wr_en;
  input wire [POS_W-1:0] pi_wr_pos;
  input wire [PRIO_W-1:0] pi_wr_prio;

  input wire pi_ld_en;
  input wire [ROW_W-1:0] pi_ld_row;
  output wire [SLOTS*PRIO_W-1:0] pi_row_prio;
  output wire [SLOTS-1:0] pi_row_sec;
  output wire [SLOTS-1:0] pi_row_ded;

  input wire pb_wr_en;
  input wire [ROW_W-1:0] pb_wr_row;
  input wire [PRIO_W-1:0] pb_wr_high;
  input wire [PRIO_W-1:0] pb_wr_low;
  output wire [ROWS*PRIO_W-1:0] pb_high;
  output wire [ROWS*PRIO_W-1:0] pb_low;
  output wire [ROWS-1:0] pb_sec;
  output wire [ROWS-1:0] pb_ded;

  input wire pi_fx_en;
  input wire [POS_W-1:0] pi_fx_pos;
  input wire [PRIO_W-1:0] pi_fx_prio;
  input wire pi_inj_en;
  input wire [POS_W-1:0] pi_inj_pos;
  input wire [PI_W-1:0] pi_inj_flip;
  input wire [POS_W-1:0] pi_sc_pos;
  output wire [PRIO_W-1:0] pi_sc_prio;
  output wire pi_sc_sec;
  output wire pi_sc_ded;
  output wire [PI_CHK_W-1:0] pi_sc_syndrome;
  output wire [SLOTS*PI_CHK_W-1:0] pi_row_syndrome;

  input wire pb_fx_en;
  input wire [ROW_W-1:0] pb_fx_row;
  input wire [PRIO_W-1:0] pb_fx_high;
  input wire [PRIO_W-1:0] pb_fx_low;
  input wire pb_inj_en;
  input wire [ROW_W-1:0] pb_inj_row;
  input wire [PB_W-1:0] pb_inj_flip;
  output wire [ROWS-1:0] pb_wb;
  input wire [ROWS-1:0] pb_wb_take;
  output wire [ROWS*PB_CHK_W-1:0] pb_syndrome;

  // ==========================================================================
  // Write distribution
  // ==========================================================================

  // Engine writes, rebuild writes and injections reach the entries one cycle
  // late, through registers copied once per group of entries, because one
  // register cannot drive every entry module at the clock. The copies are
  // kept apart in synthesis. Reads forward the write in flight, so the index
  // reads exactly as if the write had landed at once.
  localparam integer GROUP_SIZE = (POSITIONS < 64) ? POSITIONS : 64;
  localparam integer GROUPS = POSITIONS / GROUP_SIZE;
  localparam integer GROUP_W = $clog2(GROUP_SIZE);
  localparam integer GROUP_MASK_VALUE = POSITIONS - GROUP_SIZE;
  localparam [POS_W-1:0] GROUP_MASK = GROUP_MASK_VALUE[POS_W-1:0];
  localparam integer LOAD_GROUP = (SLOTS < 64) ? SLOTS : 64;
  localparam integer LOAD_GROUPS = SLOTS / LOAD_GROUP;

  wire [PI_CHK_W-1:0] pi_wr_chk;
  wire [PI_CHK_W-1:0] pi_fx_chk;

  dw_secded_enc #(
      .DATA_W(PRIO_W)
  ) u_pi_enc (
      .data (pi_wr_prio),
      .check(pi_wr_chk)
  );

  dw_secded_enc #(
      .DATA_W(PRIO_W)
  ) u_pi_fx_enc (
      .data (pi_fx_prio),
      .check(pi_fx_chk)
  );

  // Group copies
  reg [GROUPS-1:0] dg_wr_hit_q;
  reg [GROUPS-1:0] dg_fx_hit_q;
  reg [GROUPS-1:0] dg_inj_hit_q;
  reg [GROUPS*GROUP_W-1:0] dg_wr_index_q;
  reg [GROUPS*GROUP_W-1:0] dg_fx_index_q;
  reg [GROUPS*GROUP_W-1:0] dg_inj_index_q;
  reg [GROUPS*PI_W-1:0] dg_wr_word_q;
  reg [GROUPS*PI_W-1:0] dg_fx_word_q;
  reg [GROUPS*PI_W-1:0] dg_inj_flip_q;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer GROUP_BASE_VALUE = group * GROUP_SIZE;
      localparam [POS_W-1:0] GROUP_BASE = GROUP_BASE_VALUE[POS_W-1:0];

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dg_wr_hit_q[group]  <= 1'b0;
          dg_fx_hit_q[group]  <= 1'b0;
          dg_inj_hit_q[group] <= 1'b0;
        end else begin
          dg_wr_hit_q[group]  <= pi_wr_en && ((pi_wr_pos & GROUP_MASK) == GROUP_BASE);
          dg_fx_hit_q[group]  <= pi_fx_en && ((pi_fx_pos & GROUP_MASK) == GROUP_BASE);
          dg_inj_hit_q[group] <= pi_inj_en && ((pi_inj_pos & GROUP_MASK) == GROUP_BASE);
        end
      end

      (* keep *)
      always @(posedge clk) begin
        dg_wr_index_q[group*GROUP_W+:GROUP_W] <= pi_wr_pos[GROUP_W-1:0];
        dg_fx_index_q[group*GROUP_W+:GROUP_W] <= pi_fx_pos[GROUP_W-1:0];
        dg_inj_index_q[group*GROUP_W+:GROUP_W] <= pi_inj_pos[GROUP_W-1:0];
        dg_wr_word_q[group*PI_W+:PI_W] <= {pi_wr_chk, pi_wr_prio};
        dg_fx_word_q[group*PI_W+:PI_W] <= {pi_fx_chk, pi_fx_prio};
        dg_inj_flip_q[group*PI_W+:PI_W] <= pi_inj_flip;
      end
    end
  endgenerate

  // Forwarding copy for the row load and the scrub read
  reg fw_wr_en_q;
  reg fw_fx_en_q;
  reg fw_inj_en_q;
  reg [POS_W-1:0] fw_wr_pos_q;
  reg [POS_W-1:0] fw_fx_pos_q;
  reg [POS_W-1:0] fw_inj_pos_q;
  reg [PI_W-1:0] fw_wr_word_q;
  reg [PI_W-1:0] fw_fx_word_q;
  reg [PI_W-1:0] fw_inj_flip_q;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_wr_en_q  <= 1'b0;
      fw_fx_en_q  <= 1'b0;
      fw_inj_en_q <= 1'b0;
    end else begin
      fw_wr_en_q  <= pi_wr_en;
      fw_fx_en_q  <= pi_fx_en;
      fw_inj_en_q <= pi_inj_en;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    fw_wr_pos_q   <= pi_wr_pos;
    fw_fx_pos_q   <= pi_fx_pos;
    fw_inj_pos_q  <= pi_inj_pos;
    fw_wr_word_q  <= {pi_wr_chk, pi_wr_prio};
    fw_fx_word_q  <= {pi_fx_chk, pi_fx_prio};
    fw_inj_flip_q <= pi_inj_flip;
  end

  // Entry as it reads with the write in flight applied, in the order of the
  // entry update below
  function automatic [PI_W-1:0] pi_forward;
    input [PI_W-1:0] word;
    input wr_hit;
    input fx_hit;
    input inj_hit;
    begin
      pi_forward = wr_hit ? fw_wr_word_q : (fx_hit ? fw_fx_word_q : word);
      if (inj_hit) pi_forward = pi_forward ^ fw_inj_flip_q;
    end
  endfunction

  // ==========================================================================
  // Index entries
  // ==========================================================================

  // Registers at every size: one row is compared against a priority in
  // parallel, which a RAM port could not supply in one cycle.
  reg [POSITIONS*PI_W-1:0] pi_mem_q;

  // The next value of each entry is one shared module, so synthesis maps its
  // logic once rather than 4,096 times in one block
  genvar pos;
  generate
    for (pos = 0; pos < POSITIONS; pos = pos + 1) begin : g_entry
      localparam integer ENTRY_GROUP = pos / GROUP_SIZE;
      localparam integer ENTRY_OFFSET = pos % GROUP_SIZE;
      localparam [GROUP_W-1:0] ENTRY_INDEX = ENTRY_OFFSET[GROUP_W-1:0];
      wire [PI_W-1:0] next_entry;

      dw_sh_prio_next u_next (
          .pn_wr_hit(dg_wr_hit_q[ENTRY_GROUP] &&
                     (dg_wr_index_q[ENTRY_GROUP*GROUP_W+:GROUP_W] == ENTRY_INDEX)),
          .pn_wr_word(dg_wr_word_q[ENTRY_GROUP*PI_W+:PI_W]),
          .pn_fx_hit(dg_fx_hit_q[ENTRY_GROUP] &&
                     (dg_fx_index_q[ENTRY_GROUP*GROUP_W+:GROUP_W] == ENTRY_INDEX)),
          .pn_fx_word(dg_fx_word_q[ENTRY_GROUP*PI_W+:PI_W]),
          .pn_inj_hit(dg_inj_hit_q[ENTRY_GROUP] &&
                      (dg_inj_index_q[ENTRY_GROUP*GROUP_W+:GROUP_W] == ENTRY_INDEX)),
          .pn_inj_flip(dg_inj_flip_q[ENTRY_GROUP*PI_W+:PI_W]),
          .pn_word(pi_mem_q[pos*PI_W+:PI_W]),
          .pn_next(next_entry)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) pi_mem_q[pos*PI_W+:PI_W] <= {PI_W{1'b0}};
        else pi_mem_q[pos*PI_W+:PI_W] <= next_entry;
      end
    end
  endgenerate

  // Scrub read of one entry, slot within each row and then row
  wire [ROWS*PI_W-1:0] pi_sc_row_word;
  wire [PI_W-1:0] pi_sc_word;
  wire [PI_W-1:0] pi_sc_fwd_word;

  genvar row_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_sc_row
      dw_sh_prio_pick #(
          .WAYS  (SLOTS),
          .SEL_W (SLOT_W),
          .WORD_W(PI_W)
      ) u_pick (
          .pk_words(pi_mem_q[row_index*SLOTS*PI_W+:SLOTS*PI_W]),
          .pk_sel  (pi_sc_pos[SLOT_W-1:0]),
          .pk_word (pi_sc_row_word[row_index*PI_W+:PI_W])
      );
    end
  endgenerate

  dw_sh_prio_pick #(
      .WAYS  (ROWS),
      .SEL_W (ROW_W),
      .WORD_W(PI_W)
  ) u_sc_pick (
      .pk_words(pi_sc_row_word),
      .pk_sel  (pi_sc_pos[POS_W-1:SLOT_W]),
      .pk_word (pi_sc_word)
  );

  assign pi_sc_fwd_word = pi_forward(
      pi_sc_word,
      fw_wr_en_q && (fw_wr_pos_q == pi_sc_pos),
      fw_fx_en_q && (fw_fx_pos_q == pi_sc_pos),
      fw_inj_en_q && (fw_inj_pos_q == pi_sc_pos)
  );

  dw_secded_dec #(
      .DATA_W(PRIO_W)
  ) u_sc_dec (
      .data_in     (pi_sc_fwd_word[PRIO_W-1:0]),
      .check_in    (pi_sc_fwd_word[PRIO_W+:PI_CHK_W]),
      .data_out    (pi_sc_prio),
      .syndrome    (pi_sc_syndrome),
      .single_error(pi_sc_sec),
      .double_error(pi_sc_ded)
  );

  // ==========================================================================
  // Row load and correction
  // ==========================================================================

  reg [SLOTS*PI_W-1:0] pi_row_q;
  wire [SLOTS*PI_W-1:0] pi_ld_word;
  wire [SLOTS*PI_W-1:0] pi_ld_fwd_word;
  wire pi_ld_wr_row;
  wire pi_ld_fx_row;
  wire pi_ld_inj_row;

  // One pick per group of slots across the rows, so the row select reaches
  // few modules
  genvar load_group;
  generate
    for (load_group = 0; load_group < LOAD_GROUPS; load_group = load_group + 1) begin : g_ld_group
      wire [ROWS*LOAD_GROUP*PI_W-1:0] column;

      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_way
        assign column[row_index*LOAD_GROUP*PI_W+:LOAD_GROUP*PI_W] =
            pi_mem_q[(row_index*SLOTS+load_group*LOAD_GROUP)*PI_W+:LOAD_GROUP*PI_W];
      end

      dw_sh_prio_pick #(
          .WAYS  (ROWS),
          .SEL_W (ROW_W),
          .WORD_W(LOAD_GROUP * PI_W)
      ) u_pick (
          .pk_words(column),
          .pk_sel  (pi_ld_row),
          .pk_word (pi_ld_word[load_group*LOAD_GROUP*PI_W+:LOAD_GROUP*PI_W])
      );
    end
  endgenerate

  // Write in flight into the loaded row
  assign pi_ld_wr_row  = fw_wr_en_q && (fw_wr_pos_q[POS_W-1:SLOT_W] == pi_ld_row);
  assign pi_ld_fx_row  = fw_fx_en_q && (fw_fx_pos_q[POS_W-1:SLOT_W] == pi_ld_row);
  assign pi_ld_inj_row = fw_inj_en_q && (fw_inj_pos_q[POS_W-1:SLOT_W] == pi_ld_row);

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_ld_slot
      localparam [SLOT_W-1:0] LOAD_SLOT = slot;

      assign pi_ld_fwd_word[slot*PI_W+:PI_W] = pi_forward(
          pi_ld_word[slot*PI_W+:PI_W],
          pi_ld_wr_row && (fw_wr_pos_q[SLOT_W-1:0] == LOAD_SLOT),
          pi_ld_fx_row && (fw_fx_pos_q[SLOT_W-1:0] == LOAD_SLOT),
          pi_ld_inj_row && (fw_inj_pos_q[SLOT_W-1:0] == LOAD_SLOT)
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pi_row_q <= {(SLOTS * PI_W) {1'b0}};
    else if (pi_ld_en) pi_row_q <= pi_ld_fwd_word;
  end

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_row_dec
      dw_secded_dec #(
          .DATA_W(PRIO_W)
      ) u_dec (
          .data_in     (pi_row_q[slot*PI_W+:PRIO_W]),
          .check_in    (pi_row_q[slot*PI_W+PRIO_W+:PI_CHK_W]),
          .data_out    (pi_row_prio[slot*PRIO_W+:PRIO_W]),
          .syndrome    (pi_row_syndrome[slot*PI_CHK_W+:PI_CHK_W]),
          .single_error(pi_row_sec[slot]),
          .double_error(pi_row_ded[slot])
      );
    end
  endgenerate

  // ==========================================================================
  // Row bounds
  // ==========================================================================

  localparam integer PB_HAMMING_W = PB_CHK_W - 1;

  reg  [ROWS*PB_W-1:0] pb_mem_q;
  wire [ PB_CHK_W-1:0] pb_wr_chk;
  wire [ PB_CHK_W-1:0] pb_fx_chk;

  dw_secded_enc #(
      .DATA_W(PB_DATA_W)
  ) u_pb_enc (
      .data ({pb_wr_low, pb_wr_high}),
      .check(pb_wr_chk)
  );

  dw_secded_enc #(
      .DATA_W(PB_DATA_W)
  ) u_pb_fx_enc (
      .data ({pb_fx_low, pb_fx_high}),
      .check(pb_fx_chk)
  );

  // A single-bit error is written back in the cycle after its report is
  // taken, unless the row is written then, so no correction goes uncounted
  genvar row;
  genvar check_index;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_bound
      localparam [ROW_W-1:0] BOUND_ROW = row;
      wire [PB_CHK_W-1:0] syndrome;
      wire [PB_CHK_W-1:0] check_fix;
      wire [PB_W-1:0] flip;
      wire eng_wr;
      wire fx_wr;

      assign eng_wr = pb_wr_en && (pb_wr_row == BOUND_ROW);
      assign fx_wr = pb_fx_en && (pb_fx_row == BOUND_ROW);
      assign flip = (pb_inj_en && (pb_inj_row == BOUND_ROW)) ? pb_inj_flip : {PB_W{1'b0}};
      assign pb_wb[row] = pb_sec[row] & ~eng_wr & ~fx_wr;
      assign pb_syndrome[row*PB_CHK_W+:PB_CHK_W] = syndrome;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) pb_mem_q[row*PB_W+:PB_W] <= {PB_W{1'b0}};
        else if (eng_wr) pb_mem_q[row*PB_W+:PB_W] <= {pb_wr_chk, pb_wr_low, pb_wr_high} ^ flip;
        else if (fx_wr) pb_mem_q[row*PB_W+:PB_W] <= {pb_fx_chk, pb_fx_low, pb_fx_high} ^ flip;
        else if (pb_wb[row] && pb_wb_take[row])
          pb_mem_q[row*PB_W+:PB_W] <= {
            pb_mem_q[row*PB_W+PB_DATA_W+:PB_CHK_W] ^ check_fix,
            pb_low[row*PRIO_W+:PRIO_W],
            pb_high[row*PRIO_W+:PRIO_W]
          } ^ flip;
        else pb_mem_q[row*PB_W+:PB_W] <= pb_mem_q[row*PB_W+:PB_W] ^ flip;
      end

      dw_secded_dec #(
          .DATA_W(PB_DATA_W)
      ) u_dec (
          .data_in     (pb_mem_q[row*PB_W+:PB_DATA_W]),
          .check_in    (pb_mem_q[row*PB_W+PB_DATA_W+:PB_CHK_W]),
          .data_out    ({pb_low[row*PRIO_W+:PRIO_W], pb_high[row*PRIO_W+:PRIO_W]}),
          .syndrome    (syndrome),
          .single_error(pb_sec[row]),
          .double_error(pb_ded[row])
      );

      // Hamming bit k sits at code position 2^k, and an error in the overall
      // parity bit gives a zero Hamming syndrome
      for (check_index = 0; check_index < PB_HAMMING_W; check_index = check_index + 1) begin : g_fix
        localparam [PB_HAMMING_W-1:0] CHECK_POSITION = 1 << check_index;
        assign check_fix[check_index] = syndrome[PB_HAMMING_W] &
            (syndrome[PB_HAMMING_W-1:0] == CHECK_POSITION);
      end
      assign check_fix[PB_HAMMING_W] = syndrome[PB_HAMMING_W] &
          (syndrome[PB_HAMMING_W-1:0] == {PB_HAMMING_W{1'b0}});
    end
  endgenerate

endmodule
