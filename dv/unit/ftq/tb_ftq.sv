// Random traffic on the fetch target queue, checked against a queue model.
module tb_ftq;
  import bkw_pkg::BKW_CFG, bkw_pkg::VaW, bkw_pkg::BtbSetW, bkw_pkg::BtbWayW, bkw_pkg::BtbLongW,
      bkw_pkg::BimLanes, bkw_pkg::BimLaneW, bkw_pkg::BimIdxW, bkw_pkg::TageIdxW, bkw_pkg::TageProvW,
      bkw_pkg::vaddr_t, bkw_pkg::off_t, bkw_pkg::ftq_idx_t, bkw_pkg::path_t, bkw_pkg::priv_t,
      bkw_pkg::asid_hash_t, bkw_pkg::br_type_e, bkw_pkg::taken_slot_e,
      bkw_pkg::bkw_fetch_t, bkw_pkg::bkw_resolve_t, bkw_pkg::bkw_commit_t, bkw_pkg::bkw_slot_t,
      bkw_pkg::bkw_spec_op_t, bkw_pkg::bkw_ftq_entry_t, bkw_pkg::bkw_btb_wr_t,
      bkw_pkg::bkw_bim_wr_t, bkw_pkg::bkw_tage_wr_t, bkw_pkg::bkw_rd_req_t,
      bkw_pkg::bkw_ftq_wr_t, bkw_pkg::bkw_redirect_t, bkw_pkg::bkw_hist_upd_t, bkw_pkg::bkw_sweep_t,
      bkw_pkg::BR_NONE, bkw_pkg::BR_COND, bkw_pkg::BR_JUMP, bkw_pkg::BR_CALL, bkw_pkg::BR_RET,
      bkw_pkg::BR_IND, bkw_pkg::BR_INDCALL, bkw_pkg::SLOT_NONE, bkw_pkg::SLOT_0, bkw_pkg::SLOT_1,
      bkw_pkg::GRP_BTB, bkw_pkg::GRP_BIM;
  import bkw_ref_rules_pkg::*;

  localparam int Depth = BKW_CFG.ftq_entries;
  localparam int RoundCycles = 5000;
  localparam int WatchdogCycles = 40000;
  localparam int MaxReports = 20;
  localparam int unsigned Seeds[4] = '{32'd1, 32'd17, 32'd4242, 32'd900001};
  localparam int EntryW = $bits(bkw_ftq_entry_t);
  localparam int RawW = ((EntryW + 31) / 32) * 32;

  // DUT
  bit clk;
  logic rst_ni;
  bkw_ftq_wr_t wr;
  logic alloc_ready;
  ftq_idx_t alloc_idx;
  logic fetch_valid;
  logic fetch_ready;
  bkw_fetch_t fetch;
  logic [1:0] resolve_valid;
  bkw_resolve_t [1:0] resolve;
  logic [1:0] commit_valid;
  bkw_commit_t [1:0] commit;
  bkw_redirect_t redirect;
  bkw_hist_upd_t repair;
  logic train_valid;
  bkw_ftq_entry_t train_entry;
  logic train_ready;
  bkw_btb_wr_t btb_wr;
  bkw_bim_wr_t bim_wr;
  bkw_tage_wr_t [BKW_CFG.tage_tables-1:0] tage_wr;
  bkw_sweep_t sweep;
  logic s0_fire;
  logic s1_fire;
  bkw_rd_req_t s1_blk;
  bkw_slot_t [1:0] s1_slot;
  logic trig;

  bkw_ftq dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .wr_i           (wr),
      .alloc_ready_o  (alloc_ready),
      .alloc_idx_o    (alloc_idx),
      .fetch_valid_o  (fetch_valid),
      .fetch_ready_i  (fetch_ready),
      .fetch_o        (fetch),
      .resolve_valid_i(resolve_valid),
      .resolve_i      (resolve),
      .commit_valid_i (commit_valid),
      .commit_i       (commit),
      .redirect_o     (redirect),
      .repair_o       (repair),
      .trig_o         (trig),
      .train_valid_o  (train_valid),
      .train_entry_o  (train_entry),
      .train_ready_i  (train_ready),
      .btb_wr_i       (btb_wr),
      .bim_wr_i       (bim_wr),
      .tage_wr_i      (tage_wr),
      .sweep_i        (sweep),
      .s0_fire_i      (s0_fire),
      .s1_fire_i      (s1_fire),
      .s1_blk_i       (s1_blk),
      .s1_slot_i      (s1_slot)
  );

  always #5 clk = ~clk;

  `include "bkw_unit_cycle_check.svh"

  // SCENARIO COUNTS
  typedef enum int {
    DoubleMispredict,
    SameEntryMispredicts,
    SameEntryPlain,
    PlainOlderKept,
    PlainYoungerDropped,
    TruncateOlder,
    Trap,
    TrapCommitted,
    TrapTrained,
    NotLive,
    BeyondEnd,
    TruncatedEnd,
    TrappedEnd,
    PlainNoSlot,
    WrongCommit,
    TwoCommits,
    ResolveAndCommit,
    IssueClamp,
    RedirectWithFetch,
    WriteDuringRedirect,
    Full,
    Reset,
    StaleIgnored,
    ImliClear,
    ImliInc,
    Call,
    Ret,
    TrigUnknown,
    TrigKnownSlot,
    TrigNotTaken,
    TrigNone,
    TrigCall,
    TrigTwoPorts,
    NumScenarios
  } scenario_e;

  int seen[NumScenarios];

  // MODEL
  // Pointers are plain allocation counts, so an index is the count modulo
  // the depth and the position of a live entry is its count minus commit_n.
  bkw_ftq_entry_t model_entry[Depth];
  int alloc_n;
  int issue_n;
  int commit_n;
  int train_n;
  int stage_n;  // entries copied to the training stage
  bkw_hist_upd_t repair_expected;  // from the redirect of the last cycle
  bit trig_expected;
  bit stage_valid;
  bkw_ftq_entry_t stage_entry;
  int unsigned serial;
  int unsigned committed[$];

  typedef struct {
    bit mispredict;  // applies as a mispredict
    bit plain;       // applies as a plain resolve
    int pos;
    int slot;        // -1 when no slot matches
  } resolve_effect_t;

  typedef struct {
    bkw_ftq_wr_t wr;
    logic fetch_ready;
    logic [1:0] resolve_valid;
    bkw_resolve_t resolve[2];
    logic [1:0] commit_valid;
    bkw_commit_t commit[2];
    logic train_ready;
  } stimulus_t;

  function automatic void model_reset();
    alloc_n = 0;
    issue_n = 0;
    commit_n = 0;
    train_n = 0;
    stage_n = 0;
    stage_valid = 0;
    committed.delete();
  endfunction

  function automatic int model_pos(int idx);
    int pos;
    if (idx >= Depth) begin
      return -1;
    end
    pos = (idx - (commit_n % Depth) + Depth) % Depth;
    return (pos < alloc_n - commit_n) ? pos : -1;
  endfunction

  function automatic vaddr_t addr_at(vaddr_t start_pc, int off);
    return {start_pc[VaW-1:5], 4'(off), 1'b0};
  endfunction

  function automatic resolve_effect_t classify_resolve(logic valid, bkw_resolve_t request,
                                                       bit count);
    resolve_effect_t effect;
    bkw_ftq_entry_t  entry;
    effect = '{mispredict: 0, plain: 0, pos: -1, slot: -1};
    if (!valid) begin
      return effect;
    end
    effect.pos = model_pos(int'(request.ftq_idx));
    if (effect.pos < 0) begin
      if (count) seen[NotLive]++;
      return effect;
    end
    entry = model_entry[request.ftq_idx];
    for (int i = 0; i < 2; i++) begin
      if (entry.block.slot[i].valid && entry.block.slot[i].off == request.off &&
          entry.block.slot[i].br_type == request.br_type)
        effect.slot = i;
    end
    if (request.off > entry.block.end_off) begin
      if (count) seen[BeyondEnd]++;
      return effect;
    end
    if (request.mispredict) begin
      if (request.off == entry.block.end_off && entry.outcome.truncated) begin
        if (count) seen[TruncatedEnd]++;
      end else begin
        effect.mispredict = 1;
      end
    end else if (effect.slot < 0) begin
      if (count) seen[PlainNoSlot]++;
    end else if (request.off == entry.block.end_off && entry.outcome.trap) begin
      if (count) seen[TrappedEnd]++;
    end else begin
      effect.plain = 1;
    end
    return effect;
  endfunction

  // Operation of the resolved instruction for the speculative-state repair
  function automatic bkw_spec_op_t expect_op(bkw_resolve_t request);
    bkw_spec_op_t op;
    bkw_ftq_entry_t entry;
    vaddr_t br_pc;
    entry = model_entry[request.ftq_idx];
    br_pc = addr_at(entry.block.start_pc, int'(request.off));
    op = '0;
    op.valid = 1'b1;
    op.taken = request.taken && request.br_type != BR_NONE;
    op.br_pc = br_pc;
    op.target = request.target;
    op.call = op.taken && (request.br_type == BR_CALL || request.br_type == BR_INDCALL);
    op.ret = op.taken && request.br_type == BR_RET;
    op.ret_addr = br_pc + (request.rvc ? 2 : 4);
    for (int i = 0; i < 2; i++) begin
      bkw_slot_t slot;
      bit backward;
      slot = entry.block.slot[i];
      backward = slot.valid && slot.target < addr_at(entry.block.start_pc, int'(slot.off));
      if (backward && slot.br_type == BR_COND && slot.off < request.off) begin
        op.imli_clear = 1'b1;
      end
      if (backward && slot.br_type == BR_COND && slot.off == request.off &&
          request.br_type == BR_COND && !request.taken) begin
        op.imli_clear = 1'b1;
      end
    end
    op.imli_inc = op.taken && request.br_type == BR_COND && request.target < br_pc;
    for (int i = 0; i < 2; i++) begin
      bkw_slot_t slot;
      slot = entry.block.slot[i];
      if (slot.valid && slot.br_type == BR_COND &&
          (slot.off < request.off || (slot.off == request.off && request.br_type == BR_COND))) begin
        op.vec_en[i] = 1'b1;
      end
      op.vec_idx[i] = {entry.block.start_pc[5], slot.off[3:1]};
      op.vec_bit[i] = entry.meta.sc.slot[i].oh_j;
    end
    return op;
  endfunction

  // L2 trigger of a winning mispredict: a taken branch that no slot of its block holds
  function automatic bit expect_trig(bkw_resolve_t request);
    bkw_ftq_entry_t entry;
    bit known;
    entry = model_entry[request.ftq_idx];
    known = 0;
    for (int i = 0; i < 2; i++) begin
      if (entry.block.slot[i].valid && entry.block.slot[i].off == request.off &&
          entry.block.slot[i].br_type == request.br_type)
        known = 1;
    end
    return request.taken && request.br_type != BR_NONE && !known;
  endfunction

  function automatic int age_key(resolve_effect_t effect, bkw_resolve_t request);
    return effect.pos * 16 + int'(request.off);
  endfunction

  function automatic int pick_winner(resolve_effect_t effect[2], stimulus_t stimulus);
    if (effect[0].mispredict && effect[1].mispredict) begin
      return (age_key(effect[1], stimulus.resolve[1]) < age_key(effect[0], stimulus.resolve[0])) ?
          1 : 0;
    end
    if (effect[0].mispredict) return 0;
    if (effect[1].mispredict) return 1;
    return -1;
  endfunction

  // OUTPUT CHECKS
  function automatic void check_outputs(stimulus_t stimulus, bit in_reset);
    resolve_effect_t effect[2];
    int win;
    bkw_ftq_entry_t entry;
    taken_slot_e slot;

    if (in_reset) begin
      repair_expected = '0;
      trig_expected = 0;
      check(!trig, "trig_o high in reset");
      check(!repair.valid, "repair_o.valid high in reset");
      check(!fetch_valid, "fetch_valid_o high in reset");
      check(!train_valid, "train_valid_o high in reset");
      check(!redirect.valid, "redirect_o.valid high in reset");
      return;
    end

    // Fetch
    check(fetch_valid == (issue_n != alloc_n), "fetch_valid_o");
    if (fetch_valid && issue_n != alloc_n) begin
      entry = model_entry[issue_n%Depth];
      slot  = !entry.block.taken ? SLOT_NONE : (entry.block.taken_slot ? SLOT_1 : SLOT_0);
      check(fetch.start_pc == entry.block.start_pc, "fetch_o.start_pc");
      check(fetch.end_off == entry.block.end_off, "fetch_o.end_off");
      check(fetch.taken_slot == slot, "fetch_o.taken_slot");
      check(fetch.target == entry.block.target, "fetch_o.target");
      check(int'(fetch.ftq_idx) == issue_n % Depth, "fetch_o.ftq_idx");
    end

    // Allocation
    check(alloc_ready == (alloc_n - train_n < Depth), "alloc_ready_o");
    check(int'(alloc_idx) == alloc_n % Depth, "alloc_idx_o");

    // Training
    check(train_valid == stage_valid, "train_valid_o");
    if (train_valid && stage_valid) begin
      check(train_entry == stage_entry, "train_entry_o");
    end

    // Repair, one cycle after its redirect
    check(repair.valid == repair_expected.valid, "repair_o.valid");
    if (repair.valid && repair_expected.valid) begin
      check(repair.base == repair_expected.base, "repair_o.base");
      check(repair.leave == repair_expected.leave, "repair_o.leave");
      check(repair.op == repair_expected.op, "repair_o.op");
    end

    // L2 trigger, one cycle after its redirect
    check(trig == trig_expected, "trig_o");

    // Redirect
    effect[0] = classify_resolve(stimulus.resolve_valid[0], stimulus.resolve[0], 0);
    effect[1] = classify_resolve(stimulus.resolve_valid[1], stimulus.resolve[1], 0);
    win = pick_winner(effect, stimulus);
    check(redirect.valid == (win >= 0), "redirect_o.valid");
    if (redirect.valid && win >= 0) begin
      entry = model_entry[stimulus.resolve[win].ftq_idx];
      check(redirect.target == stimulus.resolve[win].target, "redirect_o.target");
      check(redirect.ckpt == entry.ckpt, "redirect_o.ckpt");
      check(redirect.leave == entry.leave, "redirect_o.leave");
      check(redirect.op == expect_op(stimulus.resolve[win]), "redirect_o.op");
    end
    repair_expected = '0;
    trig_expected = 0;
    if (win >= 0) begin
      trig_expected = expect_trig(stimulus.resolve[win]);
      entry = model_entry[stimulus.resolve[win].ftq_idx];
      repair_expected = '{
          valid: 1'b1,
          base: entry.ckpt,
          leave: entry.leave,
          op: expect_op(stimulus.resolve[win])
      };
    end
  endfunction

  // MODEL STEP
  function automatic void record_slot(int idx, int slot, bkw_resolve_t request);
    model_entry[idx].outcome.slot[slot].valid  = 1'b1;
    model_entry[idx].outcome.slot[slot].taken  = request.taken;
    model_entry[idx].outcome.slot[slot].target = request.target;
  endfunction

  function automatic void model_step(stimulus_t stimulus);
    resolve_effect_t effect[2];
    int win;
    int key[2];
    int commit_start;
    bit fetch_fire;
    bit train_fire;
    bit stage_load;
    bkw_ftq_entry_t stage_next;

    commit_start = commit_n;
    fetch_fire = (issue_n != alloc_n) && stimulus.fetch_ready;
    train_fire = stage_valid && stimulus.train_ready;

    // The stage copies an entry committed before this cycle
    stage_load = (stage_n != commit_n) && (!stage_valid || train_fire);
    stage_next = model_entry[stage_n%Depth];

    // Resolves
    effect[0] = classify_resolve(stimulus.resolve_valid[0], stimulus.resolve[0], 1);
    effect[1] = classify_resolve(stimulus.resolve_valid[1], stimulus.resolve[1], 1);
    win = pick_winner(effect, stimulus);
    key[0] = age_key(effect[0], stimulus.resolve[0]);
    key[1] = age_key(effect[1], stimulus.resolve[1]);
    if (effect[0].mispredict && effect[1].mispredict) begin
      seen[DoubleMispredict]++;
      if (stimulus.resolve[0].ftq_idx == stimulus.resolve[1].ftq_idx) seen[SameEntryMispredicts]++;
    end
    if (effect[0].plain && effect[1].plain && stimulus.resolve[0].ftq_idx == stimulus.resolve[1].ftq_idx) begin
      seen[SameEntryPlain]++;
    end

    for (int p = 0; p < 2; p++) begin
      if (!effect[p].plain) continue;
      if (win >= 0 && key[p] >= key[win]) begin
        seen[PlainYoungerDropped]++;
        continue;
      end
      if (win >= 0) seen[PlainOlderKept]++;
      record_slot(int'(stimulus.resolve[p].ftq_idx), effect[p].slot, stimulus.resolve[p]);
    end

    if (win >= 0) begin
      bkw_resolve_t request;
      bkw_spec_op_t op;
      int idx;
      request = stimulus.resolve[win];
      idx = int'(request.ftq_idx);
      op = expect_op(request);
      if (model_entry[idx].outcome.truncated) seen[TruncateOlder]++;
      if (request.br_type == BR_NONE) seen[Trap]++;
      if (op.imli_clear) seen[ImliClear]++;
      if (op.imli_inc) seen[ImliInc]++;
      if (op.call) seen[Call]++;
      if (op.ret) seen[Ret]++;
      begin
        bit raised;
        raised = expect_trig(request);
        if (raised) seen[TrigUnknown]++;
        if (raised && (request.br_type == BR_CALL || request.br_type == BR_INDCALL))
          seen[TrigCall]++;
        if (effect[win].slot >= 0 && request.taken && request.br_type != BR_NONE)
          seen[TrigKnownSlot]++;
        if (!request.taken && request.br_type != BR_NONE) seen[TrigNotTaken]++;
        if (request.br_type == BR_NONE && request.taken) seen[TrigNone]++;
        if (effect[0].mispredict && effect[1].mispredict) seen[TrigTwoPorts]++;
      end
      if (fetch_fire) seen[RedirectWithFetch]++;
      if (stimulus.wr.valid) seen[WriteDuringRedirect]++;

      model_entry[idx].block.end_off = request.off;
      model_entry[idx].block.taken = op.taken;
      model_entry[idx].block.taken_slot = effect[win].slot == 1;
      model_entry[idx].block.target = request.target;
      model_entry[idx].outcome.truncated = 1'b1;
      model_entry[idx].outcome.trap = request.br_type == BR_NONE;
      if (request.br_type != BR_NONE) begin
        if (effect[win].slot >= 0) begin
          record_slot(idx, effect[win].slot, request);
          model_entry[idx].outcome.mispredict[effect[win].slot] = 1'b1;
        end else begin
          model_entry[idx].outcome.extra.valid = 1'b1;
          model_entry[idx].outcome.extra.off = request.off;
          model_entry[idx].outcome.extra.br_type = request.br_type;
          model_entry[idx].outcome.extra.rvc = request.rvc;
          model_entry[idx].outcome.extra.taken = request.taken;
          model_entry[idx].outcome.extra.target = request.target;
        end
      end
      alloc_n = commit_n + effect[win].pos + 1;
    end

    // Fetch and allocation
    if (fetch_fire) issue_n++;
    if (win >= 0) begin
      if (issue_n > alloc_n) begin
        issue_n = alloc_n;
        seen[IssueClamp]++;
      end
    end else if (stimulus.wr.valid) begin
      if (alloc_n - train_n < Depth) begin
        model_entry[alloc_n%Depth] = stimulus.wr.entry;
        model_entry[alloc_n%Depth].outcome = '0;
        alloc_n++;
      end
    end

    // Commits, port 0 first
    for (int p = 0; p < 2; p++) begin
      if (!stimulus.commit_valid[p]) continue;
      if (commit_n < alloc_n && int'(stimulus.commit[p].ftq_idx) == commit_n % Depth) begin
        bkw_ftq_entry_t entry;
        entry = model_entry[commit_n%Depth];
        committed.push_back(entry.ckpt.path);
        if (entry.outcome.trap) seen[TrapCommitted]++;
        for (int q = 0; q < 2; q++) begin
          if (effect[q].pos == commit_n - commit_start && (effect[q].plain || effect[q].mispredict) &&
              int'(stimulus.resolve[q].ftq_idx) == commit_n % Depth) begin
            seen[ResolveAndCommit]++;
          end
        end
        commit_n++;
      end else begin
        seen[WrongCommit]++;
      end
    end
    if (commit_n - commit_start == 2) seen[TwoCommits]++;

    // Training, in commit order
    if (train_fire) begin
      if (committed.size() == 0) begin
        check(0, "entry trained that was never committed");
      end else begin
        check(train_entry.ckpt.path == committed.pop_front(), "trained entry out of order");
      end
      if (train_entry.outcome.trap) seen[TrapTrained]++;
      train_n++;
    end

    if (stage_load) begin
      stage_entry = stage_next;
      stage_valid = 1;
      stage_n++;
    end else if (train_fire) begin
      stage_valid = 0;
    end
  endfunction

  // STIMULUS
  int write_percent;
  int fetch_percent;
  int train_percent;
  int resolve_percent;
  int mispredict_percent;
  int commit_percent;

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic vaddr_t rand_addr();
    return vaddr_t'({$urandom(), $urandom()}) & ~vaddr_t'(1);
  endfunction

  // Near targets on either side of the branch, a branch to itself, or anywhere
  function automatic vaddr_t rand_target(vaddr_t pc);
    int roll;
    roll = $urandom_range(9, 0);
    case (roll)
      0, 1, 2: return pc - vaddr_t'(2 * $urandom_range(2000, 1));
      3, 4, 5: return pc + vaddr_t'(2 * $urandom_range(2000, 1));
      6: return pc;
      default: return rand_addr();
    endcase
  endfunction

  function automatic bkw_ftq_entry_t rand_entry();
    logic [RawW-1:0] raw;
    bkw_ftq_entry_t entry;
    int start_off;
    int slots;
    int slot_off[2];
    for (int i = 0; i < RawW; i += 32) raw[i+:32] = $urandom();
    entry = raw[EntryW-1:0];

    start_off = $urandom_range(15, 0);
    entry.block.start_pc = addr_at(rand_addr(), start_off);
    slots = (start_off == 15) ? $urandom_range(1, 0) : $urandom_range(2, 0);
    slot_off[0] = $urandom_range(15, start_off);
    if (slot_off[0] == 15 && slots == 2) slot_off[0] = 14;
    slot_off[1] = $urandom_range(15, slot_off[0] + 1);
    for (int i = 0; i < 2; i++) begin
      entry.block.slot[i].valid = i < slots;
      entry.block.slot[i].off = 4'(slot_off[i]);
      entry.block.slot[i].br_type = chance(50) ? BR_COND : br_type_e'($urandom_range(6, 2));
      entry.block.slot[i].target = rand_target(addr_at(entry.block.start_pc, slot_off[i]));
    end

    entry.block.taken = slots > 0 && chance(60);
    entry.block.taken_slot = slots == 2 && chance(50);
    entry.block.cut = 1'b0;
    if (entry.block.taken) begin
      entry.block.end_off = entry.block.slot[entry.block.taken_slot].off;
      entry.block.target  = entry.block.slot[entry.block.taken_slot].target;
    end else if (slots == 2 && chance(50)) begin
      entry.block.cut = 1'b1;
      entry.block.end_off = entry.block.slot[1].off;
      entry.block.target = addr_at(entry.block.start_pc, slot_off[1]) + 4;
    end else begin
      entry.block.end_off = 4'd15;
      entry.block.target  = next_window(entry.block.start_pc);
    end
    entry.ckpt.path = serial;
    return entry;
  endfunction

  function automatic ftq_idx_t junk_commit_idx();
    int idx;
    idx = $urandom_range(63, 0);
    if (idx == commit_n % Depth || idx == (commit_n + 1) % Depth) idx = Depth + idx % 16;
    return ftq_idx_t'(idx);
  endfunction

  function automatic bkw_resolve_t rand_resolve(int port, stimulus_t stimulus, bit stale);
    bkw_resolve_t request;
    bkw_ftq_entry_t entry;
    int issued;
    int idx;
    int end_off;
    int roll;
    vaddr_t br_pc;

    issued = issue_n - commit_n;
    if (!stale && port == 1 && stimulus.resolve_valid[0] && chance(30)) begin
      idx = int'(stimulus.resolve[0].ftq_idx);
    end else if (!stale && issued > 0 && chance(85)) begin
      idx = chance(35) ? issue_n - 1 : commit_n + $urandom_range(issued - 1, 0);
      idx = idx % Depth;
    end else begin
      idx = $urandom_range(63, 0);
    end

    entry = model_entry[idx%Depth];
    end_off = int'(entry.block.end_off);
    request.ftq_idx = ftq_idx_t'(idx);
    roll = $urandom_range(9, 0);
    case (roll)
      0, 1, 2, 3: begin
        if (entry.block.slot[1].valid && chance(50)) request.off = entry.block.slot[1].off;
        else if (entry.block.slot[0].valid) request.off = entry.block.slot[0].off;
        else request.off = 4'(end_off);
      end
      4, 5: request.off = 4'(end_off);
      6: request.off = 4'((end_off == 15) ? $urandom_range(15, 0) : end_off + 1);
      default: request.off = 4'($urandom_range(end_off, 0));
    endcase

    // Mostly the type the slot predicted, sometimes anything
    request.br_type = br_type_e'($urandom_range(6, 0));
    for (int i = 0; i < 2; i++) begin
      if (entry.block.slot[i].valid && entry.block.slot[i].off == request.off && chance(75)) begin
        request.br_type = entry.block.slot[i].br_type;
      end
    end

    br_pc = addr_at(entry.block.start_pc, int'(request.off));
    request.rvc = chance(50);
    request.taken = (request.br_type == BR_COND || request.br_type == BR_NONE) ? chance(50) : 1'b1;
    request.target = rand_target(br_pc);
    request.mispredict = chance(request.br_type == BR_NONE ? 70 : mispredict_percent);
    return request;
  endfunction

  function automatic stimulus_t rand_stimulus(bit stale);
    stimulus_t stimulus;
    bit oldest_issued;
    bit next_issued;

    stimulus.wr.valid = !stale && alloc_n - train_n < Depth && chance(write_percent);
    stimulus.wr.idx   = ftq_idx_t'($urandom_range(63, 0));
    stimulus.wr.entry = rand_entry();
    if (stimulus.wr.valid) serial++;
    stimulus.fetch_ready   = chance(fetch_percent);
    stimulus.train_ready   = chance(train_percent);

    stimulus.resolve_valid = '0;
    for (int p = 0; p < 2; p++) begin
      stimulus.resolve_valid[p] = chance(stale ? 80 : resolve_percent);
      stimulus.resolve[p] = rand_resolve(p, stimulus, stale);
    end

    // The back end only commits entries it has received
    oldest_issued = commit_n < issue_n;
    next_issued = commit_n + 1 < issue_n;
    stimulus.commit_valid[0] = chance(stale ? 80 : commit_percent);
    stimulus.commit[0].ftq_idx = (oldest_issued && chance(85)) ? ftq_idx_t'(commit_n % Depth) :
        junk_commit_idx();
    stimulus.commit_valid[1] = chance(stale ? 80 : commit_percent);
    if (next_issued && stimulus.commit_valid[0] && chance(70)) begin
      stimulus.commit[1].ftq_idx = ftq_idx_t'((commit_n + 1) % Depth);
    end else if (oldest_issued && !stimulus.commit_valid[0] && chance(70)) begin
      stimulus.commit[1].ftq_idx = ftq_idx_t'(commit_n % Depth);
    end else begin
      stimulus.commit[1].ftq_idx = junk_commit_idx();
    end
    return stimulus;
  endfunction

  task automatic drive(stimulus_t stimulus);
    wr = stimulus.wr;
    fetch_ready = stimulus.fetch_ready;
    resolve_valid = stimulus.resolve_valid;
    resolve[0] = stimulus.resolve[0];
    resolve[1] = stimulus.resolve[1];
    commit_valid = stimulus.commit_valid;
    commit[0] = stimulus.commit[0];
    commit[1] = stimulus.commit[1];
    train_ready = stimulus.train_ready;
  endtask

  // One cycle: drive after the falling edge, check, then advance the model
  task automatic step(bit stale);
    stimulus_t stimulus;
    @(negedge clk);
    stimulus = rand_stimulus(stale);
    drive(stimulus);
    #2;
    if (!alloc_ready) seen[Full]++;
    if (stale && (stimulus.resolve_valid != '0 || stimulus.commit_valid != '0))
      seen[StaleIgnored]++;
    check_outputs(stimulus, 0);
    model_step(stimulus);
  endtask

  // Reset in the middle of traffic, asserted between clock edges
  task automatic reset_pulse(int hold);
    stimulus_t stimulus;
    @(negedge clk);
    #1 rst_ni = 1'b0;
    model_reset();
    for (int c = 0; c < hold; c++) begin
      if (c > 0) @(negedge clk);
      stimulus = rand_stimulus(1);
      stimulus.wr.valid = 1'b0;
      drive(stimulus);
      #2;
      check_outputs(stimulus, 1);
    end
    @(negedge clk);
    #1 rst_ni = 1'b1;
    seen[Reset]++;
  endtask

  task automatic run_round(int unsigned seed);
    int reset_at;
    void'($urandom(seed));
    write_percent = $urandom_range(95, 40);
    fetch_percent = $urandom_range(100, 30);
    train_percent = $urandom_range(100, 20);
    resolve_percent = $urandom_range(60, 20);
    mispredict_percent = $urandom_range(25, 5);
    commit_percent = $urandom_range(80, 30);
    reset_at = $urandom_range(RoundCycles - 1000, 1000);
    $display("seed %0d: write %0d, fetch %0d, train %0d, resolve %0d, mispredict %0d, commit %0d",
             seed, write_percent, fetch_percent, train_percent, resolve_percent,
             mispredict_percent, commit_percent);

    reset_pulse(3);
    for (int c = 0; c < RoundCycles; c++) begin
      if (c == reset_at) begin
        reset_pulse($urandom_range(3, 1));
        repeat (3) step(1);
      end
      // Starve training for a while so the queue fills up
      if (c == RoundCycles / 2) train_percent = 3;
      if (c == RoundCycles / 2 + 300) train_percent = $urandom_range(100, 20);
      step(0);
    end
  endtask

  // LANDED WRITE CASES
  // Directed cases for the table writes that land between an entry's reads and
  // its training. Every value below is worked out by hand from the training
  // rule of the prediction note.
  localparam vaddr_t PatchPc = 39'h12_3456_7800;
  localparam priv_t PatchPriv = 2'd1;
  localparam asid_hash_t PatchAsid = 4'h3;
  localparam logic [TageIdxW-1:0] ProviderRow = 10'd77;
  localparam logic [TageIdxW-1:0] AltRow = 10'd5;

  int patch_serial;
  bkw_ftq_entry_t view;  // the S1 and S2 blocks as the queue sees them
  int patch_trained;

  function automatic bkw_ftq_entry_t patch_entry();
    bkw_ftq_entry_t entry;
    entry = '0;
    entry.block.start_pc = PatchPc;
    entry.block.end_off = 4'd15;
    entry.block.target = next_window(PatchPc);
    entry.block.priv = PatchPriv;
    entry.block.asid_hash = PatchAsid;
    entry.meta.bim = {BimLanes{BimLaneInit}};
    entry.meta.tage.read = 1'b1;
    entry.meta.tage.index[0] = ProviderRow;
    entry.meta.tage.index[3] = AltRow;
    entry.meta.tage.slot[0].provider = TageProvW'(1);
    entry.meta.tage.slot[0].alt = TageProvW'(4);
    entry.meta.tage.slot[0].alt_ctr = 3'd7;
    entry.ckpt.path = path_t'(patch_serial);
    patch_serial++;
    return entry;
  endfunction

  // A row write of the block's set with one way enabled
  function automatic bkw_btb_wr_t patch_btb(int way, int off, br_type_e br_type, logic rvc,
                                            logic [BtbLongW-1:0] target);
    bkw_btb_wr_t write;
    write = '0;
    write.valid = 1'b1;
    write.set = btb_set(PatchPc);
    write.way_en[way] = 1'b1;
    write.entry[way].tag = btb_tag(PatchPc);
    write.entry[way].priv = PatchPriv;
    write.entry[way].asid_hash = PatchAsid;
    write.entry[way].off = off_t'(off);
    write.entry[way].br_type = br_type;
    write.entry[way].rvc = rvc;
    write.entry[way].target = target;
    return write;
  endfunction

  // Adds the lane of another way to a row write
  function automatic bkw_btb_wr_t add_lane(bkw_btb_wr_t write, int way, int off,
                                           br_type_e br_type, logic rvc,
                                           logic [BtbLongW-1:0] target);
    bkw_btb_wr_t lane;
    lane = patch_btb(way, off, br_type, rvc, target);
    write.way_en[way] = 1'b1;
    write.entry[way] = lane.entry[way];
    return write;
  endfunction

  function automatic bkw_bim_wr_t patch_bim(int lane, logic [BimLaneW-1:0] data);
    bkw_bim_wr_t write;
    write = '0;
    write.valid = 1'b1;
    write.row = bim_row(PatchPc);
    write.lane_en[lane] = 1'b1;
    write.data = {BimLanes{5'b10101}};
    write.data[lane] = data;
    return write;
  endfunction

  function automatic void set_way(ref bkw_ftq_entry_t entry, input int way, input int off);
    entry.meta.btb.way_valid[way] = 1'b1;
    entry.meta.btb.way_hit[way] = 1'b1;
    entry.meta.btb.way_off[way] = off_t'(off);
  endfunction

  function automatic void set_slot(ref bkw_ftq_entry_t entry, input int s, input int way,
                                   input int off, input br_type_e br_type, input logic rvc,
                                   input logic [BtbLongW-1:0] field);
    entry.block.slot[s].valid = 1'b1;
    entry.block.slot[s].way = BtbWayW'(way);
    entry.block.slot[s].off = off_t'(off);
    entry.block.slot[s].br_type = br_type;
    entry.block.slot[s].rvc = rvc;
    entry.block.slot[s].target = slot_pc(PatchPc, off_t'(off));
    if (way < 2) entry.block.slot[s].target[12:1] = field[11:0];
    else entry.block.slot[s].target[20:1] = field;
  endfunction

  // The S2 block that the queue sees on wr between writes. Every case uses one
  // block PC and one set of tagged indices, so the view is the same for all.
  function automatic bkw_ftq_entry_t stage_view();
    bkw_ftq_entry_t entry;
    entry = '0;
    entry.block.start_pc = PatchPc;
    entry.block.priv = PatchPriv;
    entry.block.asid_hash = PatchAsid;
    entry.meta.tage.read = 1'b1;
    entry.meta.tage.index[0] = ProviderRow;
    entry.meta.tage.index[3] = AltRow;
    return entry;
  endfunction

  task automatic patch_idle();
    wr = '0;
    wr.entry = view;
    s0_fire = 1'b0;
    s1_fire = 1'b0;
    s1_blk = '{valid: 1'b0, pc: PatchPc, priv: PatchPriv, asid_hash: PatchAsid};
    s1_slot = view.block.slot;
    fetch_ready = 1'b0;
    resolve_valid = '0;
    commit_valid = '0;
    train_ready = 1'b0;
    btb_wr = '0;
    bim_wr = '0;
    tage_wr = '0;
  endtask

  // One cycle: inputs set by the caller after the falling edge
  task automatic patch_cycle();
    @(negedge clk);
    patch_idle();
  endtask

  task automatic patch_write(bkw_ftq_entry_t entry);
    wr.valid = 1'b1;
    wr.idx = '0;
    wr.entry = entry;
  endtask

  task automatic patch_case();
    bkw_ftq_entry_t saved[6];
    bkw_ftq_entry_t expected[6];
    bkw_ftq_entry_t held;
    int committed_n;
    int fetched;

    // Fresh queue
    view = stage_view();
    @(negedge clk);
    patch_idle();
    sweep = '0;
    rst_ni = 1'b0;
    repeat (2) @(negedge clk);
    rst_ni = 1'b1;
    patch_serial = 0;

    // A and B read the BTB before the branch was filled, C after it
    saved[0] = patch_entry();
    saved[1] = patch_entry();
    saved[2] = patch_entry();
    set_way(saved[2], 0, 5);
    set_slot(saved[2], 0, 0, 5, BR_JUMP, 1'b1, 20'h00123);
    saved[2].meta.bim[1] = 5'b11111;
    saved[2].meta.tage.slot[0].provider_ctr = 3'd2;
    saved[2].meta.tage.slot[0].useful[0] = 1'b1;

    patch_cycle();
    patch_write(saved[0]);
    patch_cycle();
    btb_wr = patch_btb(0, 5, BR_JUMP, 1'b1, 20'h00123);
    bim_wr = patch_bim(1, 5'b11111);
    tage_wr[0].valid = 1'b1;
    tage_wr[0].row = ProviderRow;
    tage_wr[0].lane_en = 4'b0001;
    tage_wr[0].data[0] = '{ctr: 3'd2, useful: 1'b1, tag: 10'h3ff};
    // The alternate's high column only, which carries no counter
    tage_wr[3].valid = 1'b1;
    tage_wr[3].row = AltRow;
    tage_wr[3].lane_en = 4'b0010;
    tage_wr[3].data[0] = '{ctr: 3'd1, useful: 1'b1, tag: 10'h155};
    patch_cycle();
    patch_write(saved[1]);
    patch_cycle();
    patch_write(saved[2]);
    repeat (2) patch_cycle();

    // The branch keeps its way with a new target, and both counters move
    patch_cycle();
    btb_wr = patch_btb(0, 5, BR_JUMP, 1'b0, 20'h00456);
    bim_wr = patch_bim(1, 5'b00000);
    tage_wr[0].valid = 1'b1;
    tage_wr[0].row = ProviderRow;
    tage_wr[0].lane_en = 4'b0001;
    tage_wr[0].data[0] = '{ctr: 3'd3, useful: 1'b0, tag: 10'h3ff};
    patch_cycle();

    // E holds a long-way slot in way 2
    saved[3] = patch_entry();
    set_way(saved[3], 0, 5);
    set_way(saved[3], 2, 9);
    set_slot(saved[3], 0, 0, 5, BR_JUMP, 1'b0, 20'h00456);
    set_slot(saved[3], 1, 2, 9, BR_IND, 1'b0, 20'h11111);
    saved[3].meta.bim[1] = 5'b00000;
    saved[3].meta.tage.slot[0].provider_ctr = 3'd3;
    patch_cycle();
    patch_write(saved[3]);
    repeat (3) patch_cycle();

    // Way 2 gets a new target, then way 0 a branch of another type
    patch_cycle();
    btb_wr = patch_btb(2, 9, BR_IND, 1'b1, 20'h22222);
    patch_cycle();
    btb_wr = patch_btb(0, 5, BR_CALL, 1'b1, 20'h00789);
    patch_cycle();

    // F reads before a bimodal write and enters the FTQ in the first cycle of a
    // sweep of the bimodal table, so that write never reaches it.
    saved[4] = saved[3];
    saved[4].ckpt.path = path_t'(patch_serial);
    patch_serial++;
    saved[4].block.slot = '0;
    set_way(saved[4], 0, 5);
    patch_cycle();
    bim_wr = patch_bim(0, 5'b01010);
    patch_cycle();
    sweep.active[GRP_BIM] = 1'b1;
    patch_write(saved[4]);
    repeat (2) patch_cycle();
    patch_cycle();
    sweep = '0;
    // G reads after the sweep, so its bimodal row is the initial one
    saved[5] = saved[4];
    saved[5].ckpt.path = path_t'(patch_serial);
    patch_serial++;
    saved[5].meta.bim = {BimLanes{BimLaneInit}};
    patch_write(saved[5]);
    repeat (3) patch_cycle();

    // Expected values when training starts
    expected[0] = saved[0];
    set_way(expected[0], 0, 5);
    set_way(expected[0], 2, 9);
    expected[0].meta.bim[0] = 5'b01010;
    expected[0].meta.bim[1] = 5'b00000;
    expected[0].meta.tage.slot[0].provider_ctr = 3'd3;
    expected[1] = expected[0];
    expected[1].ckpt.path = saved[1].ckpt.path;
    expected[2] = expected[0];
    expected[2].ckpt.path = saved[2].ckpt.path;
    expected[2].block.slot = saved[2].block.slot;
    expected[2].block.slot[0].rvc = 1'b0;
    expected[2].block.slot[0].target[12:1] = 12'h456;
    expected[3] = saved[3];
    expected[3].meta.bim[0] = 5'b01010;
    expected[3].block.slot[1].rvc = 1'b1;
    expected[3].block.slot[1].target[20:1] = 20'h22222;
    expected[4] = saved[4];
    expected[5] = saved[5];

    // Hand every entry to fetch and commit it
    fetched = 0;
    while (fetch_valid) begin
      patch_cycle();
      fetch_ready = 1'b1;
      fetched++;
    end
    check(fetched == 7, $sformatf("landed-write case fetched %0d entries", fetched));
    for (committed_n = 0; committed_n < 6; committed_n++) begin
      patch_cycle();
      commit_valid[0] = 1'b1;
      commit[0].ftq_idx = ftq_idx_t'(committed_n);
    end

    // A is staged and held while one more bimodal write lands. It stays as
    // staged, and every later entry takes the write.
    patch_cycle();
    check(train_valid, "landed-write case: nothing staged");
    held = train_entry;
    patch_cycle();
    bim_wr = patch_bim(2, 5'b00111);
    repeat (3) begin
      patch_cycle();
      #2 check(train_entry == held, "staged entry changed while training waits");
    end
    for (int i = 1; i < 6; i++) begin
      expected[i].meta.bim[2] = 5'b00111;
    end

    patch_trained = 0;
    for (int c = 0; c < 20 && patch_trained < 6; c++) begin
      patch_cycle();
      train_ready = 1'b1;
      #2;
      if (train_valid) begin
        check(train_entry == expected[patch_trained],
              $sformatf("landed writes in trained entry %0d", patch_trained));
        if (train_entry != expected[patch_trained]) begin
          $display("  seen     %p", train_entry.meta);
          $display("  expected %p", expected[patch_trained].meta);
        end
        patch_trained++;
      end
    end
    check(patch_trained == 6, "landed-write case: not every entry trained");
    patch_cycle();
  endtask

  // LANDED WRITE EDGE CASES
  // Each case starts from a fresh queue. Cycle numbers count the cycles after
  // the reset, every write lands in the cycle in which it is driven, and a
  // block written to the queue in cycle a read the tables before its first
  // listed write unless the case says otherwise. No block enters S1 or S2
  // unless the case says so, which the queue takes as reads before any write.
  task automatic landed_begin();
    view = stage_view();
    @(negedge clk);
    patch_idle();
    sweep = '0;
    rst_ni = 1'b0;
    repeat (2) @(negedge clk);
    rst_ni = 1'b1;
    patch_serial = 0;
  endtask

  function automatic bkw_bim_wr_t other_bim(int step, int lane, logic [BimLaneW-1:0] data);
    bkw_bim_wr_t write;
    write = patch_bim(lane, data);
    write.row = bim_row(PatchPc) ^ BimIdxW'(step + 1);
    return write;
  endfunction

  // Hands every entry to fetch, commits them in order and compares what training is offered
  task automatic landed_finish(bkw_ftq_entry_t expected[$], string name);
    int fetched;
    int trained;
    fetched = 0;
    while (fetch_valid) begin
      patch_cycle();
      fetch_ready = 1'b1;
      fetched++;
    end
    // The loop counts the cycle that finds the queue empty too
    fetched--;
    check(fetched == expected.size(), $sformatf("%s: fetched %0d entries", name, fetched));
    for (int i = 0; i < fetched; i++) begin
      patch_cycle();
      commit_valid[0] = 1'b1;
      commit[0].ftq_idx = ftq_idx_t'(i);
    end
    trained = 0;
    for (int c = 0; c < 20 && trained < expected.size(); c++) begin
      patch_cycle();
      train_ready = 1'b1;
      #2;
      if (train_valid) begin
        check(train_entry == expected[trained], $sformatf("%s: trained entry %0d", name, trained));
        if (train_entry != expected[trained]) begin
          $display("  seen     %p %p", train_entry.block.slot, train_entry.meta.btb);
          $display("  expected %p %p", expected[trained].block.slot, expected[trained].meta.btb);
          $display("  seen     %p", train_entry.meta.bim);
          $display("  expected %p", expected[trained].meta.bim);
          $display("  seen     %p", train_entry.meta.tage.slot);
          $display("  expected %p", expected[trained].meta.tage.slot);
        end
        trained++;
      end
    end
    check(trained == expected.size(), $sformatf("%s: %0d entries trained", name, trained));
    patch_cycle();
  endtask

  // Two writes of one lane in consecutive cycles, the second in the cycle in
  // which the block enters the queue, and a later block that was in S1 then.
  task automatic landed_consecutive();
    bkw_ftq_entry_t first;
    bkw_ftq_entry_t second;
    bkw_ftq_entry_t expected[$];
    landed_begin();
    first = patch_entry();
    second = patch_entry();
    patch_cycle();
    bim_wr = patch_bim(1, 5'b00011);
    tage_wr[0] = '{valid: 1'b1, row: ProviderRow, lane_en: 4'b0001, data: '{default: '0}};
    tage_wr[0].data[0] = '{ctr: 3'd5, useful: 1'b1, tag: 10'h001};
    patch_cycle();
    bim_wr = patch_bim(1, 5'b11100);
    btb_wr = patch_btb(1, 9, BR_COND, 1'b0, 20'h00042);
    tage_wr[0] = '{valid: 1'b1, row: ProviderRow, lane_en: 4'b0001, data: '{default: '0}};
    tage_wr[0].data[0] = '{ctr: 3'd6, useful: 1'b0, tag: 10'h001};
    patch_write(first);
    patch_cycle();
    bim_wr = patch_bim(2, 5'b00101);
    patch_write(second);
    patch_cycle();
    bim_wr = patch_bim(2, 5'b11010);
    repeat (3) patch_cycle();

    first.meta.bim[1] = 5'b11100;
    first.meta.bim[2] = 5'b11010;
    set_way(first, 1, 9);
    first.meta.tage.slot[0].provider_ctr = 3'd6;
    first.meta.tage.slot[0].useful[0] = 1'b0;
    second.meta = first.meta;
    expected = '{first, second};
    landed_finish(expected, "consecutive writes of one lane");
  endtask

  // A BTB way that held a predicted slot is evicted and refilled. The slot
  // follows only a refill that hits the block at its offset with its type.
  // Both blocks were in S2 and S1 when the first write landed.
  task automatic landed_evict_refill();
    bkw_ftq_entry_t other;
    bkw_ftq_entry_t same;
    bkw_btb_wr_t evict;
    bkw_ftq_entry_t expected[$];
    landed_begin();
    other = patch_entry();
    set_way(other, 1, 3);
    set_slot(other, 0, 1, 3, BR_COND, 1'b0, 20'h000aa);
    same = patch_entry();
    set_way(same, 2, 6);
    set_way(same, 3, 11);
    set_slot(same, 0, 2, 6, BR_IND, 1'b0, 20'h12345);
    set_slot(same, 1, 3, 11, BR_CALL, 1'b0, 20'h0abcd);
    view = same;

    // Way 1: evicted, then refilled with another branch of the block
    patch_cycle();
    evict = patch_btb(1, 3, BR_COND, 1'b1, 20'h000bb);
    evict.entry[1].tag = evict.entry[1].tag ^ 8'h01;
    btb_wr = evict;
    patch_cycle();
    btb_wr = patch_btb(1, 7, BR_JUMP, 1'b1, 20'h000cc);
    // Way 2: evicted by another context, then refilled with the same branch
    patch_cycle();
    evict = patch_btb(2, 6, BR_IND, 1'b1, 20'h54321);
    evict.entry[2].asid_hash = evict.entry[2].asid_hash ^ 4'h8;
    btb_wr = evict;
    patch_cycle();
    btb_wr = patch_btb(2, 6, BR_IND, 1'b1, 20'h6789a);
    // Way 3: refilled with the same branch, then evicted
    patch_cycle();
    btb_wr = patch_btb(3, 11, BR_CALL, 1'b1, 20'h0dcba);
    patch_cycle();
    evict = patch_btb(3, 13, BR_CALL, 1'b0, 20'h0ffff);
    evict.entry[3].tag = evict.entry[3].tag ^ 8'h80;
    btb_wr = evict;
    patch_cycle();
    patch_write(other);
    patch_cycle();
    patch_write(same);
    repeat (3) patch_cycle();

    for (int i = 0; i < 2; i++) begin
      bkw_ftq_entry_t entry;
      entry = i == 0 ? other : same;
      entry.meta.btb = '0;
      set_way(entry, 1, 7);
      set_way(entry, 2, 6);
      entry.meta.btb.way_valid[3] = 1'b1;
      entry.meta.btb.way_off[3] = 4'd13;
      expected.push_back(entry);
    end
    expected[1].block.slot[0].rvc = 1'b1;
    expected[1].block.slot[0].target[20:1] = 20'h6789a;
    expected[1].block.slot[1].rvc = 1'b1;
    expected[1].block.slot[1].target[20:1] = 20'h0dcba;
    landed_finish(expected, "BTB eviction and refill");
  endtask

  // Blocks with slot 0 from the L2 and slot 1 from main way 2. The L2 slot names way 0 but
  // is held in no way, so writes of way 0 that hit its offset and type leave it alone, while
  // the main slot follows way 2. The way metadata follows every write. The writes land while
  // the blocks are in S1 and S2, in the cycle after the first is written, and after both are
  // written.
  task automatic landed_l2_slots();
    bkw_ftq_entry_t first;
    bkw_ftq_entry_t second;
    bkw_ftq_entry_t expected[$];
    landed_begin();
    first = patch_entry();
    first.meta.btb.l2_read = 1'b1;
    first.meta.btb.slot_l2 = 2'b01;
    set_way(first, 2, 11);
    set_slot(first, 0, 0, 6, BR_IND, 1'b0, 20'h00345);
    set_slot(first, 1, 2, 11, BR_CALL, 1'b0, 20'h00abc);
    first.block.slot[0].target = 39'h00_0765_4320;
    second = first;
    second.ckpt.path = path_t'(patch_serial);
    patch_serial++;
    view = first;

    patch_cycle();
    btb_wr = patch_btb(0, 6, BR_IND, 1'b1, 20'h6789a);
    patch_cycle();
    btb_wr = patch_btb(2, 11, BR_CALL, 1'b1, 20'h0dcba);
    patch_cycle();
    patch_write(first);
    patch_cycle();
    btb_wr = add_lane(patch_btb(0, 6, BR_IND, 1'b0, 20'h13579), 2, 11, BR_CALL, 1'b0, 20'h0beef);
    patch_cycle();
    patch_write(second);
    patch_cycle();
    btb_wr = patch_btb(0, 6, BR_IND, 1'b1, 20'h11111);
    repeat (3) patch_cycle();

    for (int i = 0; i < 2; i++) begin
      bkw_ftq_entry_t entry;
      entry = i == 0 ? first : second;
      set_way(entry, 0, 6);
      entry.block.slot[1].rvc = 1'b0;
      entry.block.slot[1].target[20:1] = 20'h0beef;
      expected.push_back(entry);
    end
    landed_finish(expected, "L2 slots");
  endtask

  // Row writes with several ways. One write moves a branch into way 1, fills way 3 over
  // another context and writes way 2 at the offset and type of slot 0, which way 0 holds, so
  // the slot does not follow it. The next write updates ways 0 and 1 in place. The first
  // block is in S2 and the second in S1 when the first write lands, and the second enters
  // the queue in the cycle of the second write.
  task automatic landed_row_writes();
    bkw_ftq_entry_t ahead;
    bkw_ftq_entry_t behind;
    bkw_ftq_entry_t last;
    bkw_btb_wr_t row;
    bkw_ftq_entry_t expected[$];
    landed_begin();
    ahead = patch_entry();
    set_way(ahead, 0, 2);
    set_slot(ahead, 0, 0, 2, BR_COND, 1'b0, 20'h00111);
    ahead.meta.btb.way_valid[3] = 1'b1;
    ahead.meta.btb.way_off[3] = 4'd14;
    behind = ahead;
    behind.ckpt.path = path_t'(patch_serial);
    patch_serial++;
    last = ahead;
    last.ckpt.path = path_t'(patch_serial);
    patch_serial++;
    view = ahead;

    patch_cycle();
    s0_fire = 1'b1;
    patch_cycle();
    row = patch_btb(1, 9, BR_JUMP, 1'b1, 20'h00222);
    row = add_lane(row, 3, 12, BR_RET, 1'b1, 20'h0);
    row = add_lane(row, 2, 2, BR_COND, 1'b1, 20'h0aaaa);
    row.move[1] = 1'b1;
    row.replace[3] = 1'b1;
    btb_wr = row;
    patch_cycle();
    patch_write(ahead);
    s1_fire = 1'b1;
    patch_cycle();
    row = patch_btb(0, 2, BR_COND, 1'b1, 20'h00333);
    row = add_lane(row, 1, 9, BR_JUMP, 1'b0, 20'h00444);
    btb_wr = row;
    patch_write(behind);
    patch_cycle();
    patch_write(last);
    repeat (3) patch_cycle();

    for (int i = 0; i < 3; i++) begin
      bkw_ftq_entry_t entry;
      entry = i == 0 ? ahead : (i == 1 ? behind : last);
      set_way(entry, 0, 2);
      set_way(entry, 1, 9);
      set_way(entry, 2, 2);
      set_way(entry, 3, 12);
      entry.block.slot[0].rvc = 1'b1;
      entry.block.slot[0].target[12:1] = 12'h333;
      expected.push_back(entry);
    end
    landed_finish(expected, "row writes of several ways");
  endtask

  // Tagged writes apply through their low columns only, and only to entries
  // that read the tagged tables.
  task automatic landed_tage_columns();
    bkw_ftq_entry_t both;
    bkw_ftq_entry_t unread;
    bkw_ftq_entry_t expected[$];
    landed_begin();
    both = patch_entry();
    both.meta.tage.slot[1].provider = TageProvW'(1);
    both.meta.tage.slot[1].provider_ctr = 3'd1;
    unread = patch_entry();
    unread.meta.tage.read = 1'b0;
    patch_cycle();
    patch_write(both);
    patch_cycle();
    patch_write(unread);
    patch_cycle();
    tage_wr[0] = '{valid: 1'b1, row: ProviderRow, lane_en: 4'b0010, data: '{default: '1}};
    patch_cycle();
    tage_wr[0] = '{valid: 1'b1, row: ProviderRow, lane_en: 4'b1000, data: '{default: '1}};
    patch_cycle();
    tage_wr[0] = '{valid: 1'b1, row: ProviderRow, lane_en: 4'b0100, data: '{default: '0}};
    tage_wr[0].data[0] = '{ctr: 3'd6, useful: 1'b1, tag: 10'h0};
    tage_wr[0].data[1] = '{ctr: 3'd5, useful: 1'b1, tag: 10'h0};
    tage_wr[3] = '{valid: 1'b1, row: AltRow ^ 10'h2, lane_en: 4'b0101, data: '{default: '0}};
    repeat (3) patch_cycle();

    both.meta.tage.slot[1].provider_ctr = 3'd5;
    both.meta.tage.slot[1].useful[0] = 1'b1;
    expected = '{both, unread};
    landed_finish(expected, "tagged columns");
  endtask

  // Staging for training: the entry shows the writes up to two cycles before
  // training is first offered it, and the FTQ copy keeps taking later ones.
  task automatic landed_stage_cycle();
    bkw_ftq_entry_t first;
    bkw_ftq_entry_t second;
    int offered;
    landed_begin();
    first = patch_entry();
    second = patch_entry();
    patch_cycle();
    patch_write(first);
    patch_cycle();
    patch_write(second);
    patch_cycle();
    fetch_ready = 1'b1;
    patch_cycle();
    fetch_ready = 1'b1;
    patch_cycle();

    // Cycle k commits the first entry, so training is offered it from k+2
    patch_cycle();
    commit_valid[0] = 1'b1;
    commit[0].ftq_idx = 6'd0;
    bim_wr = patch_bim(0, 5'b00111);
    patch_cycle();
    commit_valid[0] = 1'b1;
    commit[0].ftq_idx = 6'd1;
    bim_wr = patch_bim(1, 5'b01111);
    patch_cycle();
    check(train_valid, "stage cycle: first entry not offered in cycle k+2");
    bim_wr = patch_bim(2, 5'b11011);
    patch_cycle();
    patch_cycle();
    train_ready = 1'b1;
    #2;
    first.meta.bim[0] = 5'b00111;
    check(train_valid && train_entry == first, "stage cycle: first entry as offered");
    if (train_entry != first) $display("  seen %p", train_entry.meta.bim);
    offered = 0;
    for (int c = 0; c < 6 && offered == 0; c++) begin
      patch_cycle();
      train_ready = 1'b1;
      #2;
      if (train_valid && train_entry.ckpt.path == second.ckpt.path) begin
        second.meta.bim[0] = 5'b00111;
        second.meta.bim[1] = 5'b01111;
        second.meta.bim[2] = 5'b11011;
        check(train_entry == second, "stage cycle: second entry took every write");
        if (train_entry != second) $display("  seen %p", train_entry.meta.bim);
        offered = 1;
      end
    end
    check(offered == 1, "stage cycle: second entry never offered");
    patch_cycle();
  endtask

  // A sweep starts in cycle s. The entry already queued and the one written in
  // cycle s-1 take the writes from before it, the one written in s+1 none.
  task automatic landed_sweep_edges();
    bkw_ftq_entry_t queued;
    bkw_ftq_entry_t swept_late;
    bkw_ftq_entry_t after;
    bkw_ftq_entry_t expected[$];
    landed_begin();
    queued = patch_entry();
    swept_late = patch_entry();
    after = patch_entry();
    patch_cycle();
    patch_write(queued);
    repeat (2) patch_cycle();
    patch_cycle();
    bim_wr = patch_bim(0, 5'b00001);
    btb_wr = patch_btb(0, 2, BR_COND, 1'b0, 20'h00010);
    patch_cycle();
    bim_wr = patch_bim(3, 5'b11110);
    patch_write(swept_late);
    patch_cycle();
    sweep.active[GRP_BIM] = 1'b1;
    sweep.active[GRP_BTB] = 1'b1;
    patch_cycle();
    sweep.active[GRP_BIM] = 1'b1;
    sweep.active[GRP_BTB] = 1'b1;
    patch_write(after);
    patch_cycle();
    sweep = '0;
    repeat (3) patch_cycle();

    queued.meta.bim[0] = 5'b00001;
    queued.meta.bim[3] = 5'b11110;
    set_way(queued, 0, 2);
    swept_late.meta = queued.meta;
    expected = '{queued, swept_late, after};
    landed_finish(expected, "sweep edges");
  endtask

  // A reset of the unit drops the writes that landed before it
  task automatic landed_lone_reset();
    bkw_ftq_entry_t entry;
    bkw_ftq_entry_t expected[$];
    landed_begin();
    patch_cycle();
    bim_wr = patch_bim(0, 5'b01110);
    btb_wr = patch_btb(0, 2, BR_COND, 1'b0, 20'h00010);
    #1 rst_ni = 1'b0;
    patch_cycle();
    bim_wr = patch_bim(1, 5'b01110);
    patch_cycle();
    rst_ni = 1'b1;
    patch_serial = 0;
    entry = patch_entry();
    patch_write(entry);
    repeat (3) patch_cycle();
    expected = '{entry};
    landed_finish(expected, "lone reset");
  endtask

  // A back-end redirect in the cycle a write lands: the queued entry takes it,
  // and the S2 block of that cycle is not written.
  task automatic landed_redirect();
    bkw_ftq_entry_t queued;
    bkw_ftq_entry_t dropped;
    bkw_ftq_entry_t later;
    bkw_ftq_entry_t expected[$];
    landed_begin();
    queued = patch_entry();
    dropped = patch_entry();
    later = patch_entry();
    patch_cycle();
    patch_write(queued);
    patch_cycle();
    resolve_valid[0] = 1'b1;
    resolve[0] = '0;
    resolve[0].ftq_idx = 6'd0;
    resolve[0].off = 4'd15;
    resolve[0].br_type = BR_JUMP;
    resolve[0].taken = 1'b1;
    resolve[0].target = PatchPc;
    resolve[0].mispredict = 1'b1;
    bim_wr = patch_bim(2, 5'b01100);
    patch_write(dropped);
    patch_cycle();
    patch_cycle();
    // The block after the redirect read in the cycle after it
    later.meta.bim[2] = 5'b01100;
    patch_write(later);
    repeat (3) patch_cycle();

    queued.meta.bim[2] = 5'b01100;
    queued.block.taken = 1'b1;
    queued.block.target = PatchPc;
    queued.outcome.truncated = 1'b1;
    queued.outcome.extra = '{
        valid: 1'b1,
        off: 4'd15,
        br_type: BR_JUMP,
        rvc: 1'b0,
        taken: 1'b1,
        target: PatchPc
    };
    expected = '{queued, later};
    landed_finish(expected, "redirect with a landing write");
  endtask

  // The S2 block ahead enters the queue in the cycle of the first write. The
  // block behind it then stays out of the queue while more writes of the same
  // table land, which a chain of forced tagged writes to the bank it reads can
  // do for as long as such records are formed each cycle. Only the first write
  // is to its row.
  task automatic landed_log_depth(int others, string name);
    bkw_ftq_entry_t ahead;
    bkw_ftq_entry_t behind;
    bkw_ftq_entry_t expected[$];
    landed_begin();
    ahead = patch_entry();
    behind = patch_entry();
    patch_cycle();
    patch_write(ahead);
    bim_wr = patch_bim(0, 5'b11011);
    for (int i = 0; i < others; i++) begin
      patch_cycle();
      bim_wr = other_bim(i, 1, 5'b00000);
    end
    patch_cycle();
    patch_write(behind);
    repeat (3) patch_cycle();

    ahead.meta.bim[0] = 5'b11011;
    behind.meta.bim[0] = 5'b11011;
    expected = '{ahead, behind};
    landed_finish(expected, name);
  endtask

  // A is in S2 and B in S1 when a bimodal write of their row lands, and many
  // writes of other rows follow. A is written in cycle k while B moves to S2
  // and reads the tagged tables. C enters S1 in cycle k+2 and moves to S2 when
  // B is written after a long wait. C saved other values than the writes
  // before its reads, so that a write applied too early shows.
  task automatic landed_held_in_stages(int others);
    bkw_ftq_entry_t ahead;
    bkw_ftq_entry_t behind;
    bkw_ftq_entry_t late;
    bkw_ftq_entry_t expected[$];
    landed_begin();
    ahead = patch_entry();
    behind = patch_entry();
    late = patch_entry();
    late.meta.bim[2] = 5'b10001;
    late.meta.tage.slot[0].provider_ctr = 3'd1;

    patch_cycle();
    s0_fire = 1'b1;
    patch_cycle();
    bim_wr = patch_bim(0, 5'b11011);
    for (int i = 0; i < others; i++) begin
      patch_cycle();
      bim_wr = other_bim(i, 1, 5'b00000);
      btb_wr = patch_btb(i % 4, 3, BR_COND, 1'b0, 20'h00001);
      btb_wr.set = btb_wr.set ^ BtbSetW'(i + 1);
    end
    // Alternate of slot 0, before the tagged read of B
    patch_cycle();
    tage_wr[3] = '{valid: 1'b1, row: AltRow, lane_en: 4'b0001, data: '{default: '0}};
    tage_wr[3].data[0] = '{ctr: 3'd2, useful: 1'b1, tag: 10'h0};
    bim_wr = patch_bim(1, 5'b01110);
    patch_cycle();
    patch_write(ahead);
    s1_fire = 1'b1;
    // Cycle k+1: provider of slot 0 and lane 2, before the read of C
    patch_cycle();
    tage_wr[0] = '{valid: 1'b1, row: ProviderRow, lane_en: 4'b0001, data: '{default: '0}};
    tage_wr[0].data[0] = '{ctr: 3'd6, useful: 1'b1, tag: 10'h0};
    bim_wr = patch_bim(2, 5'b00100);
    patch_cycle();
    s0_fire = 1'b1;
    patch_cycle();
    bim_wr = patch_bim(3, 5'b01011);
    btb_wr = patch_btb(2, 7, BR_JUMP, 1'b0, 20'h00077);
    for (int i = 0; i < others; i++) begin
      patch_cycle();
      bim_wr = other_bim(i, 2, 5'b00000);
    end
    patch_cycle();
    patch_write(behind);
    s1_fire = 1'b1;
    patch_cycle();
    bim_wr = patch_bim(0, 5'b10110);
    patch_cycle();
    patch_write(late);
    repeat (3) patch_cycle();

    ahead.meta.bim[0] = 5'b10110;
    ahead.meta.bim[1] = 5'b01110;
    ahead.meta.bim[2] = 5'b00100;
    ahead.meta.bim[3] = 5'b01011;
    set_way(ahead, 2, 7);
    ahead.meta.tage.slot[0].alt_ctr = 3'd2;
    ahead.meta.tage.slot[0].useful[3] = 1'b1;
    ahead.meta.tage.slot[0].provider_ctr = 3'd6;
    ahead.meta.tage.slot[0].useful[0] = 1'b1;
    behind.meta = ahead.meta;
    behind.meta.tage.slot[0].alt_ctr = 3'd7;
    behind.meta.tage.slot[0].useful[3] = 1'b0;
    late.meta.bim[0] = 5'b10110;
    late.meta.bim[3] = 5'b01011;
    set_way(late, 2, 7);
    expected = '{ahead, behind, late};
    landed_finish(expected, "blocks held in S1 and S2");
  endtask

  // L2 TRIGGER CASES
  // Blocks in one window with a conditional slot at offset 5 and a call slot at offset 9.
  localparam vaddr_t TrigPc = 39'h00_4000_1204;

  int trig_alloc;  // entries written since the last reset

  function automatic bkw_ftq_entry_t trig_entry(priv_t priv, asid_hash_t asid);
    bkw_ftq_entry_t entry;
    entry = '0;
    entry.block.start_pc = TrigPc;
    entry.block.end_off = 4'd15;
    entry.block.target = next_window(TrigPc);
    entry.block.priv = priv;
    entry.block.asid_hash = asid;
    entry.block.slot[0] = '{valid: 1'b1, off: 4'd5, br_type: BR_COND, rvc: 1'b0, way: 2'd1,
                            target: 39'h00_4000_1100};
    entry.block.slot[1] = '{valid: 1'b1, off: 4'd9, br_type: BR_CALL, rvc: 1'b1, way: 2'd2,
                            target: 39'h00_4001_0000};
    return entry;
  endfunction

  function automatic bkw_resolve_t trig_resolve(int idx, int off, br_type_e br_type, logic rvc,
                                                logic taken, vaddr_t target);
    return '{ftq_idx: ftq_idx_t'(idx), off: off_t'(off), br_type: br_type, rvc: rvc,
             taken: taken, target: target, mispredict: 1'b1};
  endfunction

  task automatic trig_write(bkw_ftq_entry_t entry, output int idx);
    patch_cycle();
    patch_write(entry);
    idx = trig_alloc % Depth;
    trig_alloc++;
  endtask

  // The resolves apply in this cycle, and the trigger shows in the next only
  task automatic trig_check(bkw_resolve_t first, logic second_valid, bkw_resolve_t second,
                            logic expected, string name);
    patch_cycle();
    resolve_valid = {second_valid, 1'b1};
    resolve[0] = first;
    resolve[1] = second;
    #2;
    check(redirect.valid, $sformatf("%s: redirect", name));
    check(!trig, $sformatf("%s: trig_o in the redirect cycle", name));
    patch_cycle();
    #2;
    check(trig == expected, $sformatf("%s: trig_o", name));
    patch_cycle();
    #2;
    check(!trig, $sformatf("%s: trig_o drops", name));
    // The redirect leaves the resolved entry last, so the next write follows it
    trig_alloc = int'(first.ftq_idx) + 1;
    if (second_valid && int'(second.ftq_idx) == trig_alloc % Depth) trig_alloc++;
  endtask

  task automatic trigger_cases();
    int idx;
    int older;
    bkw_resolve_t none;
    none = '0;
    landed_begin();
    trig_alloc = 0;

    // Taken jump at offset 7, which no slot holds
    trig_write(trig_entry(2'd2, 4'hA), idx);
    trig_check(trig_resolve(idx, 7, BR_JUMP, 1'b0, 1'b1, 39'h00_5000_0000), 1'b0, none, 1'b1,
               "unknown jump");

    // Taken conditional at the slot of offset 5
    trig_write(trig_entry(2'd2, 4'hA), idx);
    trig_check(trig_resolve(idx, 5, BR_COND, 1'b0, 1'b1, 39'h00_4000_1100), 1'b0, none, 1'b0,
               "known slot");

    // A call at the slot of offset 9 is known too
    trig_write(trig_entry(2'd2, 4'hA), idx);
    trig_check(trig_resolve(idx, 9, BR_CALL, 1'b1, 1'b1, 39'h00_4001_0000), 1'b0, none, 1'b0,
               "known call slot");

    // A jump at the offset of the conditional slot has another type
    trig_write(trig_entry(2'd2, 4'hA), idx);
    trig_check(trig_resolve(idx, 5, BR_JUMP, 1'b0, 1'b1, 39'h00_5000_0000), 1'b0, none, 1'b1,
               "slot offset, other type");

    // Not-taken conditional at offset 7
    trig_write(trig_entry(2'd2, 4'hA), idx);
    trig_check(trig_resolve(idx, 7, BR_COND, 1'b0, 1'b0, 39'h00_4000_1212), 1'b0, none, 1'b0,
               "not taken");

    // Non-branch redirect at offset 7, with the taken flag set
    trig_write(trig_entry(2'd2, 4'hA), idx);
    trig_check(trig_resolve(idx, 7, BR_NONE, 1'b0, 1'b1, 39'h00_0000_8000), 1'b0, none, 1'b0,
               "BR_NONE");

    // Calls at offset 11 and an indirect call
    trig_write(trig_entry(2'd3, 4'h5), idx);
    trig_check(trig_resolve(idx, 11, BR_CALL, 1'b1, 1'b1, 39'h00_0ABC_0000), 1'b0, none, 1'b1,
               "compressed call");
    trig_write(trig_entry(2'd1, 4'h0), idx);
    trig_check(trig_resolve(idx, 11, BR_INDCALL, 1'b0, 1'b1, 39'h7F_FFFF_FFF0), 1'b0, none,
               1'b1, "indirect call");

    // Return at offset 7, no slot
    trig_write(trig_entry(2'd1, 4'h9), idx);
    trig_check(trig_resolve(idx, 7, BR_RET, 1'b1, 1'b1, 39'h00_0000_4444), 1'b0, none, 1'b1,
               "return");

    // Two resolves of one entry, the older at a known slot wins
    trig_write(trig_entry(2'd2, 4'hA), idx);
    trig_check(trig_resolve(idx, 11, BR_JUMP, 1'b0, 1'b1, 39'h00_5000_0000), 1'b1,
               trig_resolve(idx, 5, BR_COND, 1'b0, 1'b1, 39'h00_4000_1100), 1'b0,
               "two resolves, older known");

    // Two resolves of one entry, the older is unknown and wins on port 1
    trig_write(trig_entry(2'd2, 4'hA), idx);
    trig_check(trig_resolve(idx, 9, BR_CALL, 1'b1, 1'b1, 39'h00_4001_0000), 1'b1,
               trig_resolve(idx, 7, BR_JUMP, 1'b1, 1'b1, 39'h00_6000_0000), 1'b1,
               "two resolves, older unknown");

    // Two entries, the older one on port 1 wins with a known slot
    trig_write(trig_entry(2'd1, 4'h6), older);
    trig_write(trig_entry(2'd3, 4'hC), idx);
    trig_check(trig_resolve(idx, 7, BR_JUMP, 1'b0, 1'b1, 39'h00_5000_0000), 1'b1,
               trig_resolve(older, 9, BR_CALL, 1'b1, 1'b1, 39'h00_4001_0000), 1'b0,
               "two entries, older known");
    trig_alloc = older + 1;

    // And with an unknown branch
    trig_write(trig_entry(2'd1, 4'h6), older);
    trig_write(trig_entry(2'd3, 4'hC), idx);
    trig_check(trig_resolve(idx, 5, BR_COND, 1'b0, 1'b1, 39'h00_4000_1100), 1'b1,
               trig_resolve(older, 11, BR_CALL, 1'b0, 1'b1, 39'h00_0ABC_0000), 1'b1,
               "two entries, older unknown");
    trig_alloc = older + 1;

    // A truncated entry keeps its slots, so a later resolve before the end still sees them
    trig_write(trig_entry(2'd2, 4'hA), idx);
    trig_check(trig_resolve(idx, 12, BR_JUMP, 1'b0, 1'b1, 39'h00_5000_0000), 1'b0, none, 1'b1,
               "truncating jump");
    trig_check(trig_resolve(idx, 9, BR_CALL, 1'b1, 1'b1, 39'h00_4001_0000), 1'b0, none, 1'b0,
               "known call slot after truncation");
    patch_cycle();
  endtask

  task automatic landed_cases();
    landed_consecutive();
    landed_evict_refill();
    landed_l2_slots();
    landed_row_writes();
    landed_tage_columns();
    landed_stage_cycle();
    landed_sweep_edges();
    landed_lone_reset();
    landed_redirect();
    landed_log_depth(11, "twelve writes before the block enters");
    landed_log_depth(12, "thirteen writes before the block enters");
    landed_log_depth(70, "seventy-one writes before the block enters");
    landed_held_in_stages(30);
  endtask

  initial begin
    rst_ni = 1'b0;
    serial = 0;
    model_reset();
    for (int i = 0; i < NumScenarios; i++) seen[i] = 0;
    for (int i = 0; i < Depth; i++) model_entry[i] = '0;
    wr = '0;
    fetch_ready = 1'b0;
    resolve_valid = '0;
    resolve = '0;
    commit_valid = '0;
    commit = '0;
    train_ready = 1'b0;
    btb_wr = '0;
    bim_wr = '0;
    tage_wr = '0;
    sweep = '0;
    s0_fire = 1'b0;
    s1_fire = 1'b0;
    s1_blk = '0;
    s1_slot = '0;

    foreach (Seeds[i]) run_round(Seeds[i]);
    patch_case();
    landed_cases();
    trigger_cases();

    for (int i = 0; i < NumScenarios; i++) begin
      scenario_e item;
      item = scenario_e'(i);
      check(seen[i] > 0, $sformatf("scenario %s never occurred", item.name()));
      $display("  %s %0d", item.name(), seen[i]);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "ftq unit test failed");
    $finish;
  end

endmodule
