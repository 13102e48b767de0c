// Formal harness of the return stack, its repairs and its training, against a list of held blocks.
module bkw_ras_formal
  import bkw_pkg::BKW_CFG, bkw_pkg::VaW, bkw_pkg::HalfW, bkw_pkg::RasIdxW, bkw_pkg::RasSpecIdxW,
      bkw_pkg::vaddr_t, bkw_pkg::bkw_ras_ckpt_t, bkw_pkg::bkw_ftq_entry_t,
      bkw_pkg::bkw_final_branch_t, bkw_pkg::bkw_ras_train_t, bkw_pkg::bkw_hist_upd_t,
      bkw_pkg::bkw_upd_src_t, bkw_pkg::BR_CALL, bkw_pkg::BR_RET, bkw_pkg::BR_INDCALL;
  import bkw_ref_rules_pkg::*;
#(
    parameter int unsigned Blocks = 4  // blocks held from the oldest untrained one
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           step_i,       // S0 predicts a new block
    input logic           step_call_i,
    input logic           step_ret_i,
    input vaddr_t         step_addr_i,
    input logic     [1:0] redo_i,       // none, S1, S2 or back end
    input logic     [2:0] redo_pos_i,
    input logic           redo_call_i,
    input logic           redo_ret_i,
    input vaddr_t         redo_addr_i,
    input logic     [2:0] snap_pos_i,   // block whose checkpoint S1 reads
    input logic           commit_i,
    input logic           train_i,
    input bkw_ftq_entry_t entry_i
);

  localparam int unsigned CommitEntries = BKW_CFG.ras_entries;
  localparam int unsigned AddrW = VaW - HalfW;

  localparam logic [1:0] RedoNone = 2'd0;
  localparam logic [1:0] RedoS1 = 2'd1;
  localparam logic [1:0] RedoS2 = 2'd2;
  localparam logic [1:0] RedoBack = 2'd3;

  typedef logic [RasSpecIdxW-1:0] spec_idx_t;
  typedef logic [RasIdxW-1:0] commit_idx_t;
  typedef logic [AddrW-1:0] ret_addr_t;
  typedef logic [2:0] pos_t;
  typedef logic [3:0] count_t;

  // Held block with its checkpoint, operation, pushed address and resulting state
  typedef struct packed {
    bkw_ras_ckpt_t ckpt;
    bkw_ras_ckpt_t after;
    logic          call;
    logic          ret;
    ret_addr_t     addr;
  } block_t;

  typedef block_t [Blocks-1:0] list_t;

  // Top entry of a state as the held blocks describe it
  typedef struct packed {
    logic      found;
    spec_idx_t link;
    ret_addr_t addr;
  } top_t;

  // REFERENCE RULES
  // The top is live when a held block before the state pushed it at the state's depth
  function automatic top_t find_top(list_t list, count_t held, bkw_ras_ckpt_t state);
    top_t result;
    result = '0;
    for (int b = 0; b < Blocks; b++) begin
      if ((count_t'(b) < held) && list[b].call && (list[b].ckpt.wr == state.top) &&
          (list[b].ckpt.depth + spec_idx_t'(1) == state.depth)) begin
        result.found = 1'b1;
        result.link  = list[b].ckpt.top;
        result.addr  = list[b].addr;
      end
    end
    return result;
  endfunction

  function automatic count_t pushes(list_t list, count_t held);
    count_t result;
    result = '0;
    for (int b = 0; b < Blocks; b++) begin
      if ((count_t'(b) < held) && list[b].call) begin
        result = result + count_t'(1);
      end
    end
    return result;
  endfunction

  function automatic bkw_ras_ckpt_t next_state(bkw_ras_ckpt_t state, logic call, logic ret,
                                               top_t top);
    bkw_ras_ckpt_t result;
    result = state;
    if (call) begin
      result.top   = state.wr;
      result.wr    = state.wr + spec_idx_t'(1);
      result.depth = state.depth + spec_idx_t'(1);
    end else if (ret) begin
      result.top   = top.found ? top.link : state.top;
      result.depth = state.depth - spec_idx_t'(1);
    end
    return result;
  endfunction

  function automatic block_t make_block(bkw_ras_ckpt_t ckpt, logic call, logic ret, vaddr_t addr,
                                        top_t top);
    block_t result;
    result.ckpt = ckpt;
    result.after = next_state(ckpt, call, ret, top);
    result.call = call;
    result.ret  = ret;
    result.addr = addr[VaW-1:HalfW];
    return result;
  endfunction

  // START IN RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // REFERENCE STATE
  list_t                                  list_q;
  count_t                                 held_q;  // blocks in the list
  count_t                                 committed_q;  // leading blocks that are committed
  bkw_ras_ckpt_t                          state_q;  // state after the last block
  ret_addr_t     [CommitEntries-1:0]      commit_q;
  spec_idx_t                              depth_q;  // trained calls minus returns
  spec_idx_t                              oldest_q;

  // CYCLE STEPS
  // The redone block keeps its checkpoint, and every block after it is squashed. A back-end
  // repair lets S0 step in the same cycle on the repaired state.
  pos_t          redo_pos;
  logic          redo;
  logic          redo_back;
  block_t        redo_block;
  list_t         mid_list;
  count_t        mid_held;
  bkw_ras_ckpt_t mid_state;
  top_t          mid_top;
  logic          step;
  block_t        step_block;
  list_t         new_list;
  count_t        new_held;
  bkw_ras_ckpt_t new_state;
  logic          train;

  assign redo_pos = redo_pos_i;
  assign redo = rst_ni && (redo_i != RedoNone);
  assign redo_back = redo && (redo_i == RedoBack);
  assign step = rst_ni && step_i;
  assign train = rst_ni && train_i;

  always_comb begin
    redo_block = '0;
    for (int b = 0; b < Blocks; b++) begin
      if (pos_t'(b) == redo_pos) begin
        redo_block = make_block(
            list_q[b].ckpt,
            redo_call_i,
            redo_ret_i,
            redo_addr_i,
            find_top(
                list_q, count_t'(b), list_q[b].ckpt
            )
        );
      end
    end

    mid_list = list_q;
    mid_held = held_q;
    mid_state = state_q;
    if (redo) begin
      for (int b = 0; b < Blocks; b++) begin
        if (pos_t'(b) == redo_pos) begin
          mid_list[b] = redo_block;
        end
      end
      mid_held = count_t'(redo_pos) + count_t'(1);
      mid_state = redo_block.after;
    end

    mid_top = find_top(mid_list, mid_held, mid_state);
    step_block = make_block(mid_state, step_call_i, step_ret_i, step_addr_i, mid_top);
    new_list = mid_list;
    new_held = mid_held;
    new_state = mid_state;
    if (step) begin
      for (int b = 0; b < Blocks; b++) begin
        if (count_t'(b) == mid_held) begin
          new_list[b] = step_block;
        end
      end
      new_held = mid_held + count_t'(1);
      new_state = step_block.after;
    end
  end

  // DESIGN
  bkw_hist_upd_t    repair;
  bkw_hist_upd_t    upd;
  bkw_upd_src_t     upd_src;
  bkw_ras_ckpt_t    spec;
  vaddr_t           s0_addr;
  bkw_ras_ckpt_t    s1_snap;
  vaddr_t           s1_addr;
  bkw_ras_ckpt_t    s2_snap;
  bkw_ras_train_t   train_out;
  count_t           snap_before;

  always_comb begin
    repair = '0;
    repair.valid = redo_back;
    repair.base.ras = redo_block.ckpt;
    repair.op.call = redo_call_i;
    repair.op.ret = redo_ret_i;
    repair.op.ret_addr = redo_addr_i;

    upd = '0;
    upd_src = '0;
    if (redo && !redo_back) begin
      upd.valid = 1'b1;
      upd.base.ras = redo_block.ckpt;
      upd.op.call = redo_call_i;
      upd.op.ret = redo_ret_i;
      upd.op.ret_addr = redo_addr_i;
      upd_src.s1 = redo_i == RedoS1;
      upd_src.s2 = redo_i == RedoS2;
    end else if (step) begin
      upd.valid = 1'b1;
      upd.base.ras = mid_state;
      upd.op.call = step_call_i;
      upd.op.ret = step_ret_i;
      upd.op.ret_addr = step_addr_i;
      upd_src.s0 = 1'b1;
    end

    // S1 reads the checkpoint of a held block, or the current state past the last one
    s1_snap = state_q;
    snap_before = held_q;
    for (int b = 0; b < Blocks; b++) begin
      if ((pos_t'(b) == snap_pos_i) && (count_t'(b) < held_q)) begin
        s1_snap = list_q[b].ckpt;
        snap_before = count_t'(b);
      end
    end
    s2_snap = s1_snap;
    if (redo && (redo_i == RedoS1)) begin
      s1_snap = redo_block.ckpt;
      snap_before = count_t'(redo_pos);
    end
    if (redo && (redo_i == RedoS2)) begin
      s2_snap = redo_block.ckpt;
    end
  end

  bkw_ras u_ras (
      .clk_i    (clk_i),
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
      .entry_i  (entry_i),
      .train_o  (train_out)
  );

  // PIPELINE AND BACK-END OBLIGATIONS
  // Redos name an uncommitted held block, S1 and S2 never redo in a cycle in which S0 steps,
  // every operation is a call, a return or neither, and at most Blocks blocks are held.
  // Training takes the oldest committed block, and its entry ends in a taken call or return
  // exactly when the block pushed or popped.
  bkw_final_branch_t final_branch;
  logic              final_call;
  logic              final_ret;

  assign final_branch = find_final_branch(entry_i.block, entry_i.outcome);
  assign final_call = final_branch.found &&
      ((final_branch.br_type == BR_CALL) || (final_branch.br_type == BR_INDCALL));
  assign final_ret = final_branch.found && (final_branch.br_type == BR_RET);

  always_comb begin
    if (rst_ni) begin
      assume (!(step_call_i && step_ret_i));
      assume (!(redo_call_i && redo_ret_i));
      if (redo) begin
        assume (count_t'(redo_pos) >= committed_q);
        assume (count_t'(redo_pos) < held_q);
        assume (redo_back || !step_i);
      end
      if (step) begin
        assume (mid_held < count_t'(Blocks));
      end
      if (train) begin
        assume (committed_q != '0);
        assume (entry_i.ckpt.ras == list_q[0].ckpt);
        assume (final_call == list_q[0].call);
        assume (final_ret == list_q[0].ret);
      end
      if (commit_i) begin
        assume (committed_q < held_q);
      end
    end
  end

  // REFERENCE UPDATE
  // Training removes the oldest block after this cycle's steps
  list_t  train_list;
  count_t train_held;

  always_comb begin
    train_list = new_list;
    train_held = new_held;
    if (train) begin
      for (int b = 0; b < Blocks - 1; b++) begin
        train_list[b] = new_list[b+1];
      end
      train_list[Blocks-1] = '0;
      train_held = new_held - count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
      held_q <= '0;
      committed_q <= '0;
      state_q <= '0;
      commit_q <= '0;
      depth_q <= '0;
      oldest_q <= '0;
    end else begin
      list_q <= train_list;
      held_q <= train_held;
      committed_q <= committed_q + count_t'(commit_i) - count_t'(train);
      state_q <= new_state;
      if (train) begin
        if (list_q[0].call) begin
          commit_q[commit_idx_t'(depth_q+spec_idx_t'(1))] <= train_out.addr[VaW-1:HalfW];
          depth_q <= depth_q + spec_idx_t'(1);
        end else if (list_q[0].ret) begin
          depth_q <= depth_q - spec_idx_t'(1);
        end
        oldest_q <= list_q[0].ckpt.wr + spec_idx_t'(list_q[0].call);
      end
    end
  end

  // PROPERTIES
  top_t s0_top;
  top_t s1_top;
  vaddr_t s0_expected;
  vaddr_t s1_expected;

  // S0 reads the repaired state in a back-end repair cycle and the registered one otherwise
  bkw_ras_ckpt_t s0_state;

  assign s0_state = redo_back ? mid_state : state_q;
  assign s0_top = redo_back ? mid_top : find_top(list_q, held_q, state_q);
  assign s1_top = find_top(list_q, snap_before, s1_snap);
  assign s0_expected = {
    s0_top.found ? s0_top.addr : commit_q[commit_idx_t'(s0_state.depth)], 1'b0
  };
  assign s1_expected = {
    s1_top.found ? s1_top.addr : commit_q[commit_idx_t'(s1_snap.depth)], 1'b0
  };

  always_comb begin
    if (rst_ni) begin
      // Registered and repaired state
      assert (u_ras.state_q == state_q);
      assert (spec == s0_state);

      // Speculative entries are read only while live, and return addresses follow the path
      assert ((redo_back ? (u_ras.repaired_usable || redo_call_i) : u_ras.held_usable) ==
              s0_top.found);
      assert (u_ras.snap_usable == s1_top.found);
      assert (s0_addr == s0_expected);
      assert (s1_addr == s1_expected);

      // Committed array and training
      assert (u_ras.commit_q == commit_q);
      assert (u_ras.oldest_q == oldest_q);
      assert (!train || (train_out.write == list_q[0].call));
      assert (!train || !list_q[0].call ||
              (train_out.idx == commit_idx_t'(depth_q + spec_idx_t'(1))));
    end
  end

  // INDUCTION HELPERS
  // The held blocks form one path from oldest, and every pushing block's entry holds its push
  always_comb begin
    if (rst_ni) begin
      assert (held_q <= count_t'(Blocks));
      assert (committed_q <= held_q);
      if (held_q == '0) begin
        assert (state_q.depth == depth_q);
      end else begin
        assert (list_q[0].ckpt.depth == depth_q);
      end
      assert (state_q.wr == oldest_q + spec_idx_t'(pushes(list_q, held_q)));
      for (int b = 0; b < Blocks; b++) begin
        if (count_t'(b) < held_q) begin
          assert (list_q[b].ckpt.wr == oldest_q + spec_idx_t'(pushes(list_q, count_t'(b))));
        end
      end
      for (int b = 0; b < Blocks; b++) begin
        if (count_t'(b) < held_q) begin
          assert (!(list_q[b].call && list_q[b].ret));
          assert (list_q[b].after.wr == list_q[b].ckpt.wr + spec_idx_t'(list_q[b].call));
          assert (list_q[b].after.depth ==
                  list_q[b].ckpt.depth + spec_idx_t'(list_q[b].call) - spec_idx_t'(list_q[b].ret));
          assert (!list_q[b].call || (list_q[b].after.top == list_q[b].ckpt.wr));
          assert (list_q[b].call || list_q[b].ret || (list_q[b].after.top == list_q[b].ckpt.top));
          if (count_t'(b + 1) == held_q) begin
            assert (state_q == list_q[b].after);
          end else if (b + 1 < Blocks) begin
            assert (list_q[b+1].ckpt == list_q[b].after);
          end
          if (list_q[b].call) begin
            assert (u_ras.stack_addr_q[list_q[b].ckpt.wr] == list_q[b].addr);
            assert (u_ras.stack_link_q[list_q[b].ckpt.wr] == list_q[b].ckpt.top);
            assert (u_ras.stack_depth_q[list_q[b].ckpt.wr] ==
                    list_q[b].ckpt.depth + spec_idx_t'(1));
          end
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni) begin
      cover (redo_back && step && redo_call_i && step_ret_i);
      cover (train && list_q[0].call);
      cover (u_ras.held_usable && (held_q == count_t'(Blocks)));
      cover (redo_back && s0_top.found && !redo_call_i && (redo_pos == pos_t'(2)));
      cover (!s0_top.found && (commit_q[commit_idx_t'(s0_state.depth)] != '0));
      cover ((redo_i == RedoS2) && s1_top.found);
    end
  end

endmodule
