// Fetch target queue with resolve, commit, redirect and training read-out.
module bkw_ftq
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    // The entry always goes to the allocate pointer, so wr_i.idx is unused.
    // verilator lint_off UNUSEDSIGNAL
    input bkw_ftq_wr_t wr_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic alloc_ready_o,
    output ftq_idx_t alloc_idx_o,
    output logic fetch_valid_o,
    input logic fetch_ready_i,
    output bkw_fetch_t fetch_o,
    input logic [1:0] resolve_valid_i,
    input bkw_resolve_t [1:0] resolve_i,
    input logic [1:0] commit_valid_i,
    input bkw_commit_t [1:0] commit_i,
    output bkw_redirect_t redirect_o,
    output bkw_hist_upd_t repair_o,  // history repair, a cycle after redirect_o
    output logic trig_o,  // L2 trigger, a cycle after redirect_o
    output logic train_valid_o,
    output bkw_ftq_entry_t train_entry_o,
    input logic train_ready_i,
    input bkw_btb_wr_t btb_wr_i,  // table writes as they land
    input bkw_bim_wr_t bim_wr_i,
    input bkw_tage_wr_t [Cfg.tage_tables-1:0] tage_wr_i,
    input bkw_sweep_t sweep_i,
    input logic s0_fire_i,  // a block enters S1
    input logic s1_fire_i,  // the S1 block enters S2
    input bkw_rd_req_t s1_blk_i,
    input bkw_slot_t [1:0] s1_slot_i,
    output ftq_ptr_t commit_ptr_o,
    output ftq_ptr_t train_ptr_o,
    output ftq_ptr_t alloc_ptr_o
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
    return ftq_ptr_dist(a, b, Depth);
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
  // The allocate, issue and stage pointers have one-hot copies that drive the
  // entry write enables and the fetch and training read multiplexers straight
  // from flops.
  ftq_ptr_t alloc_q;
  ftq_ptr_t issue_q;
  ftq_ptr_t commit_q;
  ftq_ptr_t train_q;
  ftq_ptr_t stage_q;  // next entry to stage for training
  ftq_onehot_t alloc_onehot_q;
  ftq_onehot_t issue_onehot_q;
  ftq_onehot_t stage_onehot_q;
  logic stage_valid_q;
  bkw_ftq_entry_t stage_entry_q;
  bkw_ftq_entry_t entries[Depth];  // as resolves of the last cycle leave them
  logic [1:0] backward[Depth];  // slot valid and target below the slot

  ftq_idx_t commit_idx;
  ftq_count_t live_count;
  ftq_count_t issue_count;
  ftq_onehot_t commit_onehot;
  ftq_onehot_t live;
  ftq_onehot_t issued;  // live and handed to the fetch unit

  assign commit_idx  = ptr_idx(commit_q);
  assign live_count  = ptr_dist(alloc_q, commit_q);
  assign issue_count = ptr_dist(issue_q, commit_q);

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      ftq_count_t pos;
      if (ftq_idx_t'(e) >= commit_idx) begin
        pos = ftq_count_t'(e) - ftq_count_t'(commit_idx);
      end else begin
        pos = ftq_count_t'(e + Depth) - ftq_count_t'(commit_idx);
      end
      commit_onehot[e] = ftq_idx_t'(e) == commit_idx;
      live[e] = pos < live_count;
      issued[e] = pos < issue_count;
    end
  end

  // ALLOCATION
  logic redirect_valid;
  logic alloc_we;
  logic [1:0] wr_backward;

  // Full when both pointers name one entry from different laps
  assign alloc_ready_o = (alloc_q ^ train_q) != {1'b1, {FtqIdxW{1'b0}}};
  assign alloc_idx_o = ptr_idx(alloc_q);
  assign alloc_ptr_o = alloc_q;
  assign commit_ptr_o = commit_q;
  assign train_ptr_o = train_q;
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

  // One bit of a per-entry vector picked by a binary multiplexer tree on the
  // index, which keeps these decisions off the heavily loaded decoded lines
  // that drive the entry read multiplexers. Indices past the last entry read 0.
  function automatic logic index_select(ftq_onehot_t vector, ftq_idx_t idx);
    logic [(1 << FtqIdxW)-1:0] padded;
    padded = '0;
    padded[Depth-1:0] = vector;
    return padded[idx];
  endfunction

  // RESOLVE LOOKUP
  // Every entry lists, from flops, the offsets at which a mispredict or a
  // plain resolve would apply. Each port decodes its offset to one-hot lines,
  // picks its entry's bit with a multiplexer tree on the index, and so needs
  // neither a compare on the resolve path nor the heavily loaded decoded index
  // lines. The entry, checkpoint included, is read through a 48-to-1
  // multiplexer per port, in parallel with the age compare.
  typedef logic [(1 << OffW)-1:0] off_mask_t;

  off_mask_t [Depth-1:0] mispredict_at;
  off_mask_t [Depth-1:0] plain_at;

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      for (int unsigned o = 0; o < (1 << OffW); o++) begin
        logic within_end;
        logic at_end;
        logic at_slot;
        within_end = off_t'(o) <= entries[e].block.end_off;
        at_end = off_t'(o) == entries[e].block.end_off;
        at_slot = 1'b0;
        for (int unsigned i = 0; i < 2; i++) begin
          at_slot |= entries[e].block.slot[i].valid && (entries[e].block.slot[i].off == off_t'(o));
        end
        mispredict_at[e][o] = live[e] && within_end && !(entries[e].outcome.truncated && at_end);
        plain_at[e][o] = live[e] && within_end && !(entries[e].outcome.trap && at_end) && at_slot;
      end
    end
  end

  ftq_onehot_t [1:0] resolve_hit;
  off_mask_t [1:0] resolve_off;
  ftq_onehot_t [1:0] mispredict_ok;
  ftq_onehot_t [1:0] plain_ok;
  bkw_block_t [1:0] resolve_block;
  bkw_spec_t [1:0] resolve_ckpt;
  bkw_leave_t [1:0] resolve_leave;
  logic [1:0][1:0] resolve_backward;
  logic [1:0][1:0] resolve_oh_j;
  logic [1:0][1:0] slot_hit;
  logic [1:0] resolve_mispredict;
  logic [1:0] resolve_plain;
  bkw_spec_op_t [1:0] resolve_op;

  // BACKWARD TARGET
  // The target is compared with the window of every entry in parallel and the
  // index picks the result, which keeps the entry multiplexer out of the compare.
  typedef logic [VaW-WinLsb-1:0] window_t;
  typedef logic [(1 << FtqIdxW)-1:0] idx_map_t;  // one bit per index value

  // Window order as a balanced tree of {below, same} pairs, because synthesis
  // builds a plain less-than as a ripple chain.
  function automatic logic [1:0] window_order(window_t a, window_t b);
    window_t below;
    window_t same;
    below = ~a & b;
    same = ~(a ^ b);
    for (int unsigned span = 1; span < $bits(window_t); span *= 2) begin
      for (int unsigned i = 0; i + span < $bits(window_t); i += 2 * span) begin
        below[i] = below[i+span] || (same[i+span] && below[i]);
        same[i]  = same[i+span] && same[i];
      end
    end
    return {below[0], same[0]};
  endfunction

  ftq_onehot_t [1:0] window_below;  // target window below the entry's window
  idx_map_t [1:0] window_same;
  logic [1:0] backward_target;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      window_t target_window;
      target_window = resolve_i[p].target[VaW-1:WinLsb];

      // An index past the last entry reads a zero start_pc, as the entry multiplexer does
      window_same[p] = {(1 << FtqIdxW){target_window == '0}};
      for (int unsigned e = 0; e < Depth; e++) begin
        {window_below[p][e], window_same[p][e]} =
            window_order(target_window, entries[e].block.start_pc[VaW-1:WinLsb]);
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      bkw_resolve_t resolve;
      logic before_clear;
      logic match_clear;
      vaddr_t br_pc;
      logic taken;

      resolve = resolve_i[p];
      resolve_off[p] = off_mask_t'(1) << resolve.off;
      for (int unsigned e = 0; e < Depth; e++) begin
        resolve_hit[p][e] = resolve.ftq_idx == ftq_idx_t'(e);
        mispredict_ok[p][e] = (mispredict_at[e] & resolve_off[p]) != '0;
        plain_ok[p][e] = (plain_at[e] & resolve_off[p]) != '0;
      end

      // target < slot_pc(start_pc, off), with the window part picked per entry
      backward_target[p] = index_select(window_below[p], resolve.ftq_idx) ||
          (window_same[p][resolve.ftq_idx] && (resolve.target[WinLsb-1:0] < {resolve.off, 1'b0}));

      resolve_mispredict[p] = resolve_valid_i[p] && resolve.mispredict &&
          index_select(mispredict_ok[p], resolve.ftq_idx);
      resolve_plain[p] = resolve_valid_i[p] && !resolve.mispredict &&
          index_select(plain_ok[p], resolve.ftq_idx);

      resolve_block[p] = '0;
      resolve_ckpt[p] = '0;
      resolve_leave[p] = '0;
      resolve_backward[p] = '0;
      resolve_oh_j[p] = '0;
      for (int unsigned e = 0; e < Depth; e++) begin
        if (resolve_hit[p][e]) begin
          resolve_block[p] |= entries[e].block;
          resolve_ckpt[p] |= entries[e].ckpt;
          resolve_leave[p] |= entries[e].leave;
          resolve_backward[p] |= backward[e];
          resolve_oh_j[p] |= {entries[e].meta.sc.slot[1].oh_j, entries[e].meta.sc.slot[0].oh_j};
        end
      end

      // A slot of another type is an aliased BTB entry, so the resolve is recorded as a
      // branch the BTB did not know and training takes the resolved type
      for (int unsigned i = 0; i < 2; i++) begin
        slot_hit[p][i] = resolve_block[p].slot[i].valid &&
            (resolve_block[p].slot[i].off == resolve.off) &&
            (resolve_block[p].slot[i].br_type == resolve.br_type);
      end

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

      resolve_op[p] = '0;
      resolve_op[p].valid = 1'b1;
      resolve_op[p].taken = taken;
      resolve_op[p].br_pc = br_pc;
      resolve_op[p].target = resolve.target;
      resolve_op[p].call = taken && is_call(resolve.br_type);
      resolve_op[p].ret = taken && (resolve.br_type == BR_RET);
      resolve_op[p].ret_addr = after_insn(br_pc, resolve.rvc);
      resolve_op[p].imli_clear = before_clear || match_clear;
      resolve_op[p].imli_inc = taken && (resolve.br_type == BR_COND) && backward_target[p];

      // j-1 vector writes of the conditional slots up to the resolved instruction
      for (int unsigned i = 0; i < 2; i++) begin
        off_t off;
        off = resolve_block[p].slot[i].off;
        resolve_op[p].vec_en[i] = resolve_block[p].slot[i].valid &&
            (resolve_block[p].slot[i].br_type == BR_COND) &&
            ((off < resolve.off) || (off == resolve.off && resolve.br_type == BR_COND));
        resolve_op[p].vec_idx[i] = imli_vec_index(resolve_block[p].start_pc, off[OffW-1:1]);
        resolve_op[p].vec_bit[i] = resolve_oh_j[p][i];
      end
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
  logic [1:0] plain_record;

  assign win[1] = resolve_mispredict[1] && (!resolve_mispredict[0] || port1_older);
  assign win[0] = resolve_mispredict[0] && !win[1];
  assign redirect_valid = resolve_mispredict != 2'b00;
  assign win_resolve = win[1] ? resolve_i[1] : resolve_i[0];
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

  // L2 TRIGGER
  // A taken branch that no slot of its block knew. Each port registers its own
  // flag from the slot match that the outcome record already uses, and the
  // registered winner of the repair picks one, so the trigger adds nothing to
  // the resolve path.
  logic [1:0] trig_port;
  logic [1:0] trig_port_q;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      trig_port[p] = resolve_i[p].taken && (resolve_i[p].br_type != BR_NONE) &&
          (slot_hit[p] == 2'b00);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_port_q <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (resolve_valid_i[p]) begin
          trig_port_q[p] <= trig_port[p];
        end
      end
    end
  end

  assign trig_o = repair_valid_q && trig_port_q[repair_port_q];

  // DEFERRED ENTRY UPDATE
  // Resolves are written into their entries one cycle late, from registers, so
  // that the winner select drives no entry flop. Until then every reader sees
  // the entries through apply_resolves, which keeps the update invisible at
  // the ports.
  ftq_onehot_t [1:0] update_plain_q;  // entry of each port's plain record
  ftq_onehot_t [1:0] update_truncate_q;  // entry of the winning mispredict
  bkw_resolve_t [1:0] update_q;
  logic [1:0][1:0] update_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_plain_q <= '0;
      update_truncate_q <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        update_plain_q[p] <= plain_record[p] ? resolve_hit[p] : '0;
        update_truncate_q[p] <= win[p] ? resolve_hit[p] : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < 2; p++) begin
      if (resolve_valid_i[p]) begin
        update_q[p] <= resolve_i[p];
        update_slot_q[p] <= slot_hit[p];
      end
    end
  end

  // Plain records first, then the truncation, which is never older
  function automatic bkw_ftq_entry_t apply_resolves(
      bkw_ftq_entry_t entry, logic [1:0] plain, logic [1:0] truncate, bkw_resolve_t [1:0] update,
      logic [1:0][1:0] update_slot);
    bkw_ftq_entry_t result;
    result = entry;
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned i = 0; i < 2; i++) begin
        if (plain[p] && update_slot[p][i]) begin
          result.outcome.slot[i] = '{
              valid: 1'b1,
              taken: update[p].taken,
              target: update[p].target
          };
        end
      end
    end

    for (int unsigned p = 0; p < 2; p++) begin
      if (truncate[p]) begin
        result.block.end_off = update[p].off;
        result.block.taken = update[p].taken && (update[p].br_type != BR_NONE);
        result.block.taken_slot = update_slot[p][1];
        result.block.target = update[p].target;
        result.outcome.truncated = 1'b1;
        result.outcome.trap = update[p].br_type == BR_NONE;
        if (update[p].br_type != BR_NONE) begin
          if (update_slot[p] != 2'b00) begin
            for (int unsigned i = 0; i < 2; i++) begin
              if (update_slot[p][i]) begin
                result.outcome.slot[i] = '{
                    valid: 1'b1,
                    taken: update[p].taken,
                    target: update[p].target
                };
                result.outcome.mispredict[i] = 1'b1;
              end
            end
          end else begin
            result.outcome.extra = '{
                valid: 1'b1,
                off: update[p].off,
                br_type: update[p].br_type,
                rvc: update[p].rvc,
                taken: update[p].taken,
                target: update[p].target
            };
          end
        end
      end
    end
    return result;
  endfunction

  // LANDED TABLE WRITES
  // Saved counters, tags and BTB way state are kept current with every table
  // write. The writes are registered first, and the entry written in the last
  // cycle takes the writes that landed while its block was in S1 and S2. The
  // S2 block is read from wr_i in every cycle, whether or not it is written.
  bkw_btb_wr_t snoop_btb;
  bkw_bim_wr_t snoop_bim;
  bkw_tage_wr_t [Cfg.tage_tables-1:0] snoop_tage;
  // Only the slots and the metadata of the updated entries are taken.
  // verilator lint_off UNUSEDSIGNAL
  bkw_ftq_entry_t fresh_entry;
  // verilator lint_on UNUSEDSIGNAL

  bkw_ftq_snoop #(
      .Cfg(Cfg)
  ) u_snoop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .btb_wr_i     (btb_wr_i),
      .bim_wr_i     (bim_wr_i),
      .tage_wr_i    (tage_wr_i),
      .sweep_i      (sweep_i),
      .s0_fire_i    (s0_fire_i),
      .s1_fire_i    (s1_fire_i),
      .s1_blk_i     (s1_blk_i),
      .s1_slot_i    (s1_slot_i),
      .write_i      (alloc_ready_o),
      .write_entry_i(wr_i.entry),
      .btb_o        (snoop_btb),
      .bim_o        (snoop_bim),
      .tage_o       (snoop_tage),
      .fresh_entry_o(fresh_entry)
  );

  // ENTRY UPDATE
  // Entry data carries no reset because the outcome is cleared on every
  // allocation and nothing reads an entry before it is allocated. Each entry
  // is its own register so that synthesis builds flops and not a memory.
  // The entry at the allocate pointer is not live, so it takes the S2 data in
  // every cycle that the queue has room, and only the pointer waits for the
  // valid bit. That keeps the late back-end redirect off the data enables.
  for (genvar e = 0; e < Depth; e++) begin : gen_entry
    bkw_ftq_entry_t entry_q;
    // verilator lint_off UNUSEDSIGNAL
    bkw_ftq_entry_t patched;
    // verilator lint_on UNUSEDSIGNAL
    bkw_ftq_entry_t entry_d;
    logic [1:0] backward_q;
    logic fresh_q;  // written in the last cycle
    logic write_here;
    logic [1:0] plain_here;
    logic [1:0] truncate_here;

    assign write_here = alloc_ready_o && alloc_onehot_q[e];

    always_comb begin
      for (int unsigned p = 0; p < 2; p++) begin
        plain_here[p] = update_plain_q[p][e];
        truncate_here[p] = update_truncate_q[p][e];
      end
    end

    assign entries[e] = apply_resolves(entry_q, plain_here, truncate_here, update_q, update_slot_q);

    bkw_ftq_patch #(
        .Cfg(Cfg)
    ) u_patch (
        .entry_i(entry_q),
        .btb_i  (snoop_btb),
        .bim_i  (snoop_bim),
        .tage_i (snoop_tage),
        .entry_o(patched)
    );

    always_comb begin
      entry_d = entries[e];
      entry_d.block.slot = fresh_q ? fresh_entry.block.slot : patched.block.slot;
      entry_d.meta = fresh_q ? fresh_entry.meta : patched.meta;
      if (write_here) begin
        entry_d = wr_i.entry;
        entry_d.outcome = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      entry_q <= entry_d;
      if (write_here) begin
        backward_q <= wr_backward;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fresh_q <= 1'b0;
      end else begin
        fresh_q <= write_here;
      end
    end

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
  // pointer lies beyond it, so the winner only selects at the end. The issue
  // pointer lies beyond when the entry after the resolved one has been handed
  // out, which the one-hot masks answer without an adder.
  logic train_fire;
  ftq_ptr_t [1:0] after_ptr;
  ftq_onehot_t [1:0] after_onehot;
  logic [1:0] issue_beyond;
  ftq_onehot_t issued_next;
  ftq_ptr_t alloc_d;
  ftq_ptr_t issue_next;
  ftq_ptr_t issue_d;
  ftq_ptr_t commit_d;
  ftq_ptr_t train_d;
  ftq_onehot_t issue_onehot_next;
  ftq_onehot_t issue_onehot_d;
  ftq_onehot_t alloc_onehot_d;

  assign train_fire = train_valid_o && train_ready_i;
  assign issue_next = fetch_fire ? ptr_inc(issue_q) : issue_q;
  assign issue_onehot_next = fetch_fire ? onehot_inc(issue_onehot_q) : issue_onehot_q;
  assign issued_next = fetch_fire ? (issued | issue_onehot_q) : issued;

  // The entry after the 48th live one is the oldest, which is never beyond.
  ftq_onehot_t beyond_at;  // the entry after this one has been handed out

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      beyond_at[e] = issued_next[(e+1)%Depth] && !commit_onehot[(e+1)%Depth];
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      ftq_idx_t idx;
      idx = resolve_i[p].ftq_idx;
      after_ptr[p] = ptr_inc({ptr_wrap(commit_q) ^ (idx < commit_idx), idx});
      after_onehot[p] = ftq_onehot_t'(1) << ptr_idx(after_ptr[p]);
      issue_beyond[p] = index_select(beyond_at, idx);
    end
  end

  always_comb begin
    alloc_d = alloc_q;
    alloc_onehot_d = alloc_onehot_q;
    issue_d = issue_next;
    issue_onehot_d = issue_onehot_next;
    if (redirect_valid) begin
      alloc_d = win[1] ? after_ptr[1] : after_ptr[0];
      alloc_onehot_d = win[1] ? after_onehot[1] : after_onehot[0];
      if (win[1] ? issue_beyond[1] : issue_beyond[0]) begin
        issue_d = alloc_d;
        issue_onehot_d = alloc_onehot_d;
      end
    end else if (alloc_we) begin
      alloc_d = ptr_inc(alloc_q);
      alloc_onehot_d = onehot_inc(alloc_onehot_q);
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
      alloc_onehot_q <= ftq_onehot_t'(1);
      issue_onehot_q <= ftq_onehot_t'(1);
    end else begin
      alloc_q <= alloc_d;
      issue_q <= issue_d;
      commit_q <= commit_d;
      train_q <= train_d;
      alloc_onehot_q <= alloc_onehot_d;
      issue_onehot_q <= issue_onehot_d;
    end
  end

  // TRAINING STAGE
  // The stage reads an entry only once the registered commit pointer has
  // passed it. Every branch of an entry resolves by its commit cycle and a
  // committed entry changes only by table writes. Those that land after the
  // stage has read the entry are still in the training queue when it trains.
  bkw_ftq_entry_t stage_read;
  bkw_ftq_entry_t stage_patched;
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

  bkw_ftq_patch #(
      .Cfg(Cfg)
  ) u_stage_patch (
      .entry_i(stage_read),
      .btb_i  (snoop_btb),
      .bim_i  (snoop_bim),
      .tage_i (snoop_tage),
      .entry_o(stage_patched)
  );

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
      stage_entry_q <= stage_patched;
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

  a_alloc_onehot :
  assert property (alloc_onehot_q == ftq_onehot_t'(1) << ptr_idx(alloc_q));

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

  // The adder-free beyond test agrees with pointer distances
  for (genvar p = 0; p < 2; p++) begin : gen_port_checks
    a_issue_beyond :
    assert property (resolve_mispredict[p] |-> issue_beyond[p] == (ptr_dist(
        issue_next, commit_q
    ) > ptr_dist(
        after_ptr[p], commit_q
    )));

    // A deferred update lands in an entry that is still held and not reallocated
    a_update_held :
    assert property ((update_plain_q[p] | update_truncate_q[p]) != '0 |-> ptr_dist(
        {ptr_wrap(train_q) ^ (update_q[p].ftq_idx < ptr_idx(train_q)), update_q[p].ftq_idx}, train_q
    ) < occupancy && !(alloc_ready_o && alloc_idx_o == update_q[p].ftq_idx));

    a_update_onehot :
    assert property ($onehot0(update_plain_q[p] | update_truncate_q[p]));
  end

  // Resolve decisions are known for every live entry and offset
  a_offset_masks_known :
  assert property (!$isunknown({mispredict_at, plain_at}));

  // POINTER RULES
  function automatic ftq_count_t commit_position(ftq_idx_t idx);
    return (idx >= commit_idx) ? ftq_count_t'(idx) - ftq_count_t'(commit_idx) :
        ftq_count_t'(idx) + ftq_count_t'(Depth) - ftq_count_t'(commit_idx);
  endfunction

  a_pointers_in_range :
  assert property (ptr_idx(alloc_q) < ftq_idx_t'(Depth) && ptr_idx(issue_q) < ftq_idx_t'(Depth) &&
                   ptr_idx(commit_q) < ftq_idx_t'(Depth) && ptr_idx(train_q) < ftq_idx_t'(Depth));

  // A commit that names neither the oldest entry nor, after port 0, the next one is ignored
  a_commit_ignored :
  assert property (rst_ni && !(commit_valid_i[0] && commit_i[0].ftq_idx == commit_idx) &&
                   !(commit_valid_i[1] && commit_i[1].ftq_idx == commit_idx) |=>
                   $stable(commit_q));

  ftq_count_t winner_position;

  assign winner_position = commit_position(win_resolve.ftq_idx);

  // The trigger follows the redirect of the last cycle only
  a_trig_after_redirect :
  assert property (rst_ni && trig_o |-> $past(redirect_valid));

  a_trig_taken_branch :
  assert property (rst_ni && redirect_valid |=>
                   trig_o == ($past(win_resolve.taken) &&
                              $past(win_resolve.br_type) != BR_NONE &&
                              !$past(win[1] ? slot_hit[1] != 2'b00 : slot_hit[0] != 2'b00)));

  a_redirect_alloc :
  assert property (rst_ni && redirect_valid |=>
                   ptr_dist(alloc_q, $past(commit_q)) == $past(winner_position) + ftq_count_t'(1));

  // Each allocation is trained once, unless a redirect drops it first
  ftq_onehot_t held_q;  // allocated and neither trained nor dropped

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (redirect_valid && live[e] && (commit_position(ftq_idx_t'(e)) > winner_position)) begin
          held_q[e] <= 1'b0;
        end
        if (train_fire && (ptr_idx(train_q) == ftq_idx_t'(e))) begin
          held_q[e] <= 1'b0;
        end
        if (alloc_we && (ptr_idx(alloc_q) == ftq_idx_t'(e))) begin
          held_q[e] <= 1'b1;
        end
      end
    end
  end

  a_alloc_free_entry :
  assert property (alloc_we |-> !index_select(held_q, ptr_idx(alloc_q)));

  a_train_held_entry :
  assert property (train_fire |-> index_select(held_q, ptr_idx(train_q)));
`endif

endmodule
