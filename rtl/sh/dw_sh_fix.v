// ============================================================================
// dw_sh_fix.v: placement table rebuild from the records
// ============================================================================

module dw_sh_fix (
    clk,
    rst_n,
    mt_active,
    pb_ded,
    pb_unk,
    occ_ded,
    pb_new,
    occ_new,
    pb_take,
    occ_take,
    row_fall,
    occ_fall,
    pb_wait,
    occ_wait,
    fs_place_busy,
    ld_ded_any,
    ld_ded_pos,
    sc_ded,
    sc_ded_pos,
    map_ev_valid,
    map_ev_ded,
    map_ev_rid,
    ue_sh_pi_wr_en,
    ue_sh_pi_wr_pos,
    ue_sh_pb_wr_en,
    ue_sh_pb_wr_row,
    ue_sh_map_en,
    ue_sh_map_we,
    ue_sh_map_rid,
    ue_sh_occ_wr_en,
    ue_sh_occ_wr_pos,
    ue_sh_occ_wr_value,
    fs_req,
    fs_addr,
    fs_gnt,
    fs_rd_valid,
    fs_bank_busy,
    rec_rd_meta,
    rec_rd_mded,
    rec_rd_free,
    fs_map_req,
    fs_map_rid,
    fs_map_data,
    fs_map_gnt,
    fs_pi_wr,
    fs_pi_pos,
    fs_pi_prio,
    fs_pi_fail,
    pb_fx_en,
    pb_fx_row,
    pb_fx_high,
    pb_fx_low,
    occ_fx_en,
    occ_fx_word,
    occ_fx_data,
    ms_req,
    ms_addr,
    ms_gnt,
    ms_ret,
    ms_meta,
    ms_ded,
    hd_map_rid,
    hd_map_want,
    fs_map_pend,
    sw_map_req,
    sw_map_rid,
    sw_map_gnt,
    map_sw_valid,
    map_sw_data,
    map_sw_ded
);

  `include "dw_acl_defs.vh"

  localparam integer BANKS = 2;
  localparam integer PBANKS = SH_PBANKS;
  localparam integer MS_CNT_W = SH_PADDR_W + 1;
  localparam [MS_CNT_W-1:0] MS_END = SH_PDEPTH[MS_CNT_W-1:0];
  localparam [31:0] SLOT_MASK = SLOTS - 1;
  localparam integer OCC_WORDS = POSITIONS / VAL_DATA_W;
  localparam integer ROW_WORDS = SLOTS / VAL_DATA_W;
  localparam integer OCC_WORD_W = (OCC_WORDS > 1) ? $clog2(OCC_WORDS) : 1;
  localparam integer OCC_BIT_W = $clog2(VAL_DATA_W);
  localparam integer DEPTH_W = SH_ADDR_W + 1;
  localparam [DEPTH_W-1:0] DEPTH_END = SH_BANK_DEPTH[DEPTH_W-1:0];
  localparam [SLOT_W:0] ROW_END = SLOTS[SLOT_W:0];
  localparam [SLOT_W:0] OCC_END = VAL_DATA_W[SLOT_W:0];

  localparam integer FQ_DEPTH = 4;
  localparam integer MW_DEPTH = 4;
  localparam integer MW_PTR_W = $clog2(MW_DEPTH);
  localparam integer FQ_PTR_W = $clog2(FQ_DEPTH);
  localparam integer FQ_IDX_W = (POS_W > RID_W) ? POS_W : RID_W;
  localparam integer FQ_W = 2 + FQ_IDX_W;
  localparam [1:0] FX_PI = 2'd0;
  localparam [1:0] FX_PB = 2'd1;
  localparam [1:0] FX_OCC = 2'd2;
  localparam [1:0] FX_MAP = 2'd3;

  localparam [2:0] FS_IDLE = 3'd0;
  localparam [2:0] FS_READ = 3'd1;
  localparam [2:0] FS_WRITE = 3'd2;
  localparam [2:0] FS_MAP_WRITE = 3'd3;

  localparam [1:0] SW_IDLE = 2'd0;
  localparam [1:0] SW_READ = 2'd1;
  localparam [1:0] SW_WRITE = 2'd2;
  localparam [1:0] SW_SETTLE = 2'd3;
  localparam [RID_W:0] RID_END = RULE_IDS[RID_W:0];

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire mt_active;

  input wire [ROWS-1:0] pb_ded;
  input wire [ROWS-1:0] pb_unk;
  input wire [OCC_WORDS-1:0] occ_ded;
  output reg [ROWS-1:0] pb_new;
  output reg [OCC_WORDS-1:0] occ_new;
  input wire [ROWS-1:0] pb_take;
  input wire [OCC_WORDS-1:0] occ_take;
  input wire [ROWS-1:0] row_fall;
  input wire [OCC_WORDS-1:0] occ_fall;
  output wire [ROWS-1:0] pb_wait;
  output wire [OCC_WORDS-1:0] occ_wait;
  output wire fs_place_busy;
  input wire ld_ded_any;
  input wire [POS_W-1:0] ld_ded_pos;
  input wire sc_ded;
  input wire [POS_W-1:0] sc_ded_pos;
  input wire map_ev_valid;
  input wire map_ev_ded;
  input wire [RID_W-1:0] map_ev_rid;

  input wire ue_sh_pi_wr_en;
  input wire [POS_W-1:0] ue_sh_pi_wr_pos;
  input wire ue_sh_pb_wr_en;
  input wire [ROW_W-1:0] ue_sh_pb_wr_row;
  input wire ue_sh_map_en;
  input wire ue_sh_map_we;
  input wire [RID_W-1:0] ue_sh_map_rid;
  input wire ue_sh_occ_wr_en;
  // Only the word index of an occupancy write is needed
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [POS_W-1:0] ue_sh_occ_wr_pos;
  /* verilator lint_restore */
  input wire ue_sh_occ_wr_value;

  output reg [BANKS-1:0] fs_req;
  output reg [BANKS*SH_ADDR_W-1:0] fs_addr;
  input wire [BANKS-1:0] fs_gnt;
  input wire [BANKS-1:0] fs_rd_valid;
  output wire [BANKS-1:0] fs_bank_busy;
  input wire [BANKS*SH_META_W-1:0] rec_rd_meta;
  input wire [BANKS-1:0] rec_rd_mded;
  input wire [BANKS-1:0] rec_rd_free;

  output wire fs_map_req;
  output wire [RID_W-1:0] fs_map_rid;
  output wire [RM_DATA_W-1:0] fs_map_data;
  input wire fs_map_gnt;

  output wire fs_pi_wr;
  output wire [POS_W-1:0] fs_pi_pos;
  output wire [PRIO_W-1:0] fs_pi_prio;
  output wire fs_pi_fail;
  output reg pb_fx_en;
  output reg [ROW_W-1:0] pb_fx_row;
  output reg [PRIO_W-1:0] pb_fx_high;
  output reg [PRIO_W-1:0] pb_fx_low;
  output reg occ_fx_en;
  output reg [OCC_WORD_W-1:0] occ_fx_word;
  output reg [VAL_DATA_W-1:0] occ_fx_data;

  // Map scan, one reader on each physical bank
  output reg [PBANKS-1:0] ms_req;
  output reg [PBANKS*SH_ADDR_W-1:0] ms_addr;
  input wire [PBANKS-1:0] ms_gnt;
  input wire [PBANKS-1:0] ms_ret;
  // Only the state, width and rule ID of a record are used here
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PBANKS*SH_META_W-1:0] ms_meta;
  /* verilator lint_restore */
  input wire [PBANKS-1:0] ms_ded;
  input wire [RID_W-1:0] hd_map_rid;
  input wire hd_map_want;
  output reg fs_map_pend;

  // Free bitmap sweep of the rule ID map
  output wire sw_map_req;
  output wire [RID_W-1:0] sw_map_rid;
  input wire sw_map_gnt;
  input wire map_sw_valid;
  input wire [RM_DATA_W-1:0] map_sw_data;
  input wire map_sw_ded;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Positions and addresses are formed wide and cut to size
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SH_ADDR_W-1:0] rec_addr_of;
    input [ROW_W-1:0] row;
    input [SLOT_W-1:0] slot;
    reg [SH_ADDR_W+ROW_W-1:0] base;
    begin
      base = ({{SH_ADDR_W{1'b0}}, row} >> 1) << SLOT_W;
      rec_addr_of = base[SH_ADDR_W-1:0] | {{(SH_ADDR_W - SLOT_W) {1'b0}}, slot};
    end
  endfunction
  /* verilator lint_restore */

  // A position's occupancy bit, as the engine keeps it: set for a valid rule,
  // except in the odd row of a wide pair, whose rules sit at the even row
  function automatic occ_of;
    input [SH_META_W-1:0] meta;
    input odd_row;
    begin
      occ_of = (meta[SH_STATE_LSB+:SH_STATE_W] == SH_VALID) & ~(meta[SH_WIDE] & odd_row);
    end
  endfunction

  // ==========================================================================
  // Job queue
  // ==========================================================================

  reg [FQ_W-1:0] fq_q[0:FQ_DEPTH-1];
  reg [FQ_DEPTH-1:0] fq_v_q;
  reg [ROWS-1:0] pb_pend_q;
  reg [OCC_WORDS-1:0] occ_pend_q;
  reg [ROWS-1:0] pb_seen_q;
  reg [ROWS-1:0] pb_redo_q;
  reg pi_job_in_row;
  reg [OCC_WORDS-1:0] occ_seen_q;
  reg [ROWS-1:0] pb_job;
  reg [OCC_WORDS-1:0] occ_job;
  reg fq_push;
  reg [FQ_W-1:0] fq_push_data;
  reg fq_pop;
  reg fq_dup;
  reg fq_free_any;
  reg [FQ_PTR_W-1:0] fq_free;
  reg fq_head_any;
  reg [FQ_PTR_W-1:0] fq_head;
  reg [FQ_IDX_W-1:0] pb_new_idx;
  reg [FQ_IDX_W-1:0] occ_new_idx;
  reg pb_new_any;
  reg occ_new_any;

  reg [2:0] fs_q;
  reg [1:0] fs_kind_q;
  reg [FQ_IDX_W-1:0] fs_idx_q;
  integer i;

  // Words whose last job could not be written, and words left to the map
  // sweep
  reg [ROWS-1:0] pb_wait_q;
  reg [OCC_WORDS-1:0] occ_wait_q;
  reg [OCC_WORDS-1:0] occ_swp_q;

  // A damaged word of the row bounds or the occupancy is reported once, and
  // asks for a job while none is queued or running for it. A bound written
  // as unknown asks for one too, but is not reported. A word whose last job
  // failed on a lost record waits until something that could change the
  // outcome happens.
  always @(*) begin
    pb_new  = pb_ded & ~pb_seen_q;
    occ_new = occ_ded & ~occ_seen_q;
    pb_job  = (pb_ded | pb_unk | pb_redo_q) & ~pb_pend_q & ~pb_wait_q;
    occ_job = occ_ded & ~occ_pend_q & ~occ_wait_q & ~occ_swp_q;
    // A word whose rebuild is being written reads damaged for one more cycle
    if (pb_fx_en) pb_job[pb_fx_row] = 1'b0;
    if (occ_fx_en) occ_job[occ_fx_word] = 1'b0;
    pb_new_any  = 1'b0;
    occ_new_any = 1'b0;
    pb_new_idx  = {FQ_IDX_W{1'b0}};
    occ_new_idx = {FQ_IDX_W{1'b0}};
    for (i = ROWS - 1; i >= 0; i = i - 1) begin
      if (pb_job[i]) begin
        pb_new_any = 1'b1;
        pb_new_idx = i[FQ_IDX_W-1:0];
      end
    end
    for (i = OCC_WORDS - 1; i >= 0; i = i - 1) begin
      if (occ_job[i]) begin
        occ_new_any = 1'b1;
        occ_new_idx = i[FQ_IDX_W-1:0];
      end
    end

    fq_push_data = {FQ_W{1'b0}};
    if (pb_new_any) fq_push_data = {FX_PB, pb_new_idx};
    else if (occ_new_any) fq_push_data = {FX_OCC, occ_new_idx};
    else if (ld_ded_any) fq_push_data = {FX_PI, {(FQ_IDX_W - POS_W) {1'b0}}, ld_ded_pos};
    else if (sc_ded) fq_push_data = {FX_PI, {(FQ_IDX_W - POS_W) {1'b0}}, sc_ded_pos};

    fq_free_any = 1'b0;
    fq_free = {FQ_PTR_W{1'b0}};
    fq_head_any = 1'b0;
    fq_head = {FQ_PTR_W{1'b0}};
    fq_dup = (fs_q != FS_IDLE) && ({fs_kind_q, fs_idx_q} == fq_push_data);
    for (i = FQ_DEPTH - 1; i >= 0; i = i - 1) begin
      if (!fq_v_q[i]) begin
        fq_free_any = 1'b1;
        fq_free = i[FQ_PTR_W-1:0];
      end else begin
        fq_head_any = 1'b1;
        fq_head = i[FQ_PTR_W-1:0];
      end
      if (fq_v_q[i] && (fq_q[i] == fq_push_data)) fq_dup = 1'b1;
    end
    fq_push = mt_active & fq_free_any & ~fq_dup & (pb_new_any | occ_new_any | ld_ded_any | sc_ded);
    fq_pop  = (fs_q == FS_IDLE) & fq_head_any & mt_active;
  end

  always @(posedge clk) begin
    if (fq_push) fq_q[fq_free] <= fq_push_data;
  end

  // A bound the engine writes from an index row with a damaged entry, or
  // beside a damaged free bitmap word of its row, is rebuilt from the
  // records, because the engine may have taken the damaged value. The engine
  // waits for the rebuild of a bitmap word before reading it, so the second
  // case is a word held by a lost record or an error after the read.
  always @(*) begin
    pi_job_in_row = (fs_q != FS_IDLE) && (fs_kind_q == FX_PI) &&
        (fs_idx_q[POS_W-1:SLOT_W] == ue_sh_pb_wr_row);
    for (i = 0; i < FQ_DEPTH; i = i + 1) begin
      if (fq_v_q[i] && (fq_q[i][FQ_W-1-:2] == FX_PI) &&
          (fq_q[i][POS_W-1:SLOT_W] == ue_sh_pb_wr_row))
        pi_job_in_row = 1'b1;
    end
  end

  reg occ_ded_in_row;
  integer occ_word;

  always @(*) begin
    occ_ded_in_row = 1'b0;
    for (occ_word = 0; occ_word < OCC_WORDS; occ_word = occ_word + 1) begin
      if (occ_ded[occ_word] && ((occ_word / ROW_WORDS) == {{(32 - ROW_W) {1'b0}}, ue_sh_pb_wr_row}))
        occ_ded_in_row = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_redo_q <= {ROWS{1'b0}};
    end else begin
      if (fq_push && (fq_push_data[FQ_W-1-:2] == FX_PB)) pb_redo_q[fq_push_data[ROW_W-1:0]] <= 1'b0;
      if (ue_sh_pb_wr_en && (pi_job_in_row || occ_ded_in_row)) pb_redo_q[ue_sh_pb_wr_row] <= 1'b1;
    end
  end

  // Report marks, held while the word stays damaged
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_seen_q  <= {ROWS{1'b0}};
      occ_seen_q <= {OCC_WORDS{1'b0}};
    end else begin
      pb_seen_q  <= (pb_seen_q | pb_take) & pb_ded;
      occ_seen_q <= (occ_seen_q | occ_take) & occ_ded;
    end
  end

  // Jobs of the placement words; a map rebuild and a map sweep are not
  // waited for
  assign fs_place_busy = ((fs_q != FS_IDLE) & (fs_kind_q != FX_MAP)) | fq_head_any |
      (|(pb_redo_q & ~pb_wait_q));
  assign pb_wait = pb_wait_q;
  assign occ_wait = occ_wait_q | occ_swp_q;

  // ==========================================================================
  // Wait marks
  // ==========================================================================

  // Events that can change the outcome of a failed job: a lost mark of the
  // word's slots falls, the engine writes the bound, a free bitmap word of
  // the pair is rebuilt, or, for a sweep, any rule ID map entry is written
  // whole
  localparam integer PAIR_WORD_SHIFT = $clog2(2 * ROW_WORDS);

  reg [ROWS-1:0] pb_wake;
  reg [OCC_WORDS-1:0] occ_wake;
  wire map_whole_wr;
  // Word indices are widened for the pair compare
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] fx_pair;
  /* verilator lint_restore */
  integer wake_row;

  assign fx_pair = {{(32 - OCC_WORD_W) {1'b0}}, occ_fx_word} >> PAIR_WORD_SHIFT;

  assign map_whole_wr = (ue_sh_map_en & ue_sh_map_we) | (fs_map_req & fs_map_gnt);

  always @(*) begin
    for (wake_row = 0; wake_row < ROWS; wake_row = wake_row + 1) begin
      pb_wake[wake_row] = row_fall[wake_row] |
          (ue_sh_pb_wr_en & (ue_sh_pb_wr_row == wake_row[ROW_W-1:0])) |
          (occ_fx_en & (fx_pair == (wake_row / 2)));
    end
    occ_wake = occ_fall | {OCC_WORDS{map_whole_wr}};
  end

  // ==========================================================================
  // Record reads of the job
  // ==========================================================================

  reg [BANKS-1:0] fs_banks_q;
  reg [DEPTH_W-1:0] fs_issue_q[0:BANKS-1];
  reg [DEPTH_W-1:0] fs_ret_q[0:BANKS-1];
  reg fs_lost_q;
  reg fs_sweep_q;
  reg fs_woke_q;
  reg fs_drop_q;
  reg fs_redo_q;
  reg fs_first_q;
  reg [PRIO_W-1:0] fs_high_q;
  reg [PRIO_W-1:0] fs_low_q;
  reg [VAL_DATA_W-1:0] fs_occ_q;
  reg [PRIO_W-1:0] fs_prio_q;

  wire [ROW_W-1:0] fs_row;
  wire [SLOT_W-1:0] fs_slot;
  wire [SLOT_W-1:0] fs_base;
  wire fs_restart;
  wire [ROW_W-1:0] fs_occ_row;
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OCC_WORD_W-1:0] fs_occ_shift;
  /* verilator lint_restore */

  assign fs_occ_shift = fs_idx_q[OCC_WORD_W-1:0] >> (SLOT_W - OCC_BIT_W);
  assign fs_occ_row = fs_occ_shift[ROW_W-1:0];

  assign fs_row = (fs_kind_q == FX_PB) ? fs_idx_q[ROW_W-1:0] :
      ((fs_kind_q == FX_OCC) ? fs_occ_row :
                               fs_idx_q[POS_W-1:SLOT_W]);
  assign fs_slot = fs_idx_q[SLOT_W-1:0];
  generate
    if (SLOT_W > OCC_BIT_W) begin : g_occ_base
      wire [SLOT_W-OCC_BIT_W-1:0] word_in_row;
      assign word_in_row = fs_idx_q[SLOT_W-OCC_BIT_W-1:0];
      assign fs_base = (fs_kind_q == FX_OCC) ? {word_in_row, {OCC_BIT_W{1'b0}}} : {SLOT_W{1'b0}};
    end else begin : g_occ_row
      assign fs_base = {SLOT_W{1'b0}};
    end
  endgenerate

  // An engine write to the word under rebuild: the index, bounds and map
  // entries are then whole and correct, while an occupancy write keeps the
  // wrong bits of the word, so its sweep runs again once the reads in flight
  // have returned
  assign fs_restart = (fs_q == FS_READ) && (fs_kind_q == FX_OCC) && ue_sh_occ_wr_en &&
      (ue_sh_occ_wr_pos[POS_W-1:OCC_BIT_W] == fs_idx_q[OCC_WORD_W-1:0]);

  // An engine write of the word in the write cycle lands before the rebuilt
  // word would, so the rebuild is dropped then too
  wire fs_eng_wr;

  assign fs_eng_wr =
      ((fs_kind_q == FX_PI) & ue_sh_pi_wr_en & (ue_sh_pi_wr_pos == fs_idx_q[POS_W-1:0])) |
      ((fs_kind_q == FX_PB) & ue_sh_pb_wr_en & (ue_sh_pb_wr_row == fs_idx_q[ROW_W-1:0])) |
      ((fs_kind_q == FX_OCC) & ue_sh_occ_wr_en &
       (ue_sh_occ_wr_pos[POS_W-1:OCC_BIT_W] == fs_idx_q[OCC_WORD_W-1:0]));

  assign fs_bank_busy = {BANKS{fs_q == FS_READ}} & fs_banks_q;

  reg [DEPTH_W-1:0] fs_need;
  reg [BANKS-1:0] fs_ret;
  reg fs_read_end;
  reg [SH_META_W-1:0] ret_meta_b[0:BANKS-1];
  reg [BANKS-1:0] ret_used;
  reg [BANKS-1:0] ret_gone;
  reg [OCC_BIT_W-1:0] ret_slot_b[0:BANKS-1];
  integer b;

  always @(*) begin
    case (fs_kind_q)
      FX_PI:   fs_need = {{(DEPTH_W - 1) {1'b0}}, 1'b1};
      FX_PB:   fs_need = {{(DEPTH_W - SLOT_W - 1) {1'b0}}, ROW_END};
      FX_OCC:  fs_need = {{(DEPTH_W - SLOT_W - 1) {1'b0}}, OCC_END};
      default: fs_need = DEPTH_END;
    endcase
    fs_req = {BANKS{1'b0}};
    fs_addr = {(BANKS * SH_ADDR_W) {1'b0}};
    fs_read_end = (fs_q == FS_READ);
    for (b = 0; b < BANKS; b = b + 1) begin
      fs_ret[b] = fs_rd_valid[b] & (fs_q == FS_READ);
      if (fs_kind_q == FX_MAP) begin
        fs_addr[b*SH_ADDR_W+:SH_ADDR_W] = fs_issue_q[b][SH_ADDR_W-1:0];
      end else if (fs_kind_q == FX_PI) begin
        fs_addr[b*SH_ADDR_W+:SH_ADDR_W] = rec_addr_of(fs_row, fs_slot);
      end else begin
        fs_addr[b*SH_ADDR_W+:SH_ADDR_W] = rec_addr_of(fs_row, fs_base + fs_issue_q[b][SLOT_W-1:0]);
      end
      fs_req[b] = (fs_q == FS_READ) & fs_banks_q[b] & (fs_issue_q[b] != fs_need);
      if (fs_banks_q[b] && (fs_ret_q[b] != fs_need)) fs_read_end = 1'b0;
      ret_meta_b[b] = rec_rd_meta[b*SH_META_W+:SH_META_W];
      // The meta word alone is used. A lost meta word counts as an empty
      // record where the position holds no valid rule, and is gone otherwise.
      ret_used[b]   = ~rec_rd_mded[b];
      ret_gone[b]   = rec_rd_mded[b] & ~rec_rd_free[b];
      ret_slot_b[b] = fs_ret_q[b][OCC_BIT_W-1:0];
    end
  end

  // ==========================================================================
  // Rule ID map scan
  // ==========================================================================

  // A map entry is rebuilt from every record, read from all banks at once in
  // the cycles that the rebuilds of rows leave free. Bank k reads rows k,
  // k + PBANKS and so on, and its record i is slot i mod SLOTS of the i / SLOTS
  // row among them. The valid record holding the rule ID gives the position,
  // the even row for a wide rule.
  reg [MS_CNT_W-1:0] ms_issue_q[0:PBANKS-1];
  reg [MS_CNT_W-1:0] ms_ret_q[0:PBANKS-1];
  reg [PBANKS*MW_DEPTH-1:0] ms_hit;
  reg [PBANKS*POS_W-1:0] ms_pos;
  reg ms_end;
  // Rows, pairs and addresses are formed wide and cut
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] ms_row_wide;
  reg [31:0] ms_pair_wide;
  reg [31:0] ms_addr_wide;
  reg [31:0] ms_pos_wide;
  reg [31:0] ms_issue_wide;
  reg [31:0] ms_ret_wide;
  /* verilator lint_restore */
  reg [SH_META_W-1:0] ms_meta_b;
  reg ms_live;
  integer k;
  integer e;
  integer entry;
  integer mk;
  integer me;

  // Damaged map entries wait in a list of their own, apart from the jobs of
  // the placement words, so a full job queue never loses one. A scan serves
  // every entry listed when it starts. An engine write of a listed entry
  // leaves it whole and takes it off the list, so a scan never writes back
  // a position that a move has changed. An event of a read that an engine
  // write of the entry has overtaken is not listed either.
  reg [MW_DEPTH-1:0] mw_v_q;
  reg [MW_DEPTH-1:0] mw_run_q;
  reg [MW_DEPTH-1:0] mw_found_q;
  reg [RID_W-1:0] mw_rid_q[0:MW_DEPTH-1];
  reg [POS_W-1:0] mw_pos_q[0:MW_DEPTH-1];
  reg ue_map_wr_d1_q;
  reg [RID_W-1:0] ue_map_rid_d1_q;
  reg [RID_W-1:0] mw_push_rid;
  reg [MW_DEPTH-1:0] mw_drop;
  reg mw_dup;
  reg mw_stale;
  reg mw_push;
  reg mw_free_any;
  reg [MW_PTR_W-1:0] mw_free;
  reg mw_wait_any;
  reg mw_sel_any;
  reg [MW_PTR_W-1:0] mw_sel;
  reg mw_start;
  reg [MW_DEPTH-1:0] mw_add;
  reg [MW_DEPTH-1:0] mw_done;
  wire ue_map_wr;

  assign ue_map_wr = ue_sh_map_en & ue_sh_map_we;

  always @(*) begin
    mw_push_rid = (map_ev_valid & map_ev_ded) ? map_ev_rid : hd_map_rid;
    mw_stale = (ue_map_wr & (ue_sh_map_rid == mw_push_rid)) |
        (ue_map_wr_d1_q & (ue_map_rid_d1_q == mw_push_rid));
    mw_dup = 1'b0;
    mw_free_any = 1'b0;
    mw_free = {MW_PTR_W{1'b0}};
    mw_wait_any = 1'b0;
    mw_sel_any = 1'b0;
    mw_sel = {MW_PTR_W{1'b0}};
    for (e = MW_DEPTH - 1; e >= 0; e = e - 1) begin
      mw_drop[e] = mw_v_q[e] & ue_map_wr & (ue_sh_map_rid == mw_rid_q[e]);
      if (!mw_v_q[e]) begin
        mw_free_any = 1'b1;
        mw_free = e[MW_PTR_W-1:0];
      end
      if (mw_v_q[e] && (mw_rid_q[e] == mw_push_rid)) mw_dup = 1'b1;
      if (mw_v_q[e] && !mw_run_q[e]) mw_wait_any = 1'b1;
      if (mw_v_q[e] && mw_run_q[e]) begin
        mw_sel_any = 1'b1;
        mw_sel = e[MW_PTR_W-1:0];
      end
    end
    mw_push = mt_active & mw_free_any & ~mw_dup & ~mw_stale &
        ((map_ev_valid & map_ev_ded) | hd_map_want);
    mw_start = (fs_q == FS_IDLE) & ~fq_head_any & mw_wait_any & mt_active;
    for (e = 0; e < MW_DEPTH; e = e + 1) begin
      mw_add[e] = mw_push & (mw_free == e[MW_PTR_W-1:0]);
      mw_done[e] = (fs_q == FS_MAP_WRITE) &
          (fs_lost_q ? mw_run_q[e] : (fs_map_gnt & fs_map_req & (mw_sel == e[MW_PTR_W-1:0])));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_map_wr_d1_q <= 1'b0;
    end else begin
      ue_map_wr_d1_q <= ue_map_wr;
    end
  end

  always @(posedge clk) begin
    ue_map_rid_d1_q <= ue_sh_map_rid;
    if (mw_push) mw_rid_q[mw_free] <= mw_push_rid;
    for (mk = 0; mk < PBANKS; mk = mk + 1) begin
      for (me = 0; me < MW_DEPTH; me = me + 1) begin
        if ((fs_q == FS_READ) && ms_ret[mk] && ms_hit[mk*MW_DEPTH+me])
          mw_pos_q[me] <= ms_pos[mk*POS_W+:POS_W];
      end
    end
  end

  always @(*) begin
    ms_end = 1'b1;
    for (k = 0; k < PBANKS; k = k + 1) begin
      ms_req[k] = (fs_q == FS_READ) & (fs_kind_q == FX_MAP) & (ms_issue_q[k] != MS_END);
      if (ms_ret_q[k] != MS_END) ms_end = 1'b0;

      ms_issue_wide = {{(32 - MS_CNT_W) {1'b0}}, ms_issue_q[k]};
      ms_ret_wide = {{(32 - MS_CNT_W) {1'b0}}, ms_ret_q[k]};
      ms_pair_wide = (k >> 1) + ((ms_issue_wide >> SLOT_W) << SH_PSEL_W);
      ms_addr_wide = (ms_pair_wide << SLOT_W) | (ms_issue_wide & SLOT_MASK);
      ms_addr[k*SH_ADDR_W+:SH_ADDR_W] = ms_addr_wide[SH_ADDR_W-1:0];

      ms_row_wide = k + ((ms_ret_wide >> SLOT_W) << SH_PBANK_W);
      ms_pos_wide = (ms_row_wide << SLOT_W) | (ms_ret_wide & SLOT_MASK);
      ms_pos[k*POS_W+:POS_W] = ms_pos_wide[POS_W-1:0];
      ms_meta_b = ms_meta[k*SH_META_W+:SH_META_W];
      ms_live = ~ms_ded[k] & (ms_meta_b[SH_STATE_LSB+:SH_STATE_W] == SH_VALID) &
          ~(ms_meta_b[SH_WIDE] & ms_row_wide[0]);
      for (e = 0; e < MW_DEPTH; e = e + 1) begin
        ms_hit[k*MW_DEPTH+e] = ms_live & (ms_meta_b[SH_RID_LSB+:RID_W] == mw_rid_q[e]);
      end
    end
  end

  // A command whose map read found the entry damaged waits while its scan
  // is queued or running
  always @(*) begin
    fs_map_pend = 1'b0;
    for (e = 0; e < MW_DEPTH; e = e + 1) begin
      if (mw_v_q[e] && (mw_rid_q[e] == hd_map_rid)) fs_map_pend = 1'b1;
    end
  end

  // ==========================================================================
  // Writes of the rebuilt word
  // ==========================================================================

  assign fs_map_req = (fs_q == FS_MAP_WRITE) & ~fs_lost_q & mw_sel_any;
  assign fs_map_rid = mw_rid_q[mw_sel];
  assign fs_map_data = {mw_found_q[mw_sel], mw_pos_q[mw_sel]};

  // A lost record leaves the word as it is, still flagged
  assign fs_pi_wr = (fs_q == FS_WRITE) & (fs_kind_q == FX_PI) & ~fs_lost_q & ~fs_drop_q &
      ~fs_eng_wr;
  assign fs_pi_pos = fs_idx_q[POS_W-1:0];
  assign fs_pi_prio = fs_prio_q;

  assign fs_pi_fail = (fs_q == FS_WRITE) & (fs_kind_q == FX_PI) & fs_lost_q & ~fs_drop_q &
      ~fs_eng_wr & ~fs_woke_q;

  // ==========================================================================
  // Free bitmap sweep of the rule ID map
  // ==========================================================================

  // A free bitmap word over a lost meta word of a position that may hold a
  // valid rule is rebuilt from the rule ID map. A bit is set where an in-use,
  // clean entry names the position, which is the even row for a wide rule.
  // Bits that the engine writes during the sweep win over the swept ones.
  // Every map change of a rule is followed by the engine's write of the
  // positions it leaves and takes, so the merged word is exact.
  reg [1:0] sw_q;
  reg [OCC_WORD_W-1:0] sw_word_q;
  reg [RID_W:0] sw_issue_q;
  reg [RID_W:0] sw_ret_q;
  reg sw_s1_q;
  reg sw_s2_q;
  reg sw_bad_q;
  reg sw_woke_q;
  reg sw_settle_q;
  reg [VAL_DATA_W-1:0] sw_bits_q;
  reg [VAL_DATA_W-1:0] sw_mask_q;
  reg [VAL_DATA_W-1:0] sw_value_q;
  reg sw_pick_any;
  reg [OCC_WORD_W-1:0] sw_pick;
  reg [VAL_DATA_W-1:0] sw_data;
  wire sw_eng_wr;
  wire [OCC_BIT_W-1:0] sw_eng_bit;
  wire sw_ret;
  wire sw_hit;
  wire [OCC_BIT_W-1:0] sw_hit_bit;
  wire fs_occ_wr;
  wire sw_wr;
  integer sw_word;

  always @(*) begin
    sw_pick_any = 1'b0;
    sw_pick = {OCC_WORD_W{1'b0}};
    for (sw_word = OCC_WORDS - 1; sw_word >= 0; sw_word = sw_word - 1) begin
      if (occ_swp_q[sw_word] && occ_ded[sw_word]) begin
        sw_pick_any = 1'b1;
        sw_pick = sw_word[OCC_WORD_W-1:0];
      end
    end
  end

  assign sw_map_req = (sw_q == SW_READ) & (sw_issue_q != RID_END) & mt_active;
  assign sw_map_rid = sw_issue_q[RID_W-1:0];
  assign sw_ret = sw_s2_q & map_sw_valid;
  assign sw_hit = sw_ret & map_sw_data[RM_INUSE] & ~map_sw_ded &
      (map_sw_data[POS_W-1:OCC_BIT_W] == sw_word_q);
  assign sw_hit_bit = map_sw_data[OCC_BIT_W-1:0];
  assign sw_eng_wr = (sw_q != SW_IDLE) & ue_sh_occ_wr_en &
      (ue_sh_occ_wr_pos[POS_W-1:OCC_BIT_W] == sw_word_q);
  assign sw_eng_bit = ue_sh_occ_wr_pos[OCC_BIT_W-1:0];

  // The engine's write in the cycle of the sweep's write is merged too. One
  // in the cycle after lands on top of it, which leaves the word damaged and
  // sweeps it again.
  always @(*) begin
    sw_data = (sw_bits_q & ~sw_mask_q) | (sw_value_q & sw_mask_q);
    if (sw_eng_wr) sw_data[sw_eng_bit] = ue_sh_occ_wr_value;
  end

  assign fs_occ_wr = (fs_q == FS_WRITE) & (fs_kind_q == FX_OCC) & ~fs_lost_q & ~fs_sweep_q &
      ~fs_drop_q & ~fs_eng_wr;
  assign sw_wr = (sw_q == SW_WRITE) & ~fs_occ_wr;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_v_q <= {FQ_DEPTH{1'b0}};
      pb_pend_q <= {ROWS{1'b0}};
      occ_pend_q <= {OCC_WORDS{1'b0}};
      fs_q <= FS_IDLE;
      fs_kind_q <= FX_PI;
      fs_idx_q <= {FQ_IDX_W{1'b0}};
      fs_banks_q <= {BANKS{1'b0}};
      fs_lost_q <= 1'b0;
      fs_sweep_q <= 1'b0;
      fs_woke_q <= 1'b0;
      fs_drop_q <= 1'b0;
      fs_redo_q <= 1'b0;
      pb_wait_q <= {ROWS{1'b0}};
      occ_wait_q <= {OCC_WORDS{1'b0}};
      occ_swp_q <= {OCC_WORDS{1'b0}};
      sw_q <= SW_IDLE;
      sw_word_q <= {OCC_WORD_W{1'b0}};
      sw_issue_q <= {(RID_W + 1) {1'b0}};
      sw_ret_q <= {(RID_W + 1) {1'b0}};
      sw_s1_q <= 1'b0;
      sw_s2_q <= 1'b0;
      sw_bad_q <= 1'b0;
      sw_woke_q <= 1'b0;
      sw_settle_q <= 1'b0;
      sw_bits_q <= {VAL_DATA_W{1'b0}};
      sw_mask_q <= {VAL_DATA_W{1'b0}};
      sw_value_q <= {VAL_DATA_W{1'b0}};
      mw_v_q <= {MW_DEPTH{1'b0}};
      mw_run_q <= {MW_DEPTH{1'b0}};
      for (entry = 0; entry < MW_DEPTH; entry = entry + 1) mw_found_q[entry] <= 1'b0;
      fs_first_q <= 1'b0;
      fs_high_q  <= {PRIO_W{1'b0}};
      fs_low_q   <= {PRIO_W{1'b0}};
      fs_occ_q   <= {VAL_DATA_W{1'b0}};
      fs_prio_q  <= {PRIO_W{1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin
        fs_issue_q[b] <= {DEPTH_W{1'b0}};
        fs_ret_q[b]   <= {DEPTH_W{1'b0}};
      end
      for (b = 0; b < PBANKS; b = b + 1) begin
        ms_issue_q[b] <= {MS_CNT_W{1'b0}};
        ms_ret_q[b]   <= {MS_CNT_W{1'b0}};
      end
      pb_fx_en <= 1'b0;
      pb_fx_row <= {ROW_W{1'b0}};
      pb_fx_high <= {PRIO_W{1'b0}};
      pb_fx_low <= {PRIO_W{1'b0}};
      occ_fx_en <= 1'b0;
      occ_fx_word <= {OCC_WORD_W{1'b0}};
      occ_fx_data <= {VAL_DATA_W{1'b0}};
    end else begin
      pb_fx_en  <= 1'b0;
      occ_fx_en <= 1'b0;

      // Queue
      if (fq_push) begin
        fq_v_q[fq_free] <= 1'b1;
        if (fq_push_data[FQ_W-1-:2] == FX_PB) pb_pend_q[fq_push_data[ROW_W-1:0]] <= 1'b1;
        if (fq_push_data[FQ_W-1-:2] == FX_OCC) occ_pend_q[fq_push_data[OCC_WORD_W-1:0]] <= 1'b1;
      end
      if (fq_pop) fq_v_q[fq_head] <= 1'b0;

      case (fs_q)
        FS_IDLE: begin
          if (fq_head_any && mt_active) begin
            fs_kind_q  <= fq_q[fq_head][FQ_W-1-:2];
            fs_idx_q   <= fq_q[fq_head][FQ_IDX_W-1:0];
            fs_lost_q  <= 1'b0;
            fs_sweep_q <= 1'b0;
            fs_woke_q  <= 1'b0;
            fs_drop_q  <= 1'b0;
            fs_redo_q  <= 1'b0;
            fs_first_q <= 1'b1;
            fs_high_q  <= {PRIO_W{1'b0}};
            fs_low_q   <= {PRIO_W{1'b0}};
            fs_occ_q   <= {VAL_DATA_W{1'b0}};
            for (b = 0; b < BANKS; b = b + 1) begin
              fs_issue_q[b] <= {DEPTH_W{1'b0}};
              fs_ret_q[b]   <= {DEPTH_W{1'b0}};
            end
            for (b = 0; b < PBANKS; b = b + 1) begin
              ms_issue_q[b] <= {MS_CNT_W{1'b0}};
              ms_ret_q[b]   <= {MS_CNT_W{1'b0}};
            end
            case (fq_q[fq_head][FQ_W-1-:2])
              FX_PB: fs_banks_q <= {fq_q[fq_head][0], ~fq_q[fq_head][0]};
              FX_OCC:
              fs_banks_q <= {fq_q[fq_head][SLOT_W-OCC_BIT_W], ~fq_q[fq_head][SLOT_W-OCC_BIT_W]};
              default: fs_banks_q <= {fq_q[fq_head][SLOT_W], ~fq_q[fq_head][SLOT_W]};
            endcase
            fs_q <= FS_READ;
          end else if (mw_start) begin
            fs_kind_q  <= FX_MAP;
            fs_lost_q  <= 1'b0;
            fs_banks_q <= {BANKS{1'b0}};
            mw_found_q <= {MW_DEPTH{1'b0}};
            for (b = 0; b < PBANKS; b = b + 1) begin
              ms_issue_q[b] <= {MS_CNT_W{1'b0}};
              ms_ret_q[b]   <= {MS_CNT_W{1'b0}};
            end
            fs_q <= FS_READ;
          end
        end
        FS_READ: begin
          for (b = 0; b < BANKS; b = b + 1) begin
            if (fs_gnt[b]) fs_issue_q[b] <= fs_issue_q[b] + 1'b1;
            if (fs_ret[b]) fs_ret_q[b] <= fs_ret_q[b] + 1'b1;
          end
          for (b = 0; b < PBANKS; b = b + 1) begin
            if (ms_gnt[b]) ms_issue_q[b] <= ms_issue_q[b] + 1'b1;
            if (ms_ret[b]) begin
              ms_ret_q[b] <= ms_ret_q[b] + 1'b1;
              if (ms_ded[b]) fs_lost_q <= 1'b1;
              for (entry = 0; entry < MW_DEPTH; entry = entry + 1) begin
                if (ms_hit[b*MW_DEPTH+entry]) mw_found_q[entry] <= 1'b1;
              end
            end
          end
          if (fs_restart) fs_redo_q <= 1'b1;
          if (fs_read_end && (fs_redo_q || fs_restart)) begin
            for (b = 0; b < BANKS; b = b + 1) begin
              fs_issue_q[b] <= {DEPTH_W{1'b0}};
              fs_ret_q[b]   <= {DEPTH_W{1'b0}};
            end
            fs_redo_q  <= 1'b0;
            fs_lost_q  <= 1'b0;
            fs_sweep_q <= 1'b0;
            fs_first_q <= 1'b1;
            fs_occ_q   <= {VAL_DATA_W{1'b0}};
          end else if (fs_read_end && ((fs_kind_q != FX_MAP) || ms_end)) begin
            fs_q <= (fs_kind_q == FX_MAP) ? FS_MAP_WRITE : FS_WRITE;
          end
          for (b = 0; b < BANKS; b = b + 1) begin
            if (fs_ret[b]) begin
              case (fs_kind_q)
                FX_PI: begin
                  if (ret_gone[b]) fs_lost_q <= 1'b1;
                  fs_prio_q <= ret_used[b] ? ret_meta_b[b][SH_PRIO_LSB+:PRIO_W] : {PRIO_W{1'b0}};
                end
                FX_PB: begin
                  if (ret_gone[b]) fs_lost_q <= 1'b1;
                  if (ret_used[b] && occ_of(ret_meta_b[b], fs_row[0])) begin
                    if (fs_first_q) fs_high_q <= ret_meta_b[b][SH_PRIO_LSB+:PRIO_W];
                    fs_first_q <= 1'b0;
                    fs_low_q   <= ret_meta_b[b][SH_PRIO_LSB+:PRIO_W];
                  end
                end
                FX_OCC: begin
                  // The word under rebuild decides whether such a position
                  // is free, so its bits are taken from the rule ID map
                  if (ret_gone[b]) fs_sweep_q <= 1'b1;
                  fs_occ_q[ret_slot_b[b]] <= ret_used[b] & occ_of(ret_meta_b[b], fs_row[0]);
                end
                default: begin
                end
              endcase
            end
          end
        end
        FS_WRITE: begin
          if (!fs_lost_q && !fs_sweep_q && !fs_drop_q && !fs_eng_wr) begin
            if (fs_kind_q == FX_PB) begin
              pb_fx_en   <= 1'b1;
              pb_fx_row  <= fs_idx_q[ROW_W-1:0];
              pb_fx_high <= fs_high_q;
              pb_fx_low  <= fs_low_q;
            end else if (fs_kind_q == FX_OCC) begin
              occ_fx_en   <= 1'b1;
              occ_fx_word <= fs_idx_q[OCC_WORD_W-1:0];
              occ_fx_data <= fs_occ_q;
            end
          end
          if (fs_kind_q == FX_PB) pb_pend_q[fs_idx_q[ROW_W-1:0]] <= 1'b0;
          if (fs_kind_q == FX_OCC) occ_pend_q[fs_idx_q[OCC_WORD_W-1:0]] <= 1'b0;
          fs_q <= FS_IDLE;
        end
        default: begin
          if (fs_lost_q || !mw_sel_any) fs_q <= FS_IDLE;
        end
      endcase

      // Wait marks and sweep marks
      pb_wait_q  <= pb_wait_q & ~pb_wake & (pb_ded | pb_unk);
      occ_wait_q <= occ_wait_q & ~occ_wake & occ_ded;
      occ_swp_q  <= occ_swp_q & occ_ded;
      if (fs_q != FS_IDLE) begin
        if ((fs_kind_q == FX_PB) && pb_wake[fs_idx_q[ROW_W-1:0]]) fs_woke_q <= 1'b1;
        if ((fs_kind_q == FX_PI) && occ_fx_en) fs_woke_q <= 1'b1;
      end
      if ((fs_q == FS_WRITE) && (fs_kind_q == FX_PB) && fs_lost_q && !fs_drop_q && !fs_eng_wr &&
          !fs_woke_q && !pb_wake[fs_idx_q[ROW_W-1:0]])
        pb_wait_q[fs_idx_q[ROW_W-1:0]] <= 1'b1;
      if ((fs_q == FS_WRITE) && (fs_kind_q == FX_OCC) && fs_sweep_q)
        occ_swp_q[fs_idx_q[OCC_WORD_W-1:0]] <= 1'b1;

      // Sweep
      sw_s1_q <= sw_map_req & sw_map_gnt;
      sw_s2_q <= sw_s1_q;
      if ((sw_q != SW_IDLE) && occ_wake[sw_word_q]) sw_woke_q <= 1'b1;
      if (sw_eng_wr) begin
        sw_mask_q[sw_eng_bit]  <= 1'b1;
        sw_value_q[sw_eng_bit] <= ue_sh_occ_wr_value;
      end
      case (sw_q)
        SW_IDLE: begin
          if (sw_pick_any && mt_active) begin
            sw_word_q  <= sw_pick;
            sw_issue_q <= {(RID_W + 1) {1'b0}};
            sw_ret_q   <= {(RID_W + 1) {1'b0}};
            sw_bad_q   <= 1'b0;
            sw_woke_q  <= 1'b0;
            sw_bits_q  <= {VAL_DATA_W{1'b0}};
            sw_mask_q  <= {VAL_DATA_W{1'b0}};
            sw_value_q <= {VAL_DATA_W{1'b0}};
            sw_q       <= SW_READ;
          end
        end
        SW_READ: begin
          if (sw_map_req && sw_map_gnt) sw_issue_q <= sw_issue_q + 1'b1;
          if (sw_ret) begin
            sw_ret_q <= sw_ret_q + 1'b1;
            if (map_sw_ded) sw_bad_q <= 1'b1;
          end
          if (sw_hit) sw_bits_q[sw_hit_bit] <= 1'b1;
          // A damaged map entry leaves the word waiting, still damaged
          if (sw_ret_q == RID_END) begin
            if (sw_bad_q) begin
              occ_swp_q[sw_word_q] <= 1'b0;
              occ_wait_q[sw_word_q] <= ~sw_woke_q & ~occ_wake[sw_word_q];
              sw_q <= SW_IDLE;
            end else begin
              sw_q <= SW_WRITE;
            end
          end
        end
        SW_WRITE: begin
          sw_settle_q <= 1'b0;
          if (sw_wr) begin
            occ_fx_en   <= 1'b1;
            occ_fx_word <= sw_word_q;
            occ_fx_data <= sw_data;
            sw_q        <= SW_SETTLE;
          end
        end
        default: begin
          // The written word reads whole two cycles on
          sw_settle_q <= 1'b1;
          if (sw_settle_q) sw_q <= SW_IDLE;
        end
      endcase

      // Map list: a lost record ends the scan of every entry with the entry
      // still damaged, and the entry is listed again by a later read
      mw_v_q <= (mw_v_q & ~mw_drop & ~mw_done) | mw_add;
      if (mw_start) mw_run_q <= mw_v_q & ~mw_drop;
      else mw_run_q <= mw_run_q & ~mw_drop & ~mw_done;

      // Engine writes that make a rebuild unnecessary
      if (fs_q != FS_IDLE) begin
        if ((fs_kind_q == FX_PI) && ue_sh_pi_wr_en && (ue_sh_pi_wr_pos == fs_idx_q[POS_W-1:0]))
          fs_drop_q <= 1'b1;
        if ((fs_kind_q == FX_PB) && ue_sh_pb_wr_en && (ue_sh_pb_wr_row == fs_idx_q[ROW_W-1:0]))
          fs_drop_q <= 1'b1;
      end
    end
  end

endmodule
