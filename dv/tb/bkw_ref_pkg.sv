// Fields of every width go through one 1024-bit compare, and helpers take whole
// structs to read a few fields, so width and unused-bit warnings are off here.
// The helper classes share the package file.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package bkw_ref_pkg;
  import bkw_pkg::BKW_CFG, bkw_pkg::VaW, bkw_pkg::WinLsb, bkw_pkg::BtbSetW, bkw_pkg::BtbWayW,
      bkw_pkg::BtbTagW, bkw_pkg::L2SetW,
      bkw_pkg::BtbShortW, bkw_pkg::BtbLongW, bkw_pkg::BimLanes, bkw_pkg::BimLaneW, bkw_pkg::BimRows,
      bkw_pkg::BimIdxW, bkw_pkg::TageRows, bkw_pkg::TageIdxW, bkw_pkg::TageTagMaxW,
      bkw_pkg::TageCtrW, bkw_pkg::TageProvW, bkw_pkg::ScIdxW, bkw_pkg::ScCtrW, bkw_pkg::ScRowW,
      bkw_pkg::ScBiasIdxW, bkw_pkg::NumScTables, bkw_pkg::ScSumW, bkw_pkg::IndIdxW,
      bkw_pkg::IndTagW, bkw_pkg::IndRegionW, bkw_pkg::IndProvW, bkw_pkg::IndTgtW,
      bkw_pkg::IndRegionValW, bkw_pkg::IndCtrW, bkw_pkg::RasIdxW, bkw_pkg::RasSpecIdxW,
      bkw_pkg::NumFolds, bkw_pkg::L2BankW, bkw_pkg::NumGroups, bkw_pkg::br_type_e,
      bkw_pkg::taken_slot_e, bkw_pkg::table_grp_e, bkw_pkg::bkw_fetch_t, bkw_pkg::bkw_resolve_t,
      bkw_pkg::bkw_commit_t, bkw_pkg::bkw_maint_req_t, bkw_pkg::bkw_slot_t, bkw_pkg::bkw_block_t,
      bkw_pkg::bkw_tage_slot_meta_t, bkw_pkg::bkw_tage_meta_t, bkw_pkg::bkw_sc_slot_meta_t,
      bkw_pkg::bkw_sc_meta_t, bkw_pkg::bkw_ind_meta_t, bkw_pkg::bkw_meta_t, bkw_pkg::bkw_folds_t,
      bkw_pkg::bkw_ras_ckpt_t, bkw_pkg::bkw_spec_t, bkw_pkg::bkw_spec_op_t,
      bkw_pkg::bkw_extra_outcome_t, bkw_pkg::bkw_outcome_t, bkw_pkg::bkw_ftq_entry_t,
      bkw_pkg::bkw_btb_entry_t, bkw_pkg::bkw_btb_wr_t, bkw_pkg::bkw_l2_entry_t,
      bkw_pkg::bkw_vic_rd_t, bkw_pkg::bkw_l2_victim_t, bkw_pkg::bkw_l2_wr_t,
      bkw_pkg::bkw_l2_rd_t, bkw_pkg::bkw_bim_wr_t,
      bkw_pkg::bkw_tage_entry_t, bkw_pkg::bkw_tage_wr_t, bkw_pkg::bkw_sc_lane_wr_t,
      bkw_pkg::bkw_imli_wr_t, bkw_pkg::bkw_ind_base_t, bkw_pkg::bkw_ind_entry_t,
      bkw_pkg::bkw_ind_wr_t, bkw_pkg::bkw_ind_req_t, bkw_pkg::bkw_ras_train_t,
      bkw_pkg::bkw_rd_req_t, bkw_pkg::bkw_ftq_wr_t, bkw_pkg::bkw_btb_resp_t,
      bkw_pkg::bkw_redirect_t, bkw_pkg::bkw_sweep_t, bkw_pkg::vaddr_t, bkw_pkg::off_t,
      bkw_pkg::ghist_ptr_t, bkw_pkg::path_t, bkw_pkg::imli_t, bkw_pkg::imli_vec_t,
      bkw_pkg::sc_sum_t, bkw_pkg::priv_t, bkw_pkg::asid_hash_t, bkw_pkg::window_t,
      bkw_pkg::bkw_bim_row_t, bkw_pkg::bkw_leave_t, bkw_pkg::tage_use_alt_t, bkw_pkg::BR_NONE,
      bkw_pkg::BR_COND, bkw_pkg::BR_JUMP, bkw_pkg::BR_CALL, bkw_pkg::BR_RET, bkw_pkg::BR_IND,
      bkw_pkg::BR_INDCALL, bkw_pkg::SLOT_NONE, bkw_pkg::SLOT_0, bkw_pkg::SLOT_1,
      bkw_pkg::MAINT_FLUSH_ALL, bkw_pkg::MAINT_FLUSH_ASID, bkw_pkg::GRP_BTB, bkw_pkg::GRP_BIM,
      bkw_pkg::GRP_TAGE, bkw_pkg::GRP_SC, bkw_pkg::GRP_IND, bkw_pkg::GRP_RAS, bkw_pkg::GRP_L2,
      bkw_pkg::bkw_sc_wr_t, bkw_pkg::bkw_final_branch_t;
  import bkw_ref_rules_pkg::*;

  // TRACE RECORD
  // One record per committed control-flow instruction, in program order. The
  // target is the next PC when taken and is ignored otherwise. insns counts the
  // instructions retired since the previous record, this one included, so the
  // sum over a trace is its instruction count.
  typedef struct {
    vaddr_t      pc;
    bit          rvc;
    br_type_e    br_type;
    bit          taken;
    vaddr_t      target;
    int unsigned insns;
  } bkw_trace_rec_t;

  typedef struct {
    longint unsigned misp;      // conditional-branch mispredictions
    longint unsigned insns;
    longint unsigned blocks;
    longint unsigned ret_misp;  // returns
    longint unsigned ind_misp;  // indirect jumps and calls
  } bkw_accuracy_t;

  function automatic real mpki(bkw_accuracy_t result);
    if (result.insns == 0) return 0.0;
    return 1000.0 * real'(result.misp) / real'(result.insns);
  endfunction

  function automatic real per_kilo(longint unsigned count, longint unsigned insns);
    if (insns == 0) return 0.0;
    return 1000.0 * real'(count) / real'(insns);
  endfunction

  typedef bkw_btb_entry_t [BKW_CFG.btb_ways-1:0] btb_set_t;

  localparam int unsigned TageTables = BKW_CFG.tage_tables;
  localparam int FirstWrite = 2;  // cycles from a record's acceptance to its first write
  localparam int VictimRecords = 6;  // queued records that the rule stage searches for victims
  typedef bkw_tage_entry_t [1:0] tage_row_t;  // one lane per slot
  typedef bkw_tage_wr_t [TageTables-1:0] tage_writes_t;

  // Early read as the block saw the tables
  typedef struct {
    bkw_rd_req_t  rd;
    btb_set_t     btb;
    bkw_bim_row_t bim;
    bit           btb_swept;
    bit           bim_swept;
    bit           fired_in_bim_sweep;  // S0 fired the block while the bimodal group was swept
    bit           bim_only;    // bim_rd alone, while the BTB group alone was swept
    longint       cycle;
    bit           late;        // late_rd seen for the block
    longint       late_cycle;  // -1 reads the tagged tables as they are now
    bit           late_swept;
    bit           sc_read;     // the corrector was read, not swept
    int           sc_thr;      // threshold in the cycle S1 fired
    // Target predictors
    longint       s1_cycle;    // S1 fired the block, -1 before
    longint       op_cycle;    // the stage that settled the block's operation applied it
    longint       s1_redirect_cycle;  // s1_redirect for the block, -1 without
    bit           ind_read;    // base and tagged indirect tables read with the early tables
    bit           ind_rd_seen;
    bkw_ind_req_t ind_req;
    bit           s0_ras_known;
    vaddr_t       s0_ras_addr;  // return address S0 showed in the cycle it fired
    bit           l2_read;      // l2_rd with the early read
    l2_ways_t     l2_ways;      // the L2 set as the read saw it
    bit           l2_swept;     // a BTB or L2 sweep voided the L2 ways in S1
  } read_snap_t;

  typedef struct {
    bit           valid;
    bkw_btb_wr_t  btb;
    bkw_bim_wr_t  bim;
    tage_writes_t tage;
  } record_t;

  typedef struct {
    bkw_btb_wr_t wr;
    logic [3:0]  blind;     // ways that training could not see
    logic [3:0]  vic_known; // replaced ways whose victim an older queued record gives
    longint      cycle;
    int unsigned ftq_idx;
    vaddr_t      start_pc;
  } exp_btb_t;

  typedef struct {
    bkw_bim_wr_t wr;
    bit          blind;     // the block read no bimodal row
    longint      cycle;
    int unsigned ftq_idx;
    vaddr_t      start_pc;
  } exp_bim_t;

  // Aged lanes carry a counter and tag that training cannot know, so only their
  // useful bit is compared.
  typedef struct {
    bkw_tage_wr_t wr;
    logic [1:0]   aged;
    logic [3:0]   blind;     // write lanes that training could not see
    longint       cycle;
    int unsigned  ftq_idx;
    vaddr_t       start_pc;
  } exp_tage_t;

  typedef struct {
    longint    cycle;
    int        table_idx;
    int        row;
    tage_row_t old;
  } tage_undo_t;

  // Corrector counter or outcome-history bit before a write
  typedef struct {
    longint cycle;
    int     table_idx;  // NumScTables for the outcome history
    int     lane;
    int     idx;
    logic [ScCtrW-1:0] old;
  } sc_undo_t;

  localparam int ScThrInit = 12;
  localparam int ScThrMin = 6;
  localparam int ScThrMax = 31;
  localparam int ScCtrMax = (1 << (ScCtrW - 1)) - 1;
  localparam int ScImliFirst = BKW_CFG.sc_tables + 1;  // IMLI-SIC, then IMLI-OH
  localparam int OhTable = NumScTables;  // outcome history in the undo records

  // TAGE training state, advanced in training order
  typedef struct {
    tage_use_alt_t use_alt;
    logic [15:0]   lfsr;
    logic [1:0]    failures;
    logic [5:0]    credit;
    logic [2:0]    attempts;    // allocation attempts, for the throttle
  } tage_state_t;

  // Allocation LFSR seeds, the rule's own first. The others only measure how much the
  // allocation choice moves the baseline.
  localparam logic [15:0] AllocSeeds[8] = '{
      16'h0001, 16'h1eef, 16'h3dde, 16'h5ccd, 16'h7bbc, 16'h9aab, 16'hb99a, 16'hd889
  };

  localparam tage_state_t TageStateInit = '{
      use_alt: '0,
      lfsr: 16'h0001,
      failures: '0,
      credit: 6'd32,
      attempts: '0
  };

  // Writes of a table from cycle patch_from[group] on replace the saved values
  typedef struct {
    bkw_ftq_entry_t  entry;
    longint          alloc_cycle;
    longint unsigned commit_seq;
    longint          patch_from[3];
    bit              bim_unread;  // predicted while the bimodal group was swept
    logic [1:0]      queued_dir;  // slot directions with every queued write applied
    logic [15:0]     queued_offs;  // offsets that the BTB holds for the block, likewise
    bit              unknown_misp;  // redirected at a branch no main-BTB way gave the block
  } ftq_slot_t;

  // Why the unit mispredicted a conditional branch that the immediate-training model got right
  typedef enum int {
    CAUSE_DELAY,       // right with the writes of every older entry applied
    CAUSE_QUEUED,      // right with the writes queued at the FTQ write applied
    CAUSE_BTB_WAY,     // the BTB lost the branch to a fill of another branch
    CAUSE_ALLOCATION,  // another provider table than the model's
    CAUSE_WRITE_RULE,  // the model's provider entry with another counter
    CAUSE_SWEEP,       // read before the post-reset sweep ended
    CAUSE_OTHER
  } misp_cause_e;

  localparam int NumCauses = 7;
  localparam string CauseNames[NumCauses] = '{
      "delay", "queued", "btb_way", "allocation", "write_rule", "sweep", "other"
  };

  // Direction of a conditional slot from the tables as they stand
  typedef struct {
    bit dir;
    int provider;
    logic [TageCtrW-1:0] ctr;
  } repredict_t;

  // Table write as it landed
  typedef struct {
    longint       cycle;
    table_grp_e   group;
    int           table_idx;
    bkw_btb_wr_t  btb;
    bkw_bim_wr_t  bim;
    bkw_tage_wr_t tage;
  } landed_t;

  // HELPERS
  // Returns and indirect jumps and calls take their target from a register
  function automatic bit has_register_target(br_type_e t);
    return t == BR_IND || t == BR_INDCALL || t == BR_RET;
  endfunction

  function automatic longint halfword_disp(vaddr_t from, vaddr_t to);
    logic signed [VaW-1:0] diff;
    longint disp;
    diff = $signed(to - from);
    disp = diff;
    return disp >>> 1;
  endfunction

  function automatic bit fits_short(vaddr_t br_pc, vaddr_t target);
    longint disp = halfword_disp(br_pc, target);
    return disp >= -2048 && disp <= 2047;
  endfunction

  function automatic bit fits_long_range(vaddr_t br_pc, vaddr_t target);
    longint disp = halfword_disp(br_pc, target);
    return disp >= -(longint'(1) << 19) && disp <= (longint'(1) << 19) - 1;
  endfunction

  // A far register target keeps its low bits, so these types always fit a long way
  function automatic bit fits_way(br_type_e t, vaddr_t br_pc, vaddr_t target, int unsigned way);
    if (way < 2) return fits_short(br_pc, target);
    return has_register_target(t) || fits_long_range(br_pc, target);
  endfunction

  function automatic vaddr_t rebuild_target(vaddr_t br_pc, logic [BtbLongW-1:0] field,
                                            bit long_way);
    logic [BtbLongW-1:0] disp;
    vaddr_t ext;
    disp = field - br_pc[BtbLongW:1];
    if (long_way) ext = {{(VaW - BtbLongW) {disp[BtbLongW-1]}}, disp};
    else ext = {{(VaW - BtbShortW) {disp[BtbShortW-1]}}, disp[BtbShortW-1:0]};
    return br_pc + (ext << 1);
  endfunction

  function automatic logic [BtbLongW-1:0] target_field(vaddr_t target, bit long_way);
    if (long_way) return target[BtbLongW:1];
    return BtbLongW'(target[BtbShortW:1]);
  endfunction

  function automatic bit bim_dir(bkw_bim_row_t row, off_t off);
    return row[off[3:2]][off[1:0]];
  endfunction

  function automatic bkw_bim_row_t bim_row_init();
    bkw_bim_row_t row;
    for (int lane = 0; lane < BimLanes; lane++) row[lane] = BimLaneInit;
    return row;
  endfunction

  function automatic bit btb_entry_valid(bkw_btb_entry_t entry);
    return entry.br_type != BR_NONE;
  endfunction

  function automatic bit backward(vaddr_t br_pc, vaddr_t target);
    return target < br_pc;
  endfunction

  // BTB LOOKUP
  function automatic bkw_btb_resp_t btb_lookup(vaddr_t pc, priv_t priv, asid_hash_t hash,
                                               btb_set_t set, bit swept);
    return s1_candidates(pc, priv, hash, set, !swept, '0, 1'b0);
  endfunction

  // BLOCK FORMATION
  function automatic void form_block(vaddr_t pc, priv_t priv, asid_hash_t hash, bkw_btb_resp_t resp,
                                     bkw_bim_row_t row, output bkw_block_t block,
                                     output bkw_spec_op_t op);
    bit cond_dir[2];
    for (int i = 0; i < 2; i++) cond_dir[i] = bim_dir(row, resp.slot[i].off);
    form_block_dirs(pc, priv, hash, resp, cond_dir, block, op);
  endfunction

  // Same as form_block with the directions of conditional slots given
  function automatic void form_block_dirs(vaddr_t pc, priv_t priv, asid_hash_t hash,
                                          bkw_btb_resp_t resp, bit cond_dir[2],
                                          output bkw_block_t block, output bkw_spec_op_t op);
    bit dir[2];
    int taken_idx;
    block = '0;
    op = '0;
    block.start_pc = pc;
    block.priv = priv;
    block.asid_hash = hash;
    block.slot = resp.slot;

    taken_idx = -1;
    for (int i = 0; i < 2; i++) begin
      dir[i] = resp.slot[i].br_type != BR_COND || cond_dir[i];
      if (taken_idx < 0 && resp.slot[i].valid && dir[i]) taken_idx = i;
    end

    if (taken_idx >= 0) begin
      block.taken = 1'b1;
      block.taken_slot = taken_idx[0];
      block.end_off = resp.slot[taken_idx].off;
      block.target = resp.slot[taken_idx].target;
    end else if (resp.cut) begin
      block.cut = 1'b1;
      block.end_off = resp.slot[1].off;
      block.target = after_insn(slot_pc(pc, resp.slot[1].off), resp.slot[1].rvc);
    end else begin
      block.end_off = '1;
      block.target  = next_window(pc);
    end

    // Speculative-state operation
    op.valid = 1'b1;
    for (int i = 0; i < 2; i++) begin
      bkw_slot_t slot = resp.slot[i];
      bit back = backward(slot_pc(pc, slot.off), slot.target);
      if (slot.valid && slot.br_type == BR_COND && slot.off <= block.end_off && !dir[i] && back)
        op.imli_clear = 1'b1;
    end
    if (taken_idx >= 0) begin
      bkw_slot_t slot = resp.slot[taken_idx];
      op.taken = 1'b1;
      op.br_pc = slot_pc(pc, slot.off);
      op.target = slot.target;
      op.call = is_call(slot.br_type);
      op.ret = slot.br_type == BR_RET;
      op.ret_addr = after_insn(op.br_pc, slot.rvc);
      op.imli_inc = slot.br_type == BR_COND && backward(op.br_pc, slot.target);
    end
  endfunction

  function automatic taken_slot_e fetch_slot(bkw_block_t block);
    if (!block.taken) return SLOT_NONE;
    return block.taken_slot ? SLOT_1 : SLOT_0;
  endfunction

  // Branch at or before the end, or before the offset of a trap
  function automatic bit trained_off(bkw_ftq_entry_t entry, off_t off);
    if (entry.outcome.trap) return off < entry.block.end_off;
    return off <= entry.block.end_off;
  endfunction

  function automatic logic [1:0] cond_slots(bkw_block_t block);
    logic [1:0] mask;
    for (int i = 0; i < 2; i++) mask[i] = block.slot[i].valid && block.slot[i].br_type == BR_COND;
    return mask;
  endfunction

  // TAGE HASHES AND COUNTERS
  // Table numbers run from 1 to 8 as in the provider fields, arrays are indexed from 0
  function automatic logic [TageTagMaxW-1:0] tage_tag_mask(int number);
    return TageTagMaxW'((1 << BKW_CFG.tage_tag_bits[number-1]) - 1);
  endfunction

  function automatic logic [TageIdxW-1:0] tage_index(vaddr_t pc, bkw_folds_t folds, path_t path,
                                                     int number);
    logic [2*TageIdxW-1:0] twice = {path[TageIdxW-1:0], path[TageIdxW-1:0]};
    logic [  TageIdxW-1:0] rotated = TageIdxW'(twice >> (TageIdxW - number));
    return pc[14:5] ^ pc[24:15] ^ folds.tage_idx[number-1] ^ rotated;
  endfunction

  function automatic logic [TageTagMaxW-1:0] tage_tag(vaddr_t pc, bkw_folds_t folds, int number);
    logic [TageTagMaxW-1:0] full;
    full = pc[24:15] ^ pc[38:29] ^ folds.tage_tag0[number-1] ^ (folds.tage_tag1[number-1] << 1);
    return full & tage_tag_mask(number);
  endfunction

  function automatic bit tage_taken(logic [TageCtrW-1:0] ctr);
    return !ctr[TageCtrW-1];
  endfunction

  function automatic bit tage_weak(logic [TageCtrW-1:0] ctr);
    return ctr == '1 || ctr == '0;
  endfunction

  function automatic logic [TageCtrW-1:0] tage_ctr_step(logic [TageCtrW-1:0] ctr, bit taken);
    if (taken && ctr != {1'b0, {(TageCtrW - 1) {1'b1}}}) return ctr + 1'b1;
    if (!taken && ctr != {1'b1, {(TageCtrW - 1) {1'b0}}}) return ctr - 1'b1;
    return ctr;
  endfunction

  // Fibonacci form of x^16 + x^14 + x^13 + x^11 + 1, term x^k at bit k-1, shifting
  // left. The bit shifted in is the step's output.
  function automatic logic [15:0] lfsr_step(logic [15:0] state, output bit out);
    out = state[15] ^ state[13] ^ state[12] ^ state[10];
    return {state[14:0], out};
  endfunction

  function automatic logic [TageTagMaxW-1:0] tage_tag_high(logic [TageTagMaxW-1:0] tag, int number);
    return (tag & tage_tag_mask(number)) >> 4;
  endfunction

  // Provider, alternate and direction of one conditional slot from its lane in every table
  function automatic bkw_tage_slot_meta_t tage_slot_predict(
      bkw_tage_entry_t [TageTables-1:0] lanes, logic [TageTables-1:0][TageTagMaxW-1:0] tags,
      bit base_dir, tage_use_alt_t use_alt);
    bkw_tage_slot_meta_t meta = '0;
    bit provider_dir;
    bit alt_dir;

    for (int t = 0; t < TageTables; t++) begin
      meta.hit[t] = (lanes[t].tag & tage_tag_mask(t + 1)) == tags[t];
      meta.useful[t] = lanes[t].useful;
    end
    for (int t = TageTables - 1; t >= 0; t--)
    if (meta.hit[t]) begin
      if (meta.provider == 0) meta.provider = TageProvW'(t + 1);
      else if (meta.alt == 0) meta.alt = TageProvW'(t + 1);
    end

    if (meta.provider != 0) meta.provider_ctr = lanes[meta.provider-1].ctr;
    if (meta.alt != 0) meta.alt_ctr = lanes[meta.alt-1].ctr;
    provider_dir = meta.provider != 0 ? tage_taken(meta.provider_ctr) : base_dir;
    alt_dir = meta.alt != 0 ? tage_taken(meta.alt_ctr) : base_dir;

    meta.alt_used = meta.provider != 0 && tage_weak(meta.provider_ctr) &&
        !meta.useful[meta.provider-1] && use_alt >= 0;
    meta.tage_taken = meta.alt_used ? alt_dir : provider_dir;
    return meta;
  endfunction

  localparam int unsigned MaxHist = 640;  // longest folded history

  // TARGET PREDICTOR STORAGE
  localparam int unsigned IndTables = BKW_CFG.ind_tables;
  localparam int unsigned IndEntries = BKW_CFG.ind_entries;
  localparam int unsigned IndRegions = BKW_CFG.ind_region_entries;
  localparam int unsigned RasSpecEntries = BKW_CFG.ras_spec_entries;
  localparam int unsigned RasEntries = BKW_CFG.ras_entries;

  typedef logic [IndRegionValW-1:0] ind_region_t;
  typedef logic [RasSpecIdxW-1:0] ras_spec_idx_t;

  typedef struct packed {
    vaddr_t        addr;
    ras_spec_idx_t link;
    ras_spec_idx_t depth;  // depth after the push
  } ras_spec_entry_t;

  typedef enum int {
    KIND_BASE,
    KIND_TAGGED,
    KIND_REGION,
    KIND_POINTER,
    KIND_COMMITTED,
    KIND_OLDEST
  } tgt_kind_e;

  // Value before a write, so that a read of an earlier cycle can be replayed
  typedef struct {
    longint      cycle;
    tgt_kind_e   kind;
    int          table_idx;
    int          idx;
    logic [63:0] old;
  } tgt_undo_t;

  // Indirect tables, committed return stack and oldest pointer are kept as the design holds
  // them. The speculative return-stack area is written along the predicted path only, because
  // an entry that a squashed push wrote is never live for a state that survives.
  class bkw_ref_targets;
    bkw_ind_base_t         base      [IndEntries];
    bkw_ind_entry_t        tagged_table [IndTables] [IndEntries];
    ind_region_t           region    [IndRegions];
    logic [IndRegionW-1:0] pointer;
    ras_spec_entry_t       spec      [RasSpecEntries];
    vaddr_t                committed [RasEntries];
    ras_spec_idx_t         oldest;
    tgt_undo_t             undo      [$];  // oldest first

    function new();
      reset();
    endfunction

    function void reset();
      clear_ind(-1);
      foreach (spec[i]) spec[i] = '0;
      foreach (committed[i]) committed[i] = '0;
      oldest = '0;
      undo.delete();
    endfunction

    // A negative cycle keeps no undo record
    function void note(longint cycle, tgt_kind_e kind, int table_idx, int idx, logic [63:0] old,
                       logic [63:0] value);
      if (cycle >= 0 && old != value)
        undo.push_back('{cycle: cycle, kind: kind, table_idx: table_idx, idx: idx, old: old});
    endfunction

    // Value as a read at the start of cycle since saw it
    function logic [63:0] value_at(tgt_kind_e kind, int table_idx, int idx, logic [63:0] now,
                                   longint since);
      if (since >= 0)
        foreach (undo[i])
        if (undo[i].cycle >= since && undo[i].kind == kind && undo[i].table_idx == table_idx &&
            undo[i].idx == idx)
          return undo[i].old;
      return now;
    endfunction

    function void prune(longint oldest_cycle);
      while (undo.size() > 0 && undo[0].cycle < oldest_cycle) void'(undo.pop_front());
    endfunction

    // INDIRECT TABLES
    function void write_base(int idx, bkw_ind_base_t value, longint cycle);
      note(cycle, KIND_BASE, 0, idx, base[idx], value);
      base[idx] = value;
    endfunction

    function void write_tagged(int table_idx, int idx, bkw_ind_entry_t value, longint cycle);
      note(cycle, KIND_TAGGED, table_idx, idx, tagged_table[table_idx][idx], value);
      tagged_table[table_idx][idx] = value;
    endfunction

    function void write_region(int idx, ind_region_t value, longint cycle);
      note(cycle, KIND_REGION, 0, idx, region[idx], value);
      region[idx] = value;
    endfunction

    function void write_pointer(logic [IndRegionW-1:0] value, longint cycle);
      note(cycle, KIND_POINTER, 0, 0, pointer, value);
      pointer = value;
    endfunction

    function void clear_ind(longint cycle);
      foreach (base[i]) write_base(i, '0, cycle);
      foreach (tagged_table[t, i]) write_tagged(t, i, '0, cycle);
      foreach (region[r]) write_region(r, '0, cycle);
      write_pointer('0, cycle);
    endfunction

    function bkw_ind_base_t base_at(int idx, longint since);
      return bkw_ind_base_t'(value_at(KIND_BASE, 0, idx, base[idx], since));
    endfunction

    function bkw_ind_entry_t tagged_at(int table_idx, int idx, longint since);
      return bkw_ind_entry_t'(value_at(KIND_TAGGED, table_idx, idx, tagged_table[table_idx][idx], since));
    endfunction

    function ind_region_t region_at(int idx, longint since);
      return ind_region_t'(value_at(KIND_REGION, 0, idx, region[idx], since));
    endfunction

    function vaddr_t stored_target(logic [IndTgtW-1:0] target, logic [IndRegionW-1:0] ptr,
                                   longint since);
      return {region_at(ptr, since), target, 1'b0};
    endfunction

    // RETURN STACK
    function ras_spec_idx_t oldest_at(longint since);
      return ras_spec_idx_t'(value_at(KIND_OLDEST, 0, 0, oldest, since));
    endfunction

    function vaddr_t committed_at(int idx, longint since);
      return vaddr_t'(value_at(KIND_COMMITTED, 0, idx, committed[idx], since));
    endfunction

    function bit ras_live(ras_spec_idx_t idx, bkw_ras_ckpt_t state, longint since);
      ras_spec_idx_t first = oldest_at(since);
      return ras_spec_idx_t'(idx - first) < ras_spec_idx_t'(state.wr - first);
    endfunction

    function bit ras_usable(bkw_ras_ckpt_t state, longint since);
      return ras_live(state.top, state, since) && spec[state.top].depth == state.depth;
    endfunction

    function vaddr_t ras_addr(bkw_ras_ckpt_t state, longint since);
      if (ras_usable(state, since)) return spec[state.top].addr;
      return committed_at(int'(state.depth[RasIdxW-1:0]), since);
    endfunction

    // Call pushes, return pops the top when usable. A return checks the stack as it was in
    // cycle since.
    function bkw_ras_ckpt_t ras_apply(bkw_ras_ckpt_t state, bkw_spec_op_t op, longint since);
      bkw_ras_ckpt_t next = state;
      if (op.taken && op.call) begin
        spec[state.wr] = '{addr: op.ret_addr, link: state.top, depth: state.depth + 1'b1};
        next.top = state.wr;
        next.wr = state.wr + 1'b1;
        next.depth = state.depth + 1'b1;
      end else if (op.taken && op.ret) begin
        if (ras_usable(state, since)) next.top = spec[state.top].link;
        next.depth = state.depth - 1'b1;
      end
      return next;
    endfunction

    function void ras_train(bkw_ras_train_t wr, longint cycle);
      if (!wr.valid) return;
      note(cycle, KIND_OLDEST, 0, 0, oldest, wr.oldest);
      oldest = wr.oldest;
      if (wr.write) begin
        note(cycle, KIND_COMMITTED, 0, wr.idx, committed[wr.idx], wr.addr);
        committed[wr.idx] = wr.addr;
      end
    endfunction
  endclass

  // SPECULATIVE STATE
  class bkw_ref_hist;
    bit         ring [BKW_CFG.ghist_bits];
    ghist_ptr_t ptr;
    path_t      path;
    imli_t      imli;
    imli_vec_t  imli_vec;
    bkw_ras_ckpt_t ras;
    bkw_ref_targets targets;  // return-stack storage, none for the histories alone

    function new();
      reset();
    endfunction

    function void reset();
      foreach (ring[i]) ring[i] = 1'b0;
      ptr  = '0;
      path = '0;
      imli = '0;
      imli_vec = '0;
      ras  = '0;
    endfunction

    function bit bit_at(int signed pos);
      return ring[(pos%BKW_CFG.ghist_bits+BKW_CFG.ghist_bits)%BKW_CFG.ghist_bits];
    endfunction

    // A return reads the stack as it was in cycle at, -1 for now
    function void apply(bkw_spec_op_t op, longint at = -1);
      if (targets != null) ras = targets.ras_apply(ras, op, at);
      if (op.taken) begin
        logic [1:0] bits = ghist_bits(op.br_pc, op.target);
        ring[ptr] = bits[0];
        ring[ghist_ptr_t'(ptr+1)] = bits[1];
        ptr = ptr + 2;
        path = path_next(path, op.br_pc);
      end
      if (op.imli_clear) imli = '0;
      if (op.imli_inc && imli != '1) imli = imli + 1'b1;
      imli_vec = imli_vec_apply(imli_vec, op);
    endfunction

    // Pointer, path, IMLI counter and j-1 vector come back from the checkpoint. The ring is not
    // restored because every bit above the restored pointer is rewritten before
    // any fold can see it.
    function void restore(bkw_spec_t ckpt);
      ptr  = ckpt.ptr;
      path = ckpt.path;
      imli = ckpt.imli;
      imli_vec = ckpt.imli_vec;
      ras  = ckpt.ras;
    endfunction

    // The closed form XOR of bit(a) << (a mod W) over ages a < L equals the XOR of
    // the W-bit chunks of the age-ordered history
    function int unsigned fold(logic [MaxHist-1:0] history, int unsigned length,
                               int unsigned width);
      logic [MaxHist-1:0] kept = history & ((MaxHist'(1) << length) - 1'b1);
      int unsigned value = 0;
      for (int unsigned lsb = 0; lsb < length; lsb += width)
      value ^= int'(kept >> lsb) & ((1 << width) - 1);
      return value;
    endfunction

    function logic [MaxHist-1:0] by_age();
      logic [MaxHist-1:0] history;
      for (int age = 0; age < MaxHist; age++) history[age] = bit_at(int'(ptr) - 1 - age);
      return history;
    endfunction

    function bkw_folds_t folds();
      bkw_folds_t result = '0;
      logic [MaxHist-1:0] history = by_age();
      for (int t = 0; t < BKW_CFG.tage_tables; t++) begin
        int unsigned length = BKW_CFG.tage_hist_len[t];
        int unsigned tag_width = BKW_CFG.tage_tag_bits[t];
        result.tage_idx[t]  = TageIdxW'(fold(history, length, TageIdxW));
        result.tage_tag0[t] = TageTagMaxW'(fold(history, length, tag_width));
        result.tage_tag1[t] = TageTagMaxW'(fold(history, length, tag_width - 1));
      end
      for (int t = 0; t < BKW_CFG.ind_tables; t++) begin
        int unsigned length = BKW_CFG.ind_hist_len[t];
        result.ind_idx[t]  = IndIdxW'(fold(history, length, IndIdxW));
        result.ind_tag0[t] = IndTagW'(fold(history, length, IndTagW));
        result.ind_tag1[t] = IndTagW'(fold(history, length, IndTagW - 1));
      end
      for (int t = 0; t < BKW_CFG.sc_tables; t++)
      result.sc_idx[t] = ScIdxW'(fold(history, BKW_CFG.sc_hist_len[t], ScIdxW));
      return result;
    endfunction

    function int unsigned hist_length(int unsigned index);
      if (index < BKW_CFG.tage_tables) return BKW_CFG.tage_hist_len[index];
      index -= BKW_CFG.tage_tables;
      if (index < BKW_CFG.ind_tables) return BKW_CFG.ind_hist_len[index];
      index -= BKW_CFG.ind_tables;
      return BKW_CFG.sc_hist_len[index];
    endfunction

    // Bits leaving at an insertion at ptr, [0] with b0 and [1] with b1
    function bkw_leave_t leave();
      bkw_leave_t result = '0;
      for (int unsigned i = 0; i < NumFolds; i++) begin
        int signed length = int'(hist_length(i));
        result[i][0] = bit_at(int'(ptr) - length);
        result[i][1] = bit_at(int'(ptr) - length + 1);
      end
      return result;
    endfunction

    function bkw_spec_t ckpt(bit with_folds = 1'b1);
      bkw_spec_t state = '0;
      state.ptr  = ptr;
      state.path = path;
      state.imli = imli;
      state.imli_vec = imli_vec;
      state.ras  = ras;
      if (with_folds) state.folds = folds();
      return state;
    endfunction
  endclass

  // SHADOW TABLES
  class bkw_ref_tables;
    btb_set_t btb[BKW_CFG.btb_sets];
    bkw_bim_row_t bim[BimRows];
    tage_row_t tage[TageTables][TageRows];
    tage_undo_t tage_undo[$];  // old rows of recent writes, oldest first
    logic [ScCtrW-1:0] sc[NumScTables][2][1 << ScBiasIdxW];  // table, slot lane, entry
    bit oh[BKW_CFG.imli_oh_entries];
    sc_undo_t sc_undo[$];  // old values of recent writes, oldest first

    function new();
      init_btb();
      init_bim();
      init_tage();
      init_sc(-1);
    endfunction

    // CORRECTOR AND OUTCOME HISTORY
    // A sweep clears everything in its first cycle. The old values stay readable
    // for blocks that read before it.
    function void init_sc(longint cycle);
      if (cycle < 0) sc_undo.delete();
      foreach (sc[t, lane, idx]) write_sc(t, lane, idx, '0, cycle);
      foreach (oh[idx]) write_oh(idx, 1'b0, cycle);
    endfunction

    // A negative cycle keeps no undo record
    function void write_sc(int table_idx, int lane, int idx, logic [ScCtrW-1:0] value,
                           longint cycle);
      if (cycle >= 0 && sc[table_idx][lane][idx] != value)
        sc_undo.push_back('{cycle: cycle, table_idx: table_idx, lane: lane, idx: idx,
                          old: sc[table_idx][lane][idx]});
      sc[table_idx][lane][idx] = value;
    endfunction

    function void write_oh(int idx, bit value, longint cycle);
      if (cycle >= 0 && oh[idx] != value)
        sc_undo.push_back('{cycle: cycle, table_idx: OhTable, lane: 0, idx: idx, old: oh[idx]});
      oh[idx] = value;
    endfunction

    // Values as a read at the start of cycle since saw them
    function logic [ScCtrW-1:0] sc_at(int table_idx, int lane, int idx, longint since);
      if (since >= 0)
        foreach (sc_undo[i])
        if (sc_undo[i].cycle >= since && sc_undo[i].table_idx == table_idx &&
            sc_undo[i].lane == lane && sc_undo[i].idx == idx)
          return sc_undo[i].old;
      if (table_idx == OhTable) return ScCtrW'(oh[idx]);
      return sc[table_idx][lane][idx];
    endfunction

    function bit oh_at(int idx, longint since);
      return sc_at(OhTable, 0, idx, since) != 0;
    endfunction

    function void prune_sc(longint oldest);
      while (sc_undo.size() > 0 && sc_undo[0].cycle < oldest) void'(sc_undo.pop_front());
    endfunction

    function void init_tage();
      foreach (tage[t, r]) tage[t][r] = '0;
      tage_undo.delete();
    endfunction

    // A sweep clears every row in its first cycle. The old rows stay readable for blocks
    // whose tagged read came before it.
    function void sweep_tage(longint cycle);
      foreach (tage[t, r])
      if (tage[t][r] != '0) begin
        tage_undo.push_back('{cycle: cycle, table_idx: t, row: r, old: tage[t][r]});
        tage[t][r] = '0;
      end
    endfunction

    // A negative cycle keeps no undo record
    function void write_tage(int table_idx, bkw_tage_wr_t wr, longint cycle);
      tage_row_t old = tage[table_idx][wr.row];
      tage_row_t next = old;
      for (int s = 0; s < 2; s++) begin
        if (wr.lane_en[2*s]) begin
          next[s].ctr = wr.data[s].ctr;
          next[s].useful = wr.data[s].useful;
          next[s].tag[3:0] = wr.data[s].tag[3:0];
        end
        if (wr.lane_en[2*s+1]) next[s].tag[TageTagMaxW-1:4] = wr.data[s].tag[TageTagMaxW-1:4];
      end
      if (cycle >= 0)
        tage_undo.push_back('{cycle: cycle, table_idx: table_idx, row: wr.row, old: old});
      tage[table_idx][wr.row] = next;
    endfunction

    // Row as a read at the start of cycle since saw it
    function tage_row_t tage_row_at(int table_idx, int row, longint since);
      if (since >= 0)
        foreach (tage_undo[i])
        if (tage_undo[i].cycle >= since && tage_undo[i].table_idx == table_idx &&
            tage_undo[i].row == row)
          return tage_undo[i].old;
      return tage[table_idx][row];
    endfunction

    function void prune_tage(longint oldest);
      while (tage_undo.size() > 0 && tage_undo[0].cycle < oldest) void'(tage_undo.pop_front());
    endfunction

    function void init_btb();
      foreach (btb[s]) btb[s] = '0;
    endfunction

    function void flush_btb_asid(asid_hash_t hash);
      foreach (btb[s])
      for (int way = 0; way < BKW_CFG.btb_ways; way++)
      if (btb[s][way].asid_hash == hash) btb[s][way].br_type = BR_NONE;
    endfunction

    function void init_bim();
      foreach (bim[r]) bim[r] = bim_row_init();
    endfunction

    // Pairs of valid ways that hold one branch after a write
    int unsigned btb_duplicates;

    function bit same_branch(bkw_btb_entry_t a, bkw_btb_entry_t b);
      return btb_entry_valid(a) && btb_entry_valid(b) && a.tag == b.tag && a.priv == b.priv &&
          a.asid_hash == b.asid_hash && a.off == b.off;
    endfunction

    // A long way written over a branch whose short way cannot hold the target leaves that way
    // behind, and the higher way shadows it. Every other pair is counted in bad.
    function void write_btb(bkw_btb_wr_t wr, output int unsigned bad);
      bad = 0;
      for (int way = 0; way < BKW_CFG.btb_ways; way++)
      if (wr.way_en[way]) btb[wr.set][way] = wr.entry[way];
      for (int low = 0; low < BKW_CFG.btb_ways; low++)
      for (int high = low + 1; high < BKW_CFG.btb_ways; high++)
      if (same_branch(btb[wr.set][low], btb[wr.set][high])) begin
        btb_duplicates++;
        if (!(low < 2 && high >= 2 && !wr.way_en[low])) bad++;
      end
    endfunction

    // WRITE EFFECT
    function bit btb_way_changes(bkw_btb_wr_t wr, int way);
      bkw_btb_entry_t old = btb[wr.set][way];
      bkw_btb_entry_t next = wr.entry[way];
      if (!btb_entry_valid(old) || !btb_entry_valid(next))
        return btb_entry_valid(old) != btb_entry_valid(next);
      if (way < 2) begin
        old.target  = BtbLongW'(old.target[BtbShortW-1:0]);
        next.target = BtbLongW'(next.target[BtbShortW-1:0]);
      end
      return old != next;
    endfunction

    function logic [3:0] btb_write_changes(bkw_btb_wr_t wr);
      logic [3:0] changed = '0;
      for (int way = 0; way < BKW_CFG.btb_ways; way++)
      changed[way] = wr.way_en[way] && btb_way_changes(wr, way);
      return changed;
    endfunction

    function bit bim_write_changes(bkw_bim_wr_t wr);
      for (int lane = 0; lane < BimLanes; lane++)
      if (wr.lane_en[lane] && wr.data[lane] != bim[wr.row][lane]) return 1'b1;
      return 1'b0;
    endfunction

    function bit tage_write_changes(int table_idx, bkw_tage_wr_t wr);
      tage_row_t old = tage[table_idx][wr.row];
      int number = table_idx + 1;
      for (int s = 0; s < 2; s++) begin
        bkw_tage_entry_t next = wr.data[s];
        bit low = next.ctr != old[s].ctr || next.useful != old[s].useful ||
            next.tag[3:0] != old[s].tag[3:0];
        bit high = tage_tag_high(next.tag, number) != tage_tag_high(old[s].tag, number);
        if ((wr.lane_en[2*s] && low) || (wr.lane_en[2*s+1] && high)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void write_bim(bkw_bim_wr_t wr);
      for (int lane = 0; lane < BimLanes; lane++)
      if (wr.lane_en[lane]) bim[wr.row][lane] = wr.data[lane];
    endfunction

    function read_snap_t snapshot(bkw_rd_req_t rd, bit btb_swept, bit bim_swept);
      read_snap_t snap;
      snap.rd = rd;
      snap.btb = btb[btb_set(rd.pc)];
      snap.bim = bim_swept ? bim_row_init() : bim[bim_row(rd.pc)];
      snap.btb_swept = btb_swept;
      snap.bim_swept = bim_swept;
      snap.fired_in_bim_sweep = bim_swept;
      snap.bim_only = 1'b0;
      snap.cycle = 0;
      snap.late = 1'b0;
      snap.late_cycle = -1;
      snap.late_swept = 1'b0;
      snap.sc_read = 1'b0;
      snap.sc_thr = ScThrInit;
      snap.s1_cycle = -1;
      snap.op_cycle = -1;
      snap.s1_redirect_cycle = -1;
      snap.ind_read = 1'b0;
      snap.ind_rd_seen = 1'b0;
      snap.ind_req = '0;
      snap.s0_ras_known = 1'b0;
      snap.s0_ras_addr = '0;
      snap.l2_read = 1'b0;
      snap.l2_ways = '0;
      snap.l2_swept = 1'b0;
      return snap;
    endfunction
  endclass

  // L2 BTB
  localparam int L2Ways = BKW_CFG.l2_ways;
  localparam int L2Banks = BKW_CFG.l2_banks;
  localparam int L2VictimQueue = BKW_CFG.l2_victim_entries;
  localparam int L2Window = BKW_CFG.l2_window;

  function automatic bkw_l2_entry_t l2_from_btb(bkw_btb_entry_t entry, int way);
    return l2_from_main(entry, way);
  endfunction

  // Victim taken into the queue, with the last cycle by which it must be written
  typedef struct {
    logic [BtbSetW-1:0] main_set;
    bkw_l2_entry_t      entry;
    longint             taken;
    longint             due;
  } l2_victim_t;

  // Own L2 and victim queue. The testbench replays the unit's writes on it, and the baseline
  // writes every victim at once.
  class bkw_ref_l2;
    l2_ways_t l2[BKW_CFG.l2_sets];
    l2_victim_t victims[$];
    int count;  // activity window in blocks
    longint unsigned victims_written;

    function new();
      reset();
    endfunction

    function void reset();
      init();
      victims.delete();
      count = 0;
      victims_written = 0;
    endfunction

    function void init();
      foreach (l2[s]) l2[s] = '0;
    endfunction

    function void flush_asid(asid_hash_t hash);
      foreach (l2[s])
      for (int w = 0; w < L2Ways; w++)
      if (l2[s][w].asid_hash == hash) l2[s][w].br_type = BR_NONE;
    endfunction

    function l2_ways_t read(vaddr_t pc);
      return l2[l2_set_of(pc)];
    endfunction

    function int victim_way(l2_victim_t victim);
      return l2_write_way(l2[l2_set(victim.main_set, victim.entry.tag)], victim.entry);
    endfunction

    function void write(int set, int way, bkw_l2_entry_t entry);
      l2[set][way] = entry;
      victims_written++;
    endfunction

    // Victim written at once, as the baseline does
    function void write_victim(logic [BtbSetW-1:0] main_set, bkw_l2_entry_t entry);
      l2_victim_t victim = '{main_set: main_set, entry: entry, taken: 0, due: 0};
      write(l2_set(main_set, entry.tag), victim_way(victim), entry);
    endfunction
  endclass

  // UNKNOWN-BRANCH CAUSES
  // Where the baseline's branch was when no main-BTB way gave it to its mispredicted block
  typedef enum int {
    UNKNOWN_FIRST,        // first execution in the trace
    UNKNOWN_NEVER_TAKEN,  // executed before, never taken before
    UNKNOWN_UNTRAINED,    // taken before, never written into the main BTB
    UNKNOWN_ALIAS,        // a slot of another type at its offset
    UNKNOWN_L2_DIRECTION,
    UNKNOWN_L2_TARGET,
    UNKNOWN_IN_MAIN,      // a main way held it, the block had no slot for it
    UNKNOWN_WINDOW,       // the L2 held it, the block did not read the L2
    UNKNOWN_SLOT_RULE,    // the L2 held it and was read, the slot rule left it out
    UNKNOWN_EVICTED,      // evicted from the main BTB, not held by the L2
    UNKNOWN_L2_EVICTED,   // its L2 way was taken by a victim of another window
    UNKNOWN_L2_SAME_WINDOW,  // its L2 way was taken by a victim of its own window
    UNKNOWN_OVERWRITTEN,  // its main way was rewritten without a victim
    UNKNOWN_OTHER,
    UNKNOWN_CAUSES
  } unknown_cause_e;

  typedef enum int {
    PLACE_MAIN,
    PLACE_VICTIM,
    PLACE_L2_EVICTED,
    PLACE_L2_SAME_WINDOW,
    PLACE_OVERWRITTEN
  } branch_place_e;

  function automatic string unknown_cause_name(unknown_cause_e cause);
    string name = cause.name();
    return name.substr(8, name.len() - 1).tolower();
  endfunction

  // The baseline follows every branch address through the main BTB and the L2 by way
  class bkw_unknown_census;
    longint unsigned count[UNKNOWN_CAUSES];
    longint unsigned unread;  // counted at blocks without an L2 read
    bit block_read;  // the block being counted read the L2
    bit seen[vaddr_t];
    bit taken_before[vaddr_t];
    branch_place_e place[vaddr_t];
    vaddr_t main_pc[BKW_CFG.btb_sets][BKW_CFG.btb_ways];
    vaddr_t l2_pc[BKW_CFG.l2_sets][L2Ways];

    function new();
      foreach (count[c]) count[c] = 0;
      unread = 0;
      foreach (main_pc[s, w]) main_pc[s][w] = '0;
      foreach (l2_pc[s, w]) l2_pc[s][w] = '0;
    endfunction

    function unknown_cause_e classify(bkw_trace_rec_t rec, bkw_block_t block, int slot_idx,
                                      bit wrong_direction, main_ways_t main_ways,
                                      l2_ways_t l2_ways);
      off_t off = rec.pc[WinLsb-1:1];
      logic [BtbTagW-1:0] tag = btb_tag(rec.pc);
      bit in_main = 1'b0;
      bit in_l2 = 1'b0;

      // Slots that did not know the branch
      if (slot_idx >= 0 && block.slot[slot_idx].br_type != rec.br_type) return UNKNOWN_ALIAS;
      if (slot_idx >= 0) return wrong_direction ? UNKNOWN_L2_DIRECTION : UNKNOWN_L2_TARGET;

      // History of the address
      if (!seen.exists(rec.pc)) return UNKNOWN_FIRST;
      if (!taken_before.exists(rec.pc)) return UNKNOWN_NEVER_TAKEN;

      // Tables as the block read them
      foreach (main_ways[w])
      if (btb_entry_valid(main_ways[w]) && main_ways[w].tag == tag && main_ways[w].off == off)
        in_main = 1'b1;
      foreach (l2_ways[w])
      if (l2_ways[w].br_type != BR_NONE && l2_ways[w].tag == tag && l2_ways[w].off == off)
        in_l2 = 1'b1;
      if (in_main) return UNKNOWN_IN_MAIN;
      if (in_l2) return block_read ? UNKNOWN_SLOT_RULE : UNKNOWN_WINDOW;

      if (!place.exists(rec.pc)) return UNKNOWN_UNTRAINED;
      case (place[rec.pc])
        PLACE_VICTIM: return UNKNOWN_EVICTED;
        PLACE_L2_EVICTED: return UNKNOWN_L2_EVICTED;
        PLACE_L2_SAME_WINDOW: return UNKNOWN_L2_SAME_WINDOW;
        PLACE_OVERWRITTEN: return UNKNOWN_OVERWRITTEN;
        default: return UNKNOWN_OTHER;
      endcase
    endfunction

    function void add(unknown_cause_e cause);
      count[cause]++;
      if (!block_read) unread++;
    endfunction

    function void visit(bkw_trace_rec_t rec);
      seen[rec.pc] = 1'b1;
      if (rec.taken) taken_before[rec.pc] = 1'b1;
    endfunction

    // Called before the L2 takes the victim of main way w, with the L2 as it is then
    function void victim(logic [BtbSetW-1:0] set, int way, bkw_l2_entry_t entry, bkw_ref_l2 l2);
      vaddr_t pc = main_pc[set][way];
      logic [L2SetW-1:0] l2_row = l2_set(set, entry.tag);
      int l2_way = l2_write_way(l2.l2[l2_row], entry);
      vaddr_t resident = l2_pc[l2_row][l2_way];
      if (pc == '0) return;
      if (resident != '0 && resident != pc && place.exists(resident) &&
          place[resident] == PLACE_VICTIM)
        place[resident] = window_base(resident) == window_base(pc) ? PLACE_L2_SAME_WINDOW :
                                                                     PLACE_L2_EVICTED;
      l2_pc[l2_row][l2_way] = pc;
    endfunction

    // Called before the main BTB takes the row write
    function void main_write(vaddr_t start_pc, bkw_btb_wr_t wr);
      for (int w = 0; w < BKW_CFG.btb_ways; w++)
      if (wr.way_en[w]) begin
        vaddr_t previous = main_pc[wr.set][w];
        vaddr_t written = btb_entry_valid(wr.entry[w]) ? slot_pc(start_pc, wr.entry[w].off) : '0;
        if (previous != '0 && previous != written)
          place[previous] = wr.replace[w] ? PLACE_VICTIM : PLACE_OVERWRITTEN;
        main_pc[wr.set][w] = written;
      end
      for (int w = 0; w < BKW_CFG.btb_ways; w++)
      if (main_pc[wr.set][w] != '0) place[main_pc[wr.set][w]] = PLACE_MAIN;
    endfunction
  endclass

  // BTB way as training sees it after queue forwarding
  typedef struct {
    bit valid;
    bit hit;
    off_t off;
    bit known;
    bkw_btb_entry_t entry;
  } way_view_t;

  // Tagged indirect lookup of one block
  typedef struct {
    int             index    [IndTables];
    logic [IndTagW-1:0] tag  [IndTables];
    bkw_ind_entry_t entry    [IndTables];
    bit             hit      [IndTables];
    vaddr_t         target   [IndTables];
    int             provider;  // longest hit, 0 for none
  } ind_lookup_t;

  // REFERENCE MODEL
  class bkw_ref_model;
    bkw_ref_tables tables;
    bkw_ref_hist hist;

    // FTQ mirror, pointers count allocations since reset
    ftq_slot_t ftq[BKW_CFG.ftq_entries];
    longint unsigned alloc_n;
    longint unsigned issue_n;
    longint unsigned commit_n;
    longint unsigned train_n;
    longint train_shown;  // first cycle the entry at the train pointer was offered, -1 before

    // Training queue and writes still to land
    record_t queue[$];
    exp_btb_t btb_expected[$];
    exp_bim_t bim_expected[$];
    exp_tage_t tage_expected[TageTables][$];
    landed_t landed[$];  // every write an untrained block may still take

    // TAGE
    bit tage_on = 1'b0;  // the design has the tagged tables and shows tage_wr
    tage_state_t tage_state;
    tage_use_alt_t use_alt_swept;  // counter that S2 sees in the first cycle of a TAGE sweep
    longint use_alt_swept_cycle = -1;

    // Corrector and IMLI outcome history
    bit sc_on = 1'b0;  // the design has the corrector and shows sc_wr
    bit imli_off = 1'b0;  // IMLI-SIC and IMLI-OH give 0 and are not trained
    int sc_thr;
    int sc_thr_ctr;
    bit rule_valid;  // an entry reaches the rule stage in rule_cycle
    longint rule_cycle;
    bit rule_swept;  // swept in the cycle of acceptance
    bkw_ftq_entry_t rule_entry;
    int rule_idx;
    int unsigned sc_used;
    int unsigned sc_overrides;
    int unsigned sc_trained;
    int unsigned sc_lane_writes;
    int unsigned oh_writes;
    int unsigned sc_thr_moves;
    int unsigned sc_thr_late;  // flags that the threshold after S1 would have changed

    // Pipeline alignment
    read_snap_t inflight[$];
    vaddr_t next_pc;
    bit rd_check_pending;
    vaddr_t rd_check_pc;
    longint rd_check_cycle;
    bkw_redirect_t last_redirect;

    // Sweeps and maintenance
    bit sweep_now[NumGroups];
    longint swept_at[NumGroups];  // last cycle of any sweep of the group
    longint sweep_start[NumGroups];
    longint last_write_cycle;
    longint written_read_cycle;  // early read of the last block written with one
    longint sweep_last[NumGroups];
    bit maint_pending;
    bkw_maint_req_t maint_req;
    longint unsigned maint_mark;
    bit drop_alloc_before_sweep_end = 1'b1;  // maintenance and wake sweeps only

    // MAINTENANCE AND REDUCED MODE STATE
    bkw_sweep_t sweep_seen;
    bit off_now[NumGroups];
    bit closed_now[NumGroups];  // swept or parked in this cycle
    longint closed_at[NumGroups];  // last cycle the group was swept or parked
    bit waking[NumGroups];
    bit maint_sweeping[NumGroups];
    bit maint_sweep_seen;  // the pending operation's sweep has started
    bit maint_mark_due;  // the commit position is taken after this cycle's commits
    longint maint_drained_at;  // first cycle in which the train pointer was at the position
    bit r7_armed;  // BTB writes of entries allocated before a flush by ASID ended are due
    asid_hash_t r7_hash;
    longint r7_sweep_last;  // entries allocated up to this cycle must not fill the hash
    longint r7_until;
    bit kept_way[BKW_CFG.btb_sets][BKW_CFG.btb_ways];  // kept by the last flush by ASID
    int unsigned maint_sweeps;
    int unsigned wake_sweeps;
    int unsigned parkings;
    int unsigned parked_drops;  // queued tagged writes dropped at parking
    int unsigned r7_entries;  // taken entries of the flushed hash trained after the flush
    int unsigned r7_fills_checked;
    int unsigned maint_untrained;  // committed and untrained entries at acceptance
    int unsigned maint_untrained_match;  // of them, of the flushed ASID hash
    int unsigned kept_hits;  // reads that hit a way kept by a flush by ASID
    int unsigned bim_only_reads;
    int unsigned bim_only_writes;  // blocks written with a bimodal read alone

    // Results
    longint cycle;
    int unsigned predictions;
    int unsigned writes;
    int unsigned trains;
    int unsigned redirects;
    int unsigned mismatches;
    int unsigned print_limit = 200;

    // Events seen, for coverage notes
    int unsigned cut_blocks;
    int unsigned taken_slot1;
    int unsigned truncations;
    int unsigned traps;
    int unsigned btb_fills;
    int unsigned btb_replacements;
    bit no_btb_duplicates;  // a duplicate BTB fill counts as a mismatch
    bit allow_unchanged_writes;  // a write that changes nothing is counted only
    int unsigned unchanged_writes;
    int unsigned unseen_writes;  // unchanged, on contents that training could not see
    int unsigned forwarded;
    int unsigned dropped_by_sweep;
    int unsigned tage_reads;
    int unsigned tage_reads_no_cond;  // target 0
    longint unsigned tage_columns;  // lane enables over every tage_wr
    int unsigned tage_writes;
    longint unsigned cond_trained;
    int unsigned tage_allocations;
    int unsigned tage_failures;
    int unsigned tage_aged;
    int unsigned tage_throttled;
    int unsigned alt_used;
    longint unsigned tage_columns_alloc;  // columns of the trained records by cause
    longint unsigned tage_columns_ctr;
    longint unsigned tage_columns_useful;  // useful bit alone
    longint unsigned tage_columns_aging;

    // Target predictors
    bkw_ref_targets targets;
    bit tgt_on = 1'b0;  // the design has both target predictors and shows ras_train
    bit immediate = 1'b0;  // every read sees the tables as they are now
    bit trace_wrong[$];  // per trace record of the last immediate run, mispredicted
    int alloc_variant = 0;  // 1 to 7 seed the allocation LFSR otherwise

    // Branch report: causes of the unit's mispredicts and the model's provider per record
    bit branch_report;
    vaddr_t misp_pc[$];
    misp_cause_e misp_cause[$];
    int misp_provider[$];  // the unit's provider at training, for causes still open
    logic [TageCtrW-1:0] misp_ctr[$];
    int trace_provider[$];
    logic [TageCtrW-1:0] trace_ctr[$];
    bit ind_sweeping;
    bit ind_closed;  // GRP_IND swept or parked in this cycle
    bit s2_redirect_now;  // S2 writes with a prediction that differs from S1's
    bit tgt_rule_valid;
    longint tgt_rule_cycle;
    bit tgt_rule_ind;  // the entry in the rule stage trains the indirect group
    bkw_ftq_entry_t tgt_rule_entry;
    int tgt_rule_idx;
    bit ras_check_pending;
    longint ras_check_cycle;
    bkw_ras_ckpt_t ras_check_state;
    vaddr_t ras_check_pc;
    int unsigned ret_slots;
    int unsigned ret_slots_spec;
    int unsigned ret_slots_late;  // a read after the S2 write would give another address
    int unsigned ras_trains;
    int unsigned ras_writes;
    int unsigned ras_redirects_checked;
    int unsigned ras_s0_checked;
    int unsigned ind_base_reads;
    int unsigned ind_tagged_reads;
    int unsigned ind_trained;
    int unsigned ind_entry_writes;
    int unsigned region_writes;
    int unsigned ind_allocations;
    int unsigned ind_sweeps;
    int unsigned s1_fire_late;  // S1 held a block longer than the cycle-by-cycle view showed

    // L2 BTB
    bkw_ref_l2 l2;
    bit l2_on = 1'b0;  // the design has the L2 and shows its nets
    bit l2_baseline = 1'b1;  // the baseline keeps an L2
    bkw_l2_victim_t l2_vic_now;  // victims offered with this cycle's btb_wr
    logic [3:0] vic_lost_now;
    bit vic_checked_now;  // this cycle's btb_wr accounted for the victim nets
    bit trig_due;
    longint trig_cycle;
    bit load_due;  // the block read in the last cycle is known to S1 now
    longint load_read_cycle;
    longint btb_wr_cycle;  // banks that this cycle's BTB write and early read take
    bit btb_wr_bank;
    longint early_cycle;
    bit early_bank;
    longint unsigned l2_triggers_seen;
    longint unsigned l2_loads_seen;
    longint unsigned l2_reads_seen;
    longint unsigned l2_yields_seen;
    longint unsigned l2_writes_seen;
    longint unsigned l2_victims_seen;  // ways
    longint unsigned l2_lost_seen;  // ways
    longint unsigned l2_dropped_seen;  // ways
    longint unsigned l2_slot_blocks;  // blocks written with an L2 slot
    longint unsigned l2_moves;  // btb_wr ways with move set
    longint unsigned l2_reads_compared;
    longint unsigned unknown_applied;  // redirects at unknown branches, wrong path included
    longint unsigned unknown_misp;  // committed, or in the baseline mispredicted
    bkw_unknown_census census;  // baseline's unknown mispredicts by cause

    function new();
      tables = new();
      targets = new();
      no_btb_duplicates = $test$plusargs("no_btb_duplicates");
      branch_report = $test$plusargs("branch_report");
      allow_unchanged_writes = $test$plusargs("allow_unchanged_writes");
      unchanged_writes = 0;
      unseen_writes = 0;
      hist = new();
      hist.targets = targets;
      l2 = new();
      l2_triggers_seen = 0;
      l2_loads_seen = 0;
      l2_reads_seen = 0;
      l2_yields_seen = 0;
      l2_writes_seen = 0;
      l2_victims_seen = 0;
      l2_lost_seen = 0;
      l2_dropped_seen = 0;
      l2_slot_blocks = 0;
      l2_moves = 0;
      l2_reads_compared = 0;
      unknown_applied = 0;
      unknown_misp = 0;
      ret_slots = 0;
      ret_slots_spec = 0;
      ret_slots_late = 0;
      ras_trains = 0;
      ras_writes = 0;
      ras_redirects_checked = 0;
      ras_s0_checked = 0;
      ind_base_reads = 0;
      ind_tagged_reads = 0;
      ind_trained = 0;
      ind_entry_writes = 0;
      region_writes = 0;
      ind_allocations = 0;
      ind_sweeps = 0;
      s1_fire_late = 0;
      predictions = 0;
      writes = 0;
      trains = 0;
      redirects = 0;
      mismatches = 0;
      cut_blocks = 0;
      taken_slot1 = 0;
      truncations = 0;
      traps = 0;
      btb_fills = 0;
      btb_replacements = 0;
      forwarded = 0;
      dropped_by_sweep = 0;
      tage_reads = 0;
      tage_reads_no_cond = 0;
      tage_columns = 0;
      tage_writes = 0;
      cond_trained = 0;
      tage_allocations = 0;
      tage_failures = 0;
      tage_aged = 0;
      tage_throttled = 0;
      alt_used = 0;
      sc_used = 0;
      sc_overrides = 0;
      sc_trained = 0;
      sc_lane_writes = 0;
      oh_writes = 0;
      sc_thr_moves = 0;
      sc_thr_late = 0;
      tage_columns_alloc = 0;
      tage_columns_ctr = 0;
      tage_columns_useful = 0;
      tage_columns_aging = 0;
      maint_sweeps = 0;
      wake_sweeps = 0;
      parkings = 0;
      parked_drops = 0;
      r7_entries = 0;
      r7_fills_checked = 0;
      maint_untrained = 0;
      maint_untrained_match = 0;
      kept_hits = 0;
      bim_only_reads = 0;
      bim_only_writes = 0;
      cycle = 0;
      reset();
    endfunction

    function void reset();
      tables.init_btb();
      tables.init_bim();
      tables.init_tage();
      tables.init_sc(-1);
      sc_thr = ScThrInit;
      sc_thr_ctr = 0;
      rule_valid = 1'b0;
      tage_state = TageStateInit;
      use_alt_swept_cycle = -1;
      foreach (tage_expected[t]) tage_expected[t].delete();
      hist.reset();
      foreach (ftq[i])
      ftq[i] = '{entry: '0, alloc_cycle: 0, commit_seq: 0, patch_from: '{0, 0, 0}, bim_unread: 0,
                 queued_dir: '0, queued_offs: '0, unknown_misp: 1'b0};
      landed.delete();
      alloc_n = 0;
      issue_n = 0;
      commit_n = 0;
      train_n = 0;
      train_shown = -1;
      queue.delete();
      btb_expected.delete();
      bim_expected.delete();
      inflight.delete();
      rd_check_pending = 1'b0;
      foreach (sweep_now[g]) begin
        sweep_now[g] = 1'b0;
        sweep_last[g] = -1;
        swept_at[g] = -100;
        sweep_start[g] = -100;
      end
      last_write_cycle = cycle;
      written_read_cycle = cycle;
      maint_pending = 1'b0;
      targets.reset();
      ind_sweeping = 1'b0;
      ind_closed = 1'b0;
      s2_redirect_now = 1'b0;
      tgt_rule_valid = 1'b0;
      ras_check_pending = 1'b0;
      if (l2 != null) l2.reset();
      l2_vic_now = '0;
      vic_lost_now = '0;
      vic_checked_now = 1'b0;
      trig_due = 1'b0;
      load_due = 1'b0;
      btb_wr_cycle = -1;
      early_cycle = -1;
      reset_maint_state();
    endfunction

    function void reset_maint_state();
      sweep_seen = '0;
      foreach (off_now[g]) begin
        off_now[g] = 1'b0;
        closed_now[g] = 1'b0;
        closed_at[g] = -100;
        waking[g] = 1'b0;
        maint_sweeping[g] = 1'b0;
      end
      maint_sweep_seen = 1'b0;
      maint_mark_due = 1'b0;
      maint_drained_at = -1;
      r7_armed = 1'b0;
      r7_until = -1;
      foreach (kept_way[s, w]) kept_way[s][w] = 1'b0;
    endfunction

    // REPORTING
    function void mismatch(string field, int ftq_idx, vaddr_t pc, logic [1023:0] expected,
                           logic [1023:0] seen);
      mismatches++;
      if (mismatches <= print_limit)
        $error(
            "ref: cycle %0d ftq %0d pc %h %s: expected %0h seen %0h",
            cycle,
            ftq_idx,
            pc,
            field,
            expected,
            seen
        );
      else if (mismatches == print_limit + 1)
        $error("ref: more than %0d mismatches, further ones are counted only", print_limit);
    endfunction

    function void check(string field, int ftq_idx, vaddr_t pc, logic [1023:0] expected,
                        logic [1023:0] seen);
      if (expected !== seen) mismatch(field, ftq_idx, pc, expected, seen);
    endfunction

    function void report();
      $display("ref: %0d predictions, %0d writes, %0d trained entries, %0d redirects compared",
               predictions, writes, trains, redirects);
      $display("ref: %0d mismatches", mismatches);
      $display("ref: %0d cut blocks, %0d taken at slot 1, %0d truncations, %0d traps", cut_blocks,
               taken_slot1, truncations, traps);
      $display("ref: %0d BTB fills, %0d replacements, %0d forwarded, %0d dropped by a sweep",
               btb_fills, btb_replacements, forwarded, dropped_by_sweep);
      $display("ref: %0d maintenance sweeps, %0d parkings, %0d wake sweeps, %0d tagged writes dropped at parking",
               maint_sweeps, parkings, wake_sweeps, parked_drops);
      $display("ref: %0d BTB writes checked against R7, %0d flushed-hash entries trained after the flush",
               r7_fills_checked, r7_entries);
      $display("ref: %0d BTB writes left a second way holding the same branch",
               tables.btb_duplicates);
      if (l2_on)
        $display("ref: L2 %0d triggers, %0d loads, %0d reads, %0d yields, %0d blocks with L2 slots, %0d moves, %0d victims, %0d written, %0d lost, %0d dropped",
                 l2_triggers_seen, l2_loads_seen, l2_reads_seen, l2_yields_seen, l2_slot_blocks,
                 l2_moves, l2_victims_seen, l2_writes_seen, l2_lost_seen, l2_dropped_seen);
      $display("ref: %0d redirects at branches no main-BTB way gave, %0d of their entries committed",
               unknown_applied, unknown_misp);
      $display("ref: %0d bimodal reads while the BTB group alone was swept, %0d of their blocks written",
               bim_only_reads, bim_only_writes);
      $display(
          "ref: %0d table writes changed nothing, %0d of them on contents training could not see%s",
          unchanged_writes, unseen_writes,
          allow_unchanged_writes ? ", others allowed by +allow_unchanged_writes" : "");
      if (!tage_on) begin
        $display("ref: TAGE not compared, tage_wr is not observed");
        return;
      end
      $display("ref: %0d tagged reads, %0d of them for blocks without a conditional slot",
               tage_reads, tage_reads_no_cond);
      $display(
          "ref: %0d tagged writes, %0d columns, %0d trained conditional branches, %0.3f columns per branch",
          tage_writes, tage_columns, cond_trained, tage_write_rate());
      $display("METRIC tage_columns %0d", tage_columns);
      $display("METRIC tage_cond_trained %0d", cond_trained);
      $display("ref: %0d allocations, %0d failures, %0d aged, %0d throttled, %0d alternates used",
               tage_allocations, tage_failures, tage_aged, tage_throttled, alt_used);
      $display(
          "ref: tagged columns by cause: %0d allocation, %0d counter, %0d useful bit alone, %0d aging",
          tage_columns_alloc, tage_columns_ctr, tage_columns_useful, tage_columns_aging);
    endfunction

    function real tage_write_rate();
      if (cond_trained == 0) return 0.0;
      return real'(tage_columns) / real'(cond_trained);
    endfunction

    // FTQ GEOMETRY
    function int unsigned slot_of(longint unsigned n);
      return int'(n % BKW_CFG.ftq_entries);
    endfunction

    function bit live(int unsigned idx, output int unsigned position);
      position = (idx + BKW_CFG.ftq_entries - slot_of(commit_n)) % BKW_CFG.ftq_entries;
      return idx < BKW_CFG.ftq_entries && position < alloc_n - commit_n;
    endfunction

    // COMPARISONS
    function void compare_block(string where, int idx, bkw_block_t expected, bkw_block_t seen,
                                bit with_slot_index, bit with_way = 1'b1);
      vaddr_t pc = expected.start_pc;
      check({where, ".start_pc"}, idx, pc, expected.start_pc, seen.start_pc);
      check({where, ".end_off"}, idx, pc, expected.end_off, seen.end_off);
      check({where, ".taken"}, idx, pc, expected.taken, seen.taken);
      if (with_slot_index && expected.taken)
        check({where, ".taken_slot"}, idx, pc, expected.taken_slot, seen.taken_slot);
      check({where, ".target"}, idx, pc, expected.target, seen.target);
      check({where, ".cut"}, idx, pc, expected.cut, seen.cut);
      for (int i = 0; i < 2; i++) begin
        string name = $sformatf("%s.slot[%0d]", where, i);
        check({name, ".valid"}, idx, pc, expected.slot[i].valid, seen.slot[i].valid);
        if (expected.slot[i].valid) begin
          check({name, ".off"}, idx, pc, expected.slot[i].off, seen.slot[i].off);
          check({name, ".br_type"}, idx, pc, expected.slot[i].br_type, seen.slot[i].br_type);
          check({name, ".rvc"}, idx, pc, expected.slot[i].rvc, seen.slot[i].rvc);
          if (with_way) check({name, ".way"}, idx, pc, expected.slot[i].way, seen.slot[i].way);
          check({name, ".target"}, idx, pc, expected.slot[i].target, seen.slot[i].target);
        end
      end
      check({where, ".priv"}, idx, pc, expected.priv, seen.priv);
      check({where, ".asid_hash"}, idx, pc, expected.asid_hash, seen.asid_hash);
    endfunction

    function void compare_meta(string where, int idx, vaddr_t pc, bkw_meta_t expected,
                               bkw_meta_t seen, logic [1:0] cond);
      check({where, ".btb.way_valid"}, idx, pc, expected.btb.way_valid, seen.btb.way_valid);
      check({where, ".btb.way_hit"}, idx, pc, expected.btb.way_hit, seen.btb.way_hit);
      check({where, ".btb.l2_read"}, idx, pc, expected.btb.l2_read, seen.btb.l2_read);
      check({where, ".btb.slot_l2"}, idx, pc, expected.btb.slot_l2, seen.btb.slot_l2);
      check({where, ".btb.swept"}, idx, pc, expected.btb.swept, seen.btb.swept);
      for (int way = 0; way < BKW_CFG.btb_ways; way++)
      if (expected.btb.way_valid[way])
        check($sformatf("%s.btb.way_off[%0d]", where, way), idx, pc, expected.btb.way_off[way],
              seen.btb.way_off[way]);
      check({where, ".bim"}, idx, pc, expected.bim, seen.bim);
      compare_tage_meta(where, idx, pc, expected.tage, seen.tage, cond);
    endfunction

    // Slot fields are compared for conditional slots only, and a counter only
    // where a tagged table provides it
    function void compare_tage_meta(string where, int idx, vaddr_t pc, bkw_tage_meta_t expected,
                                    bkw_tage_meta_t seen, logic [1:0] cond);
      check({where, ".tage.read"}, idx, pc, expected.read, seen.read);
      if (expected.read !== seen.read) return;
      if (!expected.read) begin
        check({where, ".tage"}, idx, pc, expected, seen);
        return;
      end
      for (int t = 0; t < TageTables; t++) begin
        check($sformatf("%s.tage.index[%0d]", where, t), idx, pc, expected.index[t], seen.index[t]);
        check($sformatf("%s.tage.tag[%0d]", where, t), idx, pc, expected.tag[t], seen.tag[t]);
      end
      for (int s = 0; s < 2; s++) begin
        string name = $sformatf("%s.tage.slot[%0d]", where, s);
        bkw_tage_slot_meta_t want = expected.slot[s];
        bkw_tage_slot_meta_t got = seen.slot[s];
        if (!cond[s]) continue;
        check({name, ".provider"}, idx, pc, want.provider, got.provider);
        check({name, ".alt"}, idx, pc, want.alt, got.alt);
        if (want.provider != 0 && want.provider == got.provider)
          check({name, ".provider_ctr"}, idx, pc, want.provider_ctr, got.provider_ctr);
        if (want.alt != 0 && want.alt == got.alt)
          check({name, ".alt_ctr"}, idx, pc, want.alt_ctr, got.alt_ctr);
        check({name, ".hit"}, idx, pc, want.hit, got.hit);
        check({name, ".useful"}, idx, pc, want.useful, got.useful);
        check({name, ".alt_used"}, idx, pc, want.alt_used, got.alt_used);
        check({name, ".tage_taken"}, idx, pc, want.tage_taken, got.tage_taken);
      end
    endfunction

    // Lane, sum and flag are zero for a slot that does not use the corrector. The
    // outcome-history bits are kept for valid slots only.
    function void compare_sc_meta(string where, int idx, bkw_block_t block, bkw_sc_meta_t expected,
                                  bkw_sc_meta_t seen);
      vaddr_t pc = block.start_pc;
      if (!sc_on) return;
      check({where, ".sc.read"}, idx, pc, expected.read, seen.read);
      for (int s = 0; s < 2; s++) begin
        string name = $sformatf("%s.sc.slot[%0d]", where, s);
        bkw_sc_slot_meta_t want = expected.slot[s];
        bkw_sc_slot_meta_t got = seen.slot[s];
        check({name, ".used"}, idx, pc, want.used, got.used);
        check({name, ".lane"}, idx, pc, want.lane, got.lane);
        check({name, ".sum"}, idx, pc, want.sum, got.sum);
        check({name, ".above"}, idx, pc, want.above, got.above);
        if (!block.slot[s].valid) continue;
        check({name, ".oh_j"}, idx, pc, want.oh_j, got.oh_j);
        check({name, ".oh_j1"}, idx, pc, want.oh_j1, got.oh_j1);
      end
    endfunction

    // The return-stack checkpoint is compared once the return stack exists
    function void compare_ckpt(string where, int idx, vaddr_t pc, bkw_spec_t expected,
                               bkw_spec_t seen, bkw_leave_t expected_leave, bkw_leave_t seen_leave);
      check({where, ".ckpt.ptr"}, idx, pc, expected.ptr, seen.ptr);
      check({where, ".ckpt.path"}, idx, pc, expected.path, seen.path);
      check({where, ".ckpt.folds"}, idx, pc, expected.folds, seen.folds);
      check({where, ".ckpt.imli"}, idx, pc, expected.imli, seen.imli);
      check({where, ".ckpt.imli_vec"}, idx, pc, expected.imli_vec, seen.imli_vec);
      if (tgt_on) check({where, ".ckpt.ras"}, idx, pc, expected.ras, seen.ras);
      check({where, ".leave"}, idx, pc, expected_leave, seen_leave);
    endfunction

    function void compare_outcome(int idx, vaddr_t pc, bkw_outcome_t expected, bkw_outcome_t seen);
      check("train.trap", idx, pc, expected.trap, seen.trap);
      check("train.truncated", idx, pc, expected.truncated, seen.truncated);
      check("train.mispredict", idx, pc, expected.mispredict, seen.mispredict);
      for (int i = 0; i < 2; i++) begin
        check($sformatf("train.outcome.slot[%0d].valid", i), idx, pc, expected.slot[i].valid,
              seen.slot[i].valid);
        if (expected.slot[i].valid) begin
          check($sformatf("train.outcome.slot[%0d].taken", i), idx, pc, expected.slot[i].taken,
                seen.slot[i].taken);
          check($sformatf("train.outcome.slot[%0d].target", i), idx, pc, expected.slot[i].target,
                seen.slot[i].target);
        end
      end
      check("train.outcome.extra.valid", idx, pc, expected.extra.valid, seen.extra.valid);
      if (expected.extra.valid) check("train.outcome.extra", idx, pc, expected.extra, seen.extra);
    endfunction

    // PREDICTION
    // The checkpoint comes from the model's own history. Without full, only the
    // folds that a tagged read needs are formed and the leaving bits are skipped.
    function void predict(read_snap_t snap, output bkw_ftq_entry_t entry, output bkw_spec_op_t op,
                          input bit full = 1'b1);
      bkw_btb_resp_t resp;
      bit cond_dir[2];
      bit tage_read;
      bit ind_read;
      bkw_slot_t [1:0] btb_slots;
      entry = '0;
      resp = s1_resp(snap);
      tage_read = tage_on && snap.late && !snap.late_swept && has_cond(resp);
      ind_read = tgt_on && (immediate || snap.ind_read);
      entry.ckpt = hist.ckpt(full || tage_read || ind_read);
      btb_slots = resp.slot;
      tgt_predict(snap, entry, resp);
      if (full) entry.leave = hist.leave();
      entry.meta.btb = resp.meta;
      entry.meta.btb.l2_read = snap.l2_read;
      entry.meta.bim = snap.bim;

      for (int i = 0; i < 2; i++) cond_dir[i] = bim_dir(snap.bim, resp.slot[i].off);
      if (tage_read) begin
        entry.meta.tage = tage_predict(snap.rd.pc, entry.ckpt, resp, snap.bim, snap.late_cycle);
        for (int i = 0; i < 2; i++)
        if (resp.slot[i].valid && resp.slot[i].br_type == BR_COND) begin
          cond_dir[i] = entry.meta.tage.slot[i].tage_taken;
          if (entry.meta.tage.slot[i].alt_used) alt_used++;
        end
      end
      sc_predict(snap, resp, tage_read, entry, cond_dir);
      form_block_dirs(snap.rd.pc, snap.rd.priv, snap.rd.asid_hash, resp, cond_dir, entry.block, op);

      // The slots keep the BTB's targets, so that training sees what the BTB holds
      entry.block.slot = btb_slots;

      // j-1 vector writes of the conditional slots up to the end
      for (int i = 0; i < 2; i++) begin
        bkw_slot_t slot = resp.slot[i];
        if (!slot.valid || slot.br_type != BR_COND || slot.off > entry.block.end_off) continue;
        op.vec_en[i]  = 1'b1;
        op.vec_idx[i] = imli_vec_index(snap.rd.pc, slot.off[3:1]);
        op.vec_bit[i] = entry.meta.sc.slot[i].oh_j;
      end
    endfunction

    // S1 forms the slots from the main ways and, after an L2 read, the L2 ways
    function bkw_btb_resp_t s1_resp(read_snap_t snap);
      return s1_candidates(snap.rd.pc, snap.rd.priv, snap.rd.asid_hash, snap.btb, !snap.btb_swept,
                           snap.l2_ways, snap.l2_read && !snap.l2_swept);
    endfunction

    // CORRECTOR
    // Entry of one table in the lane of a slot
    function int sc_entry(int table_idx, vaddr_t pc, bkw_spec_t ckpt, logic [1:0] lane, bit oh_j,
                          bit oh_j1);
      if (table_idx == 0) return int'({sc_bias_row(pc), lane});
      if (table_idx < ScImliFirst) return int'(sc_global_row(pc, ckpt.folds.sc_idx[table_idx-1]));
      if (table_idx == ScImliFirst) return int'(sc_sic_row(pc, ckpt.imli));
      return int'(sc_oh_row(pc, oh_j, oh_j1));
    endfunction

    function bit sc_table_on(int table_idx);
      return !imli_off || table_idx < ScImliFirst;
    endfunction

    // Sum of a slot for its bias lane, with the counters as a read in cycle since saw them
    function bkw_sc_slot_meta_t sc_slot_predict(vaddr_t pc, bkw_spec_t ckpt, int slot_lane,
                                                bit tage_dir, bit confident, bit oh_j, bit oh_j1,
                                                int threshold, longint since);
      bkw_sc_slot_meta_t meta = '0;
      int sum = 0;
      meta.used = 1'b1;
      meta.lane = {tage_dir, confident};
      meta.oh_j = oh_j;
      meta.oh_j1 = oh_j1;
      for (int t = 0; t < NumScTables; t++) begin
        int idx = sc_entry(t, pc, ckpt, meta.lane, oh_j, oh_j1);
        logic signed [ScCtrW-1:0] ctr = tables.sc_at(t, slot_lane, idx, since);
        if (sc_table_on(t)) sum += 2 * int'(ctr) + 1;
      end
      meta.sum = sc_sum_t'(sum);
      meta.above = (sum < 0 ? -sum : sum) >= threshold;
      return meta;
    endfunction

    // Outcome-history bits of every valid slot and the corrected direction of every
    // slot that uses the corrector
    function void sc_predict(read_snap_t snap, bkw_btb_resp_t resp, bit tage_read,
                             ref bkw_ftq_entry_t entry, ref bit cond_dir[2]);
      vaddr_t pc = snap.rd.pc;
      entry.meta.sc.read = snap.sc_read;
      for (int s = 0; s < 2; s++) begin
        bkw_slot_t slot = resp.slot[s];
        bkw_tage_slot_meta_t tage = entry.meta.tage.slot[s];
        bit oh_j;
        bit oh_j1;
        bit sc_dir;
        if (!slot.valid) continue;
        // The outcome history belongs to the corrector group and is not read while the group
        // is swept or parked
        oh_j = snap.sc_read &&
            tables.oh_at(imli_oh_index(pc, slot.off[3:1], entry.ckpt.imli), snap.cycle);
        oh_j1 = entry.ckpt.imli_vec[imli_vec_index(pc, slot.off[3:1])];
        entry.meta.sc.slot[s].oh_j = oh_j;
        entry.meta.sc.slot[s].oh_j1 = oh_j1;
        if (!snap.sc_read || !tage_read || slot.br_type != BR_COND) continue;
        entry.meta.sc.slot[s] = sc_slot_predict(pc, entry.ckpt, s, tage.tage_taken, tage_confident(
                                                tage.provider, tage.provider_ctr), oh_j, oh_j1,
                                                snap.sc_thr, snap.cycle);
        sc_used++;
        sc_dir = !entry.meta.sc.slot[s].sum[ScSumW-1];
        if (sc_dir != tage.tage_taken && entry.meta.sc.slot[s].above) begin
          cond_dir[s] = sc_dir;
          sc_overrides++;
        end
      end
    endfunction

    function bit has_cond(bkw_btb_resp_t resp);
      bkw_block_t block = '0;
      block.slot = resp.slot;
      return cond_slots(block) != 0;
    endfunction

    function bkw_tage_meta_t tage_predict(vaddr_t pc, bkw_spec_t ckpt, bkw_btb_resp_t resp,
                                          bkw_bim_row_t bim, longint since);
      bkw_tage_meta_t meta = '0;
      tage_row_t rows[TageTables];
      tage_use_alt_t use_alt = cycle == use_alt_swept_cycle ? use_alt_swept : tage_state.use_alt;
      meta.read = 1'b1;
      for (int t = 0; t < TageTables; t++) begin
        meta.index[t] = tage_index(pc, ckpt.folds, ckpt.path, t + 1);
        meta.tag[t] = tage_tag(pc, ckpt.folds, t + 1);
        rows[t] = tables.tage_row_at(t, meta.index[t], since);
      end
      for (int s = 0; s < 2; s++)
      if (resp.slot[s].valid && resp.slot[s].br_type == BR_COND) begin
        bkw_tage_entry_t [TageTables-1:0] lanes;
        for (int t = 0; t < TageTables; t++) lanes[t] = rows[t][s];
        meta.slot[s] =
            tage_slot_predict(lanes, meta.tag, bim_dir(bim, resp.slot[s].off), use_alt);
      end
      return meta;
    endfunction

    // CYCLE EVENTS
    // The first read after a back-end redirect is at the redirect target
    function void restart_pc_check(string net, vaddr_t pc);
      if (rd_check_pending) begin
        rd_check_pending = 1'b0;
        check({net, ".pc after redirect"}, -1, pc, rd_check_pc, pc);
      end
    endfunction

    function void early_read(bkw_rd_req_t rd);
      read_snap_t snap;
      restart_pc_check("early_rd", rd.pc);
      snap = tables.snapshot(rd, sweep_now[GRP_BTB], sweep_now[GRP_BIM]);
      snap.cycle = cycle;
      snap.sc_read = sc_on && !closed_now[GRP_SC];
      early_cycle = cycle;
      early_bank = btb_set(rd.pc) & 1'b1;
      if (!sweep_now[GRP_BTB]) note_kept_hits(rd);
      snap.op_cycle = cycle;
      inflight.push_back(snap);
    endfunction

    // While the BTB group alone is swept, S0 reads the bimodal row of every block it fires
    // and nothing else. The block then flows like one with an early read.
    function void bim_read(bkw_rd_req_t rd);
      read_snap_t snap;
      restart_pc_check("bim_rd", rd.pc);
      snap = tables.snapshot(rd, 1'b1, 1'b0);
      snap.bim_only = 1'b1;
      snap.cycle = cycle;
      snap.op_cycle = cycle;
      inflight.push_back(snap);
      bim_only_reads++;
    endfunction

    // bim_rd follows early_rd, and shows alone only while the BTB group alone is swept
    function void bim_read_check(bkw_rd_req_t early, bkw_rd_req_t bim);
      if (early.valid === 1'b1) begin
        check("bim_rd.valid with early_rd", -1, early.pc, 1, bim.valid);
        if (bim.valid === 1'b1) begin
          check("bim_rd.pc", -1, early.pc, early.pc, bim.pc);
          check("bim_rd.priv", -1, early.pc, early.priv, bim.priv);
          check("bim_rd.asid_hash", -1, early.pc, early.asid_hash, bim.asid_hash);
        end
      end
      if (bim.valid !== 1'b1) return;
      if (closed_now[GRP_BIM])
        mismatch("bim_rd while the bimodal group is swept", -1, bim.pc, 0, 1);
      else if (early.valid !== 1'b1 && !sweep_now[GRP_BTB])
        mismatch("bim_rd without early_rd while the BTB group is open", -1, bim.pc, 0, 1);
    endfunction

    // S0 after a back-end redirect must fire in the next cycle
    function void early_read_missing();
      bit sweeping = sweep_now[GRP_BTB] || sweep_now[GRP_BIM];
      if (rd_check_pending && sweeping) rd_check_pending = 1'b0;
      if (rd_check_pending && cycle == rd_check_cycle) begin
        mismatch("early_rd missing after redirect", -1, rd_check_pc, 1, 0);
        rd_check_pending = 1'b0;
      end
    endfunction

    // The block held in S1 sees the swept tables as swept, also when a full FTQ or a stall has
    // kept it there since an early read several cycles back. S1 has not fired it while its
    // s1_cycle is unset. A tagged read before the sweep keeps what it read.
    function void mark_swept_reads();
      foreach (inflight[i]) begin
        if (inflight[i].cycle < cycle && inflight[i].s1_cycle < 0) begin
          if (sweep_now[GRP_BTB]) inflight[i].btb_swept = 1'b1;
          if (sweep_now[GRP_BTB] || closed_now[GRP_L2]) inflight[i].l2_swept = 1'b1;
          if (sweep_now[GRP_BIM]) begin
            inflight[i].bim_swept = 1'b1;
            inflight[i].bim = bim_row_init();
          end
        end
      end
    endfunction

    // S1 fires the newest block in flight, because S0's block of this cycle is not
    // recorded yet
    function void late_read(bkw_rd_req_t rd);
      int last = inflight.size() - 1;
      bkw_btb_resp_t resp;
      if (!tage_on) return;
      if (closed_now[GRP_TAGE])
        mismatch(off_now[GRP_TAGE] ? "late_rd while the TAGE group is parked" :
                     "late_rd while the TAGE group is swept", -1, rd.pc, 0, 1);
      if (last < 0 || inflight[last].late || inflight[last].cycle >= cycle) begin
        mismatch("late_rd without a block in S1", -1, rd.pc, 1, 0);
        return;
      end
      check("late_rd.pc", -1, inflight[last].rd.pc, inflight[last].rd.pc, rd.pc);
      inflight[last].late = 1'b1;
      inflight[last].late_cycle = cycle;
      inflight[last].late_swept = sweep_now[GRP_TAGE];
      inflight[last].sc_thr = sc_thr;
      resp = s1_resp(inflight[last]);
      tage_reads++;
      if (!has_cond(resp)) begin
        tage_reads_no_cond++;
        mismatch("late_rd for a block without a conditional slot, L2 slots included", -1, rd.pc,
                 0, 1);
      end
    endfunction

    function void s1_squash(bit fired_now);
      if (fired_now && inflight.size() > 0) void'(inflight.pop_back());
    endfunction

    function void squash_all();
      inflight.delete();
    endfunction

    function void fetch_port(bit valid, bit ready, bkw_fetch_t fetch);
      bit expected_valid = issue_n != alloc_n;
      check("fetch_valid", -1, fetch.start_pc, expected_valid, valid);
      if (expected_valid && valid) begin
        bkw_ftq_entry_t entry = ftq[slot_of(issue_n)].entry;
        int idx = slot_of(issue_n);
        check("fetch.ftq_idx", idx, entry.block.start_pc, idx, fetch.ftq_idx);
        check("fetch.start_pc", idx, entry.block.start_pc, entry.block.start_pc, fetch.start_pc);
        check("fetch.end_off", idx, entry.block.start_pc, entry.block.end_off, fetch.end_off);
        check("fetch.taken_slot", idx, entry.block.start_pc, fetch_slot(entry.block),
              fetch.taken_slot);
        check("fetch.target", idx, entry.block.start_pc, entry.block.target, fetch.target);
        if (ready) issue_n++;
      end
    endfunction

    function void ftq_write(bkw_ftq_wr_t wr);
      read_snap_t snap;
      bkw_ftq_entry_t entry;
      bkw_spec_op_t op;
      logic [1:0] cond;
      int idx = slot_of(alloc_n);

      // A block fired while the bimodal group was swept reads nothing and shows neither
      // early_rd nor bim_rd. Such a block is accepted only when a sweep of the bimodal
      // group ran since shortly before the previous S2 write, or since the read of the
      // last block written with one, because a full FTQ can hold the block in S1 and S2
      // past the end of the sweep. A sweep of the BTB group alone leaves bim_rd.
      if (inflight.size() > 0 && inflight[0].cycle <= cycle - 2) begin
        longint s1_cycle;
        snap = inflight.pop_front();
        written_read_cycle = snap.cycle;
        s1_cycle = s1_fire_cycle(snap, last_write_cycle);
        if (snap.s1_cycle != s1_cycle) s1_fire_late++;
        if (snap.s1_redirect_cycle >= 0 && snap.s1_redirect_cycle != s1_cycle)
          mismatch("s1_redirect outside the cycle in which S1 fires the block", wr.idx,
                   snap.rd.pc, s1_cycle, snap.s1_redirect_cycle);
        sweep_in_s1(snap, s1_cycle);
        snap.s1_cycle = s1_cycle;
      end else begin
        bkw_rd_req_t rd;
        bit bim_swept = swept_at[GRP_BIM] >= last_write_cycle - 4 ||
            swept_at[GRP_BIM] > written_read_cycle;
        if (!bim_swept) begin
          mismatch("ftq_wr without an early or bimodal read", wr.idx, wr.entry.block.start_pc, 1,
                   0);
          return;
        end
        rd = '{
            valid: 1'b1,
            pc: wr.entry.block.start_pc,
            priv: wr.entry.block.priv,
            asid_hash: wr.entry.block.asid_hash
        };
        snap = tables.snapshot(rd, 1'b1, 1'b1);
        snap.cycle = cycle - 2;
      end
      last_write_cycle = cycle;
      predictions++;

      check("ftq_wr.idx", idx, next_pc, idx, wr.idx);
      if (alloc_n - train_n >= BKW_CFG.ftq_entries)
        mismatch("ftq_wr into a full FTQ", idx, next_pc, alloc_n - train_n, BKW_CFG.ftq_entries);
      check("early_rd.pc of the written block", idx, next_pc, next_pc, snap.rd.pc);

      predict(snap, entry, op);
      cond = cond_slots(entry.block);
      for (int s = 0; s < 2; s++) begin
        int sum = entry.meta.sc.slot[s].sum;
        if (entry.meta.sc.slot[s].used && ((sum < 0 ? -sum : sum) >= sc_thr) !=
            entry.meta.sc.slot[s].above)
          sc_thr_late++;
      end
      if (tage_on && cond != 0 && !snap.late && closed_at[GRP_TAGE] < snap.cycle - 1)
        mismatch("late_rd missing for a block with a conditional slot", idx, next_pc, 1, 0);
      // A block written while its BTB or bimodal group is swept saves no values of that group.
      // Whether its L2 read is still flagged is left open.
      if (sweep_now[GRP_BTB]) begin
        entry.meta.btb = '0;
        entry.meta.btb.l2_read = wr.entry.meta.btb.l2_read;
      end
      if (sweep_now[GRP_BIM]) entry.meta.bim = bim_row_init();

      // Sweep mark. swept_at holds the last BTB sweep cycle up to this one, so it falls in the
      // block's span exactly when some sweep cycle lies between its S0 fire and this write.
      entry.meta.btb.swept = snap.fired_in_bim_sweep || swept_at[GRP_BTB] >= snap.cycle;
      compare_block("ftq_wr.block", idx, entry.block, wr.entry.block, 1'b1);
      if (snap.l2_read) l2_reads_compared++;
      compare_meta("ftq_wr.meta", idx, next_pc, entry.meta, wr.entry.meta, cond);
      compare_sc_meta("ftq_wr.meta", idx, entry.block, entry.meta.sc, wr.entry.meta.sc);
      compare_ckpt("ftq_wr", idx, next_pc, entry.ckpt, wr.entry.ckpt, entry.leave, wr.entry.leave);
      tgt_check_write(snap, entry, wr, idx);

      if (entry.block.cut) cut_blocks++;
      if (entry.meta.btb.slot_l2 != '0) l2_slot_blocks++;
      if (snap.bim_only) bim_only_writes++;
      if (entry.block.taken && entry.block.taken_slot) taken_slot1++;
      ftq[idx].entry = entry;
      ftq[idx].alloc_cycle = cycle;
      ftq[idx].bim_unread = snap.bim_swept;
      ftq[idx].unknown_misp = 1'b0;
      if (branch_report) begin
        for (int s = 0; s < 2; s++) ftq[idx].queued_dir[s] = repredict(entry, s).dir;
        ftq[idx].queued_offs = btb_offsets(entry);
      end
      // A block without a BTB read takes the BTB writes from two cycles before its S2 write
      ftq[idx].patch_from[GRP_BTB] = patch_start(GRP_BTB, snap.bim_only ? cycle - 2 : snap.cycle);
      ftq[idx].patch_from[GRP_BIM] = patch_start(GRP_BIM, snap.cycle);
      ftq[idx].patch_from[GRP_TAGE] = patch_start(GRP_TAGE, snap.late ? snap.late_cycle : cycle);
      alloc_n++;
      hist.apply(op, s2_redirect_now ? cycle : snap.op_cycle >= 0 ? snap.op_cycle : snap.cycle);
      next_pc = entry.block.target;
    endfunction

    // RESOLVE AND COMMIT
    function bit applies(bkw_resolve_t res, output int unsigned position);
      bkw_ftq_entry_t entry;
      if (!live(res.ftq_idx, position)) return 1'b0;
      entry = ftq[res.ftq_idx].entry;
      if (entry.outcome.trap) return res.off < entry.block.end_off;
      if (entry.outcome.truncated && res.mispredict) return res.off < entry.block.end_off;
      return res.off <= entry.block.end_off;
    endfunction

    function void record_plain(bkw_resolve_t res);
      bkw_ftq_entry_t entry = ftq[res.ftq_idx].entry;
      for (int i = 0; i < 2; i++)
      if (entry.block.slot[i].valid && entry.block.slot[i].off == res.off &&
          entry.block.slot[i].br_type == res.br_type) begin
        ftq[res.ftq_idx].entry.outcome.slot[i].valid  = 1'b1;
        ftq[res.ftq_idx].entry.outcome.slot[i].taken  = res.taken;
        ftq[res.ftq_idx].entry.outcome.slot[i].target = res.target;
      end
    endfunction

    function bkw_spec_op_t resolve_op(bkw_ftq_entry_t entry, bkw_resolve_t res);
      bkw_spec_op_t op = '0;
      op.valid = 1'b1;
      for (int i = 0; i < 2; i++) begin
        bkw_slot_t slot = entry.block.slot[i];
        vaddr_t br_pc = slot_pc(entry.block.start_pc, slot.off);
        if (slot.valid && slot.br_type == BR_COND && backward(br_pc, slot.target)) begin
          if (slot.off < res.off) op.imli_clear = 1'b1;
          if (slot.off == res.off && res.br_type == BR_COND && !res.taken) op.imli_clear = 1'b1;
        end
      end
      if (res.br_type != BR_NONE && res.taken) begin
        op.taken = 1'b1;
        op.br_pc = slot_pc(entry.block.start_pc, res.off);
        op.target = res.target;
        op.call = is_call(res.br_type);
        op.ret = res.br_type == BR_RET;
        op.ret_addr = after_insn(op.br_pc, res.rvc);
        op.imli_inc = res.br_type == BR_COND && backward(op.br_pc, res.target);
      end
      for (int i = 0; i < 2; i++) begin
        bkw_slot_t slot = entry.block.slot[i];
        if (!slot.valid || slot.br_type != BR_COND) continue;
        if (slot.off > res.off || (slot.off == res.off && res.br_type != BR_COND)) continue;
        op.vec_en[i]  = 1'b1;
        op.vec_idx[i] = imli_vec_index(entry.block.start_pc, slot.off[3:1]);
        op.vec_bit[i] = entry.meta.sc.slot[i].oh_j;
      end
      return op;
    endfunction

    function void truncate(bkw_resolve_t res, int unsigned position, output bkw_spec_op_t op);
      int unsigned idx = res.ftq_idx;
      bit at_slot = 1'b0;
      op = resolve_op(ftq[idx].entry, res);

      if (res.br_type == BR_NONE) begin
        ftq[idx].entry.outcome.trap = 1'b1;
      end else begin
        // A slot of another type is an aliased branch, so the resolve goes to the extra
        // outcome and training sees the resolved type
        for (int i = 0; i < 2; i++)
        if (ftq[idx].entry.block.slot[i].valid && ftq[idx].entry.block.slot[i].off == res.off &&
            ftq[idx].entry.block.slot[i].br_type == res.br_type) begin
          at_slot = 1'b1;
          ftq[idx].entry.outcome.slot[i] = '{valid: 1'b1, taken: res.taken, target: res.target};
          ftq[idx].entry.outcome.mispredict[i] = 1'b1;
          ftq[idx].entry.block.taken_slot = i[0];
        end
        if (!at_slot)
          ftq[idx].entry.outcome.extra = '{
              valid: 1'b1,
              off: res.off,
              br_type: res.br_type,
              rvc: res.rvc,
              taken: res.taken,
              target: res.target
          };
      end
      truncations++;
      if (res.br_type == BR_NONE) traps++;
      ftq[idx].entry.outcome.truncated = 1'b1;
      ftq[idx].entry.block.end_off = res.off;
      ftq[idx].entry.block.taken = res.br_type != BR_NONE && res.taken;
      ftq[idx].entry.block.target = res.target;

      alloc_n = commit_n + position + 1;
      issue_n = alloc_n;
    endfunction

    // Applies the resolves of one cycle, keeps the model's own back-end redirect in
    // last_redirect and compares it with the RTL's unless compare_seen is clear
    function bit resolve(bit [1:0] valid, bkw_resolve_t [1:0] res, bkw_redirect_t seen,
                         bit compare_seen = 1'b1);
      bit ok[2];
      int unsigned position[2];
      int winner = -1;
      bkw_redirect_t expected = '0;
      last_redirect = '0;

      for (int p = 0; p < 2; p++) begin
        ok[p] = valid[p] && applies(res[p], position[p]);
        if (ok[p] && res[p].mispredict) begin
          if (winner < 0) winner = p;
          else if (position[p] < position[winner] ||
                   (position[p] == position[winner] && res[p].off < res[winner].off))
            winner = p;
        end
      end

      // Plain resolves older than the winner
      for (int p = 0; p < 2; p++)
      if (ok[p] && !res[p].mispredict) begin
        bit older = winner < 0 || position[p] < position[winner] ||
                      (position[p] == position[winner] && res[p].off < res[winner].off);
        if (older) record_plain(res[p]);
      end

      if (winner >= 0) begin
        bkw_resolve_t win = res[winner];
        bkw_spec_op_t op;
        int idx = win.ftq_idx;
        vaddr_t pc = ftq[idx].entry.block.start_pc;
        l2_trigger(ftq[idx], win);
        truncate(win, position[winner], op);
        expected.valid = 1'b1;
        expected.target = win.target;
        expected.ckpt = ftq[idx].entry.ckpt;
        expected.leave = ftq[idx].entry.leave;
        expected.op = op;
        last_redirect = expected;
        redirects++;
        hist.restore(expected.ckpt);
        hist.apply(op, cycle + 1);
        ras_check_pending = 1'b1;
        ras_check_cycle = cycle + 1;
        ras_check_state = hist.ras;
        ras_check_pc = win.target;
        next_pc = win.target;
        rd_check_pending = 1'b1;
        rd_check_pc = win.target;
        rd_check_cycle = cycle + 1;
        if (!compare_seen) return 1'b1;

        check("be_redirect.valid", idx, pc, 1, seen.valid);
        check("be_redirect.target", idx, pc, expected.target, seen.target);
        compare_ckpt("be_redirect", idx, pc, expected.ckpt, seen.ckpt, expected.leave, seen.leave);
        check("be_redirect.op.taken", idx, pc, op.taken, seen.op.taken);
        if (op.taken) begin
          check("be_redirect.op.br_pc", idx, pc, op.br_pc, seen.op.br_pc);
          check("be_redirect.op.target", idx, pc, op.target, seen.op.target);
          check("be_redirect.op.call", idx, pc, op.call, seen.op.call);
          check("be_redirect.op.ret", idx, pc, op.ret, seen.op.ret);
          if (op.call) check("be_redirect.op.ret_addr", idx, pc, op.ret_addr, seen.op.ret_addr);
        end
        check("be_redirect.op.imli_clear", idx, pc, op.imli_clear, seen.op.imli_clear);
        check("be_redirect.op.imli_inc", idx, pc, op.imli_inc, seen.op.imli_inc);
        check("be_redirect.op.vec_en", idx, pc, op.vec_en, seen.op.vec_en);
        for (int w = 0; w < 2; w++)
        if (op.vec_en[w] && seen.op.vec_en[w]) begin
          check($sformatf("be_redirect.op.vec_idx[%0d]", w), idx, pc, op.vec_idx[w],
                seen.op.vec_idx[w]);
          check($sformatf("be_redirect.op.vec_bit[%0d]", w), idx, pc, op.vec_bit[w],
                seen.op.vec_bit[w]);
        end
      end else if (compare_seen && seen.valid) begin
        mismatch("be_redirect.valid", -1, seen.target, 0, 1);
      end
      return winner >= 0;
    endfunction

    // Trigger of an applied mispredict at a branch that no valid slot gave the block. A slot of
    // another type is an aliased entry and does not know the branch.
    function void l2_trigger(ftq_slot_t slot, bkw_resolve_t win);
      bkw_block_t block = slot.entry.block;
      bit known = 1'b0;
      bit main_way = 1'b0;
      for (int i = 0; i < 2; i++)
      if (block.slot[i].valid && block.slot[i].off == win.off &&
          block.slot[i].br_type == win.br_type) begin
        known = 1'b1;
        main_way = !slot.entry.meta.btb.slot_l2[i];
      end
      ftq[win.ftq_idx].unknown_misp = !main_way;
      if (!main_way) unknown_applied++;
      if (!l2_on || known || !win.taken || win.br_type == BR_NONE) return;
      trig_due = 1'b1;
      trig_cycle = cycle;
    endfunction

    function void commit(bit [1:0] valid, bkw_commit_t [1:0] req);
      for (int p = 0; p < 2; p++)
      if (valid[p] && alloc_n != commit_n && req[p].ftq_idx == slot_of(commit_n)) begin
        if (ftq[slot_of(commit_n)].unknown_misp) unknown_misp++;
        ftq[slot_of(commit_n)].commit_seq = commit_n;
        commit_n++;
      end
      if (maint_mark_due) maint_mark = commit_n;
      maint_mark_due = 1'b0;
    endfunction

    // SWEEPS AND MAINTENANCE
    function void maint_accept(bkw_maint_req_t req);
      maint_pending = 1'b1;
      maint_req = req;
      maint_mark_due = 1'b1;
      maint_drained_at = -1;
      maint_sweep_seen = 1'b0;
      for (longint unsigned n = train_n; n < commit_n; n++) begin
        maint_untrained++;
        if (ftq[slot_of(n)].entry.block.asid_hash == asid_hash(req.asid)) maint_untrained_match++;
      end
    endfunction

    function void maint_done();
      if (!maint_pending) mismatch("maint_done without an accepted operation", -1, '0, 0, 1);
      else if (!maint_sweep_seen) mismatch("maint_done before the operation swept", -1, '0, 0, 1);
      maint_pending = 1'b0;
    endfunction

    // Groups that an operation reinitializes. The return stack is path state.
    function bit maint_covers(table_grp_e group);
      if (!maint_pending) return 1'b0;
      if (maint_req.op == MAINT_FLUSH_ALL) return group != GRP_RAS;
      return group == GRP_BTB || group == GRP_IND || group == GRP_L2;
    endfunction

    function bit group_closed_now(table_grp_e group);
      return closed_now[group];
    endfunction

    // First cycle of an operation's sweep. Every entry committed before the operation was
    // accepted must be trained and its writes landed, and parked groups stay out.
    function void maint_sweep_begin(bkw_sweep_t state);
      logic [NumGroups-1:0] want = '0;
      maint_sweep_seen = 1'b1;
      maint_sweeps++;
      if (maint_drained_at < 0 || cycle != maint_drained_at + BKW_CFG.force_wait)
        mismatch("maintenance sweep start after training reached the commit position", -1, '0,
                 maint_drained_at + BKW_CFG.force_wait, cycle);
      for (int g = 0; g < NumGroups; g++)
      if (maint_covers(table_grp_e'(g)) && !state.off[g]) want[g] = 1'b1;

      // The indirect predictor is not built, so its group is left out of the comparison
      want[GRP_IND] = state.active[GRP_IND];
      check("sweep.active of the operation", -1, '0, want, state.active);
      if (state.active[GRP_BTB]) begin
        check("sweep.asid_only", -1, '0, maint_req.op == MAINT_FLUSH_ASID, state.asid_only);
        if (maint_req.op == MAINT_FLUSH_ASID)
          check("sweep.asid_hash", -1, '0, asid_hash(maint_req.asid), state.asid_hash);
      end
      if (train_n < maint_mark)
        mismatch("R7: sweep before the entries committed ahead of the operation trained", -1, '0,
                 maint_mark, train_n);
      // Entries before the commit position trained before the train pointer reached it
      if (state.active[GRP_BTB] && btb_expected.size() > 0 &&
          btb_expected[0].cycle < maint_drained_at)
        mismatch("R7: the sweep loses btb_wr of entries committed before the operation",
                 btb_expected[0].ftq_idx, btb_expected[0].start_pc, btb_expected.size(), 0);
      if (state.active[GRP_BIM] && bim_expected.size() > 0 &&
          bim_expected[0].cycle < maint_drained_at)
        mismatch("R7: the sweep loses bim_wr of entries committed before the operation",
                 bim_expected[0].ftq_idx, bim_expected[0].start_pc, bim_expected.size(), 0);
      if (state.active[GRP_TAGE])
        foreach (tage_expected[t])
        if (tage_expected[t].size() > 0 && tage_expected[t][0].cycle < maint_drained_at)
          mismatch("R7: the sweep loses tage_wr of entries committed before the operation",
                   tage_expected[t][0].ftq_idx, tage_expected[t][0].start_pc, t, 0);
    endfunction

    // First parked cycle. Queued writes of the parked groups are dropped.
    function void park(table_grp_e group);
      if (group == GRP_TAGE) begin
        parkings++;
        foreach (tage_expected[t]) parked_drops += tage_expected[t].size();
        foreach (tage_expected[t]) tage_expected[t].delete();
        foreach (queue[i]) queue[i].tage = '0;
      end
    endfunction

    // Effect of a sweep on the tables, decided from the accepted operation
    function void sweep_tables(table_grp_e group);
      bit by_asid = maint_sweeping[group] && maint_req.op == MAINT_FLUSH_ASID;
      case (group)
        GRP_BTB: begin
          if (by_asid) begin
            tables.flush_btb_asid(asid_hash(maint_req.asid));
            foreach (kept_way[s, w]) kept_way[s][w] = btb_entry_valid(tables.btb[s][w]);
          end else begin
            tables.init_btb();
            foreach (kept_way[s, w]) kept_way[s][w] = 1'b0;
          end
        end
        GRP_BIM: tables.init_bim();
        GRP_TAGE: tables.sweep_tage(cycle);
        GRP_SC: tables.init_sc(cycle);
        GRP_L2: begin
          if (by_asid) l2.flush_asid(asid_hash(maint_req.asid));
          else l2.init();
          l2.victims.delete();
          l2.count = 0;
        end
        default: ;
      endcase
    endfunction

    // Sweep net of this cycle
    function void sweep(bkw_sweep_t state);
      bit maint_start = 1'b0;
      sweep_seen = state;
      if (maint_pending && !maint_mark_due && maint_drained_at < 0 && train_n >= maint_mark)
        maint_drained_at = cycle;
      for (int g = 0; g < NumGroups; g++)
      if (state.active[g] && !sweep_now[g] && maint_pending && !state.off[g] && !off_now[g])
        maint_start = 1'b1;
      if (maint_start && !maint_sweep_seen) maint_sweep_begin(state);

      for (int g = 0; g < NumGroups; g++) begin
        bit active = state.active[g];
        bit off = state.off[g];
        if (off && !off_now[g]) park(table_grp_e'(g));
        if (active && !sweep_now[g]) begin
          sweep_start[g] = cycle;
          waking[g] = off || off_now[g];
          maint_sweeping[g] = maint_pending && !waking[g];
          if (waking[g] && g == GRP_TAGE) wake_sweeps++;
          sweep_tables(table_grp_e'(g));
        end
        if (!active && sweep_now[g]) sweep_end(table_grp_e'(g));
        if (active) begin
          swept_at[g] = cycle;
          if (maint_sweeping[g] || waking[g]) sweep_last[g] = cycle;
          foreach (queue[i]) begin
            if (g == GRP_BTB) queue[i].btb.valid = 1'b0;
            if (g == GRP_BIM) queue[i].bim.valid = 1'b0;
            if (g == GRP_TAGE) queue[i].tage = '0;
          end
          if (g == GRP_BTB) btb_expected.delete();
          if (g == GRP_BIM) bim_expected.delete();
          if (g == GRP_TAGE) begin
            foreach (tage_expected[t]) tage_expected[t].delete();
            if (!sweep_now[g]) begin
              use_alt_swept = tage_state.use_alt;
              use_alt_swept_cycle = cycle;
            end
            tage_state = TageStateInit;
          end
        end
        if (active || off) closed_at[g] = cycle;
        sweep_now[g] = active;
        off_now[g] = off;
        closed_now[g] = active || off;
      end
      mark_swept_reads();
      if (r7_armed && r7_until >= 0 && cycle >= r7_until) r7_armed = 1'b0;
    endfunction

    // The sweep of the group ended in the cycle before. After a flush by ASID, writes of
    // entries allocated up to now must not fill the flushed hash.
    function void sweep_end(table_grp_e group);
      if (maint_sweeping[group] && group == GRP_BTB && maint_req.op == MAINT_FLUSH_ASID) begin
        r7_armed = 1'b1;
        r7_hash = asid_hash(maint_req.asid);
        r7_sweep_last = sweep_last[group];
        r7_until = -1;
      end
      waking[group] = 1'b0;
      maint_sweeping[group] = 1'b0;
    endfunction

    // The entry at the train pointer writes nothing to the group. An entry committed after an
    // operation was accepted and trained before its sweep starts is not dropped, because the
    // sweep reinitializes or drops whatever it writes.
    function bit group_dropped(table_grp_e group, ftq_slot_t slot);
      if (closed_now[group]) return 1'b1;
      return drop_alloc_before_sweep_end && sweep_last[group] >= 0 &&
          slot.alloc_cycle <= sweep_last[group];
    endfunction

    // The design's drop decision for the groups the model follows
    function void check_drop(int idx, vaddr_t pc, table_grp_e group, bit dropped);
      bit seen = sweep_seen.active[group] || sweep_seen.off[group] || sweep_seen.drop[group];
      check($sformatf("writes dropped for group %0d", group), idx, pc, dropped, seen);
    endfunction

    // Reads of the BTB that hit a way kept by a flush by ASID
    function void note_kept_hits(bkw_rd_req_t rd);
      logic [BtbSetW-1:0] set = btb_set(rd.pc);
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        bkw_btb_entry_t entry = tables.btb[set][w];
        if (kept_way[set][w] && btb_entry_valid(entry) && entry.tag == btb_tag(rd.pc) &&
            entry.priv == rd.priv && entry.asid_hash == rd.asid_hash) begin
          kept_hits++;
          return;
        end
      end
    endfunction

    // SAVED VALUES KEPT CURRENT
    // A block in S1 or S2 when a sweep of the group starts drops the writes before it
    function longint patch_start(table_grp_e group, longint read_cycle);
      if (sweep_start[group] > read_cycle && sweep_start[group] <= cycle) return sweep_start[group];
      return read_cycle;
    endfunction

    function void patch_btb(ref bkw_ftq_entry_t entry, input bkw_btb_wr_t wr);
      if (wr.set != btb_set(entry.block.start_pc)) return;
      for (int way = 0; way < BKW_CFG.btb_ways; way++) begin
        bkw_btb_entry_t written = wr.entry[way];
        bit valid = btb_entry_valid(written);
        bit hit;
        if (!wr.way_en[way]) continue;
        hit = valid && written.tag == btb_tag(entry.block.start_pc) &&
            written.priv == entry.block.priv && written.asid_hash == entry.block.asid_hash;
        entry.meta.btb.way_valid[way] = valid;
        entry.meta.btb.way_hit[way] = hit;
        entry.meta.btb.way_off[way] = valid ? written.off : '0;
        for (int i = 0; i < 2; i++) begin
          bkw_slot_t slot = entry.block.slot[i];
          if (!slot.valid || slot.way != way || !hit || entry.meta.btb.slot_l2[i]) continue;
          if (written.off != slot.off || written.br_type != slot.br_type) continue;
          entry.block.slot[i].rvc = written.rvc;
          if (way < 2) entry.block.slot[i].target[BtbShortW:1] = written.target[BtbShortW-1:0];
          else entry.block.slot[i].target[BtbLongW:1] = written.target;
        end
      end
    endfunction

    function void patch_bim(ref bkw_ftq_entry_t entry, input bkw_bim_wr_t wr);
      if (wr.row != bim_row(entry.block.start_pc)) return;
      for (int lane = 0; lane < BimLanes; lane++)
      if (wr.lane_en[lane]) entry.meta.bim[lane] = wr.data[lane];
    endfunction

    // High columns are not applied, so hit bits stay as read
    function void patch_tage(ref bkw_ftq_entry_t entry, input int table_idx, bkw_tage_wr_t wr);
      int number = table_idx + 1;
      if (!entry.meta.tage.read || wr.row != entry.meta.tage.index[table_idx]) return;
      for (int s = 0; s < 2; s++) begin
        if (!wr.lane_en[2*s]) continue;
        entry.meta.tage.slot[s].useful[table_idx] = wr.data[s].useful;
        if (entry.meta.tage.slot[s].provider == number)
          entry.meta.tage.slot[s].provider_ctr = wr.data[s].ctr;
        if (entry.meta.tage.slot[s].alt == number) entry.meta.tage.slot[s].alt_ctr = wr.data[s].ctr;
      end
    endfunction

    // Entry with every write that landed before cycle upto applied
    function bkw_ftq_entry_t patched(ftq_slot_t slot, longint upto);
      bkw_ftq_entry_t entry = slot.entry;
      foreach (landed[i]) begin
        landed_t w = landed[i];
        if (w.cycle >= upto || w.cycle < slot.patch_from[w.group]) continue;
        case (w.group)
          GRP_BTB: patch_btb(entry, w.btb);
          GRP_BIM: patch_bim(entry, w.bim);
          default: patch_tage(entry, w.table_idx, w.tage);
        endcase
      end
      return entry;
    endfunction

    function void note_landed(table_grp_e group, int table_idx, bkw_btb_wr_t btb, bkw_bim_wr_t bim,
                              bkw_tage_wr_t tage);
      landed.push_back('{cycle: cycle, group: group, table_idx: table_idx, btb: btb, bim: bim,
                       tage: tage});
    endfunction

    // Writes older than every block still to train are not needed. Reads are in
    // order, so the oldest untrained entry holds the first cycle still needed.
    function void prune_landed();
      longint oldest = cycle;
      if (inflight.size() > 0) oldest = inflight[0].cycle;
      if (train_n != alloc_n) begin
        ftq_slot_t slot = ftq[slot_of(train_n)];
        foreach (slot.patch_from[g]) if (slot.patch_from[g] < oldest) oldest = slot.patch_from[g];
      end
      while (landed.size() > 0 && landed[0].cycle < oldest) void'(landed.pop_front());
    endfunction

    // TRAINING
    function void train_offer();
      if (train_n != commit_n && train_shown < 0) train_shown = cycle;
    endfunction

    function way_view_t view_way(bkw_ftq_entry_t entry, int way, bit use_queue);
      logic [BtbSetW-1:0] set = btb_set(entry.block.start_pc);
      way_view_t view;
      view.valid = entry.meta.btb.way_valid[way];
      view.hit   = entry.meta.btb.way_hit[way];
      view.off   = entry.meta.btb.way_off[way];
      view.known = 1'b0;
      view.entry = '0;
      for (int i = 0; i < 2; i++) begin
        bkw_slot_t slot = entry.block.slot[i];
        if (slot.valid && slot.way == way && !entry.meta.btb.slot_l2[i]) begin
          view.known = 1'b1;
          view.entry.off = slot.off;
          view.entry.br_type = slot.br_type;
          view.entry.rvc = slot.rvc;
          view.entry.target = target_field(slot.target, way >= 2);
        end
      end
      if (use_queue)
        for (int q = queue.size() - 1; q >= 0; q--)
        if (queue[q].btb.valid && queue[q].btb.set == set && queue[q].btb.way_en[way]) begin
          bkw_btb_entry_t stored = queue[q].btb.entry[way];
          view.valid = btb_entry_valid(stored);
          view.hit = view.valid && stored.tag == btb_tag(entry.block.start_pc) &&
              stored.priv == entry.block.priv && stored.asid_hash == entry.block.asid_hash;
          view.off = stored.off;
          view.known = 1'b1;
          view.entry = stored;
          forwarded++;
          break;
        end
      return view;
    endfunction

    function bit entry_differs(way_view_t view, bkw_btb_entry_t next, int way);
      if (!view.known) return 1'b1;
      if (view.entry.br_type != next.br_type || view.entry.rvc != next.rvc) return 1'b1;
      if (way < 2) return view.entry.target[BtbShortW-1:0] != next.target[BtbShortW-1:0];
      return view.entry.target != next.target;
    endfunction

    // One placement of a record. A placement in place is kept only when it changes the way.
    // The way counts as used by the record either way.
    function void place(ref bkw_btb_wr_t wr, ref logic [3:0] used, input way_view_t view[4],
                        int preferred, bkw_btb_entry_t next, vaddr_t br_pc, vaddr_t target,
                        bit move);
      logic [3:0] hit_at_off;
      logic [3:0] fits;
      logic [3:0] valid;
      logic fill;
      int way;
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        hit_at_off[w] = view[w].hit && view[w].off == next.off;
        fits[w] = fits_way(next.br_type, br_pc, target, w);
        valid[w] = view[w].valid;
      end
      way = place_way(preferred, hit_at_off, fits, valid, used, next.off,
                      fits_short(br_pc, target), fits_way(next.br_type, br_pc, target, 2), fill);
      if (way < 0) return;
      used[way] = 1'b1;
      next.target = target_field(target, way >= 2);
      if (!fill && !entry_differs(view[way], next, way)) return;
      if (fill) btb_fills++;
      if (fill && valid[way]) begin
        btb_replacements++;
        wr.replace[way] = 1'b1;
      end
      wr.way_en[way] = 1'b1;
      wr.move[way] = move;
      wr.entry[way] = next;
    endfunction

    // L2 slots that the entry moves: resolved with their type, trained, and not swept
    function logic [1:0] moved_slots(bkw_ftq_entry_t entry);
      logic [1:0] moved = '0;
      if (entry.meta.btb.swept) return moved;
      for (int s = 0; s < 2; s++)
      moved[s] = entry.meta.btb.slot_l2[s] && entry.block.slot[s].valid &&
          entry.outcome.slot[s].valid && trained_off(entry, entry.block.slot[s].off);
      return moved;
    endfunction

    function bkw_btb_wr_t train_btb(bkw_ftq_entry_t entry, bit use_queue);
      bkw_btb_wr_t wr = '0;
      bkw_block_t block = entry.block;
      bkw_final_branch_t branch;
      way_view_t view[BKW_CFG.btb_ways];
      logic [3:0] used = '0;
      logic [1:0] moved;
      int final_slot = -1;
      bkw_btb_entry_t next;

      if (entry.meta.btb.swept) return wr;
      for (int w = 0; w < BKW_CFG.btb_ways; w++) view[w] = view_way(entry, w, use_queue);
      next = '0;
      next.tag = btb_tag(block.start_pc);
      next.priv = block.priv;
      next.asid_hash = block.asid_hash;
      moved = moved_slots(entry);

      // Final taken branch, none for a trapped entry
      branch = find_final_branch(block, entry.outcome);
      if (branch.found) begin
        bit from_l2;
        int preferred = -1;
        vaddr_t br_pc = slot_pc(block.start_pc, block.end_off);
        if (!branch.extra) final_slot = branch.slot;
        from_l2 = final_slot >= 0 && entry.meta.btb.slot_l2[final_slot];
        if (final_slot >= 0 && !from_l2) preferred = block.slot[final_slot].way;
        next.off = block.end_off;
        next.br_type = branch.br_type;
        next.rvc = branch.rvc;
        place(wr, used, view, preferred, next, br_pc, branch.target, from_l2);
      end

      // Moves of the other L2 slots, slot 0 first, with the slot's rebuilt target
      for (int s = 0; s < 2; s++) begin
        bkw_slot_t slot = block.slot[s];
        if (!moved[s] || s == final_slot) continue;
        next.off = slot.off;
        next.br_type = slot.br_type;
        next.rvc = slot.rvc;
        place(wr, used, view, -1, next, slot_pc(block.start_pc, slot.off), slot.target, 1'b1);
      end

      wr.valid = wr.way_en != '0;
      if (wr.valid) wr.set = btb_set(block.start_pc);
      return wr;
    endfunction

    function bkw_bim_wr_t train_bim(bkw_ftq_entry_t entry, bit use_queue);
      bkw_bim_wr_t wr = '0;
      logic [BimIdxW-1:0] row = bim_row(entry.block.start_pc);
      bkw_bim_row_t old_row = entry.meta.bim;
      bkw_bim_row_t new_row;
      off_t offs[$];
      bit dirs[$];

      if (use_queue)
        for (int lane = 0; lane < BimLanes; lane++)
        for (int q = queue.size() - 1; q >= 0; q--)
        if (queue[q].bim.valid && queue[q].bim.row == row && queue[q].bim.lane_en[lane]) begin
          old_row[lane] = queue[q].bim.data[lane];
          forwarded++;
          break;
        end

      // Trained conditional branches in offset order. A slot whose block read the
      // tagged tables trains here only when the base provided.
      for (int o = 0; o < 16; o++) begin
        bit in_range = trained_off(entry, off_t'(o));
        for (int i = 0; i < 2; i++)
        if (entry.block.slot[i].valid && entry.block.slot[i].off == o &&
            entry.block.slot[i].br_type == BR_COND && entry.outcome.slot[i].valid && in_range &&
            (!entry.meta.tage.read || entry.meta.tage.slot[i].provider == 0)) begin
          offs.push_back(off_t'(o));
          dirs.push_back(entry.outcome.slot[i].taken);
        end
        if (entry.outcome.extra.valid && entry.outcome.extra.off == o &&
            entry.outcome.extra.br_type == BR_COND && in_range) begin
          offs.push_back(off_t'(o));
          dirs.push_back(entry.outcome.extra.taken);
        end
      end

      new_row = old_row;
      foreach (offs[k]) begin
        int lane = offs[k][3:2];
        int bit_idx = offs[k][1:0];
        logic [1:0] counter = {new_row[lane][bit_idx], new_row[lane][BimLaneW-1]};
        if (dirs[k] && counter != 2'd3) counter++;
        if (!dirs[k] && counter != 2'd0) counter--;
        new_row[lane][bit_idx] = counter[1];
        new_row[lane][BimLaneW-1] = counter[0];
      end

      for (int lane = 0; lane < BimLanes; lane++) wr.lane_en[lane] = new_row[lane] != old_row[lane];
      if (wr.lane_en == '0) return '0;
      wr.valid = 1'b1;
      wr.row   = row;
      wr.data  = new_row;
      return wr;
    endfunction

    function int unsigned trained_conds(bkw_ftq_entry_t entry);
      logic [1:0] cond = cond_slots(entry.block);
      bkw_extra_outcome_t extra = entry.outcome.extra;
      int unsigned count = 0;
      for (int i = 0; i < 2; i++)
      if (cond[i] && entry.outcome.slot[i].valid && trained_off(entry, entry.block.slot[i].off))
        count++;
      if (extra.valid && extra.br_type == BR_COND && trained_off(entry, extra.off)) count++;
      return count;
    endfunction

    // Lane of a tagged table as training sees it. Forwarding works per write
    // column, so the low column (counter, useful bit, tag[3:0]) and the rest of
    // the tag are known separately. The counter is known for the provider, the
    // alternate and a forwarded low column, the high tag bits for a hit and a
    // forwarded high column.
    typedef struct {
      bkw_tage_entry_t entry;
      bit known;
      bit known_high;
      bit gone;
    } tage_view_t;

    function tage_view_t tage_view(bkw_ftq_entry_t entry, int s, int table_idx, bit use_queue);
      bkw_tage_meta_t meta = entry.meta.tage;
      bkw_tage_slot_meta_t slot = meta.slot[s];
      int number = table_idx + 1;
      logic [TageTagMaxW-1:0] tag = meta.tag[table_idx];
      bit low_found = 1'b0;
      bit high_found = 1'b0;
      tage_view_t view;
      view.entry = '0;
      view.entry.useful = slot.useful[table_idx];
      view.known = slot.provider == number || slot.alt == number;
      view.known_high = slot.hit[table_idx];
      view.gone = 1'b0;
      if (view.known) view.entry.ctr = slot.provider == number ? slot.provider_ctr : slot.alt_ctr;
      if (slot.hit[table_idx]) view.entry.tag = tag;
      if (!use_queue) return view;

      for (int q = queue.size() - 1; q >= 0; q--) begin
        bkw_tage_wr_t wr = queue[q].tage[table_idx];
        if (!wr.valid || wr.row != meta.index[table_idx]) continue;
        if (wr.lane_en[2*s] && !low_found) begin
          low_found = 1'b1;
          view.known = 1'b1;
          view.entry.ctr = wr.data[s].ctr;
          view.entry.useful = wr.data[s].useful;
          view.entry.tag[3:0] = wr.data[s].tag[3:0];
          if (wr.data[s].tag[3:0] != tag[3:0]) view.gone = 1'b1;
          forwarded++;
        end
        if (wr.lane_en[2*s+1] && !high_found) begin
          high_found = 1'b1;
          view.known_high = 1'b1;
          view.entry.tag[TageTagMaxW-1:4] = wr.data[s].tag[TageTagMaxW-1:4];
          if (tage_tag_high(wr.data[s].tag, number) != tage_tag_high(tag, number)) view.gone = 1'b1;
          forwarded++;
        end
      end
      return view;
    endfunction

    // Training of the tagged tables for one entry. The state is advanced here and
    // kept by the caller only when the entry produces a record.
    function void train_tage(bkw_ftq_entry_t entry, bit use_queue, ref tage_state_t state,
                             output tage_writes_t wr, output logic [TageTables-1:0][1:0] aged);
      bkw_tage_meta_t meta = entry.meta.tage;
      logic [1:0] cond = cond_slots(entry.block);
      wr   = '0;
      aged = '0;
      if (!meta.read) return;

      for (int s = 0; s < 2; s++) begin
        bkw_tage_slot_meta_t slot = meta.slot[s];
        tage_view_t view[TageTables];
        bkw_tage_entry_t next[TageTables];
        bit touched[TageTables];
        bit allocated[TageTables];
        bit unknown_aged[TageTables];
        bit outcome;
        bit provider_dir;
        bit alt_dir;
        bit weak_right;
        int provider = slot.provider;
        int alt = slot.alt;

        if (!cond[s] || !entry.outcome.slot[s].valid) continue;
        if (!trained_off(entry, entry.block.slot[s].off)) continue;
        outcome = entry.outcome.slot[s].taken;
        for (int t = 0; t < TageTables; t++) begin
          view[t] = tage_view(entry, s, t, use_queue);
          next[t] = view[t].entry;
          touched[t] = 1'b0;
          allocated[t] = 1'b0;
          unknown_aged[t] = 1'b0;
        end
        if (alt == 0) alt_dir = bim_dir(entry.meta.bim, entry.block.slot[s].off);
        else if (view[alt-1].gone) alt_dir = tage_taken(slot.alt_ctr);
        else alt_dir = tage_taken(view[alt-1].entry.ctr);

        // Provider counter, use-alternate counter, useful bit
        if (provider != 0 && !view[provider-1].gone) begin
          bkw_tage_entry_t old = view[provider-1].entry;
          provider_dir = tage_taken(old.ctr);
          if (provider_dir != alt_dir || tage_weak(old.ctr))
            next[provider-1].ctr = tage_ctr_step(old.ctr, outcome);
          touched[provider-1] = 1'b1;
          if (tage_weak(old.ctr) && !old.useful && provider_dir != alt_dir) begin
            if (alt_dir == outcome && state.use_alt != tage_use_alt_t'(7)) state.use_alt++;
            if (alt_dir != outcome && state.use_alt != tage_use_alt_t'(-8)) state.use_alt--;
          end
          if (provider_dir != alt_dir) begin
            next[provider-1].useful = provider_dir == outcome;
            if (next[provider-1].useful && !old.useful && !tage_weak(old.ctr) && state.credit != '1)
              state.credit++;
          end
        end

        // Allocation, except where a weak provider gave the outcome and the alternate was chosen
        weak_right = provider != 0 && tage_weak(slot.provider_ctr) &&
            tage_taken(slot.provider_ctr) == outcome;
        if (slot.tage_taken != outcome && provider != TageTables && !weak_right) begin
          bit pick_second;
          bit allowed = 1'b1;
          int first = -1;
          int second = -1;
          state.lfsr = lfsr_step(state.lfsr, pick_second);
          state.attempts++;
          if (state.credit == 0) allowed = state.attempts == 0;
          for (int t = provider; t < TageTables; t++)
          if (!view[t].entry.useful) begin
            if (first < 0) first = t;
            else if (second < 0) second = t;
          end
          if (first < 0) begin
            tage_failures++;
            state.failures++;
            if (state.failures == 0) begin
              tage_aged++;
              next[provider].useful = 1'b0;
              touched[provider] = 1'b1;
              if (!view[provider].known) begin
                bkw_tage_entry_t stored = tables.tage[provider][meta.index[provider]][s];
                unknown_aged[provider] = 1'b1;
                next[provider].ctr = stored.ctr;
                next[provider].tag = stored.tag;
              end
            end
          end else if (!allowed) begin
            tage_throttled++;
          end else begin
            int target = pick_second && second >= 0 ? second : first;
            tage_allocations++;
            next[target].ctr = outcome ? '0 : '1;
            next[target].useful = 1'b0;
            next[target].tag = meta.tag[target];
            touched[target] = 1'b1;
            allocated[target] = 1'b1;
            if (state.credit != 0) state.credit--;
          end
        end

        // Columns that change
        for (int t = 0; t < TageTables; t++) begin
          bit low;
          bit high;
          if (!touched[t]) continue;
          if (unknown_aged[t]) begin
            low  = 1'b1;
            high = 1'b0;
          end else begin
            low = !view[t].known || next[t].ctr != view[t].entry.ctr ||
                next[t].useful != view[t].entry.useful ||
                (allocated[t] && next[t].tag[3:0] != view[t].entry.tag[3:0]);
            high = allocated[t] && (!view[t].known_high || tage_tag_high(next[t].tag, t + 1) !=
                                    tage_tag_high(view[t].entry.tag, t + 1));
          end
          if (!low && !high) continue;
          if (allocated[t]) tage_columns_alloc += int'(low) + int'(high);
          else if (t != provider - 1) tage_columns_aging++;
          else if (next[t].ctr != view[t].entry.ctr) tage_columns_ctr++;
          else tage_columns_useful++;
          wr[t].valid = 1'b1;
          wr[t].row = meta.index[t];
          wr[t].lane_en[2*s] = low;
          wr[t].lane_en[2*s+1] = high;
          wr[t].data[s] = next[t];
          aged[t][s] = unknown_aged[t];
        end
      end
    endfunction

    // BRANCH REPORT
    // Direction of slot s of an entry from the tables as they stand, with every write still
    // queued applied, the entry's own checkpoint, and the current training state and threshold
    function repredict_t repredict(bkw_ftq_entry_t entry, int s);
      bkw_tage_meta_t meta = entry.meta.tage;
      bkw_bim_row_t bim = tables.bim[bim_row(entry.block.start_pc)];
      bkw_tage_entry_t [TageTables-1:0] lanes;
      bkw_tage_slot_meta_t tage;
      bkw_sc_slot_meta_t sc;
      bkw_slot_t slot = entry.block.slot[s];
      repredict_t result = '{dir: 1'b0, provider: 0, ctr: '0};

      foreach (bim_expected[k])
      if (bim_expected[k].wr.row == bim_row(entry.block.start_pc))
        for (int lane = 0; lane < BimLanes; lane++)
        if (bim_expected[k].wr.lane_en[lane]) bim[lane] = bim_expected[k].wr.data[lane];
      result.dir = bim_dir(bim, slot.off);
      if (!meta.read || !slot.valid || slot.br_type != BR_COND) return result;

      for (int t = 0; t < TageTables; t++) begin
        lanes[t] = tables.tage[t][meta.index[t]][s];
        for (int k = 0; k < tage_expected[t].size(); k++) begin
          bkw_tage_wr_t wr = tage_expected[t][k].wr;
          if (wr.row != meta.index[t]) continue;
          if (wr.lane_en[2*s]) begin
            lanes[t].ctr = wr.data[s].ctr;
            lanes[t].useful = wr.data[s].useful;
            lanes[t].tag[3:0] = wr.data[s].tag[3:0];
          end
          if (wr.lane_en[2*s+1]) lanes[t].tag[TageTagMaxW-1:4] = wr.data[s].tag[TageTagMaxW-1:4];
        end
      end
      tage = tage_slot_predict(lanes, meta.tag, result.dir, tage_state.use_alt);
      result.dir = tage.tage_taken;
      result.provider = tage.provider;
      result.ctr = tage.provider_ctr;
      if (!entry.meta.sc.slot[s].used) return result;

      sc = sc_slot_predict(entry.block.start_pc, entry.ckpt, s, tage.tage_taken,
                           tage_confident(tage.provider, tage.provider_ctr),
                           entry.meta.sc.slot[s].oh_j, entry.meta.sc.slot[s].oh_j1, sc_thr, -1);
      if (!sc.sum[ScSumW-1] != tage.tage_taken && sc.above) result.dir = !sc.sum[ScSumW-1];
      return result;
    endfunction

    // Offsets of the entry's window that the BTB holds for its block, with queued fills
    function logic [15:0] btb_offsets(bkw_ftq_entry_t entry);
      vaddr_t pc = entry.block.start_pc;
      btb_set_t ways = tables.btb[btb_set(pc)];
      logic [15:0] held = '0;
      foreach (btb_expected[k])
      if (btb_expected[k].wr.set == btb_set(pc))
        for (int w = 0; w < BKW_CFG.btb_ways; w++)
        if (btb_expected[k].wr.way_en[w]) ways[w] = btb_expected[k].wr.entry[w];
      foreach (ways[way])
      if (btb_entry_valid(ways[way]) && ways[way].tag == btb_tag(pc) &&
          ways[way].priv == entry.block.priv && ways[way].asid_hash == entry.block.asid_hash)
        held[ways[way].off] = 1'b1;
      return held;
    endfunction

    // Cause of the conditional mispredict that truncated an entry, taken at its training
    function void classify_mispredict(ftq_slot_t slot);
      bkw_ftq_entry_t entry = slot.entry;
      int slot_idx = -1;
      bit outcome;
      misp_cause_e cause;
      repredict_t now = '{dir: 1'b0, provider: -1, ctr: '0};

      if (!entry.outcome.truncated || entry.outcome.trap) return;
      for (int i = 0; i < 2; i++)
      if (entry.block.slot[i].valid && entry.block.slot[i].off == entry.block.end_off &&
          entry.outcome.slot[i].valid)
        slot_idx = i;
      if (slot_idx >= 0) begin
        if (entry.block.slot[slot_idx].br_type != BR_COND) return;
        outcome = entry.outcome.slot[slot_idx].taken;
      end else begin
        if (!entry.outcome.extra.valid || entry.outcome.extra.br_type != BR_COND ||
            entry.outcome.extra.off != entry.block.end_off)
          return;
        outcome = entry.outcome.extra.taken;
      end

      if (slot.alloc_cycle <= swept_at[GRP_BTB] || slot.alloc_cycle <= swept_at[GRP_BIM] ||
          slot.alloc_cycle <= swept_at[GRP_TAGE])
        cause = CAUSE_SWEEP;
      else if (slot_idx < 0 && slot.queued_offs[entry.block.end_off]) cause = CAUSE_QUEUED;
      else if (slot_idx < 0 && btb_offsets(entry)[entry.block.end_off]) cause = CAUSE_DELAY;
      else if (slot_idx < 0) cause = CAUSE_BTB_WAY;
      else if (slot.queued_dir[slot_idx] == outcome) cause = CAUSE_QUEUED;
      else begin
        now = repredict(entry, slot_idx);
        // Allocation and write-rule causes need the model's record and are told apart later
        cause = now.dir == outcome ? CAUSE_DELAY : CAUSE_OTHER;
      end
      misp_pc.push_back(slot_pc(entry.block.start_pc, entry.block.end_off));
      misp_cause.push_back(cause);
      misp_provider.push_back(now.provider);
      misp_ctr.push_back(now.ctr);
    endfunction

    // The design's drop decision matches the model's, and the R7 window closes once
    // an entry allocated after the flush has trained
    function void train_drop_checks(int idx, ftq_slot_t slot);
      vaddr_t pc = slot.entry.block.start_pc;
      check_drop(idx, pc, GRP_BTB, group_dropped(GRP_BTB, slot));
      check_drop(idx, pc, GRP_BIM, group_dropped(GRP_BIM, slot));
      if (tage_on) check_drop(idx, pc, GRP_TAGE, group_dropped(GRP_TAGE, slot));
      if (sc_on) check_drop(idx, pc, GRP_SC, group_dropped(GRP_SC, slot));
      if (r7_armed && slot.alloc_cycle <= r7_sweep_last && slot.entry.block.taken &&
          slot.entry.block.asid_hash == r7_hash)
        r7_entries++;
      if (r7_armed && r7_until < 0 && slot.alloc_cycle > r7_sweep_last)
        r7_until = cycle + FirstWrite;
    endfunction

    function void train(bkw_ftq_entry_t seen);
      int idx = slot_of(train_n);
      ftq_slot_t slot = ftq[idx];
      vaddr_t pc = slot.entry.block.start_pc;
      record_t record;
      tage_state_t next_state;
      logic [TageTables-1:0][1:0] aged;
      bit any_tage = 1'b0;
      bit btb_dropped;
      bit bim_dropped;
      bit tage_dropped;
      logic [3:0] btb_blind;
      logic [3:0] vic_known;
      logic [3:0] tage_blinds[TageTables];

      if (train_n == commit_n) begin
        mismatch("train handshake on an uncommitted entry", idx, pc, commit_n, train_n);
        return;
      end
      trains++;

      // The port holds the writes up to two cycles before the entry was first offered.
      // Writes after that reach training only through the queue.
      if (train_shown < 0) train_shown = cycle;
      slot.entry  = patched(slot, train_shown - 1);
      train_shown = -1;
      compare_block("train.block", idx, slot.entry.block, seen.block,
                    !slot.entry.outcome.truncated);
      compare_meta("train.meta", idx, pc, slot.entry.meta, seen.meta, cond_slots(slot.entry.block));
      compare_sc_meta("train.meta", idx, slot.entry.block, slot.entry.meta.sc, seen.meta.sc);
      compare_ckpt("train", idx, pc, slot.entry.ckpt, seen.ckpt, slot.entry.leave, seen.leave);
      compare_outcome(idx, pc, slot.entry.outcome, seen.outcome);
      train_n++;
      sc_accept(slot.entry, idx);
      rule_swept = sc_on && group_dropped(GRP_SC, slot);
      tgt_accept(slot.entry, idx, slot, seen);

      cond_trained += trained_conds(slot.entry);
      if (branch_report) classify_mispredict(slot);
      record = '{valid: 1'b0, btb: '0, bim: '0, tage: '0};
      next_state = tage_state;
      aged = '0;
      btb_dropped = group_dropped(GRP_BTB, slot);
      bim_dropped = group_dropped(GRP_BIM, slot);
      tage_dropped = !tage_on || group_dropped(GRP_TAGE, slot);
      train_drop_checks(idx, slot);
      if (btb_dropped || bim_dropped || (tage_on && tage_dropped)) dropped_by_sweep++;
      if (!btb_dropped) record.btb = train_btb(slot.entry, 1'b1);
      if (!bim_dropped) record.bim = train_bim(slot.entry, 1'b1);
      if (!tage_dropped) train_tage(slot.entry, 1'b1, next_state, record.tage, aged);
      tage_state = next_state;
      for (int t = 0; t < TageTables; t++) any_tage |= record.tage[t].valid;
      if (!record.btb.valid && !record.bim.valid && !any_tage) return;

      btb_blind = '0;
      vic_known = '0;
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        btb_blind[w] = record.btb.way_en[w] && !way_known(slot.entry, w);
        vic_known[w] = record.btb.replace[w] && queued_way(record.btb.set, w, VictimRecords);
      end
      for (int t = 0; t < TageTables; t++) tage_blinds[t] = tage_blind(slot.entry, t);

      record.valid = 1'b1;
      queue.push_back(record);
      if (queue.size() > BKW_CFG.updq_entries) void'(queue.pop_front());
      if (record.btb.valid)
        btb_expected.push_back('{wr: record.btb, blind: btb_blind, vic_known: vic_known,
                               cycle: cycle, ftq_idx: idx, start_pc: pc});
      if (record.bim.valid)
        bim_expected.push_back('{wr: record.bim, blind: slot.bim_unread, cycle: cycle, ftq_idx: idx,
                               start_pc: pc});
      for (int t = 0; t < TageTables; t++)
      if (record.tage[t].valid)
        tage_expected[t].push_back('{wr: record.tage[t], aged: aged[t], blind: tage_blinds[t],
                                   cycle: cycle, ftq_idx: idx, start_pc: pc});
    endfunction

    // CORRECTOR TRAINING
    function void sc_accept(bkw_ftq_entry_t entry, int idx);
      rule_valid = 1'b1;
      rule_cycle = cycle + 1;
      rule_swept = sweep_now[GRP_SC];
      rule_entry = entry;
      rule_idx = idx;
    endfunction

    function logic [ScCtrW-1:0] sc_ctr_step(logic [ScCtrW-1:0] ctr, bit taken);
      logic signed [ScCtrW-1:0] value = ctr;
      if (taken && value != ScCtrMax) return ctr + 1'b1;
      if (!taken && value != -ScCtrMax - 1) return ctr - 1'b1;
      return ctr;
    endfunction

    function void sc_thr_step(bit sc_wrong);
      sc_thr_ctr += sc_wrong ? 1 : -1;
      if (sc_thr_ctr == 31) begin
        if (sc_thr < ScThrMax) sc_thr++;
        sc_thr_ctr = 0;
        sc_thr_moves++;
      end else if (sc_thr_ctr == -32) begin
        if (sc_thr > ScThrMin) sc_thr--;
        sc_thr_ctr = 0;
        sc_thr_moves++;
      end
    endfunction

    // Corrector and outcome-history writes of one entry, with the counters as the
    // tables hold them now. The threshold moves here.
    function void train_sc(bkw_ftq_entry_t entry, output bkw_sc_wr_t sc_wr,
                           output bkw_imli_wr_t imli_wr);
      vaddr_t pc = entry.block.start_pc;
      logic [1:0] cond = cond_slots(entry.block);
      sc_wr   = '0;
      imli_wr = '0;
      for (int s = 0; s < 2; s++) begin
        bkw_slot_t slot = entry.block.slot[s];
        bkw_sc_slot_meta_t meta = entry.meta.sc.slot[s];
        bit outcome;
        bit sc_dir;
        if (!cond[s] || !entry.outcome.slot[s].valid || !trained_off(entry, slot.off)) continue;
        outcome = entry.outcome.slot[s].taken;
        imli_wr.en[s] = 1'b1;
        imli_wr.idx[s] = imli_oh_index(pc, slot.off[3:1], entry.ckpt.imli);
        imli_wr.taken[s] = outcome;
        if (!meta.used) continue;

        sc_trained++;
        sc_dir = !meta.sum[ScSumW-1];
        if (sc_dir != meta.lane[1]) sc_thr_step(sc_dir != outcome);
        if (sc_dir == outcome && meta.above) continue;
        for (int t = 0; t < NumScTables; t++) begin
          int idx = sc_entry(t, pc, entry.ckpt, meta.lane, meta.oh_j, meta.oh_j1);
          logic [ScCtrW-1:0] old = tables.sc[t][s][idx];
          logic [ScCtrW-1:0] next = sc_ctr_step(old, outcome);
          if (!sc_table_on(t) || next == old) continue;
          sc_wr[t][s] = '{en: 1'b1, idx: ScBiasIdxW'(idx), ctr: next};
        end
      end
    endfunction

    function int sc_idx_width(int table_idx);
      return table_idx == 0 ? ScBiasIdxW : ScRowW;
    endfunction

    function void apply_sc(bkw_sc_wr_t sc_wr, bkw_imli_wr_t imli_wr, longint at);
      for (int t = 0; t < NumScTables; t++)
      for (int lane = 0; lane < 2; lane++)
      if (sc_wr[t][lane].en) begin
        int idx = int'(sc_wr[t][lane].idx) & ((1 << sc_idx_width(t)) - 1);
        tables.write_sc(t, lane, idx, sc_wr[t][lane].ctr, at);
      end
      for (int s = 0; s < 2; s++) if (imli_wr.en[s]) tables.write_oh(imli_wr.idx[s], imli_wr.taken[s], at);
    endfunction

    // Rule stage of the entry accepted in the cycle before. Its writes land at the end
    // of this cycle, after this cycle's reads, and the threshold is seen by S1 from
    // the next cycle. A sweep holds the threshold and shows no writes.
    function void sc_rule_stage(bkw_sc_wr_t seen_sc, bkw_imli_wr_t seen_imli);
      bkw_sc_wr_t want_sc = '0;
      bkw_imli_wr_t want_imli = '0;
      bit active = rule_valid && rule_cycle == cycle;
      vaddr_t pc = rule_entry.block.start_pc;
      int ftq_idx = active ? rule_idx : -1;
      if (rule_valid && rule_cycle <= cycle) rule_valid = 1'b0;
      if (sweep_now[GRP_SC]) begin
        sc_thr = ScThrInit;
        sc_thr_ctr = 0;
        return;
      end
      if (off_now[GRP_SC]) begin
        logic [NumScTables-1:0][1:0] enables;
        foreach (enables[t, lane]) enables[t][lane] = seen_sc[t][lane].en;
        if (enables != '0 || seen_imli.en != '0)
          mismatch("sc_wr or imli_wr while the corrector group is parked", ftq_idx, pc, 0,
                   {enables, seen_imli.en});
      end
      // The rule stage writes nothing from the first parked cycle on
      if (active && !rule_swept && !off_now[GRP_SC]) train_sc(rule_entry, want_sc, want_imli);

      for (int t = 0; t < NumScTables; t++)
      for (int lane = 0; lane < 2; lane++) begin
        string name = $sformatf("sc_wr[%0d][%0d]", t, lane);
        bkw_sc_lane_wr_t want = want_sc[t][lane];
        bkw_sc_lane_wr_t got = seen_sc[t][lane];
        int width = sc_idx_width(t);
        int idx = int'(got.idx) & ((1 << width) - 1);
        check({name, ".en"}, ftq_idx, pc, want.en, got.en);
        if (got.en !== 1'b1) continue;
        sc_lane_writes++;
        if (want.en) begin
          check({name, ".idx"}, ftq_idx, pc, int'(want.idx) & ((1 << width) - 1), idx);
          check({name, ".ctr"}, ftq_idx, pc, want.ctr, got.ctr);
        end
        if (tables.sc[t][lane][idx] == got.ctr)
          unchanged_write(name, ftq_idx, pc, got, 1'b0);
      end

      check("imli_wr.en", ftq_idx, pc, want_imli.en, seen_imli.en);
      for (int s = 0; s < 2; s++)
      if (want_imli.en[s] && seen_imli.en[s]) begin
        check($sformatf("imli_wr.idx[%0d]", s), ftq_idx, pc, want_imli.idx[s], seen_imli.idx[s]);
        check($sformatf("imli_wr.taken[%0d]", s), ftq_idx, pc, want_imli.taken[s],
              seen_imli.taken[s]);
      end
      if (seen_imli.en[0] === 1'b1) oh_writes++;
      if (seen_imli.en[1] === 1'b1) oh_writes++;
      apply_sc(seen_sc, seen_imli, cycle);
    endfunction

    // Early reads are in order, and a block written without one reads two cycles back
    function void prune_sc_undo();
      longint oldest = cycle - 4;
      if (inflight.size() > 0 && inflight[0].cycle < oldest) oldest = inflight[0].cycle;
      tables.prune_sc(oldest);
    endfunction

    function void report_corrector();
      if (!sc_on) begin
        $display("ref: corrector not compared, sc_wr is not observed");
        return;
      end
      $display("ref: %0d slots used the corrector, %0d overrides, %0d trained", sc_used,
               sc_overrides, sc_trained);
      $display("ref: %0d corrector lane writes, %0d outcome-history writes", sc_lane_writes,
               oh_writes);
      $display("ref: threshold %0d after %0d moves, counter %0d", sc_thr, sc_thr_moves,
               sc_thr_ctr);
      $display("ref: %0d flags would differ with the threshold of the S2 cycle", sc_thr_late);
    endfunction

    // TARGET PREDICTORS
    // Reads replay the tables as they were in the cycle of the stage that read them. Rule-stage
    // writes are stamped with their cycle, so the monitor must call tgt_rule_stage before
    // resolve and ftq_write of the same cycle.
    function ind_lookup_t ind_lookup(vaddr_t pc, priv_t priv, asid_hash_t hash, bkw_spec_t ckpt,
                                     longint since);
      ind_lookup_t result;
      result.provider = 0;
      for (int t = 0; t < IndTables; t++) begin
        bkw_ind_entry_t entry;
        result.index[t] = ind_tagged_index(pc, t, ckpt.folds, ckpt.path, priv, hash);
        result.tag[t] = ind_tagged_tag(pc, t, ckpt.folds, priv, hash);
        entry = targets.tagged_at(t, result.index[t], since);
        result.entry[t] = entry;
        result.hit[t] = entry.valid && entry.tag == result.tag[t];
        result.target[t] = targets.stored_target(entry.target, entry.region, since);
        if (result.hit[t]) result.provider = t + 1;
      end
      return result;
    endfunction

    // Slot targets of S1. A return takes the stack of the block's snapshot as it was in the
    // cycle S1 fired, and the indirect slot the longest tagged hit, else a base hit, of the S0
    // read. The bubble check uses this too. A negative cycle reads the tables as they are now.
    function bkw_slot_t [1:0] s1_targets(vaddr_t pc, priv_t priv, asid_hash_t hash,
                                          bkw_spec_t ckpt, bkw_slot_t [1:0] slots, bit ind_read,
                                          longint read_cycle, longint s1_cycle,
                                          output bkw_ind_meta_t meta);
      int ind_slot = -1;
      bkw_ind_base_t base;
      ind_lookup_t lookup;
      meta = '0;
      for (int i = 1; i >= 0; i--)
      if (slots[i].valid && is_indirect(slots[i].br_type)) ind_slot = i;
      for (int i = 0; i < 2; i++)
      if (slots[i].valid && slots[i].br_type == BR_RET)
        slots[i].target = targets.ras_addr(ckpt.ras, s1_cycle);
      if (!ind_read) return slots;

      meta.base_read = 1'b1;
      meta.tagged_read = 1'b1;
      base = targets.base_at(ind_base_index(pc, priv, hash), read_cycle);
      meta.base_hit = base.valid && base.priv == priv;
      lookup = ind_lookup(pc, priv, hash, ckpt, read_cycle);
      meta.provider = IndProvW'(lookup.provider);
      if (ind_slot < 0) return slots;
      if (lookup.provider != 0) slots[ind_slot].target = lookup.target[lookup.provider-1];
      else if (meta.base_hit)
        slots[ind_slot].target = targets.stored_target(base.target, base.region, read_cycle);
      return slots;
    endfunction

    function void tgt_predict(read_snap_t snap, ref bkw_ftq_entry_t entry,
                              ref bkw_btb_resp_t resp);
      longint s1_since = immediate ? -1 : snap.s1_cycle;
      if (!tgt_on) return;
      resp.slot = s1_targets(snap.rd.pc, snap.rd.priv, snap.rd.asid_hash, entry.ckpt, resp.slot,
                             immediate || snap.ind_read, immediate ? -1 : snap.cycle, s1_since,
                             entry.meta.ind);
      for (int i = 0; i < 2; i++)
      if (resp.slot[i].valid && resp.slot[i].br_type == BR_RET) begin
        if (resp.slot[i].target != targets.ras_addr(entry.ckpt.ras, -1)) ret_slots_late++;
        ret_slots++;
        if (targets.ras_usable(entry.ckpt.ras, s1_since)) ret_slots_spec++;
      end
    endfunction

    // CYCLE EVENTS OF THE TARGET PREDICTORS
    function void tgt_sweep(bkw_sweep_t state);
      bit active = state.active[GRP_IND];
      if (active && !ind_sweeping) begin
        targets.clear_ind(cycle);
        ind_sweeps++;
      end
      ind_sweeping = active;
      ind_closed = active || state.off[GRP_IND];
    endfunction

    // The block in S1 is the newest in flight until S0's block of this cycle is recorded
    function int s1_block();
      int last = inflight.size() - 1;
      if (last < 0 || inflight[last].cycle >= cycle) return -1;
      return last;
    endfunction

    // S1 fires the block it holds when the block's tagged TAGE read shows or, for a block that
    // reads no tagged table, when S2 is empty or writes in this cycle. ftq_write sets the exact
    // cycle again, because a block that S0 fired during a sweep showed no early read and can
    // still hold S2. Call after sweep and before early_read.
    function void s1_step(bit late_seen, bit s2_writes);
      int k = s1_block();
      bit s2_busy = 1'b0;
      if (k < 0 || inflight[k].s1_cycle >= 0) return;
      for (int i = 0; i < k; i++) if (inflight[i].s1_cycle >= 0) s2_busy = 1'b1;
      if (late_seen || (!reads_late(inflight[k]) && (s2_writes || !s2_busy)))
        inflight[k].s1_cycle = cycle;
    endfunction

    function bit reads_late(read_snap_t snap);
      if (!tage_on || closed_now[GRP_TAGE]) return 1'b0;
      return has_cond(s1_resp(snap));
    endfunction

    // Cycle in which S1 fired a block written now. A block without a tagged read moves on in
    // the cycle after its S0 read, or in the cycle of the write before it, whichever is later.
    function longint s1_fire_cycle(read_snap_t snap, longint previous_write);
      if (snap.late) return snap.late_cycle;
      return snap.cycle + 1 > previous_write ? snap.cycle + 1 : previous_write;
    endfunction

    // A sweep of the BTB or bimodal group that started while the block waited in S1
    function void sweep_in_s1(ref read_snap_t snap, input longint s1_cycle);
      if (sweep_start[GRP_BTB] > snap.cycle && sweep_start[GRP_BTB] <= s1_cycle)
        snap.btb_swept = 1'b1;
      if (sweep_start[GRP_BIM] > snap.cycle && sweep_start[GRP_BIM] <= s1_cycle) begin
        snap.bim_swept = 1'b1;
        snap.bim = bim_row_init();
      end
    endfunction

    function void tgt_s1_redirect();
      int k = s1_block();
      if (k < 0 || inflight[k].s1_cycle >= 0 && inflight[k].s1_cycle != cycle) return;
      inflight[k].op_cycle = cycle;
      inflight[k].s1_redirect_cycle = cycle;
    endfunction

    // The tagged indirect tables are read in every cycle of early_rd while the indirect group
    // is open. Call after early_read.
    function void tgt_ind_read(bkw_ind_req_t rd, bit early_seen);
      int last = inflight.size() - 1;
      bit want = early_seen && !ind_closed;
      if (!tgt_on) return;
      check("ind_rd.valid", -1, rd.pc, want, rd.valid);
      if (!want || rd.valid !== 1'b1 || last < 0 || inflight[last].cycle != cycle) return;
      check("ind_rd.pc", -1, inflight[last].rd.pc, inflight[last].rd.pc, rd.pc);
      inflight[last].ind_rd_seen = 1'b1;
      inflight[last].ind_req = rd;
      ind_tagged_reads++;
    endfunction

    // Call right after early_read
    function void tgt_early_read(vaddr_t ras_s0_addr, bit known);
      int last = inflight.size() - 1;
      if (last < 0 || inflight[last].cycle != cycle) return;
      inflight[last].ind_read = tgt_on && !ind_closed;
      inflight[last].s0_ras_known = known;
      inflight[last].s0_ras_addr = ras_s0_addr;
      if (inflight[last].ind_read) ind_base_reads++;
    endfunction

    // Checks of a written block that only the target predictors add
    function void tgt_check_write(read_snap_t snap, bkw_ftq_entry_t entry, bkw_ftq_wr_t wr,
                                  int idx);
      vaddr_t pc = entry.block.start_pc;
      if (!tgt_on) return;
      check("ftq_wr.meta.ind.base_read", idx, pc, entry.meta.ind.base_read,
            wr.entry.meta.ind.base_read);
      check("ftq_wr.meta.ind.base_hit", idx, pc, entry.meta.ind.base_hit,
            wr.entry.meta.ind.base_hit);
      check("ftq_wr.meta.ind.tagged_read", idx, pc, entry.meta.ind.tagged_read,
            wr.entry.meta.ind.tagged_read);
      check("ftq_wr.meta.ind.provider", idx, pc, entry.meta.ind.provider,
            wr.entry.meta.ind.provider);
      if (snap.ind_rd_seen) begin
        check("ind_rd.priv", idx, pc, entry.block.priv, snap.ind_req.priv);
        check("ind_rd.asid_hash", idx, pc, entry.block.asid_hash, snap.ind_req.asid_hash);
        check("ind_rd.path", idx, pc, entry.ckpt.path, snap.ind_req.path);
        check("ind_rd.folds.ind_idx", idx, pc, entry.ckpt.folds.ind_idx,
              snap.ind_req.folds.ind_idx);
        check("ind_rd.folds.ind_tag0", idx, pc, entry.ckpt.folds.ind_tag0,
              snap.ind_req.folds.ind_tag0);
        check("ind_rd.folds.ind_tag1", idx, pc, entry.ckpt.folds.ind_tag1,
              snap.ind_req.folds.ind_tag1);
      end
      if (snap.s0_ras_known) begin
        check("ras_s0_addr of the written block", idx, pc,
              targets.ras_addr(entry.ckpt.ras, snap.cycle), snap.s0_ras_addr);
        ras_s0_checked++;
      end
    endfunction

    // The repaired stack is shown in the cycle after a back-end redirect, and S0 reads it then
    function void tgt_redirect_check(bkw_ras_ckpt_t seen, bit s0_fired, vaddr_t ras_s0_addr,
                                     bit addr_known);
      if (!tgt_on || !ras_check_pending || cycle != ras_check_cycle) return;
      ras_check_pending = 1'b0;
      check("spec.ras after a back-end redirect", -1, ras_check_pc, ras_check_state, seen);
      if (s0_fired && addr_known)
        check("ras_s0_addr after a back-end redirect", -1, ras_check_pc,
              targets.ras_addr(ras_check_state, cycle), ras_s0_addr);
      ras_redirects_checked++;
    endfunction

    // TARGET TRAINING
    // Final taken branch of an entry with its type, address and recorded target
    function bit final_branch(bkw_ftq_entry_t entry, output br_type_e br_type, output vaddr_t br_pc,
                              output bit rvc, output vaddr_t target);
      bkw_final_branch_t branch = find_final_branch(entry.block, entry.outcome);
      br_type = branch.found ? branch.br_type : BR_NONE;
      br_pc = slot_pc(entry.block.start_pc, entry.block.end_off);
      rvc = branch.rvc;
      target = branch.target;
      return branch.found;
    endfunction

    function bkw_ras_train_t train_ras(bkw_ftq_entry_t entry);
      bkw_ras_train_t wr = '0;
      br_type_e br_type;
      vaddr_t br_pc;
      bit rvc;
      vaddr_t target;
      bit call = final_branch(entry, br_type, br_pc, rvc, target) && is_call(br_type);
      wr.valid  = 1'b1;
      wr.oldest = entry.ckpt.ras.wr + ras_spec_idx_t'(call);
      wr.write  = call;
      if (call) begin
        wr.idx  = RasIdxW'(entry.ckpt.ras.depth + 1'b1);
        wr.addr = after_insn(br_pc, rvc);
      end
      return wr;
    endfunction

    // Region entry that holds the high bits of a target. A miss takes the round-robin entry.
    function logic [IndRegionW-1:0] region_for(vaddr_t target, ref bkw_ind_wr_t wr);
      ind_region_t high = target[VaW-1:IndTgtW+1];
      if (wr.region_en) return wr.region_idx;
      for (int r = 0; r < IndRegions; r++) if (targets.region[r] == high) return IndRegionW'(r);
      wr.region_en = 1'b1;
      wr.region_idx = targets.pointer;
      wr.region = high;
      return targets.pointer;
    endfunction

    function void train_ind(bkw_ftq_entry_t entry, output bkw_ind_wr_t wr);
      bkw_block_t block = entry.block;
      br_type_e br_type;
      vaddr_t br_pc;
      bit rvc;
      vaddr_t goal;
      ind_lookup_t lookup;
      int base_idx;
      bkw_ind_base_t base;
      bit base_hit;
      bit base_right;
      bit provider_right;
      bit alt_right;
      bit final_right;
      int provider;
      int alt;
      int chosen;
      wr = '0;
      if (!final_branch(entry, br_type, br_pc, rvc, goal) || !is_indirect(br_type)) return;
      ind_trained++;

      lookup = ind_lookup(block.start_pc, block.priv, block.asid_hash, entry.ckpt, -1);
      base_idx = ind_base_index(block.start_pc, block.priv, block.asid_hash);
      base = targets.base[base_idx];
      base_hit = base.valid && base.priv == block.priv;
      base_right = base_hit && targets.stored_target(base.target, base.region, -1) == goal;
      provider = lookup.provider;
      provider_right = provider != 0 && lookup.target[provider-1] == goal;
      alt = 0;
      for (int t = provider - 1; t >= 1; t--) if (alt == 0 && lookup.hit[t-1]) alt = t;
      alt_right = alt != 0 ? lookup.target[alt-1] == goal : base_right;
      final_right = provider != 0 ? provider_right : base_right;

      // Provider counter, useful bit or replacement
      if (provider != 0) begin
        bkw_ind_entry_t old = lookup.entry[provider-1];
        bkw_ind_entry_t next = old;
        if (provider_right) begin
          if (next.ctr != '1) next.ctr++;
          if (!alt_right) next.useful = 1'b1;
        end else if (next.ctr != '0) begin
          next.ctr--;
        end else begin
          next.target = goal[IndTgtW:1];
          next.region = region_for(goal, wr);
        end
        if (next != old) begin
          wr.tagged_en[provider-1] = 1'b1;
          wr.tagged_idx[provider-1] = IndIdxW'(lookup.index[provider-1]);
          wr.tagged_entry[provider-1] = next;
        end
      end

      // Allocation above the provider, or useful bits cleared
      if (!final_right) begin
        chosen = -1;
        for (int t = provider; t < IndTables; t++)
        if (chosen < 0 && !lookup.entry[t].useful) chosen = t;
        if (chosen >= 0) begin
          bkw_ind_entry_t next = '0;
          next.valid = 1'b1;
          next.tag = lookup.tag[chosen];
          next.target = goal[IndTgtW:1];
          next.region = region_for(goal, wr);
          next.ctr = IndCtrW'(1);
          if (next != lookup.entry[chosen]) begin
            wr.tagged_en[chosen] = 1'b1;
            wr.tagged_idx[chosen] = IndIdxW'(lookup.index[chosen]);
            wr.tagged_entry[chosen] = next;
          end
          ind_allocations++;
        end else begin
          for (int t = provider; t < IndTables; t++)
          if (lookup.entry[t].useful) begin
            bkw_ind_entry_t next = lookup.entry[t];
            next.useful = 1'b0;
            wr.tagged_en[t] = 1'b1;
            wr.tagged_idx[t] = IndIdxW'(lookup.index[t]);
            wr.tagged_entry[t] = next;
          end
        end
      end

      // Base
      if (!base_right) begin
        bkw_ind_base_t next = '0;
        next.valid = 1'b1;
        next.priv = block.priv;
        next.target = goal[IndTgtW:1];
        next.region = region_for(goal, wr);
        if (next != base) begin
          wr.base_en = 1'b1;
          wr.base_idx = IndIdxW'(base_idx);
          wr.base = next;
        end
      end
    endfunction

    function void apply_ind(bkw_ind_wr_t wr, longint at);
      if (wr.region_en) begin
        targets.write_region(wr.region_idx, wr.region, at);
        targets.write_pointer(wr.region_idx + 1'b1, at);
      end
      if (wr.base_en) targets.write_base(wr.base_idx, wr.base, at);
      for (int t = 0; t < IndTables; t++)
      if (wr.tagged_en[t]) targets.write_tagged(t, wr.tagged_idx[t], wr.tagged_entry[t], at);
    endfunction

    function void tgt_accept(bkw_ftq_entry_t entry, int idx, ftq_slot_t slot,
                             bkw_ftq_entry_t seen);
      if (tgt_on) check("train.meta.ind", idx, entry.block.start_pc, entry.meta.ind, seen.meta.ind);
      tgt_rule_valid = 1'b1;
      tgt_rule_cycle = cycle + 1;
      tgt_rule_entry = entry;
      tgt_rule_idx = idx;
      tgt_rule_ind = tgt_on && !ind_closed && !group_dropped(GRP_IND, slot);
    endfunction

    // Rule stage of the entry accepted in the cycle before. Its writes land at the end of this
    // cycle.
    function void tgt_rule_stage(logic seen_valid, bkw_ind_wr_t seen_ind, bkw_ras_train_t seen_ras);
      bit active = tgt_rule_valid && tgt_rule_cycle == cycle;
      bkw_ind_wr_t want_ind = '0;
      bkw_ras_train_t want_ras = '0;
      int ftq_idx = active ? tgt_rule_idx : -1;
      vaddr_t pc = tgt_rule_entry.block.start_pc;
      if (!tgt_on) return;
      if (tgt_rule_valid && tgt_rule_cycle <= cycle) tgt_rule_valid = 1'b0;
      check("rule_valid", ftq_idx, pc, active, seen_valid);
      if (active) begin
        want_ras = train_ras(tgt_rule_entry);
        // A sweep or parking that starts in the rule cycle drops the write that was queued
        if (tgt_rule_ind && !ind_closed) train_ind(tgt_rule_entry, want_ind);
      end

      // Return stack
      check("ras_train.valid", ftq_idx, pc, want_ras.valid, seen_ras.valid);
      if (want_ras.valid && seen_ras.valid === 1'b1) begin
        ras_trains++;
        check("ras_train.oldest", ftq_idx, pc, want_ras.oldest, seen_ras.oldest);
        check("ras_train.write", ftq_idx, pc, want_ras.write, seen_ras.write);
        if (want_ras.write && seen_ras.write) begin
          ras_writes++;
          check("ras_train.idx", ftq_idx, pc, want_ras.idx, seen_ras.idx);
          check("ras_train.addr", ftq_idx, pc, want_ras.addr, seen_ras.addr);
        end
      end

      // Indirect tables, every write compared and required to change its entry
      check("ind_wr.base_en", ftq_idx, pc, want_ind.base_en, seen_ind.base_en);
      if (seen_ind.base_en === 1'b1) begin
        ind_entry_writes++;
        if (want_ind.base_en) begin
          check("ind_wr.base_idx", ftq_idx, pc, want_ind.base_idx, seen_ind.base_idx);
          check("ind_wr.base", ftq_idx, pc, want_ind.base, seen_ind.base);
        end
        if (targets.base[seen_ind.base_idx] == seen_ind.base)
          mismatch("ind_wr.base changes nothing", ftq_idx, pc, 1, seen_ind.base);
      end
      check("ind_wr.tagged_en", ftq_idx, pc, want_ind.tagged_en, seen_ind.tagged_en);
      for (int t = 0; t < IndTables; t++)
      if (seen_ind.tagged_en[t] === 1'b1) begin
        string name = $sformatf("ind_wr.tagged_table[%0d]", t);
        ind_entry_writes++;
        if (want_ind.tagged_en[t]) begin
          check({name, ".idx"}, ftq_idx, pc, want_ind.tagged_idx[t], seen_ind.tagged_idx[t]);
          check({name, ".entry"}, ftq_idx, pc, want_ind.tagged_entry[t],
                seen_ind.tagged_entry[t]);
        end
        if (targets.tagged_table[t][seen_ind.tagged_idx[t]] == seen_ind.tagged_entry[t])
          mismatch({name, " changes nothing"}, ftq_idx, pc, 1, seen_ind.tagged_entry[t]);
      end
      check("ind_wr.region_en", ftq_idx, pc, want_ind.region_en, seen_ind.region_en);
      if (seen_ind.region_en === 1'b1) begin
        region_writes++;
        if (want_ind.region_en) begin
          check("ind_wr.region_idx", ftq_idx, pc, want_ind.region_idx, seen_ind.region_idx);
          check("ind_wr.region", ftq_idx, pc, want_ind.region, seen_ind.region);
        end
        if (targets.region[seen_ind.region_idx] == seen_ind.region)
          mismatch("ind_wr.region changes nothing", ftq_idx, pc, 1, seen_ind.region);
      end

      if (seen_ras.valid === 1'b1) targets.ras_train(seen_ras, cycle);
      if (!$isunknown(seen_ind)) apply_ind(seen_ind, cycle);
    endfunction

    // Early reads are in order, and a block written without one reads two cycles back
    function void prune_tgt_undo();
      longint oldest = cycle - 4;
      if (inflight.size() > 0 && inflight[0].cycle < oldest) oldest = inflight[0].cycle;
      targets.prune(oldest);
    endfunction

    function void report_targets();
      if (!tgt_on) begin
        $display("ref: target predictors not compared, ras_train is not observed");
        return;
      end
      $display("ref: %0d return slots, %0d of them from the speculative stack", ret_slots,
               ret_slots_spec);
      $display("ref: %0d return slots would differ with the stack after the S2 write cycle",
               ret_slots_late);
      $display("ref: %0d return-stack trainings, %0d committed writes, %0d redirects checked",
               ras_trains, ras_writes, ras_redirects_checked);
      $display("ref: %0d S0 return addresses compared", ras_s0_checked);
      $display("ref: %0d blocks left S1 later than the cycle-by-cycle view showed", s1_fire_late);
      $display("ref: %0d indirect base reads, %0d tagged reads, %0d trained", ind_base_reads,
               ind_tagged_reads, ind_trained);
      $display("ref: %0d indirect entry writes, %0d region writes, %0d allocations, %0d sweeps",
               ind_entry_writes, region_writes, ind_allocations, ind_sweeps);
    endfunction

    // UNSEEN CONTENTS
    // Training writes these even when the row holds the same value. Call before the
    // entry's own record enters the queue.
    function bit way_known(bkw_ftq_entry_t entry, int way);
      for (int i = 0; i < 2; i++)
      if (entry.block.slot[i].valid && entry.block.slot[i].way == way &&
          !entry.meta.btb.slot_l2[i])
        return 1'b1;
      return queued_way(btb_set(entry.block.start_pc), way);
    endfunction

    // Newest records first, up to depth of them
    function bit queued_way(logic [BtbSetW-1:0] set, int way, int depth = BKW_CFG.updq_entries);
      for (int q = queue.size() - 1; q >= 0 && q >= queue.size() - depth; q--)
      if (queue[q].btb.valid && queue[q].btb.set == set && queue[q].btb.way_en[way]) return 1'b1;
      return 1'b0;
    endfunction

    function logic [3:0] tage_blind(bkw_ftq_entry_t entry, int table_idx);
      bkw_tage_meta_t meta = entry.meta.tage;
      int number = table_idx + 1;
      logic [3:0] known = '0;
      for (int s = 0; s < 2; s++) begin
        known[2*s]   = meta.slot[s].provider == number || meta.slot[s].alt == number;
        known[2*s+1] = meta.slot[s].hit[table_idx];
      end
      foreach (queue[q]) begin
        bkw_tage_wr_t wr = queue[q].tage[table_idx];
        if (wr.valid && wr.row == meta.index[table_idx]) known |= wr.lane_en;
      end
      return ~known;
    endfunction

    // OBSERVED TABLE WRITES
    function void unchanged_write(string name, int ftq_idx, vaddr_t pc, logic [1023:0] seen,
                                  bit unseen);
      unchanged_writes++;
      if (unseen) unseen_writes++;
      else if (!allow_unchanged_writes) mismatch({name, " changes nothing"}, ftq_idx, pc, 1, seen);
    endfunction

    function void btb_write(bkw_btb_wr_t seen);
      exp_btb_t expected = '{wr: '0, blind: '0, vic_known: '0, cycle: 0, ftq_idx: -1,
                             start_pc: '0};
      int unsigned bad;
      int unsigned pairs;
      if (sweep_now[GRP_BTB]) return;
      writes++;
      btb_wr_cycle = cycle;
      btb_wr_bank = seen.set[0];
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        if (seen.way_en[w]) kept_way[seen.set][w] = 1'b0;
        if (seen.way_en[w] && seen.move[w]) l2_moves++;
      end
      if (r7_armed) begin
        r7_fills_checked++;
        for (int w = 0; w < BKW_CFG.btb_ways; w++)
        if (seen.way_en[w] && btb_entry_valid(seen.entry[w]) && seen.entry[w].asid_hash == r7_hash)
          mismatch("R7: btb_wr fills the flushed ASID hash from an entry allocated before the sweep ended",
                   -1, '0, 0, seen);
      end
      if (btb_expected.size() == 0 || cycle < btb_expected[0].cycle + FirstWrite) begin
        mismatch("btb_wr not expected", -1, '0, 0, seen);
      end else begin
        expected = btb_expected.pop_front();
        compare_btb_wr(expected, seen);
      end
      if (l2_on) victim_check(seen, expected);
      if (tables.btb_write_changes(seen) == '0)
        unchanged_write("btb_wr", expected.ftq_idx, expected.start_pc, seen,
                        (seen.way_en & ~expected.blind) == '0);
      note_landed(GRP_BTB, 0, seen, '0, '0);
      pairs = tables.btb_duplicates;
      tables.write_btb(seen, bad);
      if (no_btb_duplicates && tables.btb_duplicates != pairs)
        mismatch("btb_wr leaves one branch in two valid ways", expected.ftq_idx,
                 expected.start_pc, 0, seen);
      else if (bad != 0)
        mismatch("btb_wr leaves one branch in two valid ways, not shadowed by a long way",
                 expected.ftq_idx, expected.start_pc, 0, seen);
    endfunction

    function void compare_btb_wr(exp_btb_t expected, bkw_btb_wr_t seen);
      int idx = expected.ftq_idx;
      vaddr_t pc = expected.start_pc;
      check("btb_wr.set", idx, pc, expected.wr.set, seen.set);
      check("btb_wr.way_en", idx, pc, expected.wr.way_en, seen.way_en);
      check("btb_wr.replace", idx, pc, expected.wr.replace, seen.replace);
      check("btb_wr.move", idx, pc, expected.wr.move, seen.move);
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        bkw_btb_entry_t want = expected.wr.entry[w];
        bkw_btb_entry_t got = seen.entry[w];
        string name = $sformatf("btb_wr.entry[%0d]", w);
        if (!expected.wr.way_en[w] || !seen.way_en[w]) continue;
        check({name, ".tag"}, idx, pc, want.tag, got.tag);
        check({name, ".priv"}, idx, pc, want.priv, got.priv);
        check({name, ".asid_hash"}, idx, pc, want.asid_hash, got.asid_hash);
        check({name, ".off"}, idx, pc, want.off, got.off);
        check({name, ".br_type"}, idx, pc, want.br_type, got.br_type);
        check({name, ".rvc"}, idx, pc, want.rvc, got.rvc);
        if (w < 2)
          check({name, ".target"}, idx, pc, want.target[BtbShortW-1:0],
                got.target[BtbShortW-1:0]);
        else check({name, ".target"}, idx, pc, want.target, got.target);
      end
    endfunction

    // Victims of a landing write, from the ways as they were before it
    function void victim_check(bkw_btb_wr_t seen, exp_btb_t expected);
      bit open = !closed_now[GRP_BTB] && !closed_now[GRP_L2];
      int idx = expected.ftq_idx;
      vaddr_t pc = expected.start_pc;
      vic_checked_now = 1'b1;
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        bkw_btb_entry_t old = tables.btb[seen.set][w];
        bit offered = l2_vic_now.valid[w] === 1'b1;
        bit lost = vic_lost_now[w] === 1'b1;
        string name = $sformatf("way %0d", w);
        if (offered && lost) mismatch({"l2_vic and vic_lost for one ", name}, idx, pc, 0, 1);
        if ((offered || lost) && !seen.replace[w])
          mismatch({"l2_vic or vic_lost for a btb_wr without replace, ", name}, idx, pc, 0, 1);
        if ((offered || lost) && !open)
          mismatch({"l2_vic or vic_lost while the BTB or L2 group is closed, ", name}, idx, pc,
                   0, 1);
        if (seen.way_en[w] && seen.replace[w] && open && btb_entry_valid(old) && !offered && !lost)
          mismatch({"btb_wr with replace gives neither l2_vic nor vic_lost, ", name}, idx, pc, 1,
                   0);
        if (lost && expected.vic_known[w])
          mismatch({"vic_lost for a victim that an older queued record gives, ", name}, idx, pc,
                   0, 1);
        if (!offered) continue;
        if (!btb_entry_valid(old)) mismatch({"l2_vic offers an invalid way, ", name}, idx, pc, 0,
                                            l2_vic_now.entry[w]);
        else check($sformatf("l2_vic.entry[%0d]", w), idx, pc, l2_from_btb(old, w),
                   l2_vic_now.entry[w]);
      end
      if (l2_vic_now.valid != '0) check("l2_vic.set", idx, pc, seen.set, l2_vic_now.set);
    endfunction

    function void bim_write(bkw_bim_wr_t seen);
      exp_bim_t expected = '{wr: '0, blind: 0, cycle: 0, ftq_idx: -1, start_pc: '0};
      if (sweep_now[GRP_BIM]) return;
      writes++;
      if (bim_expected.size() == 0 || cycle < bim_expected[0].cycle + FirstWrite) begin
        mismatch("bim_wr not expected", -1, '0, 0, seen);
      end else begin
        expected = bim_expected.pop_front();
        check("bim_wr.row", expected.ftq_idx, expected.start_pc, expected.wr.row, seen.row);
        check("bim_wr.lane_en", expected.ftq_idx, expected.start_pc, expected.wr.lane_en,
              seen.lane_en);
        for (int lane = 0; lane < BimLanes; lane++)
        if (expected.wr.lane_en[lane])
          check($sformatf("bim_wr.data[%0d]", lane), expected.ftq_idx, expected.start_pc,
                expected.wr.data[lane], seen.data[lane]);
      end
      if (!tables.bim_write_changes(seen))
        unchanged_write("bim_wr", expected.ftq_idx, expected.start_pc, seen, expected.blind);
      note_landed(GRP_BIM, 0, '0, seen, '0);
      tables.write_bim(seen);
    endfunction

    function void tage_write(int table_idx, bkw_tage_wr_t seen);
      exp_tage_t expected = '{
          wr: '0,
          aged: '0,
          blind: '0,
          cycle: 0,
          ftq_idx: -1,
          start_pc: '0
      };
      string name = $sformatf("tage_wr[%0d]", table_idx);
      int number = table_idx + 1;
      if (sweep_now[GRP_TAGE]) return;
      if (off_now[GRP_TAGE]) mismatch({name, " while the TAGE group is parked"}, -1, '0, 0, seen);
      writes++;
      tage_writes++;
      tage_columns += $countones(seen.lane_en);
      if (tage_expected[table_idx].size() == 0 ||
          cycle < tage_expected[table_idx][0].cycle + FirstWrite) begin
        mismatch({name, " not expected"}, -1, '0, 0, seen);
      end else begin
        expected = tage_expected[table_idx].pop_front();
        check({name, ".row"}, expected.ftq_idx, expected.start_pc, expected.wr.row, seen.row);
        check({name, ".lane_en"}, expected.ftq_idx, expected.start_pc, expected.wr.lane_en,
              seen.lane_en);
        for (int s = 0; s < 2; s++) begin
          bkw_tage_entry_t want = expected.wr.data[s];
          bkw_tage_entry_t got = seen.data[s];
          string lane = $sformatf("%s.data[%0d]", name, s);
          if (expected.wr.lane_en[2*s]) begin
            check({lane, ".useful"}, expected.ftq_idx, expected.start_pc, want.useful, got.useful);
            if (!expected.aged[s]) begin
              check({lane, ".ctr"}, expected.ftq_idx, expected.start_pc, want.ctr, got.ctr);
              check({lane, ".tag[3:0]"}, expected.ftq_idx, expected.start_pc, want.tag[3:0],
                    got.tag[3:0]);
            end
          end
          if (expected.wr.lane_en[2*s+1])
            check({lane, ".tag high"}, expected.ftq_idx, expected.start_pc, tage_tag_high(
                  want.tag, number), tage_tag_high(got.tag, number));
        end
      end
      if (!tables.tage_write_changes(table_idx, seen))
        unchanged_write(name, expected.ftq_idx, expected.start_pc, seen,
                        (seen.lane_en & ~expected.blind) == '0);
      note_landed(GRP_TAGE, table_idx, '0, '0, seen);
      tables.write_tage(table_idx, seen, cycle);
    endfunction

    // Writes formed in cycle e land by e + force_wait
    function void write_deadlines();
      longint oldest_read = cycle + 1;
      foreach (inflight[i])
      if (inflight[i].late && inflight[i].late_cycle < oldest_read)
        oldest_read = inflight[i].late_cycle;
      tables.prune_tage(oldest_read);
      prune_sc_undo();
      prune_tgt_undo();
      prune_landed();
      for (int t = 0; t < TageTables; t++)
      while (tage_expected[t].size() > 0 &&
             cycle > tage_expected[t][0].cycle + BKW_CFG.force_wait) begin
        exp_tage_t late = tage_expected[t].pop_front();
        mismatch($sformatf("tage_wr[%0d] missing", t), late.ftq_idx, late.start_pc, late.wr, 0);
      end
      while (btb_expected.size() > 0 && cycle > btb_expected[0].cycle + BKW_CFG.force_wait) begin
        exp_btb_t late = btb_expected.pop_front();
        mismatch("btb_wr missing", late.ftq_idx, late.start_pc, late.wr, 0);
      end
      while (bim_expected.size() > 0 && cycle > bim_expected[0].cycle + BKW_CFG.force_wait) begin
        exp_bim_t late = bim_expected.pop_front();
        mismatch("bim_wr missing", late.ftq_idx, late.start_pc, late.wr, 0);
      end
    endfunction

    // Writes still inside their bound when the test stops are not mismatches
    function void final_check();
      int unsigned tage_pending = 0;
      foreach (tage_expected[t]) tage_pending += tage_expected[t].size();
      if (btb_expected.size() + bim_expected.size() + tage_pending > 0)
        $display(
            "ref: %0d BTB, %0d bimodal and %0d tagged writes still pending at the end",
            btb_expected.size(),
            bim_expected.size(),
            tage_pending
        );
    endfunction

    // L2 REPLAY
    // Hold of this cycle, after the transfer and before the done pulse are applied
    function void l2_hold_check(logic hold);
      if (!l2_on) return;
      check("l2_hold", -1, '0, maint_pending, hold);
    endfunction

    // Called after this cycle's early read and BTB write. A read of this cycle sees the L2 as
    // the writes of earlier cycles left it, and the victims offered now enter the queue at its
    // end.
    function void l2_step(logic hold, logic trig, logic load, bkw_l2_rd_t rd, bkw_vic_rd_t vic_rd,
                          bkw_l2_victim_t vic, logic [3:0] vic_lost, bkw_l2_wr_t wr,
                          logic [3:0] vic_drop, bkw_rd_req_t early, bit s0_fire);
      bit closed = closed_now[GRP_L2];
      bit window;
      bit want_read;
      int queued;
      int taken_now = 0;
      if (!l2_on) return;
      l2_triggers_seen += trig === 1'b1;
      l2_loads_seen += load === 1'b1;
      l2_reads_seen += rd.valid === 1'b1;
      l2_yields_seen += rd.yield === 1'b1;
      l2_writes_seen += wr.valid === 1'b1;
      l2_victims_seen += $countones(vic.valid);
      l2_lost_seen += $countones(vic_lost);
      l2_dropped_seen += $countones(vic_drop);

      // Trigger of the redirect in the cycle before. The window ignores it under the hold or
      // while the group is closed, so it is not compared then.
      if (!hold && !closed)
        check("l2_trig", -1, '0, trig_due && trig_cycle == cycle - 1, trig);
      trig_due = 1'b0;

      // Load from the block that read the L2 in the cycle before, unless it was squashed
      if (load_due && load_read_cycle == cycle - 1) begin
        foreach (inflight[i])
        if (inflight[i].cycle == cycle - 1 && inflight[i].l2_read && !hold && !closed)
          check("l2_load", -1, inflight[i].rd.pc, s1_resp(inflight[i]).meta.slot_l2 != '0, load);
      end else if (load === 1'b1) begin
        mismatch("l2_load without an L2 read in the cycle before", -1, '0, 0, 1);
      end
      load_due = 1'b0;

      // Read of S0's block
      window = l2.count != 0 || trig === 1'b1;
      want_read = early.valid === 1'b1 && window && !closed && hold !== 1'b1;
      if (rd.valid === 1'b1 && rd.yield === 1'b1)
        mismatch("l2_rd with valid and yield", -1, early.pc, 0, rd);
      if (want_read != (rd.valid === 1'b1 || rd.yield === 1'b1))
        mismatch($sformatf("l2_rd against the activity window (count %0d, trigger %0b)",
                           l2.count, trig), -1, early.pc, want_read, rd);
      if (rd.yield === 1'b1 && l2.victims.size() == 0)
        mismatch("l2_rd.yield without a victim step due", -1, early.pc, 0, rd);
      if (rd.valid === 1'b1) begin
        int last = inflight.size() - 1;
        check("l2_rd.set", -1, early.pc, l2_set_of(early.pc), rd.set);
        if (last >= 0 && inflight[last].cycle == cycle && early.valid === 1'b1) begin
          inflight[last].l2_read = 1'b1;
          inflight[last].l2_ways = l2.l2[rd.set];
        end
        load_due = 1'b1;
        load_read_cycle = cycle;
      end

      // Victim reads on the side port
      if (vic_rd.valid === 1'b1) begin
        bit served = 1'b0;
        foreach (btb_expected[k])
        if (btb_expected[k].wr.set == vic_rd.set && btb_expected[k].wr.replace != '0)
          served = 1'b1;
        if (closed || closed_now[GRP_BTB])
          mismatch("vic_rd while the BTB or L2 group is closed", -1, '0, 0, vic_rd);
        if (!served)
          mismatch("vic_rd of a set that no queued replacing record writes", -1, '0, 0, vic_rd);
        if (btb_wr_cycle == cycle && btb_wr_bank == vic_rd.set[0])
          mismatch("vic_rd and btb_wr on one bank", -1, '0, 0, vic_rd);
        if (early_cycle == cycle && early_bank == vic_rd.set[0])
          mismatch("vic_rd on the bank of S0's read", -1, '0, 0, vic_rd);
      end

      // Victim write, the queue's oldest victim by the write rule against the own L2
      queued = l2.victims.size();
      if ((vic.valid != '0 || vic_lost != '0) && !vic_checked_now)
        mismatch("l2_vic or vic_lost without a btb_wr", -1, '0, 0, {vic.valid, vic_lost});
      if (wr.valid === 1'b1) begin
        if (closed) mismatch("l2_wr while the L2 group is closed", -1, '0, 0, wr);
        if (l2.victims.size() == 0) begin
          mismatch("l2_wr without a queued victim", -1, '0, 0, wr);
        end else begin
          l2_victim_t oldest = l2.victims.pop_front();
          check("l2_wr.set", -1, '0, l2_set(oldest.main_set, oldest.entry.tag), wr.set);
          check("l2_wr.way", -1, '0, l2.victim_way(oldest), wr.way);
          check("l2_wr.entry", -1, '0, oldest.entry, wr.entry);
        end
        l2.write(wr.set, wr.way, wr.entry);
      end
      if (l2.victims.size() > 0 && cycle > l2.victims[0].due && !closed) begin
        mismatch($sformatf("victim taken in cycle %0d not written by cycle %0d",
                           l2.victims[0].taken, l2.victims[0].due), -1, '0, 0, 0);
        l2.victims[0].due = longint'(1) << 62;
      end

      // Victims offered now, in way order. The queue here counts the victim whose
      // read-modify-write is in flight, so a drop needs it full and a taken victim may find one
      // place more than the queue has.
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        int ahead = queued + taken_now;
        if (vic_drop[w] === 1'b1 && vic.valid[w] !== 1'b1)
          mismatch($sformatf("l2_vic_drop without l2_vic, way %0d", w), -1, '0, 0, 1);
        if (vic.valid[w] !== 1'b1) continue;
        if (vic_drop[w] === 1'b1) begin
          if (ahead < L2VictimQueue)
            mismatch("l2_vic_drop with room in the victim queue", -1, '0, ahead, L2VictimQueue);
          continue;
        end
        if (ahead > L2VictimQueue)
          mismatch("victim taken into a full queue", -1, '0, L2VictimQueue, ahead);
        l2.victims.push_back('{main_set: vic.set, entry: vic.entry[w], taken: cycle,
                              due: ahead == 0 ? cycle + 7 :
                                   queued == 0 ? cycle + 7 * ahead + 7 : cycle + 7 * ahead + 6});
        taken_now++;
      end

      // Clears and the window count of the next cycle
      if (closed) l2.victims.delete();
      if (hold === 1'b1 || closed) l2.count = 0;
      else if (trig === 1'b1 || load === 1'b1) l2.count = L2Window;
      else if (s0_fire && l2.count != 0) l2.count--;
      vic_checked_now = 1'b0;
    endfunction

    // IMMEDIATE TRAINING
    function bit in_block(vaddr_t insn_pc, vaddr_t start_pc, off_t end_off);
      return window_base(insn_pc) == window_base(start_pc) && insn_pc[WinLsb-1:1] <= end_off;
    endfunction

    // Predicts along the committed path with every table write applied at once.
    // A block predicted taken at an offset that holds no traced branch restarts
    // at the next halfword, because the trace does not give the length of a
    // non-branch instruction. The tagged tables and the corrector take part whatever
    // tage_on and sc_on say. Blocks that start within the first untrained records
    // are predicted and counted but train nothing, as the unit drops the training
    // of the blocks it trains during its post-reset sweep. Blocks within the next
    // btb_untrained records carry the sweep mark and form no BTB write, as the
    // entries that the unit allocated before that sweep ended.
    localparam vaddr_t RegionResync = 39'h100000;

    function bkw_accuracy_t run_trace(ref bkw_trace_rec_t trace[$], input vaddr_t start_pc,
                                      input int unsigned untrained = 0,
                                      input int unsigned btb_untrained = 0);
      bkw_accuracy_t result = '{misp: 0, insns: 0, blocks: 0, ret_misp: 0, ind_misp: 0};
      vaddr_t pc = start_pc;
      int unsigned next = 0;
      bit tage_was_on = tage_on;
      bit sc_was_on = sc_on;
      bit tgt_was_on = tgt_on;
      bit l2_was_on = l2_on;
      bit trigger_due = 1'b0;  // the last block ended in a mispredict at an unknown branch

      reset();
      l2_on = l2_baseline;
      unknown_misp = 0;
      census = new();
      tage_state.lfsr = AllocSeeds[alloc_variant];
      tage_on = 1'b1;
      sc_on = 1'b1;
      tgt_on = 1'b1;
      immediate = 1'b1;
      trace_wrong.delete();
      trace_provider.delete();
      trace_ctr.delete();
      foreach (trace[i]) result.insns += trace[i].insns;

      while (next < trace.size()) begin
        bkw_rd_req_t rd = '{valid: 1'b1, pc: pc, priv: '0, asid_hash: '0};
        read_snap_t snap = tables.snapshot(rd, 1'b0, 1'b0);
        bkw_ftq_entry_t entry;
        bkw_spec_op_t op;
        bkw_block_t block;
        vaddr_t next_block;
        bit ended = 1'b0;
        bkw_btb_wr_t btb_wr;
        bkw_bim_wr_t bim_wr;
        tage_writes_t tage_wr;
        bkw_sc_wr_t sc_wr;
        bkw_imli_wr_t imli_wr;
        logic [TageTables-1:0][1:0] aged;
        tage_state_t next_state = tage_state;
        bkw_spec_op_t path_op;
        bkw_ind_wr_t ind_wr;
        bkw_ras_train_t ras_wr;
        bit trains = next >= untrained;
        bit marked = next < untrained + btb_untrained;

        // Resynchronize when the path has passed the next record, or when the record lies in
        // another region of the program, which the path reached without a branch record
        if (trace[next].pc < pc || trace[next].pc - pc > RegionResync) begin
          pc = trace[next].pc;
          continue;
        end

        // The window counts blocks. A trigger opens it for this block.
        if (l2_on && (l2.count != 0 || trigger_due)) begin
          snap.l2_read = 1'b1;
          snap.l2_ways = l2.read(pc);
        end

        snap.late = 1'b1;
        snap.cycle = -1;
        snap.sc_read = 1'b1;
        snap.sc_thr = sc_thr;
        predict(snap, entry, op, 1'b0);
        entry.meta.btb.swept = marked;
        block = entry.block;
        if (l2_on) begin
          if (trigger_due || entry.meta.btb.slot_l2 != '0) l2.count = L2Window;
          else if (l2.count != 0) l2.count--;
          trigger_due = 1'b0;
        end
        next_block = block.target;
        path_op = op;
        result.blocks++;

        while (!ended && next < trace.size()) begin
          bkw_trace_rec_t rec = trace[next];
          off_t off = rec.pc[WinLsb-1:1];
          int slot_idx = -1;
          bit predicted_taken;
          bit wrong;
          if (!in_block(rec.pc, pc, block.end_off)) break;
          for (int i = 0; i < 2; i++)
          if (block.slot[i].valid && block.slot[i].off == off) slot_idx = i;
          predicted_taken = block.taken && off == block.end_off && slot_idx >= 0;
          wrong = predicted_taken != rec.taken || (rec.taken && block.target != rec.target);
          if (rec.br_type == BR_COND && predicted_taken != rec.taken) result.misp++;
          trace_wrong.push_back(rec.br_type == BR_COND ? predicted_taken != rec.taken : wrong);
          trace_provider.push_back(slot_idx >= 0 ? int'(entry.meta.tage.slot[slot_idx].provider) : 0);
          trace_ctr.push_back(slot_idx >= 0 ? entry.meta.tage.slot[slot_idx].provider_ctr : '0);
          if (rec.br_type == BR_RET && wrong) result.ret_misp++;
          if (is_indirect(rec.br_type) && wrong) result.ind_misp++;
          next++;

          if (slot_idx >= 0) begin
            entry.outcome.slot[slot_idx] = '{valid: 1'b1, taken: rec.taken, target: rec.target};
            if (wrong) entry.outcome.mispredict[slot_idx] = 1'b1;
          end else if (wrong) begin
            entry.outcome.extra = '{
                valid: 1'b1,
                off: off,
                br_type: rec.br_type,
                rvc: rec.rvc,
                taken: rec.taken,
                target: rec.target
            };
          end

          // A slot of another type is an aliased entry and does not know the branch
          if (wrong) begin
            bit known = slot_idx >= 0 && block.slot[slot_idx].br_type == rec.br_type;
            if (!known || entry.meta.btb.slot_l2[slot_idx]) begin
              unknown_misp++;
              census.block_read = snap.l2_read;
              census.add(census.classify(rec, block, slot_idx, predicted_taken != rec.taken,
                                         tables.btb[btb_set(rec.pc)],
                                         l2_on ? l2.read(rec.pc) : l2_ways_t'('0)));
            end
            if (l2_on && !known && rec.taken && rec.br_type != BR_NONE) trigger_due = 1'b1;
          end
          census.visit(rec);

          if (wrong) begin
            bkw_resolve_t res = '0;
            res.off = off;
            res.br_type = rec.br_type;
            res.rvc = rec.rvc;
            res.taken = rec.taken;
            res.target = rec.target;
            res.mispredict = 1'b1;
            path_op = resolve_op(entry, res);
            entry.outcome.truncated = 1'b1;
            entry.block.end_off = off;
            entry.block.taken = rec.taken;
            entry.block.target = rec.target;
            if (slot_idx >= 0) entry.block.taken_slot = slot_idx[0];
            next_block = rec.taken ? rec.target : after_insn(rec.pc, rec.rvc);
            ended = 1'b1;
          end else if (predicted_taken) begin
            ended = 1'b1;
          end
        end

        // Predicted taken at an offset the path never branched from
        if (!ended && block.taken) begin
          next_block = slot_pc(pc, block.end_off) + VaW'(2);
          path_op.taken = 1'b0;
          path_op.imli_inc = 1'b0;
          path_op.call = 1'b0;
          path_op.ret = 1'b0;
        end

        // The return stack trains with every block, the indirect group only once the unit
        // would train it. A call that the path never made pushes nothing, so it trains nothing.
        ras_wr = train_ras(entry);
        if (!ended && block.taken) begin
          ras_wr.oldest = entry.ckpt.ras.wr;
          ras_wr.write  = 1'b0;
        end
        targets.ras_train(ras_wr, -1);
        if (trains) begin
          train_ind(entry, ind_wr);
          apply_ind(ind_wr, -1);
        end

        if (trains) begin
          btb_wr = train_btb(entry, 1'b0);
          bim_wr = train_bim(entry, 1'b0);
          train_tage(entry, 1'b0, next_state, tage_wr, aged);
          for (int t = 0; t < TageTables; t++) begin
            if (tage_wr[t].valid) tables.write_tage(t, tage_wr[t], -1);
          end
          tage_state = next_state;
          if (l2_on && btb_wr.valid)
            for (int w = 0; w < BKW_CFG.btb_ways; w++)
            if (btb_wr.replace[w] && btb_entry_valid(tables.btb[btb_wr.set][w]))
            begin
              bkw_l2_entry_t victim = l2_from_btb(tables.btb[btb_wr.set][w], w);
              census.victim(btb_wr.set, w, victim, l2);
              l2.write_victim(btb_wr.set, victim);
            end
          if (btb_wr.valid) begin
            int unsigned bad;
            census.main_write(entry.block.start_pc, btb_wr);
            tables.write_btb(btb_wr, bad);
          end
          if (bim_wr.valid) tables.write_bim(bim_wr);
          train_sc(entry, sc_wr, imli_wr);
          apply_sc(sc_wr, imli_wr, -1);
        end
        hist.apply(path_op);
        pc = next_block;
      end
      tage_on = tage_was_on;
      sc_on = sc_was_on;
      tgt_on = tgt_was_on;
      l2_on = l2_was_on;
      immediate = 1'b0;
      return result;
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
