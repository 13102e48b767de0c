// Random traffic on the fetch target queue, checked against a queue model.
module tb_ftq;
  import bkw_pkg::*;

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
      .train_valid_o  (train_valid),
      .train_entry_o  (train_entry),
      .train_ready_i  (train_ready)
  );

  always #5 clk = ~clk;

  // WATCHDOG
  int cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  // RESULTS
  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxReports) begin
        $error("cycle %0d: %s", cycle, what);
      end
    end
  endfunction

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
      if (entry.block.slot[i].valid && entry.block.slot[i].off == request.off) effect.slot = i;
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
      if (backward && slot.off == request.off && request.br_type == BR_COND && !request.taken) begin
        op.imli_clear = 1'b1;
      end
    end
    op.imli_inc = op.taken && request.br_type == BR_COND && request.target < br_pc;
    return op;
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
    if (win >= 0) begin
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

    foreach (Seeds[i]) run_round(Seeds[i]);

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
