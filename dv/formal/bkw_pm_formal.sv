// Formal harness of the sweep and power controller at its shipped size.
module bkw_pm_formal
  import bkw_pkg::BKW_CFG, bkw_pkg::FtqIdxW, bkw_pkg::SweepRowW,
      bkw_pkg::NumGroups, bkw_pkg::ftq_ptr_t, bkw_pkg::maint_op_e,
      bkw_pkg::bkw_maint_req_t, bkw_pkg::bkw_sweep_t, bkw_pkg::GRP_TAGE, bkw_pkg::GRP_SC,
      bkw_pkg::GRP_IND, bkw_pkg::GRP_L2;
  import bkw_ref_rules_pkg::*;
#(
    parameter int unsigned DrainLimit = 68  // cycles from acceptance to the drained mark
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 maint_valid_i,
    input bkw_maint_req_t       maint_i,
    input logic                 pwr_req_i,
    input ftq_ptr_t             commit_ptr_i,
    input ftq_ptr_t             train_ptr_i,
    input ftq_ptr_t             alloc_ptr_i,
    input logic                 s2_tage_i,
    input logic [NumGroups-1:0] group_busy_i
);

  localparam logic [NumGroups-1:0] PowerGroups = (NumGroups'(1) << GRP_TAGE) |
                                                 (NumGroups'(1) << GRP_SC) |
                                                 (NumGroups'(1) << GRP_IND) |
                                                 (NumGroups'(1) << GRP_L2);
  localparam int unsigned Rows = 1 << SweepRowW;
  localparam int unsigned DoneLimit = 1100;
  localparam int unsigned SweepStart = 8;  // from the first cycle past the mark
  localparam int unsigned RunW = SweepRowW + 2;
  localparam int unsigned AgeW = 11;

  // Controller state and sweep kind
  localparam logic [1:0] StateSweep = 2'd0;
  localparam logic [1:0] StateIdle = 2'd1;
  localparam logic [1:0] StateDrain = 2'd2;
  localparam logic [1:0] StatePark = 2'd3;
  localparam logic [1:0] KindReset = 2'd0;
  localparam logic [1:0] KindMaint = 2'd1;
  localparam logic [1:0] KindWake = 2'd2;

  typedef logic [RunW-1:0] run_t;
  typedef logic [AgeW-1:0] age_t;

  function automatic run_t sweep_length(logic asid_only);
    return asid_only ? run_t'(2 * Rows) : run_t'(Rows);
  endfunction

  function automatic logic [FtqIdxW:0] ptr_dist(ftq_ptr_t a, ftq_ptr_t b);
    return ftq_ptr_dist(a, b, BKW_CFG.ftq_entries);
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
  logic        maint_ready;
  logic        maint_done;
  logic        pwr_ack;
  bkw_sweep_t  sweep;
  logic        tage_pwr_off;
  logic        l2_pwr_off;
  logic        l2_hold;
  logic [NumGroups-1:0] clk_en;

  bkw_pm u_pm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .maint_valid_i (maint_valid_i),
      .maint_ready_o (maint_ready),
      .maint_i       (maint_i),
      .maint_done_o  (maint_done),
      .pwr_req_i     (pwr_req_i),
      .pwr_ack_o     (pwr_ack),
      .commit_ptr_i  (commit_ptr_i),
      .train_ptr_i   (train_ptr_i),
      .alloc_ptr_i   (alloc_ptr_i),
      .s2_tage_i     (s2_tage_i),
      .group_busy_i  (group_busy_i),
      .sweep_o       (sweep),
      .tage_pwr_off_o(tage_pwr_off),
      .l2_pwr_off_o  (l2_pwr_off),
      .l2_hold_o     (l2_hold),
      .clk_en_o      (clk_en)
  );

  // PREVIOUS CYCLE
  // These registers have no reset, because the handshake is checked across it
  logic                 rst_before_q;
  logic                 req_before_q;
  logic                 ack_before_q;
  logic                 pwr_off_before_q;
  logic                 s2_before_q;
  logic                 fresh_before_q;
  logic [NumGroups-1:0] off_before_q;
  logic                 asid_before_q;
  logic                 fresh;

  assign fresh = rst_ni && !rst_before_q;

  always_ff @(posedge clk_i) begin
    rst_before_q     <= rst_ni;
    req_before_q     <= pwr_req_i;
    ack_before_q     <= pwr_ack;
    pwr_off_before_q <= tage_pwr_off;
    s2_before_q      <= s2_tage_i;
    fresh_before_q   <= fresh;
    off_before_q     <= sweep.off;
    asid_before_q    <= sweep.asid_only;
  end

  // POWER CONTROLLER OBLIGATIONS
  // The request falls only after the acknowledge has been seen high while the request was
  // high, and rises only after it has been seen low while the request was low. A reset starts
  // the handshake over, so a request that is high during reset stays high until the
  // acknowledge rises.
  logic seen_high_q;
  logic seen_low_q;
  logic req_rise;
  logic req_fall;

  assign req_rise = pwr_req_i && !req_before_q;
  assign req_fall = !pwr_req_i && req_before_q;

  always_ff @(posedge clk_i) begin
    seen_high_q <= rst_ni && pwr_req_i && (seen_high_q || pwr_ack);
    seen_low_q  <= !pwr_req_i && (seen_low_q || !pwr_ack);
  end

  always_comb begin
    if (started_q) begin
      assume (!req_fall || seen_high_q);
      assume (!req_rise || seen_low_q);
    end
  end

  // PIPELINE AND BACK-END OBLIGATIONS
  // S2 holds no block in the first cycle after reset, every operation is one of the three,
  // and training reaches the recorded commit position within DrainLimit cycles of acceptance.
  logic     transfer;
  logic     pending_q;
  age_t     age_q;
  ftq_ptr_t mark_q;
  ftq_ptr_t mark;
  logic     reached;

  assign transfer = rst_ni && maint_valid_i && maint_ready;
  assign mark = (age_q == age_t'(1)) ? commit_ptr_i : mark_q;
  assign reached = ptr_dist(train_ptr_i, mark) <= ptr_dist(commit_ptr_i, mark);

  always_comb begin
    if (fresh) begin
      assume (!s2_tage_i);
    end
    if (maint_valid_i) begin
      assume (maint_i.op != maint_op_e'(2'd3));
    end
    if (rst_ni && pending_q && (age_q >= age_t'(DrainLimit))) begin
      assume (reached);
    end
  end

  // OPERATION IN FLIGHT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      age_q <= '0;
      mark_q <= '0;
    end else begin
      if (transfer) begin
        pending_q <= 1'b1;
        age_q <= age_t'(1);
      end else if (maint_done) begin
        pending_q <= 1'b0;
        age_q <= '0;
      end else if (pending_q && (age_q != '1)) begin
        age_q <= age_q + age_t'(1);
      end
      mark_q <= mark;
    end
  end

  // SWEEP RUN
  // Cycles of the current sweep before this one, or the length of the sweep that ended
  run_t run_q;
  logic sweeping;

  assign sweeping = sweep.active != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (sweeping) begin
      run_q <= (run_q != '1) ? run_q + run_t'(1) : run_q;
    end else begin
      run_q <= '0;
    end
  end

  // PROPERTIES
  logic ack_rise;
  logic ack_fall;
  logic follows_reset;  // registers left reset before the previous edge

  assign ack_rise = pwr_ack && !ack_before_q;
  assign ack_fall = !pwr_ack && ack_before_q;
  assign follows_reset = rst_ni && rst_before_q;

  always_comb begin
    if (started_q && !rst_ni) begin
      // Nothing is offered during reset
      assert (!pwr_ack);
      assert (!maint_ready);
      assert (!maint_done);
      assert (!l2_hold);
    end

    if (started_q && rst_ni) begin
      // Four-phase handshake
      assert (!ack_rise || req_before_q);
      assert (!ack_fall || !req_before_q);
      assert (!ack_rise || (tage_pwr_off && (sweep.off == PowerGroups)));
      assert (!ack_fall || ((sweep.off == '0) && (sweep.active == '0)));

      // Parked groups
      assert ((sweep.active & sweep.off) == '0);
      assert ((sweep.off == '0) || (sweep.off == PowerGroups));
      assert (!tage_pwr_off || (sweep.off == PowerGroups));
      assert (!tage_pwr_off || ((clk_en & PowerGroups) == '0));
      assert (!follows_reset || ((off_before_q & ~(sweep.off | sweep.active)) == '0));
      assert (!follows_reset || !tage_pwr_off || pwr_off_before_q || fresh_before_q ||
              !s2_before_q);
      assert (!follows_reset || tage_pwr_off || !pwr_off_before_q ||
              ((sweep.active & PowerGroups) == PowerGroups));

      // Sweep rows in order, and the sweep ends after its last row
      if (sweeping) begin
        assert (run_q < sweep_length(sweep.asid_only));
        assert (sweep.row == (sweep.asid_only ? SweepRowW'(run_q >> 1) : SweepRowW'(run_q)));
      end
      if (!sweeping && (run_q != '0)) begin
        assert (run_q == sweep_length(asid_before_q));
      end

      // One operation at a time, done within the limit
      assert (!transfer || !pending_q);
      assert (!maint_done || pending_q);
      assert (!pending_q || (age_q <= age_t'(DoneLimit)));

      // L2 power and hold
      assert (l2_pwr_off == tage_pwr_off);
      assert (l2_hold == (transfer || pending_q));
    end
  end

  // INDUCTION HELPERS
  logic in_sweep;
  logic in_idle;
  logic in_drain;
  logic in_park;
  logic maint_sweep;

  assign in_sweep = u_pm.state_q == StateSweep;
  assign in_idle = u_pm.state_q == StateIdle;
  assign in_drain = u_pm.state_q == StateDrain;
  assign in_park = u_pm.state_q == StatePark;
  assign maint_sweep = in_sweep && (u_pm.kind_q == KindMaint);

  always_comb begin
    if (started_q && rst_ni) begin
      assert (u_pm.kind_q != 2'd3);
      assert (in_sweep == sweeping);
      assert (!in_sweep || (u_pm.active_q != '0));
      assert ((u_pm.active_q & ~u_pm.BuiltGroups) == '0);
      assert (!u_pm.fresh_q || (in_sweep && (u_pm.kind_q == KindReset) && (run_q == '0)));
      assert (in_sweep || (u_pm.row_q == '0 && !u_pm.second_q && !u_pm.asid_only_q));
      assert (!u_pm.second_q || u_pm.asid_only_q);
      assert (!u_pm.asid_only_q || maint_sweep);
      if (sweeping) begin
        assert (u_pm.second_q == (u_pm.asid_only_q && run_q[0]));
      end
      if (!sweeping && (run_q != '0)) begin
        assert (in_idle || in_drain || in_park);
      end

      // Parked groups and power
      assert ((u_pm.off_q == '0) || (u_pm.off_q == PowerGroups));
      assert ((u_pm.off_q == '0) || u_pm.pwr_off_q || in_park);
      assert (!(in_sweep && (u_pm.kind_q == KindReset)) || !u_pm.pwr_ack_q);
      assert (!(in_park || (in_sweep && (u_pm.kind_q == KindReset) && (u_pm.off_q != '0))) ||
              req_before_q);
      assert (!u_pm.pwr_off_q ||
              ((u_pm.off_q == PowerGroups) && ((u_pm.active_q & PowerGroups) == '0)));
      assert (!in_park || ((u_pm.off_q == PowerGroups) && !u_pm.pwr_off_q && !u_pm.pwr_ack_q));
      assert (!u_pm.pwr_ack_q || u_pm.pwr_off_q || (in_sweep && (u_pm.kind_q == KindWake)));
      assert (!(in_sweep && (u_pm.kind_q == KindWake)) ||
              (u_pm.pwr_ack_q && (u_pm.active_q == PowerGroups) && (u_pm.off_q == '0) &&
               !req_before_q && !seen_high_q));
      assert (!u_pm.pwr_off_q || u_pm.pwr_ack_q || (in_sweep && (u_pm.kind_q == KindReset)));
      assert (u_pm.pwr_req_q == req_before_q);
      assert (!u_pm.pwr_ack_q || !seen_low_q);
      assert (!seen_high_q || u_pm.pwr_ack_q);
      assert (!u_pm.maint_ready_q || (in_idle && !pending_q && !u_pm.req_valid_q));

      // Operation in flight
      assert (u_pm.hold_q == pending_q);
      assert (pending_q == (u_pm.req_valid_q || in_drain || maint_sweep || u_pm.maint_done_q));
      assert (!pending_q || (u_pm.req_q.op != maint_op_e'(2'd3)));
      assert (!u_pm.req_valid_q || (age_q == age_t'(1)));
      if (in_drain) begin
        assert (u_pm.commit_pos_q == mark_q);
        assert (age_q >= age_t'(2));
        if (!u_pm.drained_q) begin
          assert (age_q <= age_t'(DrainLimit));
        end else begin
          assert (u_pm.wait_q <= 3'(SweepStart - 2));
          assert (age_q + age_t'(u_pm.wait_q) >= age_t'(SweepStart));
          assert (age_q + age_t'(u_pm.wait_q) <= age_t'(DrainLimit + SweepStart - 1));
        end
      end
      if (maint_sweep) begin
        assert (age_q >= age_t'(run_q) + age_t'(SweepStart + 1));
        assert (age_q - age_t'(run_q) <= age_t'(DrainLimit + SweepStart));
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_ni) begin
      cover (sweeping && (sweep.row == SweepRowW'(8)));
      cover (fresh && pwr_req_i);
      cover (u_pm.park_at_reset);
    end
  end

endmodule
