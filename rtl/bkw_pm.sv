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
    input  logic       [NumGroups-1:0] group_busy_i,
    output sweep_t                     sweep_o,
    output logic       [NumGroups-1:0] clk_en_o
);

  localparam logic [NumGroups-1:0] BuiltGroups = (NumGroups'(1) << GRP_BTB) |
                                                 (NumGroups'(1) << GRP_BIM) |
                                                 (NumGroups'(1) << GRP_TAGE) |
                                                 (NumGroups'(1) << GRP_SC) |
                                                 (NumGroups'(1) << GRP_IND);
  localparam logic [SweepRowW-1:0] LastRow = '1;

  typedef enum logic [1:0] {
    PM_SWEEP,  // post-reset sweep of the built groups
    PM_IDLE
  } state_e;

  // STATE
  state_e                 state_q;
  state_e                 state_d;
  logic   [NumGroups-1:0] active_q;
  logic   [NumGroups-1:0] active_d;
  logic   [SweepRowW-1:0] row_q;
  logic   [SweepRowW-1:0] row_d;
  logic                   maint_ready_q;
  logic                   maint_ready_d;
  logic                   maint_done_q;
  logic                   maint_done_d;
  logic                   pwr_ack_q;
  logic                   pwr_ack_d;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    active_d = active_q;
    row_d = row_q;

    unique case (state_q)
      PM_SWEEP: begin
        row_d = row_q + SweepRowW'(1);
        if (row_q == LastRow) begin
          state_d  = PM_IDLE;
          active_d = '0;
        end
      end
      default: begin
      end
    endcase

    // Maintenance and reduced mode are not served, so their handshakes stay idle.
    maint_ready_d = 1'b0;
    maint_done_d = 1'b0;
    pwr_ack_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PM_SWEEP;
      active_q <= BuiltGroups;
      row_q <= '0;
      maint_ready_q <= 1'b0;
      maint_done_q <= 1'b0;
      pwr_ack_q <= 1'b0;
    end else begin
      state_q <= state_d;
      active_q <= active_d;
      row_q <= row_d;
      maint_ready_q <= maint_ready_d;
      maint_done_q <= maint_done_d;
      pwr_ack_q <= pwr_ack_d;
    end
  end

  // OUTPUTS
  always_comb begin
    sweep_o = '0;
    sweep_o.active = active_q;
    sweep_o.row = row_q;
  end

  // The enables go straight to the clock-gate latches ahead of the edge.
  assign clk_en_o = group_busy_i | active_q;

  assign maint_ready_o = maint_ready_q;
  assign maint_done_o = maint_done_q;
  assign pwr_ack_o = pwr_ack_q;

  // Maintenance and power requests are not read yet
  logic unused_requests;
  assign unused_requests = ^{maint_valid_i, maint_i, pwr_req_i, Cfg};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_built_groups_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (active_q & ~BuiltGroups) == '0);

  a_sweep_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == PM_SWEEP) == (active_q != '0));

  // The sampled reset in the antecedent skips the release edge, at which the
  // registers still see reset
  a_row_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && state_q == PM_SWEEP && row_q != LastRow |=>
                   state_q == PM_SWEEP && row_q == $past(
      row_q
  ) + SweepRowW'(1));

  a_sweep_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && state_q == PM_SWEEP && row_q == LastRow |=> state_q == PM_IDLE);

  a_busy_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (clk_en_o & group_busy_i) == group_busy_i);

  a_handshakes_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !maint_ready_o && !maint_done_o && !pwr_ack_o);
`endif

endmodule
