// Return stack with a linked speculative area and a committed array indexed by depth.
module bkw_ras
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type upd_t = bkw_hist_upd_t,
    parameter type src_t = bkw_upd_src_t,
    parameter type ckpt_t = bkw_ras_ckpt_t,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type train_t = bkw_ras_train_t
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    // The stack takes the return-stack base and the call and return fields of each step.
    // verilator lint_off UNUSEDSIGNAL
    input  upd_t   repair_i,   // back-end repair, applied before upd_i
    input  upd_t   upd_i,
    // verilator lint_on UNUSEDSIGNAL
    input  src_t   upd_src_i,
    output ckpt_t  spec_o,
    output vaddr_t s0_addr_o,
    input  ckpt_t  s1_snap_i,
    output vaddr_t s1_addr_o,
    input  ckpt_t  s2_snap_i,
    input  logic   train_i,
    // Training reads the block, the outcomes and the return-stack checkpoint of the entry.
    // verilator lint_off UNUSEDSIGNAL
    input  entry_t entry_i,
    // verilator lint_on UNUSEDSIGNAL
    output train_t train_o
);

  localparam int unsigned SpecEntries = Cfg.ras_spec_entries;
  localparam int unsigned CommitEntries = Cfg.ras_entries;
  localparam int unsigned AddrW = VaW - HalfW;  // return address bits 38:1

  typedef logic [RasSpecIdxW-1:0] spec_idx_t;
  typedef logic [RasIdxW-1:0] commit_idx_t;
  typedef logic [AddrW-1:0] ret_addr_t;

  // An entry is live from its push until the block that pushed it is trained
  function automatic logic is_live(spec_idx_t index, spec_idx_t wr, spec_idx_t oldest);
    return spec_idx_t'(index - oldest) < spec_idx_t'(wr - oldest);
  endfunction

  function automatic ckpt_t apply_op(ckpt_t base, logic call, logic ret, logic usable,
                                     spec_idx_t link);
    ckpt_t next;
    next = base;
    if (call) begin
      next.top   = base.wr;
      next.wr    = base.wr + spec_idx_t'(1);
      next.depth = base.depth + spec_idx_t'(1);
    end else if (ret) begin
      next.top   = usable ? link : base.top;
      next.depth = base.depth - spec_idx_t'(1);
    end
    return next;
  endfunction

  // The top is usable when it is live and was pushed at the state's depth
  function automatic logic is_usable(ckpt_t state, spec_idx_t oldest, spec_idx_t top_depth);
    return is_live(state.top, state.wr, oldest) && (top_depth == state.depth);
  endfunction

  // STORAGE
  // The speculative area has no reset, because an entry is read only when usable
  ret_addr_t [SpecEntries-1:0] stack_addr_q;
  spec_idx_t [SpecEntries-1:0] stack_link_q;  // entry below
  spec_idx_t [SpecEntries-1:0] stack_depth_q;  // depth after the push
  ret_addr_t [CommitEntries-1:0] commit_q;
  ckpt_t state_q;
  ckpt_t state_d;
  ckpt_t current;  // state_q with a pending back-end repair applied
  spec_idx_t oldest_q;
  spec_idx_t oldest_d;

  // STEP 0, BACK-END REPAIR
  ckpt_t repair_base;
  spec_idx_t repair_link;
  logic repair_usable;
  logic repair_push;
  spec_idx_t repair_push_depth;
  ckpt_t repair_next;

  assign repair_base = repair_i.base.ras;
  assign repair_link = stack_link_q[repair_base.top];
  assign repair_usable = is_usable(repair_base, oldest_q, stack_depth_q[repair_base.top]);
  assign repair_push = repair_i.valid && repair_i.op.call;
  assign repair_push_depth = repair_base.depth + spec_idx_t'(1);
  assign repair_next = apply_op(
      repair_base, repair_i.op.call, repair_i.op.ret, repair_usable, repair_link
  );

  assign current = repair_i.valid ? repair_next : state_q;
  assign spec_o = current;

  // USABLE TOPS
  // Every base is checked in parallel. The registered and the repaired state
  // are checked apart and the repair picks one at the end.
  logic held_usable;
  logic repaired_usable;
  logic snap_usable;
  logic s2_usable;

  assign held_usable = is_usable(state_q, oldest_q, stack_depth_q[state_q.top]);
  assign repaired_usable = is_usable(repair_next, oldest_q, stack_depth_q[repair_next.top]);
  assign snap_usable = is_usable(s1_snap_i, oldest_q, stack_depth_q[s1_snap_i.top]);
  assign s2_usable = is_usable(s2_snap_i, oldest_q, stack_depth_q[s2_snap_i.top]);

  // STEP 1, UPDATE OF THIS CYCLE
  // The result of a push, a pop and no operation is formed for every base that
  // the pipeline can pick, from early signals only. The update source and the
  // operation decide late, so they only select a result.
  typedef struct packed {
    ckpt_t hold;
    ckpt_t push;
    ckpt_t pop;
    logic [SpecEntries-1:0] push_entry;  // one-hot wr
  } result_t;

  function automatic result_t all_ops(ckpt_t base, logic usable, spec_idx_t link);
    result_t result;
    result.hold = base;
    result.push = apply_op(base, 1'b1, 1'b0, usable, link);
    result.pop = apply_op(base, 1'b0, 1'b1, usable, link);
    result.push_entry = '0;
    result.push_entry[base.wr] = 1'b1;
    return result;
  endfunction

  // S0's base is current. After a repair call its top is the entry that step 0
  // writes at the end of the cycle, so the link and depth come from the repair.
  spec_idx_t s0_link;
  logic s0_usable;
  result_t s0_result;

  always_comb begin
    if (repair_push) begin
      s0_link   = repair_base.top;
      s0_usable = is_usable(repair_next, oldest_q, repair_push_depth);
    end else if (repair_i.valid) begin
      s0_link   = stack_link_q[repair_next.top];
      s0_usable = repaired_usable;
    end else begin
      s0_link   = stack_link_q[state_q.top];
      s0_usable = held_usable;
    end
  end

  assign s0_result = all_ops(current, s0_usable, s0_link);

  // S1 and S2 never update in a repair cycle, because their stages are empty
  result_t s1_result;
  result_t s2_result;

  assign s1_result = all_ops(s1_snap_i, snap_usable, stack_link_q[s1_snap_i.top]);
  assign s2_result = all_ops(s2_snap_i, s2_usable, stack_link_q[s2_snap_i.top]);

  // Late selects
  result_t picked;
  ckpt_t upd_base;
  logic upd_push;
  ckpt_t upd_next;

  always_comb begin
    picked = '0;
    if (upd_src_i.s0) picked |= s0_result;
    if (upd_src_i.s1) picked |= s1_result;
    if (upd_src_i.s2) picked |= s2_result;
  end

  always_comb begin
    if (upd_i.op.call) begin
      upd_next = picked.push;
    end else if (upd_i.op.ret) begin
      upd_next = picked.pop;
    end else begin
      upd_next = picked.hold;
    end
  end

  assign upd_base = picked.hold;
  assign upd_push = upd_i.valid && upd_i.op.call;
  assign state_d  = upd_i.valid ? upd_next : current;

  // S0 RETURN ADDRESS
  // The registered state and the repaired state are read in parallel and the
  // repair picks one at the end, which keeps the registered path to one read
  // of the flops. After a repair call the address is the pushed one.
  vaddr_t held_addr;
  vaddr_t repaired_addr;

  assign held_addr = {
    held_usable ? stack_addr_q[state_q.top] : commit_q[commit_idx_t'(state_q.depth)], 1'b0
  };

  always_comb begin
    if (repair_i.op.call) begin
      repaired_addr = {repair_i.op.ret_addr[VaW-1:HalfW], 1'b0};
    end else if (repaired_usable) begin
      repaired_addr = {stack_addr_q[repair_next.top], 1'b0};
    end else begin
      repaired_addr = {commit_q[commit_idx_t'(repair_next.depth)], 1'b0};
    end
  end

  assign s0_addr_o = repair_i.valid ? repaired_addr : held_addr;

  // S1 RETURN ADDRESS
  assign s1_addr_o = {
    snap_usable ? stack_addr_q[s1_snap_i.top] : commit_q[commit_idx_t'(s1_snap_i.depth)], 1'b0
  };

  // FINAL TAKEN BRANCH
  // verilator lint_off UNUSEDSIGNAL
  bkw_block_t block;
  bkw_final_branch_t final_branch;
  // verilator lint_on UNUSEDSIGNAL
  logic final_call;

  assign block = entry_i.block;
  assign final_branch = find_final_branch(block, entry_i.outcome);
  assign final_call = final_branch.found &&
      ((final_branch.br_type == BR_CALL) || (final_branch.br_type == BR_INDCALL));

  // TRAINING
  commit_idx_t train_idx;  // depth after the call

  assign train_idx = commit_idx_t'(entry_i.ckpt.ras.depth) + commit_idx_t'(1);

  always_comb begin
    train_o = '0;
    train_o.valid = train_i;
    train_o.oldest = oldest_q;
    if (train_i) begin
      train_o.oldest = entry_i.ckpt.ras.wr + spec_idx_t'(final_call);
    end
    train_o.write = train_i && final_call;
    train_o.idx   = train_idx;
    train_o.addr  = after_insn(slot_pc(block.start_pc, block.end_off), final_branch.rvc);
  end

  assign oldest_d = train_o.oldest;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= '0;
      oldest_q <= '0;
    end else begin
      state_q  <= state_d;
      oldest_q <= oldest_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
    end else if (train_o.write) begin
      commit_q[train_o.idx] <= train_o.addr[VaW-1:HalfW];
    end
  end

  // The two pushes of a repair cycle write neighbouring entries
  always_ff @(posedge clk_i) begin
    if (repair_push) begin
      stack_addr_q[repair_base.wr]  <= repair_i.op.ret_addr[VaW-1:HalfW];
      stack_link_q[repair_base.wr]  <= repair_base.top;
      stack_depth_q[repair_base.wr] <= repair_push_depth;
    end
    // The push entry is decoded before the late select
    for (int unsigned e = 0; e < SpecEntries; e++) begin
      if (upd_push && picked.push_entry[e]) begin
        stack_addr_q[e]  <= upd_i.op.ret_addr[VaW-1:HalfW];
        stack_link_q[e]  <= picked.hold.top;
        stack_depth_q[e] <= picked.push.depth;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (SpecEntries != (1 << RasSpecIdxW) || CommitEntries != (1 << RasIdxW)) begin : gen_size_check
    $error("bkw_ras: both stack sizes must be powers of two");
  end

  a_known_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {state_q, oldest_q, repair_i.valid, upd_i.valid, train_i}
  ));

  a_repair_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repair_i.valid |-> !(repair_i.op.call && repair_i.op.ret));

  a_upd_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_i.valid |-> !(upd_i.op.call && upd_i.op.ret));

  // Only S0 can update in a repair cycle, and it builds on the repaired state
  a_repair_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repair_i.valid && upd_i.valid |-> upd_i.base.ras == current);

  a_upd_src_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_i.valid |-> $onehot(upd_src_i));

  // The source picks the base that the pipeline sends with the update
  a_upd_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_i.valid |-> upd_base == upd_i.base.ras);

  a_repair_from_s0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repair_i.valid && upd_i.valid |-> upd_src_i.s0);

  // The entry pushed by the repair is live and at the repaired depth
  a_bypass_usable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_i.valid && repair_push |-> s0_usable);

  // A push that reached oldest would empty the live range and reuse the entry
  // of the oldest live push.
  a_repair_push_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repair_push |-> repair_next.wr != oldest_q);

  a_upd_push_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_push |-> upd_next.wr != oldest_q);

  // Training frees only entries pushed on the path of the registered state
  a_oldest_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    train_i |-> spec_idx_t'(oldest_d - oldest_q) <= spec_idx_t'(state_q.wr - oldest_q));

  a_known_train :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_i |-> !$isunknown(
      {train_o.oldest, train_o.write}
  ));

  // REPAIR AND UPDATE
  // The repaired state is the checkpoint with the repair's own operation applied
  a_repair_restores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repair_i.valid |-> spec_o.wr == repair_base.wr + spec_idx_t'(repair_i.op.call) &&
    spec_o.depth == repair_base.depth + spec_idx_t'(repair_i.op.call) -
                    spec_idx_t'(repair_i.op.ret) &&
    spec_o.top == (repair_i.op.call ? repair_base.wr :
                   (repair_i.op.ret && repair_usable) ? repair_link : repair_base.top));

  a_repair_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && repair_i.valid && !upd_i.valid |=> state_q == $past(spec_o));

  a_update_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && upd_i.valid |=>
    state_q.wr == $past(upd_i.base.ras.wr + spec_idx_t'(upd_i.op.call)) &&
    state_q.depth == $past(upd_i.base.ras.depth + spec_idx_t'(upd_i.op.call) -
                           spec_idx_t'(upd_i.op.ret)));

  // LIVE READS
  // Every entry read is one pushed since reset and not yet freed by training
  logic [SpecEntries-1:0] pushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
    end else begin
      for (int unsigned e = 0; e < SpecEntries; e++) begin
        if (spec_idx_t'(spec_idx_t'(e) - oldest_q) < spec_idx_t'(oldest_d - oldest_q)) begin
          pushed_q[e] <= 1'b0;
        end
        if ((repair_push && (repair_base.wr == spec_idx_t'(e))) ||
            (upd_push && picked.push_entry[e])) begin
          pushed_q[e] <= 1'b1;
        end
      end
    end
  end

  a_s0_read_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !repair_i.valid && held_usable |-> pushed_q[state_q.top]);

  a_repair_read_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repair_i.valid && !repair_i.op.call && repaired_usable |-> pushed_q[repair_next.top]);

  // S1 also reads in a cycle that squashes its block, with a snapshot that may lie outside
  // the live range. Such reads are dropped, so only snapshots inside the range are checked.
  a_s1_read_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snap_usable &&
    spec_idx_t'(s1_snap_i.wr - oldest_q) <= spec_idx_t'(state_q.wr - oldest_q) |->
    pushed_q[s1_snap_i.top]);

  // COMMITTED ARRAY
  // Trained calls and returns give the depth of the committed path, which every trained
  // checkpoint must carry.
  spec_idx_t trained_depth_q;
  logic      final_ret;

  assign final_ret = final_branch.found && (final_branch.br_type == BR_RET);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trained_depth_q <= '0;
    end else if (train_i) begin
      trained_depth_q <= trained_depth_q + spec_idx_t'(final_call) - spec_idx_t'(final_ret);
    end
  end

  a_trained_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    train_i |-> entry_i.ckpt.ras.depth == trained_depth_q);

  a_trained_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    train_i |-> entry_i.ckpt.ras.wr == oldest_q);

  a_commit_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && train_o.write |=>
    commit_q[$past(train_o.idx)] == $past(train_o.addr[VaW-1:HalfW]));
`endif

endmodule
