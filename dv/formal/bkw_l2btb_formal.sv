// Formal harness of the L2 BTB with free RAM data, for the read rule and the victim queue.
module bkw_l2btb_formal
  import bkw_pkg::*;
#(
    parameter bit CheckBound = 1'b0,  // victim write bound of the yield rule
    parameter bit Invariants = 1'b1   // induction helpers
) (
    input logic           clk_i,
    input logic           rst_ni,
    input bkw_rd_req_t    rd_i,
    input logic           s0_fire_i,
    input logic           trig_i,
    input logic           load_i,
    input logic           hold_i,
    input bkw_sweep_t     sweep_i,
    input logic           pwr_off_i,
    input bkw_l2_victim_t victim_i,
    input logic           track_i,      // a victim accepted now is the tracked one
    input logic [1:0]     track_way_i   // its main-BTB way
);

  localparam bkw_cfg_t Cfg = BKW_CFG;
  localparam int unsigned NumVictims = Cfg.btb_ways;
  localparam int unsigned VicDepth = Cfg.l2_victim_entries;
  localparam int unsigned VicIdxW = $clog2(VicDepth);
  localparam int unsigned SeqW = VicIdxW + 2;
  localparam int unsigned BoundStep = 7;  // cycles from a due read to the landed write
  localparam int unsigned AgeW = $clog2(BoundStep * (VicDepth + 1) + 1);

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

  // UPDATE ENGINE PARTNER
  // Each victim carries the number of victims accepted before it, counting those of lower ways
  // in the same cycle, in its target field.
  seq_t accepted_q;
  seq_t written_q;
  seq_t [NumVictims-1:0] rank;

  always_comb begin
    seq_t ahead;
    ahead = '0;
    for (int w = 0; w < NumVictims; w++) begin
      rank[w] = ahead;
      if (victim_i.valid[w]) begin
        ahead = ahead + seq_t'(1);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int w = 0; w < NumVictims; w++) begin
        if (victim_i.valid[w]) begin
          assume (seq_of(victim_i.entry[w]) == seq_t'(accepted_q + rank[w]));
        end
      end
    end
  end

  // DESIGN
  bkw_l2_resp_t                  resp;
  bkw_l2_rd_t                    rd;
  bkw_l2_wr_t                    wr;
  logic         [NumVictims-1:0] vic_drop;
  logic                          busy;

  bkw_l2btb #(
      .Cfg(Cfg)
  ) u_l2 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_i      (rd_i),
      .s0_fire_i (s0_fire_i),
      .trig_i    (trig_i),
      .load_i    (load_i),
      .hold_i    (hold_i),
      .sweep_i   (sweep_i),
      .pwr_off_i (pwr_off_i),
      .victim_i  (victim_i),
      .resp_o    (resp),
      .rd_o      (rd),
      .wr_o      (wr),
      .vic_drop_o(vic_drop),
      .busy_o    (busy)
  );

  // VICTIM COUNTS
  // A closed cycle discards every victim still queued.
  logic                  closed;
  logic [NumVictims-1:0] vic_accept;
  seq_t                  accept_count;
  seq_t                  outstanding;

  assign closed = group_closed(sweep_i, GRP_L2);
  assign outstanding = accepted_q - written_q;

  always_comb begin
    accept_count = '0;
    for (int w = 0; w < NumVictims; w++) begin
      vic_accept[w] = victim_i.valid[w] && !closed && !vic_drop[w];
      accept_count = accept_count + seq_t'(vic_accept[w]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      written_q  <= '0;
    end else if (closed) begin
      written_q <= accepted_q;
    end else begin
      accepted_q <= accepted_q + accept_count;
      written_q  <= written_q + seq_t'(wr.valid);
    end
  end

  // TRACKED VICTIM
  // The limit counts the victims ahead of it, those taken before it in the same cycle included.
  logic track_q;
  seq_t track_seq_q;
  age_t track_age_q;
  age_t track_limit_q;
  logic track_written;
  seq_t track_ahead;

  assign track_written = wr.valid && (seq_of(wr.entry) == track_seq_q);
  assign track_ahead = outstanding + rank[track_way_i];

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
    end else if (track_i && vic_accept[track_way_i]) begin
      track_q <= 1'b1;
      track_seq_q <= accepted_q + rank[track_way_i];
      track_age_q <= age_t'(1);
      track_limit_q <= age_t'(BoundStep) * age_t'(track_ahead) +
          ((outstanding == '0) ? age_t'(BoundStep) : age_t'(BoundStep - 1));
    end
  end

  // PROPERTIES
  logic step_here;

  assign step_here = u_l2.step_made && (u_l2.head_bank == u_l2.read_bank);

  always_comb begin
    if (rst_ni) begin
      // Reads follow the window and leave the bank of a forced step alone
      if (rd.valid) begin
        assert (rd_i.valid && !closed && !hold_i);
        assert ((u_l2.count_q != '0) || trig_i);
        assert (!step_here);
        assert (!rd.yield);
      end
      if (rd.yield) begin
        assert (step_here && rd_i.valid && !closed && !hold_i);
      end
      assert (u_l2.count_q <= L2WindowW'(Cfg.l2_window));
      if (pwr_off_i && sweep_i.off[GRP_L2] && !sweep_i.active[GRP_L2]) begin
        assert (u_l2.ram_ce == '0);
      end

      // Victims leave in order, once each, and are dropped only at a full queue
      assert (outstanding <= seq_t'(VicDepth));
      for (int w = 0; w < NumVictims; w++) begin
        assert (vic_drop[w] == (victim_i.valid[w] && !closed &&
                                (32'(outstanding) + 32'(rank[w]) >= VicDepth)));
      end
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
      2'd2:    head_left = 3'd2 - 3'(u_l2.refused_q);
      default: head_left = 3'd6 - 3'(u_l2.refused_q);
    endcase
  end

  always_comb begin
    if (rst_ni && Invariants) begin
      // The victim queue matches the counts
      assert (32'(u_l2.vic_count_q) == 32'(outstanding));
      for (int i = 0; i < VicDepth; i++) begin
        logic [VicIdxW-1:0] slot;
        slot = u_l2.vic_head_q + VicIdxW'(i);
        if (32'(i) < 32'(u_l2.vic_count_q)) begin
          assert (seq_of(u_l2.vic_q[slot].entry) == seq_t'(written_q + seq_t'(i)));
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

      // A refused count stands only beside a due step
      assert (u_l2.refused_q <= 2'd2);
      if ((u_l2.rmw_state_q == 2'd1) || (u_l2.vic_count_q == '0)) begin
        assert (u_l2.refused_q == '0);
      end
    end

    // The head victim's write lands at the latest head_left cycles after this one, and each
    // victim behind it within 7 more, so the tracked one still meets its limit
    if (rst_ni && Invariants && CheckBound && track_q) begin
      assert (32'(track_age_q) + 32'(head_left) +
              BoundStep * 32'(seq_t'(track_seq_q - written_q)) <= 32'(track_limit_q));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni) begin
      cover (wr.valid && (vic_drop != '0));
      cover ((vic_drop != '0) && (accept_count > seq_t'(1)));
      cover (rd.yield);
      cover (resp.valid && (u_l2.rmw_state_q == 2'd2));
      cover (track_q && track_written && (track_age_q == track_limit_q));
      cover (track_q && track_written && (track_age_q == track_limit_q) &&
             (track_limit_q > age_t'(BoundStep)));
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{resp.entry, busy};

endmodule
