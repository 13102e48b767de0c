// Cover points of the return stack, the indirect predictor, maintenance, reduced mode and the L2 BTB.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
module bkw_tb_cover
  import bkw_pkg::BKW_CFG, bkw_pkg::VaW, bkw_pkg::IndTgtW, bkw_pkg::RasSpecIdxW, bkw_pkg::br_type_e,
      bkw_pkg::bkw_block_t, bkw_pkg::bkw_final_branch_t, bkw_pkg::bkw_ind_meta_t,
      bkw_pkg::bkw_ras_ckpt_t,
      bkw_pkg::bkw_ftq_entry_t, bkw_pkg::bkw_ind_wr_t, bkw_pkg::bkw_btb_entry_t,
      bkw_pkg::bkw_btb_wr_t, bkw_pkg::bkw_btb_meta_t, bkw_pkg::bkw_l2_entry_t,
      bkw_pkg::bkw_l2_victim_t, bkw_pkg::bkw_l2_wr_t, bkw_pkg::BtbSetW,
      bkw_pkg::bkw_rd_req_t, bkw_pkg::bkw_ftq_wr_t, bkw_pkg::bkw_hist_upd_t, bkw_pkg::bkw_upd_src_t,
      bkw_pkg::bkw_sweep_t, bkw_pkg::vaddr_t, bkw_pkg::BR_NONE, bkw_pkg::BR_COND, bkw_pkg::BR_JUMP,
      bkw_pkg::BR_CALL, bkw_pkg::BR_RET, bkw_pkg::BR_IND, bkw_pkg::BR_INDCALL,
      bkw_pkg::MAINT_FLUSH_ALL, bkw_pkg::MAINT_FLUSH_ASID, bkw_pkg::GRP_BTB, bkw_pkg::GRP_BIM,
      bkw_pkg::GRP_TAGE, bkw_pkg::GRP_IND, bkw_pkg::GRP_L2;
  import bkw_ref_rules_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned SpecEntries = BKW_CFG.ras_spec_entries;
  localparam int unsigned FtqDepth = BKW_CFG.ftq_entries;
  localparam int unsigned RegionLsb = IndTgtW + 1;

  typedef logic [RasSpecIdxW-1:0] spec_idx_t;

  typedef enum int {
    RAS_PUSH_FIRST_ENTRY,
    RAS_PUSH_LAST_ENTRY,
    RAS_POP_FIRST_ENTRY,
    RAS_POP_LAST_ENTRY,
    RAS_PUSH_EMPTY,
    RAS_POP_OLDEST,
    RAS_DEPTH_CHECK,
    RAS_REPAIR_LAPPED,
    RAS_WRONG_PATH_OVERFLOW,
    IND_BASE_HIT,
    IND_PROVIDER_1,
    IND_PROVIDER_2,
    IND_PROVIDER_3,
    IND_PROVIDER_4,
    IND_REGION_SHARED,
    IND_REGION_REPLACED,
    IND_FAR_TARGET,
    MAINT_OP_FLUSH_ALL,
    MAINT_OP_FLUSH_ASID,
    MAINT_OP_FENCE_I,
    MAINT_WAIT_SWEEP,
    MAINT_WAIT_POWER,
    MAINT_IN_REDUCED,
    BIM_READ_BTB_SWEEP,
    BIM_TRAIN_BTB_SWEEP,
    BTB_TRAIN_SWEPT,
    BTB_TRAIN_SWEPT_ASID,
    BTB_SWEPT_HELD,
    PWR_REQUEST,
    PWR_ACK_RISE,
    PWR_RELEASE,
    PWR_ACK_FALL,
    PWR_WAKE_SWEEP,
    PWR_REQUEST_IN_FLIGHT,
    RESET_MID_RAS,
    RESET_MID_IND,
    RESET_MID_MAINT,
    RESET_MID_PWR,
    RESET_MID_WAKE,
    TABLE_READ_COLLISION,
    L2_LOAD_TRIGGER,
    L2_LOAD_SLOT,
    L2_EXPIRY,
    L2_YIELD,
    L2_SLOT_WIN,
    L2_SLOT_LOSE,
    L2_MOVE_NOT_TAKEN,
    L2_MOVE_NO_WAY,
    L2_VIC_TAKEN,
    L2_VIC_LOST,
    L2_VIC_DROP,
    NUM_POINTS
  } point_e;

  longint count[NUM_POINTS];

  function automatic bit is_live(spec_idx_t index, spec_idx_t wr, spec_idx_t oldest);
    return spec_idx_t'(index - oldest) < spec_idx_t'(wr - oldest);
  endfunction

  function automatic bit has_indirect(bkw_block_t block);
    foreach (block.slot[s]) if (block.slot[s].valid && is_indirect(block.slot[s].br_type)) return 1;
    return 0;
  endfunction

  // RETURN STACK
  // An entry is lapped when it was written again at another depth after the push that the
  // repaired checkpoint saw, so the previous depth of every entry is kept here.
  spec_idx_t prev_depth[SpecEntries];
  bit        prev_known[SpecEntries];

  function automatic void count_pop(bkw_ras_ckpt_t base, bit usable, spec_idx_t oldest);
    spec_idx_t stored = tb_bpu.dut.u_ras.stack_depth_q[base.top];
    if (usable && base.top == '0) count[RAS_POP_FIRST_ENTRY]++;
    if (usable && base.top == spec_idx_t'(SpecEntries - 1)) count[RAS_POP_LAST_ENTRY]++;
    if (usable && base.top == oldest) count[RAS_POP_OLDEST]++;
    if (is_live(base.top, base.wr, oldest) && stored != base.depth) count[RAS_DEPTH_CHECK]++;
  endfunction

  function automatic void count_push(spec_idx_t entry, spec_idx_t wr, spec_idx_t oldest);
    if (entry == '0) count[RAS_PUSH_FIRST_ENTRY]++;
    if (entry == spec_idx_t'(SpecEntries - 1)) count[RAS_PUSH_LAST_ENTRY]++;
    if (wr == oldest) count[RAS_PUSH_EMPTY]++;
    prev_depth[entry] = tb_bpu.dut.u_ras.stack_depth_q[entry];
    prev_known[entry] = 1;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      automatic bkw_hist_upd_t repair = tb_bpu.dut.u_ras.repair_i;
      automatic bkw_hist_upd_t upd = tb_bpu.dut.u_ras.upd_i;
      automatic bkw_upd_src_t source = tb_bpu.dut.u_ras.upd_src_i;
      automatic bkw_ras_ckpt_t state = tb_bpu.dut.u_ras.state_q;
      automatic bkw_ras_ckpt_t base = tb_bpu.dut.u_ras.repair_base;
      automatic bkw_ras_ckpt_t upd_base = tb_bpu.dut.u_ras.upd_base;
      automatic spec_idx_t oldest = tb_bpu.dut.u_ras.oldest_q;
      automatic bit upd_usable;

      // Back-end repair, and the pushes of the wrong path it discards
      if (repair.valid) begin
        automatic spec_idx_t stored = tb_bpu.dut.u_ras.stack_depth_q[base.top];
        if (is_live(base.top, base.wr, oldest) && stored != base.depth && prev_known[base.top] &&
            prev_depth[base.top] == base.depth)
          count[RAS_REPAIR_LAPPED]++;
        if (spec_idx_t'(state.wr - base.wr) > spec_idx_t'(BKW_CFG.ras_entries))
          count[RAS_WRONG_PATH_OVERFLOW]++;
        if (repair.op.ret) count_pop(base, tb_bpu.dut.u_ras.repair_usable, oldest);
      end

      // The S0 pop after a repair push reads an entry written at this edge, so it is left out
      upd_usable = source.s0 ? tb_bpu.dut.u_ras.s0_usable :
          source.s1 ? tb_bpu.dut.u_ras.snap_usable : tb_bpu.dut.u_ras.s2_usable;
      if (upd.valid && upd.op.ret && !tb_bpu.dut.u_ras.repair_push) count_pop(upd_base, upd_usable, oldest);

      if (tb_bpu.dut.u_ras.repair_push) count_push(base.wr, base.wr, oldest);
      if (tb_bpu.dut.u_ras.upd_push) count_push(upd_base.wr, upd_base.wr, oldest);
    end
  end

  // INDIRECT PREDICTOR
  logic [BKW_CFG.ind_region_entries-1:0] regions_written;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      automatic bkw_ftq_wr_t ftq_wr = tb_bpu.dut.ftq_wr;
      automatic bkw_ind_wr_t ind_wr = tb_bpu.dut.ind_wr;
      automatic bkw_sweep_t sweep = tb_bpu.dut.sweep;

      // Prediction, from the block's indirect metadata
      if (ftq_wr.valid && has_indirect(ftq_wr.entry.block)) begin
        automatic bkw_ind_meta_t meta = ftq_wr.entry.meta.ind;
        if (meta.base_read && meta.base_hit) count[IND_BASE_HIT]++;
        if (meta.tagged_read && meta.provider != '0)
          count[IND_PROVIDER_1+int'(meta.provider)-1]++;
      end

      // Training
      if (tb_bpu.dut.u_ind.train_en) begin
        if (tb_bpu.dut.u_ind.region_hit) count[IND_REGION_SHARED]++;
        if (tb_bpu.dut.u_ind.train_region != tb_bpu.dut.u_ind.block.start_pc[VaW-1:RegionLsb])
          count[IND_FAR_TARGET]++;
      end
      if (ind_wr.region_en) begin
        if (regions_written[ind_wr.region_idx]) count[IND_REGION_REPLACED]++;
        regions_written[ind_wr.region_idx] = 1'b1;
      end
      if (sweep.active[GRP_IND] && sweep.row == '0) regions_written = '0;
    end
  end

  // MAINTENANCE AND REDUCED MODE
  bit maint_pending;
  bit waited_sweep;
  bit waited_power;
  bit req_prev;
  bit ack_prev;
  bit wake_prev;
  bit ind_trained;  // indirect entries written since the group's last sweep

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      maint_pending = 0;
      waited_sweep = 0;
      waited_power = 0;
      req_prev = 0;
      ack_prev = 0;
      wake_prev = 0;
    end else begin
      automatic bkw_sweep_t sweep = tb_bpu.dut.sweep;
      automatic bit req = tb_bpu.pwr_req;
      automatic bit ack = tb_bpu.pwr_ack;
      automatic bit wake = ack && sweep.active[GRP_TAGE];
      automatic bit in_flight = tb_bpu.dut.alloc_ptr != tb_bpu.dut.commit_ptr;

      // Operations and what they waited on
      if (tb_bpu.maint_valid && !tb_bpu.maint_ready) begin
        if (|sweep.active) waited_sweep = 1;
        if (req != ack) waited_power = 1;
      end
      if (tb_bpu.maint_valid && tb_bpu.maint_ready) begin
        unique case (tb_bpu.maint.op)
          MAINT_FLUSH_ALL: count[MAINT_OP_FLUSH_ALL]++;
          MAINT_FLUSH_ASID: count[MAINT_OP_FLUSH_ASID]++;
          default: count[MAINT_OP_FENCE_I]++;
        endcase
        if (waited_sweep) count[MAINT_WAIT_SWEEP]++;
        if (waited_power) count[MAINT_WAIT_POWER]++;
        if (ack) count[MAINT_IN_REDUCED]++;
        waited_sweep = 0;
        waited_power = 0;
        maint_pending = 1;
      end
      if (tb_bpu.maint_done) maint_pending = 0;

      // Four phases of the power handshake
      if (req && !req_prev && !ack) begin
        count[PWR_REQUEST]++;
        if (in_flight) count[PWR_REQUEST_IN_FLIGHT]++;
      end
      if (ack && !ack_prev) count[PWR_ACK_RISE]++;
      if (!req && req_prev && ack) count[PWR_RELEASE]++;
      if (!ack && ack_prev) count[PWR_ACK_FALL]++;
      if (wake && !wake_prev) count[PWR_WAKE_SWEEP]++;
      req_prev = req;
      ack_prev = ack;
      wake_prev = wake;

      if (tb_bpu.dut.ind_wr.base_en || tb_bpu.dut.ind_wr.tagged_en != '0) ind_trained = 1;
      if (sweep.active[GRP_IND]) ind_trained = 0;
    end
  end

  // BIMODAL READ IN A BTB SWEEP, AND MARKS HELD IN S1 AND S2
  // Every block that S0 fires while the bimodal group is open shows bim_rd, so the reads are
  // followed to the FTQ with the squash rules of the observation nets. A write that finds no
  // read at least two cycles old, or a read of another pc, is left unmarked.
  typedef struct {
    vaddr_t pc;
    longint cycle;
    bit     btb_sweep;  // read while the BTB group alone was swept
  } bim_read_t;

  bim_read_t bim_reads[$];
  bit        bim_read_in_sweep[FtqDepth];
  longint    cycle;
  longint    btb_swept_at;  // last cycle of a sweep of the BTB group
  int        train_idx;

  function automatic bit trains_bimodal(bkw_ftq_entry_t entry);
    if (entry.outcome.extra.valid && entry.outcome.extra.br_type == BR_COND &&
        trained_off(entry.outcome.extra.off, entry.block.end_off, entry.outcome.trap))
      return 1;
    foreach (entry.block.slot[s])
      if (entry.block.slot[s].valid && entry.block.slot[s].br_type == BR_COND &&
          entry.outcome.slot[s].valid &&
          trained_off(entry.block.slot[s].off, entry.block.end_off, entry.outcome.trap))
        return 1;
    return 0;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      bim_reads.delete();
      foreach (bim_read_in_sweep[e]) bim_read_in_sweep[e] = 0;
      cycle = 0;
      btb_swept_at = -1;
      train_idx = 0;
    end else begin
      automatic bkw_sweep_t sweep = tb_bpu.dut.sweep;
      automatic bkw_rd_req_t bim_rd = tb_bpu.dut.bim_rd;
      automatic bkw_ftq_wr_t ftq_wr = tb_bpu.dut.ftq_wr;
      automatic bit btb_only = sweep.active[GRP_BTB] && !sweep.active[GRP_BIM];
      cycle++;

      if (bim_rd.valid) begin
        if (btb_only) count[BIM_READ_BTB_SWEEP]++;
        bim_reads.push_back('{pc: bim_rd.pc, cycle: cycle, btb_sweep: btb_only});
      end

      // Squashes and the S2 write
      if (tb_bpu.dut.be_redirect.valid) begin
        bim_reads.delete();
      end else begin
        if (ftq_wr.valid) begin
          automatic bit marked = 0;
          if (bim_reads.size() > 0 && bim_reads[0].cycle <= cycle - 2) begin
            automatic bim_read_t read = bim_reads.pop_front();
            automatic bit same = read.pc == ftq_wr.entry.block.start_pc;
            marked = read.btb_sweep && same;
            if (same && read.cycle < cycle - 2 && ftq_wr.entry.meta.btb.swept &&
                !sweep.active[GRP_BTB] && btb_swept_at >= read.cycle)
              count[BTB_SWEPT_HELD]++;
          end
          bim_read_in_sweep[ftq_wr.idx] = marked;
        end
        if (tb_bpu.dut.s2_redirect) bim_reads.delete();
        else if (tb_bpu.dut.s1_redirect && bim_rd.valid && bim_reads.size() > 0)
          void'(bim_reads.pop_back());
      end
      if (sweep.active[GRP_BTB]) btb_swept_at = cycle;

      // Training takes the entries in FTQ order
      if (tb_bpu.dut.train_valid && tb_bpu.dut.train_ready) begin
        if (bim_read_in_sweep[train_idx] && !sweep.drop[GRP_BIM] &&
            trains_bimodal(tb_bpu.dut.train_entry))
          count[BIM_TRAIN_BTB_SWEEP]++;
        train_idx = (train_idx + 1) % FtqDepth;
      end
    end
  end

  // SWEEP MARK
  // A marked entry forms no BTB write. The points count trained ones whose final taken branch
  // fits a way, which the training rule would otherwise fill or update.
  bit btb_sweep_asid;  // the last sweep of the BTB group was a flush by ASID

  function automatic bit btb_fit(bkw_ftq_entry_t entry);
    bkw_final_branch_t branch = find_final_branch(entry.block, entry.outcome);
    vaddr_t br_pc = slot_pc(entry.block.start_pc, entry.block.end_off);
    if (!branch.found) return 0;
    return bkw_ref_pkg::fits_short(br_pc, branch.target) ||
        bkw_ref_pkg::fits_way(branch.br_type, br_pc, branch.target, 2);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      btb_sweep_asid = 0;
    end else begin
      automatic bkw_sweep_t sweep = tb_bpu.dut.sweep;
      automatic bkw_ftq_entry_t entry = tb_bpu.dut.train_entry;
      if (sweep.active[GRP_BTB]) btb_sweep_asid = sweep.asid_only;
      if (tb_bpu.dut.train_valid && tb_bpu.dut.train_ready && entry.meta.btb.swept &&
          !sweep.active[GRP_BTB] && !sweep.drop[GRP_BTB] && btb_fit(entry)) begin
        count[BTB_TRAIN_SWEPT]++;
        if (btb_sweep_asid) count[BTB_TRAIN_SWEPT_ASID]++;
      end
    end
  end

  // RESETS
  // The design's state is read before the reset takes effect, because its flops reset through
  // nonblocking assignments.
  always @(negedge rst_ni) begin
    automatic bkw_ras_ckpt_t state = tb_bpu.dut.u_ras.state_q;
    if (state.wr != tb_bpu.dut.u_ras.oldest_q) count[RESET_MID_RAS]++;
    if (ind_trained) count[RESET_MID_IND]++;
    if (maint_pending) count[RESET_MID_MAINT]++;
    if (req_prev || ack_prev) count[RESET_MID_PWR]++;
    if (wake_prev) count[RESET_MID_WAKE]++;
  end

  // UPDATE AGAINST READ
  // A landed write changes the saved table values of a live FTQ entry that read the same row
  // before it.
  logic [FtqDepth-1:0] patched;

  for (genvar e = 0; e < FtqDepth; e++) begin : gen_entry
    assign patched[e] = tb_bpu.dut.u_ftq.live[e] && !tb_bpu.dut.u_ftq.gen_entry[e].fresh_q &&
        ((tb_bpu.dut.u_ftq.gen_entry[e].patched.meta != tb_bpu.dut.u_ftq.gen_entry[e].entry_q.meta) ||
         (tb_bpu.dut.u_ftq.gen_entry[e].patched.block.slot !=
          tb_bpu.dut.u_ftq.gen_entry[e].entry_q.block.slot));
  end

  always @(posedge clk_i) if (rst_ni) count[TABLE_READ_COLLISION] += $countones(patched);

  // L2 BTB
  // The window count follows the observation nets. Every fire of S0 shows on early_rd or
  // bim_rd while the BTB or bimodal group is open, and the count is only read as a point
  // while one of them is.
  typedef struct {
    vaddr_t        pc;
    longint        cycle;
    bkw_l2_entry_t way[BKW_CFG.l2_ways];
  } l2_read_t;

  typedef struct {
    longint             deadline;
    logic [BtbSetW-1:0] set;
    bkw_l2_entry_t      key;
    bit                 not_taken;
  } l2_move_due_t;

  localparam int MoveWait = 16;  // training to the landing of its record, with margin

  int unsigned    l2_count;
  longint         l2_cycle;
  bit             l2_closed_prev;
  bit             btb_swept_prev;
  bkw_l2_entry_t  l2_ways[BKW_CFG.l2_sets][BKW_CFG.l2_ways];
  bkw_btb_entry_t btb_ways[BKW_CFG.btb_sets][BKW_CFG.btb_ways];
  l2_read_t       l2_reads[$];
  l2_move_due_t   moves_due[$];

  function automatic bit l2_hits(bkw_l2_entry_t entry, bkw_block_t block, logic [3:0] off);
    return entry.br_type != BR_NONE && entry.tag == btb_tag(block.start_pc) &&
        entry.priv == block.priv && entry.asid_hash == block.asid_hash && entry.off == off;
  endfunction

  function automatic bit same_key(bkw_btb_entry_t entry, bkw_l2_entry_t key);
    return entry.br_type != BR_NONE && entry.tag == key.tag && entry.priv == key.priv &&
        entry.asid_hash == key.asid_hash && entry.off == key.off;
  endfunction

  // Main and L2 candidates of one block. An L2 slot wins over a hitting main way at a higher
  // offset, and a main way beats a hitting L2 way at its own offset.
  function automatic void count_slots(bkw_ftq_entry_t entry);
    bkw_block_t block = entry.block;
    bkw_btb_meta_t meta = entry.meta.btb;
    int read = -1;
    foreach (l2_reads[k])
      if (l2_reads[k].pc == block.start_pc && l2_reads[k].cycle <= l2_cycle - 2) read = k;
    for (int s = 0; s < 2; s++) begin
      if (!block.slot[s].valid) continue;
      if (meta.slot_l2[s]) begin
        for (int w = 0; w < BKW_CFG.btb_ways; w++)
          if (meta.way_valid[w] && meta.way_hit[w] && meta.way_off[w] > block.slot[s].off &&
              meta.way_off[w] >= block.start_pc[4:1]) begin
            count[L2_SLOT_WIN]++;
            break;
          end
      end else if (read >= 0) begin
        for (int w = 0; w < BKW_CFG.l2_ways; w++)
          if (l2_hits(l2_reads[read].way[w], block, block.slot[s].off)) begin
            count[L2_SLOT_LOSE]++;
            break;
          end
      end
    end
  endfunction

  function automatic void take_training(bkw_ftq_entry_t entry, bkw_sweep_t sweep);
    bkw_block_t block = entry.block;
    if (entry.meta.btb.swept || sweep.drop[GRP_BTB] || group_closed(sweep, GRP_BTB)) return;
    for (int s = 0; s < 2; s++) begin
      l2_move_due_t due;
      if (!block.slot[s].valid || !entry.meta.btb.slot_l2[s] || !entry.outcome.slot[s].valid ||
          !trained_off(block.slot[s].off, block.end_off, entry.outcome.trap))
        continue;
      due.deadline = l2_cycle + MoveWait;
      due.set = btb_set(block.start_pc);
      due.key = '0;
      due.key.tag = btb_tag(block.start_pc);
      due.key.priv = block.priv;
      due.key.asid_hash = block.asid_hash;
      due.key.off = block.slot[s].off;
      due.not_taken = block.slot[s].br_type == BR_COND && !entry.outcome.slot[s].taken;
      moves_due.push_back(due);
    end
  endfunction

  function automatic void take_moves(bkw_btb_wr_t wr);
    for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
      if (!wr.way_en[w] || !wr.move[w]) continue;
      foreach (moves_due[k])
        if (moves_due[k].set == wr.set && same_key(wr.entry[w], moves_due[k].key)) begin
          if (moves_due[k].not_taken) count[L2_MOVE_NOT_TAKEN]++;
          moves_due.delete(k);
          break;
        end
    end
  endfunction

  // An eligible slot that no way took and that no way holds was skipped
  function automatic void close_moves();
    for (int k = moves_due.size() - 1; k >= 0; k--) begin
      bit held = 0;
      if (moves_due[k].deadline > l2_cycle) continue;
      for (int w = 0; w < BKW_CFG.btb_ways; w++)
        if (same_key(btb_ways[moves_due[k].set][w], moves_due[k].key)) held = 1;
      if (!held) count[L2_MOVE_NO_WAY]++;
      moves_due.delete(k);
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      l2_count = 0;
      l2_cycle = 0;
      l2_closed_prev = 0;
      btb_swept_prev = 0;
      l2_reads.delete();
      moves_due.delete();
      foreach (l2_ways[s, w]) l2_ways[s][w] = '0;
      foreach (btb_ways[s, w]) btb_ways[s][w] = '0;
    end else begin
      automatic bkw_sweep_t sweep = tb_bpu.dut.sweep;
      automatic bkw_ftq_wr_t ftq_wr = tb_bpu.dut.ftq_wr;
      automatic bkw_btb_wr_t btb_wr = tb_bpu.dut.btb_wr;
      automatic bkw_l2_victim_t l2_vic = tb_bpu.dut.l2_vic;
      automatic bkw_l2_wr_t l2_wr = tb_bpu.dut.l2_wr;
      automatic logic [3:0] lost = 4'(tb_bpu.dut.vic_lost);
      automatic logic [3:0] drop = 4'(tb_bpu.dut.l2_vic_drop);
      automatic bit l2_closed = group_closed(sweep, GRP_L2);
      automatic bit closed = tb_bpu.dut.l2_hold || l2_closed;
      automatic bit fired = tb_bpu.dut.early_rd.valid || tb_bpu.dut.bim_rd.valid;
      automatic bit fire_seen = !group_closed(sweep, GRP_BTB) || !group_closed(sweep, GRP_BIM);
      l2_cycle++;

      // Sweep writes are not shown, so the first sweep cycle clears the shadows
      if (sweep.active[GRP_BTB] && !btb_swept_prev)
        foreach (btb_ways[s, w])
          if (!sweep.asid_only || btb_ways[s][w].asid_hash == sweep.asid_hash) btb_ways[s][w] = '0;
      if (l2_closed && !l2_closed_prev)
        foreach (l2_ways[s, w])
          if (sweep.off[GRP_L2] || !sweep.asid_only || l2_ways[s][w].asid_hash == sweep.asid_hash)
            l2_ways[s][w] = '0;
      btb_swept_prev = sweep.active[GRP_BTB];
      l2_closed_prev = l2_closed;

      // Loads and expiry of the window
      if (tb_bpu.dut.l2_rd.yield) count[L2_YIELD]++;
      if (closed) begin
        l2_count = 0;
      end else if (tb_bpu.dut.l2_trig || tb_bpu.dut.l2_load) begin
        if (tb_bpu.dut.l2_trig) count[L2_LOAD_TRIGGER]++;
        if (tb_bpu.dut.l2_load) count[L2_LOAD_SLOT]++;
        l2_count = BKW_CFG.l2_window;
      end else if (fired && l2_count != 0) begin
        l2_count--;
        if (l2_count == 0 && fire_seen) count[L2_EXPIRY]++;
      end

      // Reads see the victim writes of earlier cycles
      while (l2_reads.size() > 0 && l2_reads[0].cycle < l2_cycle - 64) void'(l2_reads.pop_front());
      if (tb_bpu.dut.l2_rd.valid) begin
        automatic l2_read_t read;
        read.pc = tb_bpu.dut.early_rd.pc;
        read.cycle = l2_cycle;
        foreach (read.way[w]) read.way[w] = l2_ways[tb_bpu.dut.l2_rd.set][w];
        l2_reads.push_back(read);
      end
      if (ftq_wr.valid && !tb_bpu.dut.be_redirect.valid && ftq_wr.entry.meta.btb.l2_read)
        count_slots(ftq_wr.entry);

      // Moves
      if (tb_bpu.dut.train_valid && tb_bpu.dut.train_ready)
        take_training(tb_bpu.dut.train_entry, sweep);
      if (btb_wr.valid) begin
        take_moves(btb_wr);
        for (int w = 0; w < BKW_CFG.btb_ways; w++)
          if (btb_wr.way_en[w]) btb_ways[btb_wr.set][w] = btb_wr.entry[w];
      end
      close_moves();

      // Victims
      count[L2_VIC_TAKEN] += $countones(l2_vic.valid & ~drop);
      count[L2_VIC_LOST] += $countones(lost);
      count[L2_VIC_DROP] += $countones(drop);
      if (l2_wr.valid) l2_ways[l2_wr.set][l2_wr.way] = l2_wr.entry;
    end
  end

  // REPORT
  final begin
    for (int p = 0; p < NUM_POINTS; p++) begin
      automatic point_e point = point_e'(p);
      $display("cover: %s %0d", point.name().tolower(), count[p]);
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
