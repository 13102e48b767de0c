// Formal harness of the FTQ pointers, commit rule, redirect and training order.
module bkw_ftq_formal
  import bkw_pkg::BKW_CFG, bkw_pkg::FtqIdxW, bkw_pkg::bkw_cfg_t, bkw_pkg::off_t, bkw_pkg::ftq_idx_t,
      bkw_pkg::ftq_ptr_t, bkw_pkg::ghist_ptr_t, bkw_pkg::bkw_fetch_t, bkw_pkg::bkw_resolve_t,
      bkw_pkg::bkw_commit_t, bkw_pkg::bkw_ftq_entry_t, bkw_pkg::bkw_ftq_wr_t,
      bkw_pkg::bkw_redirect_t;
  import bkw_ref_rules_pkg::*;
#(
    parameter int unsigned Depth = 6
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 wr_valid_i,
    input bkw_ftq_entry_t       wr_entry_i,
    input logic                 fetch_ready_i,
    input logic           [1:0] resolve_valid_i,
    input bkw_resolve_t   [1:0] resolve_i,
    input logic           [1:0] commit_valid_i,
    input bkw_commit_t    [1:0] commit_i,
    input logic                 train_ready_i,
    input ftq_idx_t             tracked_i
);

  // SIZES
  function automatic bkw_cfg_t small_cfg();
    bkw_cfg_t cfg;
    cfg = BKW_CFG;
    cfg.ftq_entries = Depth;
    return cfg;
  endfunction

  localparam bkw_cfg_t Cfg = small_cfg();
  localparam int unsigned TagW = 8;

  typedef logic [FtqIdxW:0] count_t;
  typedef logic [TagW-1:0] tag_t;

  // REFERENCE POINTER ARITHMETIC
  // Pointers use the design encoding {lap, index}, but every step is worked
  // out here from the entry count alone.
  function automatic ftq_ptr_t advance(ftq_ptr_t ptr, count_t steps);
    count_t index;
    logic   lap;
    index = count_t'(ptr[FtqIdxW-1:0]) + steps;
    lap   = ptr[FtqIdxW];
    if (index >= count_t'(Depth)) begin
      index = index - count_t'(Depth);
      lap   = !lap;
    end
    return {lap, ftq_idx_t'(index)};
  endfunction

  function automatic count_t distance(ftq_ptr_t to, ftq_ptr_t from);
    count_t span;
    if (to[FtqIdxW] == from[FtqIdxW]) begin
      span = count_t'(to[FtqIdxW-1:0]) - count_t'(from[FtqIdxW-1:0]);
    end else begin
      span = count_t'(to[FtqIdxW-1:0]) + count_t'(Depth) - count_t'(from[FtqIdxW-1:0]);
    end
    return span;
  endfunction

  function automatic count_t position(ftq_idx_t index, ftq_idx_t base);
    count_t span;
    if (index >= base) begin
      span = count_t'(index) - count_t'(base);
    end else begin
      span = count_t'(index) + count_t'(Depth) - count_t'(base);
    end
    return span;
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

  // DESIGN
  bkw_ftq_wr_t    wr;
  logic           alloc_ready;
  ftq_idx_t       alloc_idx;
  logic           fetch_valid;
  bkw_fetch_t     fetch;
  bkw_redirect_t  redirect;
  logic           train_valid;
  bkw_ftq_entry_t train_entry;
  tag_t           alloc_tag_q;
  ftq_ptr_t       ref_alloc_q;

  // Each allocation carries a running tag in the checkpoint pointer, which
  // neither resolves nor training read-out ever change.
  always_comb begin
    wr.valid = wr_valid_i;
    wr.idx = ref_alloc_q[FtqIdxW-1:0];
    wr.entry = wr_entry_i;
    wr.entry.ckpt.ptr = ghist_ptr_t'(alloc_tag_q);
  end

  bkw_ftq #(
      .Cfg(Cfg)
  ) u_ftq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_i           (wr),
      .alloc_ready_o  (alloc_ready),
      .alloc_idx_o    (alloc_idx),
      .fetch_valid_o  (fetch_valid),
      .fetch_ready_i  (fetch_ready_i),
      .fetch_o        (fetch),
      .resolve_valid_i(resolve_valid_i),
      .resolve_i      (resolve_i),
      .commit_valid_i (commit_valid_i),
      .commit_i       (commit_i),
      .redirect_o     (redirect),
      .train_valid_o  (train_valid),
      .train_entry_o  (train_entry),
      .train_ready_i  (train_ready_i),
      .btb_wr_i       ('0),
      .bim_wr_i       ('0),
      .tage_wr_i      ('0),
      .sweep_i        ('0),
      .s0_fire_i      (1'b0),
      .s1_fire_i      (1'b0),
      .s1_blk_i       ('0),
      .s1_slot_i      ('0)
  );

  // REFERENCE POINTERS
  ftq_ptr_t ref_issue_q;
  ftq_ptr_t ref_commit_q;
  ftq_ptr_t ref_train_q;
  ftq_idx_t commit_idx;
  count_t   live_count;
  count_t   received;

  assign commit_idx = ref_commit_q[FtqIdxW-1:0];
  assign live_count = distance(ref_alloc_q, ref_commit_q);
  assign received   = distance(ref_issue_q, ref_commit_q);

  // MISPREDICT WINNER
  // Only the end offset and the truncated flag of the named entry are taken
  // from the design, and the age order is worked out here.
  logic     [1:0] applies;
  count_t   [1:0] resolve_pos;
  logic           redirect_valid;
  count_t         winner_pos;
  ftq_ptr_t       winner_next;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      ftq_idx_t index;
      logic held;
      off_t end_off;
      logic truncated;

      index = resolve_i[p].ftq_idx;
      held = index < ftq_idx_t'(Depth);
      resolve_pos[p] = position(index, commit_idx);
      end_off = '0;
      truncated = 1'b0;
      for (int e = 0; e < Depth; e++) begin
        if (index == ftq_idx_t'(e)) begin
          end_off   = u_ftq.entries[e].block.end_off;
          truncated = u_ftq.entries[e].outcome.truncated;
        end
      end
      applies[p] = resolve_valid_i[p] && resolve_i[p].mispredict && held &&
          (resolve_pos[p] < live_count) && (resolve_i[p].off <= end_off) &&
          !(truncated && (resolve_i[p].off == end_off));
    end
  end

  always_comb begin
    redirect_valid = applies != 2'b00;
    if (applies == 2'b11) begin
      winner_pos = (resolve_pos[1] < resolve_pos[0]) ? resolve_pos[1] : resolve_pos[0];
    end else begin
      winner_pos = applies[1] ? resolve_pos[1] : resolve_pos[0];
    end
    winner_next = advance(ref_commit_q, winner_pos + count_t'(1));
  end

  // COMMIT RULE
  count_t   live_after;
  count_t   commits;
  ftq_ptr_t commit_step;
  ftq_idx_t commit_next_idx;

  assign commit_step = advance(ref_commit_q, count_t'(1));
  assign commit_next_idx = commit_step[FtqIdxW-1:0];

  always_comb begin
    live_after = redirect_valid ? winner_pos + count_t'(1) : live_count;
    commits = '0;
    if (commit_valid_i[0] && (commit_i[0].ftq_idx == commit_idx) && (live_after != '0)) begin
      commits = count_t'(1);
    end
    if (commit_valid_i[1] && (live_after > commits) &&
        (commit_i[1].ftq_idx == ((commits != '0) ? commit_next_idx : commit_idx))) begin
      commits = commits + count_t'(1);
    end
  end

  // PARTNER OBLIGATIONS
  // The back end commits only entries it has received, and S2 writes only
  // while the queue has room.
  logic room;

  assign room = distance(ref_alloc_q, ref_train_q) != count_t'(Depth);

  always_comb begin
    if (rst_ni) begin
      assume (commits <= received);
      assume (!wr_valid_i || room);
    end
  end

  // REFERENCE UPDATE
  logic     alloc_event;
  logic     fetch_fire;
  logic     train_fire;
  ftq_ptr_t issue_after_fetch;

  assign alloc_event = wr_valid_i && room && !redirect_valid;
  assign fetch_fire = fetch_valid && fetch_ready_i;
  assign train_fire = train_valid && train_ready_i;
  assign issue_after_fetch = fetch_fire ? advance(ref_issue_q, count_t'(1)) : ref_issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_alloc_q  <= '0;
      ref_issue_q  <= '0;
      ref_commit_q <= '0;
      ref_train_q  <= '0;
      alloc_tag_q  <= '0;
    end else begin
      if (redirect_valid) begin
        ref_alloc_q <= winner_next;
      end else if (alloc_event) begin
        ref_alloc_q <= advance(ref_alloc_q, count_t'(1));
      end

      if (redirect_valid && (distance(
              issue_after_fetch, ref_commit_q
          ) > winner_pos + count_t'(1))) begin
        ref_issue_q <= winner_next;
      end else begin
        ref_issue_q <= issue_after_fetch;
      end

      ref_commit_q <= advance(ref_commit_q, commits);

      if (train_fire) begin
        ref_train_q <= advance(ref_train_q, count_t'(1));
      end

      if (alloc_event) begin
        alloc_tag_q <= alloc_tag_q + tag_t'(1);
      end
    end
  end

  // TRACKED INDEX
  // The index is an unconstrained constant, so the proof covers every entry.
  ftq_idx_t tracked_q;
  ftq_idx_t tracked_before_q;
  logic     tracked_pending_q;  // allocated, not yet trained or discarded
  tag_t     tracked_tag_q;
  tag_t     tracked_tag;  // tag now held by the tracked entry
  count_t   tracked_pos;
  logic     tracked_alloc;
  logic     tracked_discard;
  logic     tracked_train;

  assign tracked_q = tracked_i;

  always_ff @(posedge clk_i) begin
    tracked_before_q <= tracked_i;
  end

  always_comb begin
    assume (tracked_i < ftq_idx_t'(Depth));
    if (started_q) begin
      assume (tracked_i == tracked_before_q);
    end
  end

  always_comb begin
    tracked_tag = '0;
    for (int e = 0; e < Depth; e++) begin
      if (tracked_q == ftq_idx_t'(e)) begin
        tracked_tag = tag_t'(u_ftq.entries[e].ckpt.ptr);
      end
    end
  end

  assign tracked_pos = position(tracked_q, commit_idx);
  assign tracked_alloc = alloc_event && (ref_alloc_q[FtqIdxW-1:0] == tracked_q);
  assign tracked_discard = redirect_valid && (tracked_pos < live_count) &&
      (tracked_pos > winner_pos);
  assign tracked_train = train_fire && (ref_train_q[FtqIdxW-1:0] == tracked_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_pending_q <= 1'b0;
      tracked_tag_q <= '0;
    end else if (tracked_alloc) begin
      tracked_pending_q <= 1'b1;
      tracked_tag_q <= alloc_tag_q;
    end else if (tracked_discard || tracked_train) begin
      tracked_pending_q <= 1'b0;
    end
  end

  // PREVIOUS CYCLE
  logic     redirect_q;
  ftq_ptr_t winner_next_q;
  ftq_ptr_t commit_before_q;
  logic     no_commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_q <= 1'b0;
      winner_next_q <= '0;
      commit_before_q <= '0;
      no_commit_q <= 1'b0;
    end else begin
      redirect_q <= redirect_valid;
      winner_next_q <= winner_next;
      commit_before_q <= u_ftq.commit_q;
      no_commit_q <= commits == '0;
    end
  end

  // PROPERTIES
  count_t commit_pos;
  count_t issue_pos;
  count_t alloc_pos;

  assign commit_pos = distance(u_ftq.commit_q, u_ftq.train_q);
  assign issue_pos  = distance(u_ftq.issue_q, u_ftq.train_q);
  assign alloc_pos  = distance(u_ftq.alloc_q, u_ftq.train_q);

  always_comb begin
    if (rst_ni) begin
      // Pointer order and occupancy
      assert (u_ftq.alloc_q[FtqIdxW-1:0] < ftq_idx_t'(Depth));
      assert (u_ftq.issue_q[FtqIdxW-1:0] < ftq_idx_t'(Depth));
      assert (u_ftq.commit_q[FtqIdxW-1:0] < ftq_idx_t'(Depth));
      assert (u_ftq.train_q[FtqIdxW-1:0] < ftq_idx_t'(Depth));
      assert (commit_pos <= issue_pos);
      assert (issue_pos <= alloc_pos);
      assert (alloc_pos <= count_t'(Depth));

      // Pointers follow the reference
      assert (u_ftq.alloc_q == ref_alloc_q);
      assert (u_ftq.issue_q == ref_issue_q);
      assert (u_ftq.commit_q == ref_commit_q);
      assert (u_ftq.train_q == ref_train_q);

      // Port flags follow the reference
      assert (alloc_ready == room);
      assert (alloc_idx == ref_alloc_q[FtqIdxW-1:0]);
      assert (fetch_valid == (ref_issue_q != ref_alloc_q));
      assert (!fetch_valid || (fetch.ftq_idx == ref_issue_q[FtqIdxW-1:0]));
      assert (redirect.valid == redirect_valid);
      assert (!train_valid || (ref_train_q != ref_commit_q));

      // Ignored commit and redirect target
      assert (!no_commit_q || (u_ftq.commit_q == commit_before_q));
      assert (!redirect_q || (u_ftq.alloc_q == winner_next_q));

      // Tracked entry held between the train and allocate pointers
      assert (tracked_pending_q == (position(
          tracked_q, ref_train_q[FtqIdxW-1:0]
      ) < distance(
          ref_alloc_q, ref_train_q
      )));
      assert (!tracked_pending_q || (tracked_tag == tracked_tag_q));

      // One-hot pointer copies
      assert (u_ftq.alloc_onehot_q == (Depth)'(1) << u_ftq.alloc_q[FtqIdxW-1:0]);
      assert (u_ftq.issue_onehot_q == (Depth)'(1) << u_ftq.issue_q[FtqIdxW-1:0]);
      assert (u_ftq.stage_onehot_q == (Depth)'(1) << u_ftq.stage_q[FtqIdxW-1:0]);

      // Deferred truncation of one held entry
      assert ((u_ftq.update_truncate_q[0] == '0) || (u_ftq.update_truncate_q[1] == '0));
      for (int p = 0; p < 2; p++) begin
        if (u_ftq.update_truncate_q[p] != '0) begin
          assert (u_ftq.update_q[p].ftq_idx < ftq_idx_t'(Depth));
          assert (u_ftq.update_truncate_q[p] == (Depth)'(1) << u_ftq.update_q[p].ftq_idx);
          assert (position(
              u_ftq.update_q[p].ftq_idx, ref_train_q[FtqIdxW-1:0]
          ) < distance(
              ref_alloc_q, ref_train_q
          ));
        end
      end

      // Stage one entry ahead of the train pointer, never past the commit pointer
      assert (u_ftq.stage_valid_q == (u_ftq.stage_q != u_ftq.train_q));
      assert (distance(u_ftq.stage_q, u_ftq.train_q) <= distance(u_ftq.commit_q, u_ftq.train_q));
      assert (distance(u_ftq.stage_q, u_ftq.train_q) <= count_t'(1));

      // Staged copy of the entry at the train pointer
      assert (!u_ftq.stage_valid_q || (u_ftq.stage_entry_q.ckpt.ptr ==
                                       u_ftq.entries[u_ftq.train_q[FtqIdxW-1:0]].ckpt.ptr));

      // Each allocation of the tracked index is trained once and in order
      assert (!tracked_alloc || !tracked_pending_q);
      assert (!tracked_train || tracked_pending_q);
      assert (!tracked_train || (tag_t'(train_entry.ckpt.ptr) == tracked_tag_q));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni) begin
      cover (tracked_train);
      cover (alloc_pos == count_t'(Depth));
      cover (applies == 2'b11);
      cover (redirect_valid && fetch_fire && (winner_pos != '0));
      cover (commits == count_t'(2));
      cover (commit_valid_i[0] && (commits == '0) && (received != '0));
      cover (tracked_discard);
      cover (tracked_train && ref_train_q[FtqIdxW]);
    end
  end

endmodule
