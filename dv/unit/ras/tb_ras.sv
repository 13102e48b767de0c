// Return stack against a behavioural model of the stack, its repairs and its training.
module tb_ras;
  import bkw_pkg::BKW_CFG, bkw_pkg::VaW, bkw_pkg::OffW, bkw_pkg::RasIdxW, bkw_pkg::vaddr_t,
      bkw_pkg::off_t, bkw_pkg::br_type_e, bkw_pkg::bkw_ras_ckpt_t, bkw_pkg::bkw_spec_op_t,
      bkw_pkg::bkw_ftq_entry_t, bkw_pkg::bkw_ras_train_t, bkw_pkg::bkw_hist_upd_t,
      bkw_pkg::bkw_upd_src_t, bkw_pkg::BR_COND, bkw_pkg::BR_JUMP, bkw_pkg::BR_CALL, bkw_pkg::BR_RET,
      bkw_pkg::BR_IND, bkw_pkg::BR_INDCALL;
  import bkw_ref_rules_pkg::*;

  // SETTINGS
  localparam int SpecSize = 64;
  localparam int CommitSize = 32;
  localparam int MaxInflight = 51;  // 48 FTQ entries and three pipeline stages
  localparam int PhaseCycles = 4000;
  localparam int WatchdogCycles = 80000;
  localparam int MaxReports = 20;

  typedef logic [5:0] sidx_t;

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  bkw_hist_upd_t repair = '0;
  bkw_hist_upd_t upd = '0;
  bkw_upd_src_t upd_src = '0;
  bkw_ras_ckpt_t spec;
  vaddr_t s0_addr;
  bkw_ras_ckpt_t s1_snap = '0;
  vaddr_t s1_addr;
  bkw_ras_ckpt_t s2_snap = '0;
  logic train = 1'b0;
  bkw_ftq_entry_t entry = '0;
  bkw_ras_train_t train_out;

  bkw_ras #(
      .Cfg(BKW_CFG)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .repair_i (repair),
      .upd_i    (upd),
      .upd_src_i(upd_src),
      .spec_o   (spec),
      .s0_addr_o(s0_addr),
      .s1_snap_i(s1_snap),
      .s1_addr_o(s1_addr),
      .s2_snap_i(s2_snap),
      .train_i  (train),
      .entry_i  (entry),
      .train_o  (train_out)
  );

  always #2 clk = ~clk;

  // WATCHDOG
  int cycle = 0;
  int passed = 0;
  int failed = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  // RESULTS
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxReports) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // MODEL
  // Stack contents, the committed array, the registered state and oldest, as the target note
  // describes them. A step writes its pushed entry at once, so a later step of the same cycle
  // sees it.
  vaddr_t m_addr[SpecSize];
  sidx_t m_link[SpecSize];
  sidx_t m_depth[SpecSize];
  bit m_written[SpecSize];
  vaddr_t m_commit[CommitSize];
  bkw_ras_ckpt_t m_state;
  sidx_t m_oldest;

  // Scenario counters
  int cov_bypass_ret = 0;
  int cov_bypass_call = 0;
  int cov_repair_then_pop = 0;
  int cov_stale_depth = 0;
  int cov_commit_read = 0;
  int cov_wr_wrap = 0;
  int cov_depth_wrap = 0;
  int cov_commit_wrap = 0;
  int cov_snap_freed = 0;
  int cov_oldest_repair = 0;
  int cov_full = 0;
  int cov_trap = 0;
  int cov_indcall = 0;
  int cov_from_s1 = 0;
  int cov_from_s2 = 0;
  int max_live = 0;

  function automatic bit live_from(sidx_t index, sidx_t wr, sidx_t oldest);
    return sidx_t'(index - oldest) < sidx_t'(wr - oldest);
  endfunction

  function automatic bit m_live(sidx_t index, sidx_t wr);
    return live_from(index, wr, m_oldest);
  endfunction

  function automatic bit m_usable(bkw_ras_ckpt_t state);
    if (!m_live(state.top, state.wr)) return 1'b0;
    if (m_depth[state.top] != state.depth) begin
      cov_stale_depth++;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic vaddr_t m_return(bkw_ras_ckpt_t state);
    if (m_usable(state)) return m_addr[state.top];
    cov_commit_read++;
    return m_commit[state.depth%CommitSize];
  endfunction

  function automatic bkw_ras_ckpt_t m_apply(bkw_ras_ckpt_t base, bkw_spec_op_t op);
    bkw_ras_ckpt_t next = base;
    if (op.call) begin
      m_addr[base.wr] = op.ret_addr;
      m_link[base.wr] = base.top;
      m_depth[base.wr] = base.depth + 1;
      m_written[base.wr] = 1'b1;
      next.top = base.wr;
      next.wr = base.wr + 1;
      next.depth = base.depth + 1;
      if (base.wr == 6'd63) cov_wr_wrap++;
      if (base.depth == 6'd63) cov_depth_wrap++;
    end else if (op.ret) begin
      if (m_usable(base)) next.top = m_link[base.top];
      next.depth = base.depth - 1;
      if (base.depth == 6'd0) cov_depth_wrap++;
    end
    return next;
  endfunction

  function automatic void m_reset();
    m_state  = '0;
    m_oldest = '0;
    for (int i = 0; i < CommitSize; i++) m_commit[i] = '0;
  endfunction

  function automatic bit m_warm();
    for (int i = 0; i < SpecSize; i++) begin
      if (!m_written[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // BLOCKS IN FLIGHT
  // Each block keeps its checkpoint, its operation and the final taken branch that training
  // will see. The path state is the model state after the youngest block.
  typedef enum logic [2:0] {
    END_CALL,
    END_RET,
    END_OTHER,  // taken jump, indirect jump or conditional branch
    END_FALL,   // no taken branch
    END_TRAP    // truncated by a non-branch redirect
  } end_kind_e;

  typedef struct packed {
    bkw_ras_ckpt_t ckpt;
    bkw_spec_op_t  op;
    end_kind_e     kind;
    br_type_e      br_type;
    vaddr_t        start_pc;
    off_t          off;
    logic          rvc;
  } block_t;

  block_t inflight[$];

  int call_pct;
  int ret_pct;
  int fall_pct;
  int trap_pct;

  function automatic vaddr_t random_pc();
    return {$urandom(), $urandom()} & {{(VaW - 1) {1'b1}}, 1'b0};
  endfunction

  function automatic block_t new_block(bkw_ras_ckpt_t ckpt);
    block_t blk = '0;
    int pick = $urandom_range(99);
    blk.ckpt = ckpt;
    blk.start_pc = random_pc();
    blk.off = off_t'($urandom());
    blk.rvc = 1'($urandom());
    if (pick < call_pct) begin
      blk.kind = END_CALL;
      blk.br_type = $urandom_range(3) == 0 ? BR_INDCALL : BR_CALL;
    end else if (pick < call_pct + ret_pct) begin
      blk.kind = END_RET;
      blk.br_type = BR_RET;
    end else if (pick < call_pct + ret_pct + fall_pct) begin
      blk.kind = END_FALL;
      blk.br_type = BR_COND;
    end else if (pick < call_pct + ret_pct + fall_pct + trap_pct) begin
      blk.kind = END_TRAP;
      blk.br_type = $urandom_range(1) == 0 ? BR_CALL : BR_COND;
    end else begin
      blk.kind = END_OTHER;
      case ($urandom_range(
          2
      ))
        0: blk.br_type = BR_JUMP;
        1: blk.br_type = BR_IND;
        default: blk.br_type = BR_COND;
      endcase
    end
    blk.op = '0;
    blk.op.valid = 1'b1;
    blk.op.taken = blk.kind inside {END_CALL, END_RET, END_OTHER};
    blk.op.br_pc = slot_pc(blk.start_pc, blk.off);
    blk.op.target = random_pc();
    blk.op.call = blk.kind == END_CALL;
    blk.op.ret = blk.kind == END_RET;
    blk.op.ret_addr = blk.op.call ? after_insn(blk.op.br_pc, blk.rvc) : random_pc();
    return blk;
  endfunction

  function automatic block_t call_block(bkw_ras_ckpt_t ckpt, vaddr_t branch_pc, logic rvc);
    block_t blk = '0;
    blk.ckpt = ckpt;
    blk.start_pc = window_base(branch_pc);
    blk.off = branch_pc[OffW:1];
    blk.rvc = rvc;
    blk.kind = END_CALL;
    blk.br_type = BR_CALL;
    blk.op.valid = 1'b1;
    blk.op.taken = 1'b1;
    blk.op.br_pc = branch_pc;
    blk.op.target = random_pc();
    blk.op.call = 1'b1;
    blk.op.ret_addr = after_insn(branch_pc, rvc);
    return blk;
  endfunction

  function automatic block_t ret_block(bkw_ras_ckpt_t ckpt);
    block_t blk = new_block(ckpt);
    blk.kind = END_RET;
    blk.br_type = BR_RET;
    blk.op.taken = 1'b1;
    blk.op.call = 1'b0;
    blk.op.ret = 1'b1;
    return blk;
  endfunction

  function automatic block_t plain_block(bkw_ras_ckpt_t ckpt);
    block_t blk = new_block(ckpt);
    blk.kind = END_OTHER;
    blk.br_type = BR_JUMP;
    blk.op.call = 1'b0;
    blk.op.ret = 1'b0;
    blk.op.taken = 1'b1;
    return blk;
  endfunction

  // FTQ ENTRY OF A BLOCK
  // The final taken branch is placed in a predicted slot, in the extra outcome of a
  // truncation, or nowhere, with other branches of the block around it.
  function automatic logic [2047:0] noise();
    logic [2047:0] bits;
    for (int i = 0; i < 2048; i += 32) bits[i+:32] = $urandom();
    return bits;
  endfunction

  function automatic bkw_ftq_entry_t make_entry(block_t blk);
    bkw_ftq_entry_t e = bkw_ftq_entry_t'(noise());
    int s = $urandom_range(1);
    int other = 1 - s;
    e.ckpt.ras = blk.ckpt;
    e.block.start_pc = blk.start_pc;
    e.block.end_off = blk.off;
    e.outcome.trap = 1'b0;
    e.outcome.extra.valid = 1'b0;
    e.outcome.slot[0].valid = 1'b0;
    e.outcome.slot[1].valid = 1'b0;
    e.block.slot[0].valid = 1'b0;
    e.block.slot[1].valid = 1'b0;

    // Another branch of the block, before the end or after it
    if ($urandom_range(1) == 0) begin
      e.block.slot[other].valid = 1'b1;
      e.block.slot[other].br_type = $urandom_range(1) == 0 ? BR_CALL : BR_COND;
      e.block.slot[other].off = blk.off + off_t'($urandom_range(1, 15));
      e.outcome.slot[other].valid = 1'($urandom());
      e.outcome.slot[other].taken = 1'($urandom());
    end

    case (blk.kind)
      END_FALL: begin
        e.block.taken = 1'b0;
        e.block.slot[s].valid = 1'b1;
        e.block.slot[s].off = blk.off;
        e.block.slot[s].br_type = $urandom_range(1) == 0 ? BR_CALL : BR_COND;
        e.outcome.slot[s].valid = 1'($urandom());
        e.outcome.slot[s].taken = 1'b0;
      end
      END_TRAP: begin
        e.outcome.trap = 1'b1;
        e.block.taken = 1'($urandom());
        e.block.slot[s].valid = 1'b1;
        e.block.slot[s].off = blk.off;
        e.block.slot[s].br_type = blk.br_type;
        e.block.slot[s].rvc = blk.rvc;
        e.outcome.slot[s].valid = 1'b1;
        e.outcome.slot[s].taken = 1'b1;
      end
      default: begin
        e.block.taken = 1'b1;
        if ($urandom_range(2) == 0) begin
          // Branch unknown to the BTB, found by a resolve that truncated the block
          e.outcome.truncated = 1'b1;
          e.outcome.extra.valid = 1'b1;
          e.outcome.extra.off = blk.off;
          e.outcome.extra.br_type = blk.br_type;
          e.outcome.extra.rvc = blk.rvc;
          e.outcome.extra.taken = 1'b1;
          if (e.block.slot[other].valid && e.block.slot[other].off == blk.off) begin
            e.block.slot[other].valid = 1'b0;
          end
        end else begin
          e.block.slot[s].valid = 1'b1;
          e.block.slot[s].off = blk.off;
          e.block.slot[s].br_type = blk.br_type;
          e.block.slot[s].rvc = blk.rvc;
          e.outcome.slot[s].valid = 1'b1;
          e.outcome.slot[s].taken = 1'b1;
          // A not-taken branch at a later offset may also be recorded
          if ($urandom_range(3) == 0) begin
            e.outcome.extra.valid = 1'b1;
            e.outcome.extra.off = blk.off + off_t'($urandom_range(1, 15));
            e.outcome.extra.br_type = BR_CALL;
            e.outcome.extra.rvc = ~blk.rvc;
            e.outcome.extra.taken = 1'($urandom());
          end
        end
      end
    endcase
    return e;
  endfunction

  // ONE CYCLE
  // The cycle's inputs are planned, the model computes what the outputs must show, the
  // inputs are driven after the falling edge and checked before the rising one.
  bit plan_repair;
  block_t plan_repair_block;
  bit plan_upd;
  bkw_ras_ckpt_t plan_upd_base;
  bkw_spec_op_t plan_upd_op;
  bit plan_train;
  block_t plan_train_block;
  bkw_ras_ckpt_t plan_snap;

  function automatic void plan_clear();
    plan_repair = 1'b0;
    plan_upd = 1'b0;
    plan_train = 1'b0;
    plan_snap = m_state;
  endfunction

  task automatic run_cycle();
    bkw_ras_ckpt_t current;
    vaddr_t exp_s0;
    vaddr_t exp_s1;
    bkw_ras_train_t exp_train;
    bkw_ras_ckpt_t next;
    bit pop_of_pushed;
    logic [2:0] sources;  // S2, S1, S0

    repair = bkw_hist_upd_t'(noise());
    upd = bkw_hist_upd_t'(noise());
    repair.valid = 1'b0;
    upd.valid = 1'b0;
    train = 1'b0;
    entry = bkw_ftq_entry_t'(noise());
    s1_snap = plan_snap;
    upd_src = bkw_upd_src_t'($urandom());
    s2_snap = bkw_ras_ckpt_t'($urandom());

    // S1 reads the arrays as they are before this cycle's writes
    exp_s1 = m_return(plan_snap);
    if (plan_train && m_usable(
            plan_snap
        ) && !live_from(
            plan_snap.top,
            plan_snap.wr,
            plan_train_block.ckpt.wr + sidx_t'(plan_train_block.kind == END_CALL)
        )) begin
      cov_snap_freed++;
    end

    // Step 0
    current = m_state;
    if (plan_repair) begin
      repair.valid = 1'b1;
      repair.base.ras = plan_repair_block.ckpt;
      repair.op = plan_repair_block.op;
      current = m_apply(plan_repair_block.ckpt, plan_repair_block.op);
    end
    exp_s0 = m_return(current);

    // Step 1
    next   = current;
    if (plan_upd) begin
      upd.valid = 1'b1;
      upd.base.ras = plan_upd_base;
      upd.op = plan_upd_op;

      // Any stage whose state equals the base can be the source, and S2 always
      upd_src = '0;
      if (plan_repair) begin
        upd_src.s0 = 1'b1;
      end else begin
        sources = {1'b1, plan_upd_base == plan_snap, plan_upd_base == current};
        do begin
          upd_src = bkw_upd_src_t'(3'b001 << $urandom_range(2));
        end while ((upd_src & sources) == '0);
      end
      if (upd_src.s1) cov_from_s1++;
      if (upd_src.s2) begin
        s2_snap = plan_upd_base;
        cov_from_s2++;
      end
      pop_of_pushed = plan_repair && plan_repair_block.op.call && plan_upd_op.ret;
      if (pop_of_pushed) cov_bypass_ret++;
      if (plan_repair && plan_repair_block.op.call && plan_upd_op.call) cov_bypass_call++;
      if (plan_repair && plan_repair_block.op.ret && plan_upd_op.call) cov_repair_then_pop++;
      next = m_apply(plan_upd_base, plan_upd_op);
    end

    // Training, landing at the end of the cycle
    exp_train = '0;
    exp_train.oldest = m_oldest;
    if (plan_train) begin
      bit is_call = plan_train_block.kind == END_CALL;
      train = 1'b1;
      entry = make_entry(plan_train_block);
      exp_train.valid = 1'b1;
      exp_train.oldest = plan_train_block.ckpt.wr + sidx_t'(is_call);
      exp_train.write = is_call;
      exp_train.idx = RasIdxW'(plan_train_block.ckpt.depth + 1);
      exp_train.addr = after_insn(slot_pc(plan_train_block.start_pc, plan_train_block.off),
                                  plan_train_block.rvc);
      if (is_call) begin
        m_commit[exp_train.idx] = exp_train.addr;
        if (exp_train.idx == 0) cov_commit_wrap++;
        if (plan_train_block.br_type == BR_INDCALL) cov_indcall++;
      end
      if (plan_train_block.kind == END_TRAP) cov_trap++;
    end

    #1;
    if (spec !== current) begin
      check(0, $sformatf("spec_o %0h, expected %0h", spec, current));
    end else begin
      check(1, "");
    end
    check(s0_addr === exp_s0, $sformatf("s0_addr_o %0h, expected %0h", s0_addr, exp_s0));
    check(s1_addr === exp_s1, $sformatf(
          "s1_addr_o %0h, expected %0h (snapshot %0h)", s1_addr, exp_s1, plan_snap));
    check(
        train_out.valid === exp_train.valid && train_out.oldest === exp_train.oldest &&
              train_out.write === exp_train.write,
        $sformatf(
        "train_o valid %0b oldest %0d write %0b, expected %0b %0d %0b",
        train_out.valid,
        train_out.oldest,
        train_out.write,
        exp_train.valid,
        exp_train.oldest,
        exp_train.write
        ));
    if (exp_train.write) begin
      check(train_out.idx === exp_train.idx && train_out.addr === exp_train.addr, $sformatf(
            "train_o idx %0d addr %0h, expected %0d %0h",
            train_out.idx,
            train_out.addr,
            exp_train.idx,
            exp_train.addr
            ));
    end

    @(posedge clk);
    repair.valid <= 1'b0;
    upd.valid <= 1'b0;
    train <= 1'b0;
    m_state  = next;
    m_oldest = exp_train.oldest;
    if (int'(sidx_t'(m_state.wr - m_oldest)) > max_live)
      max_live = int'(sidx_t'(m_state.wr - m_oldest));
    @(negedge clk);
    cycle_checks();
    plan_clear();
  endtask

  // The committed array and the live entries of the path are compared after every edge
  function automatic void cycle_checks();
    bit ok = 1'b1;
    for (int i = 0; i < CommitSize; i++) begin
      if ({dut.commit_q[i], 1'b0} !== m_commit[i]) begin
        ok = 1'b0;
        check(0, $sformatf(
              "committed entry %0d %0h, expected %0h", i, {dut.commit_q[i], 1'b0}, m_commit[i]));
      end
    end
    for (int i = 0; i < SpecSize; i++) begin
      if (m_live(sidx_t'(i), m_state.wr)) begin
        if ({dut.stack_addr_q[i], 1'b0} !== m_addr[i] || dut.stack_link_q[i] !== m_link[i] ||
            dut.stack_depth_q[i] !== m_depth[i]) begin
          ok = 1'b0;
          check(0, $sformatf(
                "speculative entry %0d {%0h %0d %0d}, expected {%0h %0d %0d}",
                i,
                {
                  dut.stack_addr_q[i], 1'b0
                },
                dut.stack_link_q[i],
                dut.stack_depth_q[i],
                m_addr[i],
                m_link[i],
                m_depth[i]
                ));
        end
      end
    end
    check(ok, "");
  endfunction

  // STIMULUS STEPS
  function automatic bkw_ras_ckpt_t path_state();
    return m_state;
  endfunction

  // S0 predicts a new block on the path
  function automatic void plan_s0(block_t blk);
    plan_upd = 1'b1;
    plan_upd_base = blk.ckpt;
    plan_upd_op = blk.op;
    inflight.push_back(blk);
    if (inflight.size() >= MaxInflight) cov_full++;
  endfunction

  // The block at position k gets a new operation and every younger block goes
  function automatic void drop_after(int k, block_t blk);
    while (inflight.size() > k + 1) void'(inflight.pop_back());
    inflight[k] = blk;
  endfunction

  function automatic void plan_stage_repair(int k, block_t blk);
    plan_upd = 1'b1;
    plan_upd_base = blk.ckpt;
    plan_upd_op = blk.op;
    drop_after(k, blk);
  endfunction

  function automatic void plan_backend_repair(int k, block_t blk);
    plan_repair = 1'b1;
    plan_repair_block = blk;
    drop_after(k, blk);
    if (k == 0) cov_oldest_repair++;
  endfunction

  function automatic void plan_train_oldest();
    plan_train = 1'b1;
    plan_train_block = inflight.pop_front();
  endfunction

  // State that S0 would see after a repair planned this cycle
  function automatic bkw_ras_ckpt_t repaired_state(block_t blk);
    bkw_ras_ckpt_t next = blk.ckpt;
    if (blk.op.call) begin
      next.top = blk.ckpt.wr;
      next.wr = blk.ckpt.wr + 1;
      next.depth = blk.ckpt.depth + 1;
    end else if (blk.op.ret) begin
      next.depth = blk.ckpt.depth - 1;
      next.top   = m_usable(blk.ckpt) ? m_link[blk.ckpt.top] : blk.ckpt.top;
    end
    return next;
  endfunction

  task automatic do_reset();
    rst_ni = 1'b0;
    repair = '0;
    upd = '0;
    train = 1'b0;
    inflight.delete();
    m_reset();
    plan_clear();
    repeat (2) @(negedge clk);
    #1;
    check(spec === '0, "spec_o is zero in reset");
    check(s0_addr === '0, "s0_addr_o is zero in reset");
    check(train_out.oldest === '0, "oldest is zero in reset");
    rst_ni = 1'b1;
    @(negedge clk);
  endtask

  // RANDOM TRAFFIC
  int idle_pct;
  int stage_pct;
  int backend_pct;
  int chain_pct;
  int train_pct;

  function automatic void set_ops(int call, int ret, int fall, int trap);
    call_pct = call;
    ret_pct  = ret;
    fall_pct = fall;
    trap_pct = trap;
  endfunction

  function automatic void set_flow(int idle, int stage, int backend, int chain, int trained);
    idle_pct = idle;
    stage_pct = stage;
    backend_pct = backend;
    chain_pct = chain;
    train_pct = trained;
  endfunction

  function automatic bkw_ras_ckpt_t random_snapshot();
    int pick = $urandom_range(9);
    if (inflight.size() > 0 && pick < 5) begin
      int back = $urandom_range(inflight.size() < 3 ? inflight.size() - 1 : 2);
      return inflight[inflight.size()-1-back].ckpt;
    end else if (inflight.size() > 0 && pick < 7) begin
      return inflight[$urandom_range(inflight.size()-1)].ckpt;
    end else if (pick < 9 || !m_warm()) begin
      return m_state;
    end
    return bkw_ras_ckpt_t'($urandom());
  endfunction

  task automatic random_cycle();
    int pick = $urandom_range(99);
    bit full = inflight.size() >= MaxInflight;

    // Training comes first, so that no repair targets the trained block
    if (inflight.size() > 0 && ($urandom_range(
            99
        ) < train_pct || (full && $urandom_range(
            1
        )))) begin
      plan_train_oldest();
    end
    plan_snap = random_snapshot();

    if (pick < idle_pct || inflight.size() == 0 && pick < idle_pct + stage_pct + backend_pct) begin
      if (inflight.size() == 0 && !full) plan_s0(new_block(path_state()));
    end else if (pick < idle_pct + stage_pct) begin
      int back = $urandom_range(inflight.size() < 3 ? inflight.size() - 1 : 2);
      int k = inflight.size() - 1 - back;
      plan_stage_repair(k, new_block(inflight[k].ckpt));
    end else if (pick < idle_pct + stage_pct + backend_pct) begin
      int k;
      block_t blk;
      case ($urandom_range(
          2
      ))
        0: k = 0;
        1: k = $urandom_range(inflight.size() - 1);
        default:
        k = inflight.size() - 1 - $urandom_range(inflight.size() < 4 ? inflight.size() - 1 : 3);
      endcase
      blk = new_block(inflight[k].ckpt);
      plan_backend_repair(k, blk);
      if ($urandom_range(99) < chain_pct && inflight.size() < MaxInflight) begin
        plan_s0(new_block(repaired_state(blk)));
      end
    end else if (!full) begin
      plan_s0(new_block(path_state()));
    end
    run_cycle();
  endtask

  task automatic run_phase(int cycles);
    for (int n = 0; n < cycles; n++) random_cycle();
  endtask

  // DIRECTED CASES
  task automatic s0_step(block_t blk);
    plan_s0(blk);
    run_cycle();
  endtask

  task automatic train_step();
    plan_train_oldest();
    run_cycle();
  endtask

  task automatic train_all();
    while (inflight.size() > 0) train_step();
  endtask

  // Basic nesting with hand values
  task automatic directed_basic();
    vaddr_t a_ret;
    vaddr_t b_ret;

    do_reset();
    set_ops(0, 0, 0, 0);
    s0_step(call_block(path_state(), 39'h1000, 1'b0));
    a_ret = 39'h1004;
    check(s0_addr === a_ret, "first call gives its return address");
    s0_step(call_block(path_state(), 39'h2002, 1'b1));
    b_ret = 39'h2004;
    check(s0_addr === b_ret, "second call gives its return address");
    s0_step(ret_block(path_state()));
    check(s0_addr === a_ret, "return uncovers the first call");
    s0_step(ret_block(path_state()));
    check(s0_addr === '0, "empty stack reads the committed array");
    check(spec.depth === '0 && spec.wr === 6'd2, "depth back to zero after two pushes");
    train_all();
    check(dut.commit_q[1] === a_ret[VaW-1:1], "first call committed at depth one");
    check(dut.commit_q[2] === b_ret[VaW-1:1], "second call committed at depth two");
    check(train_out.oldest === 6'd2, "oldest after both calls");
  endtask

  // A committed call's entry is lapped by 64 leaf calls, and the return above it reads the
  // committed array. The last leaf is kept untrained once, so its entry is live and only the
  // depth check rejects it.
  task automatic directed_lapped(bit keep_last);
    vaddr_t a_ret;
    vaddr_t b_ret;

    do_reset();
    s0_step(call_block(path_state(), 39'h40_0000, 1'b0));
    a_ret = 39'h40_0004;
    s0_step(call_block(path_state(), 39'h41_0010, 1'b1));
    b_ret = 39'h41_0012;
    train_all();
    for (int n = 0; n < 64; n++) begin
      s0_step(call_block(path_state(), 39'h50_0000 + 39'(n * 64), 1'b0));
      s0_step(ret_block(path_state()));
      if (!(keep_last && n == 63)) train_all();
    end
    check(spec.depth === 6'd2, "depth two after the leaf calls");
    check(s0_addr === b_ret, "lapped entry: the inner return reads the committed array");
    s0_step(ret_block(path_state()));
    check(s0_addr === a_ret, "lapped entry: the outer return reads the committed array");
    s0_step(ret_block(path_state()));
    train_all();
  endtask

  // A mispredict inside a function whose call has committed restores a checkpoint that still
  // names the freed entry of the call.
  task automatic directed_after_commit();
    vaddr_t a_ret;
    vaddr_t c_ret;

    do_reset();
    s0_step(plain_block(path_state()));
    s0_step(call_block(path_state(), 39'h60_0100, 1'b0));
    a_ret = 39'h60_0104;
    s0_step(plain_block(path_state()));  // the branch that will mispredict
    s0_step(call_block(path_state(), 39'h61_0200, 1'b1));  // wrong path
    c_ret = 39'h61_0202;
    check(s0_addr === c_ret, "wrong-path call on top");
    s0_step(plain_block(path_state()));
    train_step();
    train_step();  // the call to A is committed and its entry freed
    check(train_out.oldest === 6'd1, "oldest past the entry of A");

    // Back-end repair of the mispredicted block, restoring the state inside A
    plan_backend_repair(0, plain_block(inflight[0].ckpt));
    run_cycle();
    check(s0_addr === a_ret, "return of A after the repair reads the committed array");
    s0_step(ret_block(path_state()));
    check(spec.depth === 6'd0, "depth zero after the return of A");
    train_all();
  endtask

  // A back-end repair and an S0 update in one cycle
  task automatic directed_repair_chain();
    block_t blk;
    vaddr_t a_ret;
    vaddr_t r_ret;

    do_reset();
    s0_step(call_block(path_state(), 39'h7_0000, 1'b0));
    a_ret = 39'h7_0004;
    s0_step(plain_block(path_state()));
    s0_step(plain_block(path_state()));

    // Repair pushes, S0 pops the pushed entry
    blk   = call_block(inflight[1].ckpt, 39'h7_1000, 1'b1);
    r_ret = 39'h7_1002;
    plan_backend_repair(1, blk);
    plan_s0(ret_block(repaired_state(blk)));
    run_cycle();
    check(spec.top === 6'd0 && spec.depth === 6'd1, "push then pop returns to the call of A");
    check(s0_addr === a_ret, "push then pop reads A");

    // Repair pushes, and S0 shows the pushed address in the same cycle
    blk = call_block(inflight[1].ckpt, 39'h7_2000, 1'b0);
    plan_backend_repair(1, blk);
    run_cycle();
    check(s0_addr === 39'h7_2004, "repair push on top");
    s0_step(plain_block(path_state()));

    // Repair pushes, S0 pushes on top
    blk = call_block(inflight[1].ckpt, 39'h7_3000, 1'b0);
    plan_backend_repair(1, blk);
    plan_s0(call_block(repaired_state(blk), 39'h7_4000, 1'b0));
    run_cycle();
    check(s0_addr === 39'h7_4004, "push then push reads the second");
    s0_step(ret_block(path_state()));
    check(s0_addr === 39'h7_3004, "second return reads the repair's push");
    s0_step(ret_block(path_state()));
    check(s0_addr === a_ret, "third return reads A");

    // Repair pops, S0 pushes
    s0_step(call_block(path_state(), 39'h7_5000, 1'b0));
    s0_step(plain_block(path_state()));
    blk = ret_block(inflight[inflight.size()-1].ckpt);
    plan_backend_repair(inflight.size() - 1, blk);
    plan_s0(call_block(repaired_state(blk), 39'h7_6000, 1'b1));
    run_cycle();
    check(s0_addr === 39'h7_6002, "pop then push reads the push");

    // Repair pops, S0 pops
    blk = ret_block(inflight[inflight.size()-1].ckpt);
    plan_backend_repair(inflight.size() - 1, blk);
    plan_s0(ret_block(repaired_state(blk)));
    run_cycle();
    train_all();
  endtask

  // The snapshot's top is freed by the training of this cycle and still reads the stack
  task automatic directed_snap_train();
    do_reset();
    s0_step(call_block(path_state(), 39'h9_0000, 1'b0));
    s0_step(plain_block(path_state()));
    plan_snap = inflight[1].ckpt;
    plan_train_oldest();
    run_cycle();
    plan_snap = inflight[0].ckpt;
    run_cycle();
    train_all();
  endtask

  // Deep nesting that wraps the depth past 64 and the committed index past 32
  task automatic directed_deep();
    do_reset();
    for (int n = 0; n < 70; n++) begin
      s0_step(call_block(path_state(), 39'hA_0000 + 39'(n * 32), 1'($urandom())));
      if (inflight.size() > 40) train_step();
    end
    train_all();
    for (int n = 0; n < 70; n++) begin
      s0_step(ret_block(path_state()));
      if (inflight.size() > 40) train_step();
    end
    train_all();
    // More returns than calls
    for (int n = 0; n < 5; n++) s0_step(ret_block(path_state()));
    check(spec.depth === 6'd59, "depth wraps below zero");
    train_all();
  endtask

  // MAIN
  initial begin
    for (int i = 0; i < SpecSize; i++) m_written[i] = 1'b0;
    set_ops(30, 30, 10, 3);
    do_reset();
    directed_basic();
    directed_lapped(1'b0);
    directed_lapped(1'b1);
    directed_after_commit();
    directed_repair_chain();
    directed_snap_train();
    directed_deep();

    // Random phases from a fresh reset
    do_reset();
    set_ops(30, 30, 15, 3);
    set_flow(10, 10, 10, 50, 40);
    run_phase(PhaseCycles);
    // Leaf calls with fast training lap committed entries
    set_ops(45, 45, 5, 0);
    set_flow(5, 5, 5, 50, 90);
    run_phase(PhaseCycles);
    // Deep paths near the bound of blocks in flight
    set_ops(50, 20, 10, 5);
    set_flow(5, 5, 8, 50, 35);
    run_phase(PhaseCycles);
    // Slow training keeps the blocks in flight at their bound
    set_ops(90, 5, 5, 0);
    set_flow(2, 3, 1, 50, 15);
    run_phase(PhaseCycles);
    // Many repairs, most with a chained S0 update
    set_ops(35, 35, 10, 5);
    set_flow(5, 20, 30, 80, 45);
    run_phase(PhaseCycles);
    // Returns ahead of calls
    set_ops(20, 50, 10, 5);
    set_flow(10, 10, 10, 50, 50);
    run_phase(PhaseCycles);

    // Reset in the middle of traffic, then the first cycle after it
    @(posedge clk);
    do_reset();
    set_ops(40, 30, 10, 5);
    set_flow(5, 10, 15, 60, 45);
    run_phase(PhaseCycles);

    $display("bypass pops %0d, bypass pushes %0d, repair pop then push %0d, stale depth %0d",
             cov_bypass_ret, cov_bypass_call, cov_repair_then_pop, cov_stale_depth);
    $display("committed reads %0d, wr wraps %0d, depth wraps %0d, committed wraps %0d",
             cov_commit_read, cov_wr_wrap, cov_depth_wrap, cov_commit_wrap);
    $display("snapshots freed in their cycle %0d, repairs of the oldest %0d, full %0d, traps %0d",
             cov_snap_freed, cov_oldest_repair, cov_full, cov_trap);
    $display("most live entries %0d, updates from S1 %0d, from S2 %0d", max_live, cov_from_s1,
             cov_from_s2);
    if (cov_bypass_ret == 0 || cov_bypass_call == 0 || cov_repair_then_pop == 0 ||
        cov_stale_depth == 0 || cov_commit_read == 0 || cov_wr_wrap == 0 ||
        cov_depth_wrap == 0 || cov_commit_wrap == 0 || cov_snap_freed == 0 ||
        cov_oldest_repair == 0 || cov_full == 0 || cov_trap == 0 || cov_indcall == 0 ||
        cov_from_s1 == 0 || cov_from_s2 == 0 || max_live < MaxInflight - 1) begin
      failed++;
      $display("FAIL coverage: a scenario did not occur");
    end
    if (failed != 0) $error("return stack test failed");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
