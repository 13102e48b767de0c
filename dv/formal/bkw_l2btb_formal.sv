// Formal harness of the L2 BTB with free RAM data, for the epoch rule and the victim queue.
module bkw_l2btb_formal
  import bkw_pkg::BKW_CFG, bkw_pkg::AsidHashW, bkw_pkg::bkw_cfg_t, bkw_pkg::epoch_t,
      bkw_pkg::bkw_l2_entry_t, bkw_pkg::bkw_l2_victim_t, bkw_pkg::bkw_l2_wr_t,
      bkw_pkg::bkw_l2_trig_t, bkw_pkg::bkw_l2_rd_t, bkw_pkg::bkw_pf_rec_t, bkw_pkg::bkw_sweep_t,
      bkw_pkg::GRP_L2;
  import bkw_ref_rules_pkg::*;
#(
    parameter int unsigned Sets = BKW_CFG.l2_sets,
    parameter int unsigned VicDepth = BKW_CFG.l2_victim_entries,
    parameter int unsigned PendingGroups = BKW_CFG.l2_pending_groups,
    parameter int unsigned FilterEntries = BKW_CFG.pf_filter_entries,
    parameter bit CheckBound = 1'b0,  // victim write bound of the yield rule
    parameter bit Invariants = 1'b1  // induction helpers
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           accept_i,   // an operation is accepted at the end of this cycle
    input logic           done_i,     // last hold cycle of the operation
    input logic           mark_i,     // the generation that starts now is the tracked one
    input bkw_l2_trig_t   trig_i,
    input bkw_l2_victim_t victim_i,
    input bkw_sweep_t     sweep_i,
    input logic           pwr_off_i,
    input logic           track_i     // the victim accepted now is the tracked one
);

  // SIZES
  function automatic bkw_cfg_t small_cfg();
    bkw_cfg_t cfg;
    cfg = BKW_CFG;
    cfg.l2_sets = Sets;
    cfg.l2_victim_entries = VicDepth;
    cfg.l2_pending_groups = PendingGroups;
    cfg.pf_filter_entries = FilterEntries;
    return cfg;
  endfunction

  localparam bkw_cfg_t Cfg = small_cfg();
  localparam int unsigned NumLanes = Cfg.l2_banks;
  localparam int unsigned Tag = AsidHashW - 1;  // ASID hash bit that marks the tracked generation
  localparam int unsigned SeqW = $clog2(VicDepth) + 2;
  localparam int unsigned BoundStep = 7;  // cycles from a due read to the landed write
  localparam int unsigned AgeW = $clog2(BoundStep * VicDepth + 1);
  localparam int unsigned GroupIdxW = $clog2(PendingGroups);
  localparam int unsigned VicIdxW = $clog2(VicDepth);

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [AgeW-1:0] age_t;

  function automatic seq_t seq_of(bkw_l2_entry_t entry);
    return entry.target[SeqW-1:0];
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

  // MAINTENANCE PARTNER AND TRACKED GENERATION
  // Every trigger formed in the tracked generation carries the tag bit set, and every other
  // trigger carries it clear.
  logic   hold;
  logic   hold_q;
  epoch_t epoch_q;
  logic   start_q;
  logic   chose_q;
  logic   in_gen_q;
  logic   in_gen;

  bkw_maint_formal u_maint (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .accept_i  (accept_i),
      .done_i    (done_i),
      .mark_i    (mark_i),
      .hold_o    (hold),
      .hold_q_o  (hold_q),
      .epoch_o   (epoch_q),
      .start_q_o (start_q),
      .chose_q_o (chose_q),
      .in_gen_q_o(in_gen_q),
      .in_gen_o  (in_gen)
  );

  // FTQ PARTNER
  // A trigger is registered in the cycle of its redirect, with that cycle's epoch.
  logic   before_valid_q;
  epoch_t before_epoch_q;
  logic   before_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_valid_q <= 1'b0;
      before_epoch_q <= '0;
      before_gen_q   <= 1'b0;
    end else begin
      before_valid_q <= 1'b1;
      before_epoch_q <= epoch_q;
      before_gen_q   <= in_gen;
    end
  end

  always_comb begin
    if (rst_ni && trig_i.valid) begin
      assume (before_valid_q);
      assume (trig_i.epoch == before_epoch_q);
      assume (trig_i.asid_hash[Tag] == before_gen_q);
    end
  end

  // UPDATE ENGINE PARTNER
  // Each victim carries the number of victims accepted before it in its target field.
  seq_t accepted_q;
  seq_t written_q;

  always_comb begin
    if (rst_ni && victim_i.valid) begin
      assume (seq_of(victim_i.entry) == accepted_q);
    end
  end

  // DESIGN
  bkw_pf_rec_t [NumLanes-1:0] rec;
  bkw_l2_wr_t                 wr;
  bkw_l2_rd_t                 rd;
  logic        [         1:0] filtered;
  logic                       vic_drop;
  logic                       busy;

  bkw_l2btb #(
      .Cfg(Cfg)
  ) u_l2 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .trig_i    (trig_i),
      .victim_i  (victim_i),
      .epoch_i   (epoch_q),
      .hold_i    (hold),
      .sweep_i   (sweep_i),
      .pwr_off_i (pwr_off_i),
      .rec_o     (rec),
      .wr_o      (wr),
      .rd_o      (rd),
      .filtered_o(filtered),
      .vic_drop_o(vic_drop),
      .busy_o    (busy)
  );

  // VICTIM COUNTS
  // A closed cycle discards every victim still queued.
  logic closed;
  logic vic_accept;
  seq_t outstanding;

  assign closed = group_closed(sweep_i, GRP_L2);
  assign vic_accept = victim_i.valid && !closed && !vic_drop;
  assign outstanding = accepted_q - written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      written_q  <= '0;
    end else if (closed) begin
      written_q <= accepted_q;
    end else begin
      accepted_q <= accepted_q + seq_t'(vic_accept);
      written_q  <= written_q + seq_t'(wr.valid);
    end
  end

  // TRACKED VICTIM
  logic track_q;
  seq_t track_seq_q;
  age_t track_age_q;
  age_t track_limit_q;
  logic track_written;

  assign track_written = wr.valid && (seq_of(wr.entry) == track_seq_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q       <= 1'b0;
      track_seq_q   <= '0;
      track_age_q   <= '0;
      track_limit_q <= '0;
    end else if (track_q) begin
      if (closed || track_written) begin
        track_q <= 1'b0;
      end else if (track_age_q != '1) begin
        track_age_q <= track_age_q + age_t'(1);
      end
    end else if (vic_accept && track_i) begin
      track_q <= 1'b1;
      track_seq_q <= accepted_q;
      track_age_q <= age_t'(1);
      track_limit_q <= (u_l2.vic_count_q == '0) ? age_t'(BoundStep) :
          age_t'(BoundStep) * age_t'(u_l2.vic_count_q) + age_t'(BoundStep - 1);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // Records and triggers of the current generation only
      for (int k = 0; k < NumLanes; k++) begin
        if (rec[k].valid) begin
          assert (rec[k].asid_hash[Tag] == in_gen);
          assert (rec[k].epoch == epoch_q);
          assert (!hold && !closed);
        end
      end
      if (u_l2.trig_take) begin
        assert (!hold && !closed);
        assert (trig_i.asid_hash[Tag] == in_gen);
      end

      // Victims leave in order, once each, and are dropped only at a full queue
      assert (outstanding <= seq_t'(VicDepth));
      assert (vic_drop == (victim_i.valid && !closed && (outstanding == seq_t'(VicDepth))));
      if (wr.valid) begin
        assert (outstanding != '0);
        assert (seq_of(wr.entry) == written_q);
        assert (!closed);
      end

      if (CheckBound && track_q && !closed) begin
        assert ((track_age_q < track_limit_q) || track_written);
      end
    end
  end

  // INDUCTION HELPERS
  logic [2:0] head_left;

  always_comb begin
    unique case (u_l2.rmw_state_q)
      2'd1:    head_left = 3'd3;
      2'd2:    head_left = 3'd2 - 3'(u_l2.rmw_refused_q);
      default: head_left = 3'd6 - 3'(u_l2.rmw_refused_q);
    endcase
  end

  always_comb begin
    if (rst_ni && Invariants) begin
      // Held work is of the current generation, and none survives a hold cycle
      for (int i = 0; i < PendingGroups; i++) begin
        logic [GroupIdxW-1:0] slot;
        slot = u_l2.u_region.head_q + GroupIdxW'(i);
        if (32'(i) < 32'(u_l2.u_region.count_q)) begin
          assert (u_l2.u_region.group_q[slot].epoch == epoch_q);
          assert (u_l2.u_region.group_q[slot].asid_hash[Tag] == in_gen);
        end
      end
      if (u_l2.chain_valid_q != '0) begin
        assert (u_l2.chain_context_q.epoch == epoch_q);
        assert (u_l2.chain_context_q.asid_hash[Tag] == in_gen);
      end
      if (u_l2.cmp_valid_q) begin
        assert (u_l2.cmp_q.epoch == epoch_q);
        assert (u_l2.cmp_q.asid_hash[Tag] == in_gen);
      end
      if (hold_q) begin
        assert (u_l2.u_region.count_q == '0);
        assert (u_l2.chain_valid_q == '0);
        assert (!u_l2.cmp_valid_q);
      end
      assert (u_l2.u_region.count_q <= (GroupIdxW + 1)'(PendingGroups));
      assert (!in_gen_q || chose_q);

      // The victim queue matches the counts
      assert (32'(u_l2.vic_count_q) == 32'(outstanding));
      for (int i = 0; i < VicDepth; i++) begin
        logic [VicIdxW-1:0] slot;
        slot = u_l2.vic_head_q + VicIdxW'(i);
        if (32'(i) < 32'(u_l2.vic_count_q)) begin
          assert (seq_of(u_l2.vic_q[slot].entry) == written_q + seq_t'(i));
        end
      end
      assert (u_l2.rmw_state_q != 2'd3);
      if (u_l2.rmw_state_q != 2'd0) begin
        assert (u_l2.vic_count_q != '0);
      end
      if (track_q) begin
        assert (seq_t'(track_seq_q - written_q) < outstanding);
        assert (track_age_q != '0);
      end
    end

    // The head victim's write lands at the latest head_left cycles after this one, and each
    // victim behind it within 7 more, so the tracked one still meets its limit
    if (rst_ni && Invariants && CheckBound) begin
      assert (u_l2.rmw_refused_q <= 2'd2);
      if ((u_l2.rmw_state_q == 2'd1) || (u_l2.vic_count_q == '0)) begin
        assert (u_l2.rmw_refused_q == '0);
      end
      if (track_q) begin
        assert (32'(track_age_q) + 32'(head_left) +
                BoundStep * 32'(seq_t'(track_seq_q - written_q)) <= 32'(track_limit_q));
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni) begin
      cover (rec[0].valid && in_gen && chose_q && !start_q);
      cover (rec[1].valid && u_l2.cmp_q.chained);
      cover (wr.valid && vic_drop);
      cover (track_q && track_written && (track_age_q == track_limit_q));
      cover (track_q && track_written && (track_age_q == track_limit_q) &&
             (track_limit_q > age_t'(BoundStep)));
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{rd, filtered, busy};

endmodule
