// Table sweeps, group clock enables and the maintenance and power handshakes.
module bkw_pm
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type maint_req_t = bkw_maint_req_t,
    parameter type sweep_t = bkw_sweep_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       maint_valid_i,
    output logic                       maint_ready_o,
    input  maint_req_t                 maint_i,
    output logic                       maint_done_o,
    input  logic                       pwr_req_i,
    output logic                       pwr_ack_o,
    input  ftq_ptr_t                   commit_ptr_i,
    input  ftq_ptr_t                   train_ptr_i,
    input  ftq_ptr_t                   alloc_ptr_i,
    input  logic                       s2_tage_i,       // S2 holds data read from the TAGE macros
    input  logic       [NumGroups-1:0] group_busy_i,
    output sweep_t                     sweep_o,
    output logic                       tage_pwr_off_o,
    output logic                       l2_pwr_off_o,
    output logic                       l2_hold_o,       // transfer cycle up to maint_done_o
    output logic       [NumGroups-1:0] clk_en_o
);

  localparam logic [NumGroups-1:0] BuiltGroups = (NumGroups'(1) << GRP_BTB) |
                                                 (NumGroups'(1) << GRP_BIM) |
                                                 (NumGroups'(1) << GRP_TAGE) |
                                                 (NumGroups'(1) << GRP_SC) |
                                                 (NumGroups'(1) << GRP_IND) |
                                                 (NumGroups'(1) << GRP_L2);
  localparam logic [NumGroups-1:0] PowerGroups = (NumGroups'(1) << GRP_TAGE) |
                                                 (NumGroups'(1) << GRP_SC) |
                                                 (NumGroups'(1) << GRP_IND) |
                                                 (NumGroups'(1) << GRP_L2);
  localparam logic [NumGroups-1:0] TargetGroups = (NumGroups'(1) << GRP_BTB) |
                                                  (NumGroups'(1) << GRP_IND) |
                                                  (NumGroups'(1) << GRP_L2);
  localparam logic [NumGroups-1:0] FlushAllGroups = PowerGroups | TargetGroups |
                                                    (NumGroups'(1) << GRP_BIM);
  localparam logic [SweepRowW-1:0] LastRow = '1;

  // A record formed in cycle e lands by e+8. The train pointer reaches the recorded commit
  // position one cycle after the last acceptance, so the sweep starts LandWait+2 cycles later.
  localparam int unsigned LandWait = 6;
  localparam int unsigned WaitW = $clog2(LandWait + 1);

  typedef enum logic [1:0] {
    PM_SWEEP,  // rows written to their initial state
    PM_IDLE,   // idle, in full or reduced mode
    PM_DRAIN,  // training drains up to the recorded commit position
    PM_PARK    // groups parked, waiting for S2 to release the TAGE data
  } state_e;

  typedef enum logic [1:0] {
    SWEEP_RESET,
    SWEEP_MAINT,
    SWEEP_WAKE
  } sweep_kind_e;

  function automatic logic [FtqIdxW:0] ptr_dist(ftq_ptr_t a, ftq_ptr_t b);
    return ftq_ptr_dist(a, b, Cfg.ftq_entries);
  endfunction

  // REQUEST REGISTERS
  logic       req_valid_q;
  maint_req_t req_q;
  logic       pwr_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      req_valid_q <= maint_valid_i && maint_ready_o;
      if (maint_valid_i && maint_ready_o) begin
        req_q <= maint_i;
      end
    end
  end

  // The commit position is the commit pointer in the cycle after the transfer, so entries that
  // commit in the transfer cycle come before the operation.
  ftq_ptr_t commit_pos_q;
  ftq_ptr_t commit_pos;

  assign commit_pos = req_valid_q ? commit_ptr_i : commit_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pos_q <= '0;
    end else begin
      commit_pos_q <= commit_pos;
    end
  end

  // The request is sampled also during reset, like the context, and has no reset of its own.
  // The synchronizer holds the logic in reset for two edges after release, so the first cycle
  // of the post-reset sweep already knows whether the power-down groups stay parked.
  always_ff @(posedge clk_i) begin
    pwr_req_q <= pwr_req_i;
  end

  // STATE
  state_e                      state_q;
  state_e                      state_d;
  sweep_kind_e                 kind_q;
  sweep_kind_e                 kind_d;
  logic        [NumGroups-1:0] active_q;
  logic        [NumGroups-1:0] active_d;
  logic        [NumGroups-1:0] off_q;
  logic        [NumGroups-1:0] off_d;
  logic                        asid_only_q;
  logic                        asid_only_d;
  asid_hash_t                  asid_hash_q;
  asid_hash_t                  asid_hash_d;
  logic        [SweepRowW-1:0] row_q;
  logic        [SweepRowW-1:0] row_d;
  logic                        second_q;  // second cycle of a row of the ASID sweep
  logic                        second_d;
  logic                        fresh_q;  // first cycle after reset
  logic                        drained_q;
  logic                        drained_d;
  logic        [    WaitW-1:0] wait_q;
  logic        [    WaitW-1:0] wait_d;
  logic                        pwr_off_q;
  logic                        pwr_off_d;
  logic                        maint_ready_q;
  logic                        maint_ready_d;
  logic                        maint_done_q;
  logic                        maint_done_d;
  logic                        pwr_ack_q;
  logic                        pwr_ack_d;
  logic        [NumGroups-1:0] record_d;  // groups whose drop position is taken now

  // PARKED AT RESET
  // With the request high in the first cycle after reset, the power-down groups leave the
  // post-reset sweep before they write a row and their macros go down at once.
  logic                        park_at_reset;
  logic        [NumGroups-1:0] active_now;
  logic        [NumGroups-1:0] off_now;

  assign park_at_reset = fresh_q && pwr_req_q;
  assign active_now = park_at_reset ? (active_q & ~PowerGroups) : active_q;
  assign off_now = park_at_reset ? (off_q | PowerGroups) : off_q;

  // OPERATION GROUPS
  logic [NumGroups-1:0] op_groups;

  always_comb begin
    unique case (req_q.op)
      MAINT_FLUSH_ALL: op_groups = FlushAllGroups;
      MAINT_FLUSH_ASID, MAINT_FENCE_I: op_groups = TargetGroups;
      default: op_groups = '0;
    endcase
  end

  // The train pointer lies between the commit position and the commit pointer
  logic past_mark;

  assign past_mark = ptr_dist(train_ptr_i, commit_pos) <= ptr_dist(commit_ptr_i, commit_pos);

  // NEXT STATE
  logic sweep_last;
  logic may_start;  // no transfer can happen at this edge

  assign sweep_last = (row_q == LastRow) && (!asid_only_q || second_q);
  assign may_start  = !maint_ready_q && !req_valid_q;

  always_comb begin
    state_d = state_q;
    kind_d = kind_q;
    active_d = active_now;
    off_d = off_now;
    asid_only_d = asid_only_q;
    asid_hash_d = asid_hash_q;
    row_d = row_q;
    second_d = 1'b0;
    drained_d = drained_q;
    wait_d = wait_q;
    pwr_off_d = pwr_off_q || park_at_reset;
    maint_done_d = 1'b0;
    pwr_ack_d = pwr_ack_q;
    record_d = '0;

    unique case (state_q)
      PM_SWEEP: begin
        if (asid_only_q) begin
          second_d = !second_q;
          if (second_q) row_d = row_q + SweepRowW'(1);
        end else begin
          row_d = row_q + SweepRowW'(1);
        end
        if (sweep_last) begin
          state_d = PM_IDLE;
          active_d = '0;
          asid_only_d = 1'b0;
          second_d = 1'b0;
          row_d = '0;
          unique case (kind_q)
            // A request withdrawn during the reset sweep leaves nothing to acknowledge, and
            // the idle state then wakes the parked groups.
            SWEEP_RESET: begin
              pwr_ack_d = (off_now != '0) && pwr_req_q;
            end
            SWEEP_MAINT: begin
              record_d = active_now;
              maint_done_d = 1'b1;
            end
            default: begin
              record_d  = active_now;
              pwr_ack_d = 1'b0;
            end
          endcase
        end
      end

      PM_IDLE: begin
        if (req_valid_q) begin
          state_d   = PM_DRAIN;
          drained_d = past_mark;
          wait_d    = WaitW'(LandWait);
        end else if (may_start && !pwr_ack_q && pwr_req_q) begin
          state_d = PM_PARK;
          off_d   = off_now | PowerGroups;
        end else if (may_start && (pwr_ack_q || off_now != '0) && !pwr_req_q) begin
          state_d = PM_SWEEP;
          kind_d = SWEEP_WAKE;
          active_d = off_now;
          off_d = '0;
          pwr_off_d = 1'b0;
        end
      end

      PM_DRAIN: begin
        if (!drained_q) begin
          if (past_mark) begin
            drained_d = 1'b1;
            wait_d = WaitW'(LandWait);
          end
        end else if (wait_q != '0) begin
          wait_d = wait_q - WaitW'(1);
        end else begin
          state_d = PM_SWEEP;
          kind_d = SWEEP_MAINT;
          active_d = op_groups & ~off_now;
          asid_only_d = req_q.op == MAINT_FLUSH_ASID;
          asid_hash_d = asid_hash(req_q.asid);
        end
      end

      default: begin
        if (!s2_tage_i) begin
          state_d   = PM_IDLE;
          pwr_off_d = 1'b1;
          pwr_ack_d = 1'b1;
        end
      end
    endcase

    // Ready only while idle with no power step due, so a transfer never meets a power step. It
    // rises a cycle after a done pulse or an acknowledge edge, so no transfer shares their cycle.
    // A maintenance request that waited for a sweep goes ahead of a power request that waited
    // as long.
    maint_ready_d = (state_d == PM_IDLE) && !(maint_valid_i && maint_ready_q) && !req_valid_q &&
                    !maint_done_d && (pwr_ack_d == pwr_ack_q) &&
                    (((pwr_ack_d == pwr_req_q) && (pwr_ack_d || off_d == '0)) ||
                     (state_q != PM_IDLE && maint_valid_i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PM_SWEEP;
      kind_q <= SWEEP_RESET;
      active_q <= BuiltGroups;
      off_q <= '0;
      asid_only_q <= 1'b0;
      asid_hash_q <= '0;
      row_q <= '0;
      second_q <= 1'b0;
      fresh_q <= 1'b1;
      drained_q <= 1'b0;
      wait_q <= '0;
      pwr_off_q <= 1'b0;
      maint_ready_q <= 1'b0;
      maint_done_q <= 1'b0;
      pwr_ack_q <= 1'b0;
    end else begin
      state_q <= state_d;
      kind_q <= kind_d;
      active_q <= active_d;
      off_q <= off_d;
      asid_only_q <= asid_only_d;
      asid_hash_q <= asid_hash_d;
      row_q <= row_d;
      second_q <= second_d;
      fresh_q <= 1'b0;
      drained_q <= drained_d;
      wait_q <= wait_d;
      pwr_off_q <= pwr_off_d;
      maint_ready_q <= maint_ready_d;
      maint_done_q <= maint_done_d;
      pwr_ack_q <= pwr_ack_d;
    end
  end

  // L2 HOLD
  logic transfer;
  logic hold_q;  // after the transfer edge, through the done cycle

  assign transfer = maint_valid_i && maint_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      if (transfer) begin
        hold_q <= 1'b1;
      end else if (maint_done_q) begin
        hold_q <= 1'b0;
      end
    end
  end

  // DROP POSITIONS
  // Each group keeps the allocate position taken in the cycle after its last sweep ended.
  // Entries before it drop the group's writes. A back-end redirect that moves the allocate
  // pointer below the position pulls the position back, because entries allocated there
  // after the sweep must train.
  logic     [NumGroups-1:0] drop_q;
  logic     [NumGroups-1:0] pending_q;  // the position is taken in this cycle
  ftq_ptr_t [NumGroups-1:0] drop_pos_q;
  ftq_ptr_t [NumGroups-1:0] drop_pos;
  logic     [NumGroups-1:0] drop_now;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      drop_pos[g] = drop_pos_q[g];
      if (pending_q[g] || (ptr_dist(
              alloc_ptr_i, train_ptr_i
          ) < ptr_dist(
              drop_pos_q[g], train_ptr_i
          ))) begin
        drop_pos[g] = alloc_ptr_i;
      end
      drop_now[g] = (drop_q[g] || pending_q[g]) && (train_ptr_i != drop_pos[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
      pending_q <= '0;
      drop_pos_q <= '0;
    end else begin
      pending_q <= record_d;
      for (int g = 0; g < NumGroups; g++) begin
        drop_q[g] <= drop_now[g];
        drop_pos_q[g] <= drop_pos[g];
      end
    end
  end

  // OUTPUTS
  logic [NumGroups-1:0] gated;

  assign gated = pwr_off_q ? off_q : '0;

  always_comb begin
    sweep_o = '0;
    sweep_o.active = active_now;
    sweep_o.off = off_now;
    sweep_o.drop = drop_now;
    sweep_o.asid_only = asid_only_q;
    sweep_o.asid_hash = asid_hash_q;
    sweep_o.row = row_q;
  end

  // The enables go straight to the clock-gate latches ahead of the edge.
  assign clk_en_o = (group_busy_i | active_now) & ~gated;
  assign tage_pwr_off_o = pwr_off_q;
  assign l2_pwr_off_o = pwr_off_q;
  assign l2_hold_o = transfer || hold_q;

  assign maint_ready_o = maint_ready_q;
  assign maint_done_o = maint_done_q;
  assign pwr_ack_o = pwr_ack_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_known_groups_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((active_now | off_now) & ~(BuiltGroups | FlushAllGroups)) == '0);

  a_sweep_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == PM_SWEEP) == (active_now != '0) || park_at_reset);

  // The sampled reset in the antecedent skips the release edge, at which the
  // registers still see reset
  a_row_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && state_q == PM_SWEEP && !sweep_last && (!asid_only_q || second_q) |=>
                   state_q == PM_SWEEP && row_q == $past(
      row_q
  ) + SweepRowW'(1));

  a_sweep_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && state_q == PM_SWEEP && sweep_last |=> state_q == PM_IDLE);

  a_gated_groups_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gated & group_busy_i) == '0);

  a_busy_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (clk_en_o & group_busy_i) == group_busy_i);

  a_power_groups_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (off_now & ~PowerGroups) == '0);

  a_down_when_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pwr_off_q |-> off_q[GRP_TAGE] && !active_q[GRP_TAGE]);

  a_ack_when_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pwr_ack_q |-> off_q != '0 || (state_q == PM_SWEEP && kind_q == SWEEP_WAKE));

  a_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   maint_ready_q |-> state_q == PM_IDLE && active_q == '0);

  a_done_after_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   maint_done_q |-> state_q == PM_IDLE && $past(
      state_q
  ) == PM_SWEEP);

  // L2 HOLD
  a_hold_during_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hold_q == (req_valid_q || state_q == PM_DRAIN ||
                              (state_q == PM_SWEEP && kind_q == SWEEP_MAINT) || maint_done_q));

  // HANDSHAKES
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pwr_ack_q && !maint_ready_q && !maint_done_q);

  a_ack_rise_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $rose(pwr_ack_q) |-> pwr_req_q && pwr_off_q && off_now == PowerGroups);

  a_ack_fall_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $fell(pwr_ack_q) |-> !pwr_req_q && off_now == '0 && active_now == '0);

  // PARKED GROUPS
  a_parked_not_swept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (active_now & off_now) == '0);

  a_parked_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) off_now == '0 || off_now == PowerGroups);

  a_down_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pwr_off_q |-> off_now == PowerGroups && (clk_en_o & PowerGroups) == '0);

  // A parked group leaves the parked set only into its wake sweep
  a_parked_until_wake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni |=> ($past(off_now) & ~(off_now | active_now)) == '0);

  a_down_after_s2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && !fresh_q && !pwr_off_q && s2_tage_i |=> !pwr_off_q);

  a_up_with_wake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && pwr_off_q |=> pwr_off_q || (active_now & PowerGroups) == PowerGroups);

  // SWEEP LENGTH
  // Rows step once per cycle from 0, every two cycles for the ASID sweep, and the sweep ends
  // after its last row.
  localparam int unsigned RunW = SweepRowW + 2;

  logic [RunW-1:0] sweep_run_q;  // cycles of the sweep before this one
  logic            asid_only_before_q;

  function automatic logic [RunW-1:0] sweep_length(logic asid_only);
    return asid_only ? RunW'(2 << SweepRowW) : RunW'(1 << SweepRowW);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_run_q <= '0;
      asid_only_before_q <= 1'b0;
    end else begin
      sweep_run_q <= (active_now != '0) ? sweep_run_q + RunW'(1) : '0;
      asid_only_before_q <= asid_only_q;
    end
  end

  a_sweep_row_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_now != '0 |-> sweep_run_q < sweep_length(asid_only_q) &&
                   row_q == (asid_only_q ? SweepRowW'(sweep_run_q >> 1) : SweepRowW'(sweep_run_q)));

  a_sweep_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_now == '0 && sweep_run_q != '0 |->
                   sweep_run_q == sweep_length(asid_only_before_q));

  // MAINTENANCE TIME
  // The limit holds when training reaches the recorded commit position within DrainLimit
  // cycles of acceptance. A slower drain only clears the check for that operation.
  localparam int unsigned DrainLimit = 68;
  localparam int unsigned DoneLimit = 1100;
  localparam int unsigned AgeW = 11;

  logic            op_pending_q;
  logic [AgeW-1:0] op_age_q;
  ftq_ptr_t        op_mark_q;
  ftq_ptr_t        op_mark;
  logic            op_slow_q;  // training missed the mark at DrainLimit
  logic            op_transfer;
  logic            op_reached;

  assign op_transfer = maint_valid_i && maint_ready_o;
  assign op_mark = (op_age_q == AgeW'(1)) ? commit_ptr_i : op_mark_q;
  assign op_reached = ptr_dist(train_ptr_i, op_mark) <= ptr_dist(commit_ptr_i, op_mark);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_pending_q <= 1'b0;
      op_age_q <= '0;
      op_mark_q <= '0;
      op_slow_q <= 1'b0;
    end else begin
      if (op_transfer) begin
        op_pending_q <= 1'b1;
        op_age_q <= AgeW'(1);
        op_slow_q <= 1'b0;
      end else if (maint_done_q) begin
        op_pending_q <= 1'b0;
        op_age_q <= '0;
      end else if (op_pending_q && (op_age_q != '1)) begin
        op_age_q <= op_age_q + AgeW'(1);
      end
      if (op_pending_q && (op_age_q >= AgeW'(DrainLimit)) && !op_reached) begin
        op_slow_q <= 1'b1;
      end
      op_mark_q <= op_mark;
    end
  end

  a_one_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_transfer |-> !op_pending_q);

  a_done_for_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_done_q |-> op_pending_q);

  a_done_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_pending_q && !op_slow_q |-> op_age_q <= AgeW'(DoneLimit));
`endif

endmodule
