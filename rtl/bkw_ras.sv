// Return stack with a linked speculative area and a committed array indexed by depth.
module bkw_ras
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type upd_t = bkw_hist_upd_t,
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
    output ckpt_t  spec_o,
    output vaddr_t s0_addr_o,
    input  ckpt_t  s1_snap_i,
    output vaddr_t s1_addr_o,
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

  // STEP 1, UPDATE OF THIS CYCLE
  // Only S0 updates in a repair cycle, and its base is the repaired state, so
  // its top can be the entry that step 0 writes at the end of the cycle.
  ckpt_t upd_base;
  logic upd_bypass;
  spec_idx_t upd_link;
  spec_idx_t upd_top_depth;
  logic upd_usable;
  logic upd_push;
  ckpt_t upd_next;

  assign upd_base = upd_i.base.ras;
  assign upd_bypass = repair_push && (upd_base.top == repair_base.wr);
  assign upd_link = upd_bypass ? repair_base.top : stack_link_q[upd_base.top];
  assign upd_top_depth = upd_bypass ? repair_push_depth : stack_depth_q[upd_base.top];
  assign upd_usable = is_usable(upd_base, oldest_q, upd_top_depth);
  assign upd_push = upd_i.valid && upd_i.op.call;
  assign upd_next = apply_op(upd_base, upd_i.op.call, upd_i.op.ret, upd_usable, upd_link);

  assign state_d = upd_i.valid ? upd_next : current;
  assign spec_o = current;

  // S0 RETURN ADDRESS
  // The registered state and the repaired state are read in parallel and the
  // repair picks one at the end, which keeps the registered path to one read
  // of the flops. After a repair call the address is the pushed one.
  logic   held_usable;
  vaddr_t held_addr;

  assign held_usable = is_usable(state_q, oldest_q, stack_depth_q[state_q.top]);
  assign held_addr = {
    held_usable ? stack_addr_q[state_q.top] : commit_q[commit_idx_t'(state_q.depth)], 1'b0
  };

  logic   repaired_usable;
  vaddr_t repaired_addr;

  assign repaired_usable = is_usable(repair_next, oldest_q, stack_depth_q[repair_next.top]);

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
  logic snap_usable;

  assign snap_usable = is_usable(s1_snap_i, oldest_q, stack_depth_q[s1_snap_i.top]);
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
    if (upd_push) begin
      stack_addr_q[upd_base.wr]  <= upd_i.op.ret_addr[VaW-1:HalfW];
      stack_link_q[upd_base.wr]  <= upd_base.top;
      stack_depth_q[upd_base.wr] <= upd_base.depth + spec_idx_t'(1);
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

  // The entry pushed by the repair is live and at the repaired depth
  a_bypass_usable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_i.valid && upd_bypass |-> upd_usable);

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
`endif

endmodule
