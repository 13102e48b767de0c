// Fetch target queue with resolve, commit, redirect and training read-out.
module bkw_ftq
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // The entry always goes to the allocate pointer, so wr_i.idx is unused.
    // verilator lint_off UNUSEDSIGNAL
    input  bkw_ftq_wr_t          wr_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                 alloc_ready_o,
    output ftq_idx_t             alloc_idx_o,
    output logic                 fetch_valid_o,
    input  logic                 fetch_ready_i,
    output bkw_fetch_t           fetch_o,
    input  logic           [1:0] resolve_valid_i,
    input  bkw_resolve_t   [1:0] resolve_i,
    input  logic           [1:0] commit_valid_i,
    input  bkw_commit_t    [1:0] commit_i,
    output bkw_redirect_t        redirect_o,
    output bkw_hist_upd_t        repair_o,         // history repair, a cycle after redirect_o
    output logic                 train_valid_o,
    output bkw_ftq_entry_t       train_entry_o,
    input  logic                 train_ready_i
);

  // SIZES
  localparam int unsigned Depth = Cfg.ftq_entries;
  localparam ftq_idx_t LastIdx = ftq_idx_t'(Depth - 1);

  typedef logic [FtqIdxW:0] ftq_count_t;  // 0 to Depth
  typedef logic [Depth-1:0] ftq_onehot_t;

  // POINTER ARITHMETIC
  // verilator lint_off UNUSEDSIGNAL
  function automatic ftq_idx_t ptr_idx(ftq_ptr_t ptr);  // drops the wrap bit
    return ftq_idx_t'(ptr);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic ptr_wrap(ftq_ptr_t ptr);
    return ptr[FtqIdxW];
  endfunction

  function automatic ftq_ptr_t ptr_inc(ftq_ptr_t ptr);
    ftq_ptr_t next;
    if (ptr_idx(ptr) == LastIdx) begin
      next = {~ptr_wrap(ptr), {FtqIdxW{1'b0}}};
    end else begin
      next = ptr + 1'b1;
    end
    return next;
  endfunction

  // Entries from b up to but excluding a
  function automatic ftq_count_t ptr_dist(ftq_ptr_t a, ftq_ptr_t b);
    ftq_count_t diff;
    diff = {1'b0, ptr_idx(a)} - {1'b0, ptr_idx(b)};
    if (ptr_wrap(a) != ptr_wrap(b)) begin
      diff = diff + ftq_count_t'(Depth);
    end
    return diff;
  endfunction

  function automatic ftq_onehot_t onehot_inc(ftq_onehot_t onehot);
    return {onehot[Depth-2:0], onehot[Depth-1]};
  endfunction

  // Index a lies nearer the commit index than index b
  function automatic logic idx_before(ftq_idx_t a, ftq_idx_t b, ftq_idx_t base);
    logic a_upper;
    logic b_upper;
    logic earlier;
    a_upper = a >= base;
    b_upper = b >= base;
    if (a_upper == b_upper) begin
      earlier = a < b;
    end else begin
      earlier = a_upper;
    end
    return earlier;
  endfunction

  // STATE
  // The issue and stage pointers have one-hot copies that drive the fetch
  // and training read multiplexers straight from flops.
  ftq_ptr_t alloc_q;
  ftq_ptr_t issue_q;
  ftq_ptr_t commit_q;
  ftq_ptr_t train_q;
  ftq_ptr_t stage_q;  // next entry to stage for training
  ftq_onehot_t issue_onehot_q;
  ftq_onehot_t stage_onehot_q;
  logic stage_valid_q;
  bkw_ftq_entry_t stage_entry_q;
  bkw_ftq_entry_t entries[Depth];
  logic [1:0] backward[Depth];  // slot valid and target below the slot

  ftq_idx_t commit_idx;
  ftq_count_t live_count;
  ftq_onehot_t live;

  assign commit_idx = ptr_idx(commit_q);
  assign live_count = ptr_dist(alloc_q, commit_q);

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      ftq_count_t pos;
      if (ftq_idx_t'(e) >= commit_idx) begin
        pos = ftq_count_t'(e) - ftq_count_t'(commit_idx);
      end else begin
        pos = ftq_count_t'(e + Depth) - ftq_count_t'(commit_idx);
      end
      live[e] = pos < live_count;
    end
  end

  // ALLOCATION
  logic redirect_valid;
  logic alloc_we;
  logic [1:0] wr_backward;

  assign alloc_ready_o = ptr_dist(alloc_q, train_q) != ftq_count_t'(Depth);
  assign alloc_idx_o = ptr_idx(alloc_q);
  assign alloc_we = wr_i.valid && alloc_ready_o && !redirect_valid;

  // Slots are tested for a backward target at allocation, which keeps a
  // 39-bit compare off the resolve path.
  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      wr_backward[i] = wr_i.entry.block.slot[i].valid &&
          (wr_i.entry.block.slot[i].target <
           slot_pc(wr_i.entry.block.start_pc, wr_i.entry.block.slot[i].off));
    end
  end

  // FETCH PORT
  bkw_block_t issue_block;
  logic fetch_fire;

  assign fetch_valid_o = issue_q != alloc_q;
  assign fetch_fire = fetch_valid_o && fetch_ready_i;

  always_comb begin
    issue_block = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (issue_onehot_q[e]) begin
        issue_block |= entries[e].block;
      end
    end
  end

  always_comb begin
    fetch_o.start_pc = issue_block.start_pc;
    fetch_o.end_off  = issue_block.end_off;
    fetch_o.target   = issue_block.target;
    fetch_o.ftq_idx  = ptr_idx(issue_q);
    if (!issue_block.taken) begin
      fetch_o.taken_slot = SLOT_NONE;
    end else if (issue_block.taken_slot) begin
      fetch_o.taken_slot = SLOT_1;
    end else begin
      fetch_o.taken_slot = SLOT_0;
    end
  end

  // RESOLVE LOOKUP
  // Each port decodes its own index and reads its entry, checkpoint included,
  // so the two 48-to-1 multiplexers run in parallel with the age compare.
  ftq_onehot_t [1:0] resolve_hit;
  logic [1:0] resolve_live;
  bkw_block_t [1:0] resolve_block;
  bkw_outcome_t [1:0] resolve_outcome;
  bkw_spec_t [1:0] resolve_ckpt;
  bkw_leave_t [1:0] resolve_leave;
  logic [1:0][1:0] resolve_backward;
  logic [1:0][1:0] slot_hit;
  logic [1:0] resolve_mispredict;
  logic [1:0] resolve_plain;
  bkw_spec_op_t [1:0] resolve_op;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      bkw_resolve_t resolve;
      logic within_end;
      logic at_end;
      logic before_clear;
      logic match_clear;
      vaddr_t br_pc;
      logic taken;

      resolve = resolve_i[p];
      for (int unsigned e = 0; e < Depth; e++) begin
        resolve_hit[p][e] = resolve.ftq_idx == ftq_idx_t'(e);
      end
      resolve_live[p] = resolve_valid_i[p] && ((resolve_hit[p] & live) != '0);

      resolve_block[p] = '0;
      resolve_outcome[p] = '0;
      resolve_ckpt[p] = '0;
      resolve_leave[p] = '0;
      resolve_backward[p] = '0;
      for (int unsigned e = 0; e < Depth; e++) begin
        if (resolve_hit[p][e]) begin
          resolve_block[p] |= entries[e].block;
          resolve_outcome[p] |= entries[e].outcome;
          resolve_ckpt[p] |= entries[e].ckpt;
          resolve_leave[p] |= entries[e].leave;
          resolve_backward[p] |= backward[e];
        end
      end

      // Offset inside the entry
      within_end = resolve.off <= resolve_block[p].end_off;
      at_end = resolve.off == resolve_block[p].end_off;
      for (int unsigned i = 0; i < 2; i++) begin
        slot_hit[p][i] = resolve_block[p].slot[i].valid &&
            (resolve_block[p].slot[i].off == resolve.off);
      end
      resolve_mispredict[p] = resolve_live[p] && resolve.mispredict && within_end &&
          !(resolve_outcome[p].truncated && at_end);
      resolve_plain[p] = resolve_live[p] && !resolve.mispredict && within_end &&
          !(resolve_outcome[p].trap && at_end) && (slot_hit[p] != 2'b00);

      // Repair operation
      br_pc = slot_pc(resolve_block[p].start_pc, resolve.off);
      taken = resolve.taken && (resolve.br_type != BR_NONE);
      before_clear = 1'b0;
      for (int unsigned i = 0; i < 2; i++) begin
        before_clear |= resolve_backward[p][i] && (resolve_block[p].slot[i].br_type == BR_COND) &&
            (resolve_block[p].slot[i].off < resolve.off);
      end
      match_clear = (resolve.br_type == BR_COND) && !resolve.taken &&
          ((slot_hit[p] & resolve_backward[p]) != 2'b00);

      resolve_op[p].valid = 1'b1;
      resolve_op[p].taken = taken;
      resolve_op[p].br_pc = br_pc;
      resolve_op[p].target = resolve.target;
      resolve_op[p].call = taken && ((resolve.br_type == BR_CALL) ||
                                     (resolve.br_type == BR_INDCALL));
      resolve_op[p].ret = taken && (resolve.br_type == BR_RET);
      resolve_op[p].ret_addr = after_insn(br_pc, resolve.rvc);
      resolve_op[p].imli_clear = before_clear || match_clear;
      resolve_op[p].imli_inc = taken && (resolve.br_type == BR_COND) && (resolve.target < br_pc);
    end
  end

  // AGE ORDER
  logic same_idx;
  logic idx1_first;
  logic port1_older;
  logic port0_older;

  assign same_idx = resolve_i[0].ftq_idx == resolve_i[1].ftq_idx;
  assign idx1_first = idx_before(resolve_i[1].ftq_idx, resolve_i[0].ftq_idx, commit_idx);
  assign port1_older = idx1_first || (same_idx && (resolve_i[1].off < resolve_i[0].off));
  assign port0_older = !idx1_first && !(same_idx && (resolve_i[1].off <= resolve_i[0].off));

  // WINNER
  logic [1:0] win;
  // The index and mispredict bits of the winning resolve are not needed again.
  // verilator lint_off UNUSEDSIGNAL
  bkw_resolve_t win_resolve;
  // verilator lint_on UNUSEDSIGNAL
  logic [1:0] win_slot_hit;
  logic [1:0] plain_record;

  assign win[1] = resolve_mispredict[1] && (!resolve_mispredict[0] || port1_older);
  assign win[0] = resolve_mispredict[0] && !win[1];
  assign redirect_valid = resolve_mispredict != 2'b00;
  assign win_resolve = win[1] ? resolve_i[1] : resolve_i[0];
  assign win_slot_hit = win[1] ? slot_hit[1] : slot_hit[0];
  assign plain_record[0] = resolve_plain[0] && (!resolve_mispredict[1] || port0_older);
  assign plain_record[1] = resolve_plain[1] && (!resolve_mispredict[0] || port1_older);

  assign redirect_o.valid = redirect_valid;
  assign redirect_o.target = win_resolve.target;
  assign redirect_o.ckpt = win[1] ? resolve_ckpt[1] : resolve_ckpt[0];
  assign redirect_o.leave = win[1] ? resolve_leave[1] : resolve_leave[0];
  assign redirect_o.op = win[1] ? resolve_op[1] : resolve_op[0];

  // DEFERRED REPAIR
  // Each port registers its own checkpoint, leaving bits and operation, and the
  // registered winner picks one in the next cycle. This keeps the 1,000-bit
  // winner select off the resolve path.
  logic repair_valid_q;
  logic repair_port_q;
  bkw_spec_t [1:0] repair_ckpt_q;
  bkw_leave_t [1:0] repair_leave_q;
  bkw_spec_op_t [1:0] repair_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_valid_q <= 1'b0;
      repair_port_q  <= 1'b0;
    end else begin
      repair_valid_q <= redirect_valid;
      repair_port_q  <= win[1];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < 2; p++) begin
      if (resolve_valid_i[p]) begin
        repair_ckpt_q[p]  <= resolve_ckpt[p];
        repair_leave_q[p] <= resolve_leave[p];
        repair_op_q[p]    <= resolve_op[p];
      end
    end
  end

  assign repair_o.valid = repair_valid_q;
  assign repair_o.base  = repair_ckpt_q[repair_port_q];
  assign repair_o.leave = repair_leave_q[repair_port_q];
  assign repair_o.op    = repair_op_q[repair_port_q];

  // ENTRY UPDATE
  // Entry data carries no reset because the outcome is cleared on every
  // allocation and nothing reads an entry before it is allocated. Each entry
  // is its own register so that synthesis builds flops and not a memory.
  for (genvar e = 0; e < Depth; e++) begin : gen_entry
    bkw_ftq_entry_t entry_q;
    logic [1:0] backward_q;
    logic truncate;

    assign truncate = (win[0] && resolve_hit[0][e]) || (win[1] && resolve_hit[1][e]);

    always_ff @(posedge clk_i) begin
      if (alloc_we && (alloc_idx_o == ftq_idx_t'(e))) begin
        entry_q <= wr_i.entry;
        entry_q.outcome <= '0;
        backward_q <= wr_backward;
      end

      for (int unsigned p = 0; p < 2; p++) begin
        for (int unsigned i = 0; i < 2; i++) begin
          if (plain_record[p] && resolve_hit[p][e] && slot_hit[p][i]) begin
            entry_q.outcome.slot[i] <= '{
                valid: 1'b1,
                taken: resolve_i[p].taken,
                target: resolve_i[p].target
            };
          end
        end
      end

      if (truncate) begin
        entry_q.block.end_off <= win_resolve.off;
        entry_q.block.taken <= redirect_o.op.taken;
        entry_q.block.taken_slot <= win_slot_hit[1];
        entry_q.block.target <= win_resolve.target;
        entry_q.outcome.truncated <= 1'b1;
        entry_q.outcome.trap <= win_resolve.br_type == BR_NONE;
        if (win_resolve.br_type != BR_NONE) begin
          if (win_slot_hit != 2'b00) begin
            for (int unsigned i = 0; i < 2; i++) begin
              if (win_slot_hit[i]) begin
                entry_q.outcome.slot[i] <= '{
                    valid: 1'b1,
                    taken: win_resolve.taken,
                    target: win_resolve.target
                };
                entry_q.outcome.mispredict[i] <= 1'b1;
              end
            end
          end else begin
            entry_q.outcome.extra <= '{
                valid: 1'b1,
                off: win_resolve.off,
                br_type: win_resolve.br_type,
                rvc: win_resolve.rvc,
                taken: win_resolve.taken,
                target: win_resolve.target
            };
          end
        end
      end
    end

    assign entries[e]  = entry_q;
    assign backward[e] = backward_q;
  end

  // COMMIT
  ftq_idx_t commit_next_idx;
  logic [1:0] at_commit;
  logic two_live_after;
  logic commit_first;  // port 0 retires the oldest entry
  logic commit_second;  // port 1 retires the entry after it
  logic commit_single;  // port 1 alone retires the oldest entry

  // A winner at the commit pointer leaves a single live entry.
  assign at_commit[0] = resolve_i[0].ftq_idx == commit_idx;
  assign at_commit[1] = resolve_i[1].ftq_idx == commit_idx;
  assign two_live_after = (live_count >= ftq_count_t'(2)) && ((win & at_commit) == 2'b00);
  assign commit_next_idx = ptr_idx(ptr_inc(commit_q));
  assign commit_first = commit_valid_i[0] && (live_count != '0) &&
      (commit_i[0].ftq_idx == commit_idx);
  assign commit_second = commit_first && commit_valid_i[1] && two_live_after &&
      (commit_i[1].ftq_idx == commit_next_idx);
  assign commit_single = !commit_first && commit_valid_i[1] && (live_count != '0) &&
      (commit_i[1].ftq_idx == commit_idx);

  // POINTER UPDATE
  // Both ports work out the pointer after their entry and whether the issue
  // pointer lies beyond it, so the winner only selects at the end.
  logic train_fire;
  ftq_ptr_t [1:0] after_ptr;
  logic [1:0] issue_beyond;
  ftq_ptr_t alloc_d;
  ftq_ptr_t issue_next;
  ftq_ptr_t issue_d;
  ftq_ptr_t commit_d;
  ftq_ptr_t train_d;
  ftq_onehot_t issue_onehot_next;
  ftq_onehot_t issue_onehot_d;

  assign train_fire = train_valid_o && train_ready_i;
  assign issue_next = fetch_fire ? ptr_inc(issue_q) : issue_q;
  assign issue_onehot_next = fetch_fire ? onehot_inc(issue_onehot_q) : issue_onehot_q;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      ftq_idx_t idx;
      idx = resolve_i[p].ftq_idx;
      after_ptr[p] = ptr_inc({ptr_wrap(commit_q) ^ (idx < commit_idx), idx});
      issue_beyond[p] = ptr_dist(issue_next, commit_q) > ptr_dist(after_ptr[p], commit_q);
    end
  end

  always_comb begin
    alloc_d = alloc_q;
    issue_d = issue_next;
    issue_onehot_d = issue_onehot_next;
    if (redirect_valid) begin
      alloc_d = win[1] ? after_ptr[1] : after_ptr[0];
      if (win[1] ? issue_beyond[1] : issue_beyond[0]) begin
        issue_d = alloc_d;
        issue_onehot_d = onehot_inc(win[1] ? resolve_hit[1] : resolve_hit[0]);
      end
    end else if (alloc_we) begin
      alloc_d = ptr_inc(alloc_q);
    end

    if (commit_second) begin
      commit_d = ptr_inc(ptr_inc(commit_q));
    end else if (commit_first || commit_single) begin
      commit_d = ptr_inc(commit_q);
    end else begin
      commit_d = commit_q;
    end

    train_d = train_fire ? ptr_inc(train_q) : train_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
      issue_q <= '0;
      commit_q <= '0;
      train_q <= '0;
      issue_onehot_q <= ftq_onehot_t'(1);
    end else begin
      alloc_q <= alloc_d;
      issue_q <= issue_d;
      commit_q <= commit_d;
      train_q <= train_d;
      issue_onehot_q <= issue_onehot_d;
    end
  end

  // TRAINING STAGE
  // The stage reads an entry only once the registered commit pointer has
  // passed it. Every branch of an entry resolves by its commit cycle and a
  // committed entry never changes, so the staged copy cannot go stale.
  bkw_ftq_entry_t stage_read;
  logic stage_load;

  assign stage_load = (stage_q != commit_q) && (!stage_valid_q || train_fire);

  always_comb begin
    stage_read = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (stage_onehot_q[e]) begin
        stage_read |= entries[e];
      end
    end
  end

  // The staged entry is reset too because the training rules check their
  // entry input whether or not it is valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      stage_onehot_q <= ftq_onehot_t'(1);
      stage_valid_q <= 1'b0;
      stage_entry_q <= '0;
    end else if (stage_load) begin
      stage_q <= ptr_inc(stage_q);
      stage_onehot_q <= onehot_inc(stage_onehot_q);
      stage_valid_q <= 1'b1;
      stage_entry_q <= stage_read;
    end else if (train_fire) begin
      stage_valid_q <= 1'b0;
    end
  end

  assign train_valid_o = stage_valid_q;
  assign train_entry_o = stage_entry_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  ftq_count_t occupancy;
  ftq_count_t commit_pos;
  ftq_count_t issue_pos;
  ftq_onehot_t outcome_we;
  logic fetch_wait;
  logic train_wait;

  assign occupancy  = ptr_dist(alloc_q, train_q);
  assign commit_pos = ptr_dist(commit_q, train_q);
  assign issue_pos  = ptr_dist(issue_q, train_q);
  assign fetch_wait = fetch_valid_o && !fetch_ready_i;
  assign train_wait = train_valid_o && !train_ready_i;

  always_comb begin
    outcome_we = '0;
    for (int unsigned p = 0; p < 2; p++) begin
      if (plain_record[p] || win[p]) begin
        outcome_we |= resolve_hit[p];
      end
    end
  end

  initial begin
    assert (Depth >= 2 && Depth <= (1 << FtqIdxW))
    else $fatal(1, "ftq_entries must fit ftq_idx_t");
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_occupancy :
  assert property (occupancy <= ftq_count_t'(Depth));

  a_pointer_order :
  assert property (commit_pos <= issue_pos && issue_pos <= occupancy);

  a_issue_onehot :
  assert property (issue_onehot_q == ftq_onehot_t'(1) << ptr_idx(issue_q));

  a_stage_onehot :
  assert property (stage_onehot_q == ftq_onehot_t'(1) << ptr_idx(stage_q));

  a_stage_ahead :
  assert property (stage_q == (stage_valid_q ? ptr_inc(train_q) : train_q));

  a_stage_committed :
  assert property (ptr_dist(stage_q, train_q) <= commit_pos);

  a_alloc_ready :
  assert property (wr_i.valid |-> alloc_ready_o);

  a_fetch_stable :
  assert property (fetch_wait && !redirect_valid |=> fetch_valid_o && $stable(fetch_o));

  a_train_stable :
  assert property (train_wait |=> train_valid_o && $stable(train_entry_o));

  a_train_step :
  assert property (train_fire |=> train_q == ptr_inc($past(train_q)));

  a_train_hold :
  assert property (!train_fire |=> $stable(train_q));

  a_outcome_live :
  assert property ((outcome_we & ~live) == '0);
`endif

endmodule
