// Unit testbench of the sweep, maintenance and reduced-mode controller.
module tb_pm;
  import bkw_pkg::FtqIdxW, bkw_pkg::SweepRowW, bkw_pkg::NumGroups,
      bkw_pkg::ftq_ptr_t, bkw_pkg::asid_t, bkw_pkg::asid_hash_t,
      bkw_pkg::maint_op_e, bkw_pkg::bkw_maint_req_t, bkw_pkg::bkw_sweep_t, bkw_pkg::MAINT_FLUSH_ALL,
      bkw_pkg::MAINT_FLUSH_ASID, bkw_pkg::MAINT_FENCE_I;
  import bkw_ref_rules_pkg::*;

  localparam int unsigned SweepCycles = 512;
  localparam int unsigned AsidSweepCycles = 1024;
  localparam int unsigned DoneBound = 1100;
  localparam int unsigned Depth = 48;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned MaxReports = 20;
  localparam logic [NumGroups-1:0] Built = 7'b1011111;  // all but the return stack
  localparam logic [NumGroups-1:0] PowerGroups = 7'b1011100;  // TAGE, corrector, indirect, L2
  localparam logic [NumGroups-1:0] AllGroups = 7'b1011111;
  localparam logic [NumGroups-1:0] TargetGroups = 7'b1010001;  // BTB, indirect, L2

  // DUT
  logic                           clk;
  logic                           rst_n;
  logic                           maint_valid;
  logic                           maint_ready;
  bkw_maint_req_t                 maint;
  logic                           maint_done;
  logic                           pwr_req;
  logic                           pwr_ack;
  ftq_ptr_t                       commit_ptr;
  ftq_ptr_t                       train_ptr;
  ftq_ptr_t                       alloc_ptr;
  logic                           s2_tage;
  logic           [NumGroups-1:0] group_busy;
  bkw_sweep_t                     sweep;
  logic                           tage_pwr_off;
  logic                           l2_pwr_off;
  logic                           l2_hold;
  logic           [NumGroups-1:0] clk_en;

  bkw_pm dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .maint_valid_i (maint_valid),
      .maint_ready_o (maint_ready),
      .maint_i       (maint),
      .maint_done_o  (maint_done),
      .pwr_req_i     (pwr_req),
      .pwr_ack_o     (pwr_ack),
      .commit_ptr_i  (commit_ptr),
      .train_ptr_i   (train_ptr),
      .alloc_ptr_i   (alloc_ptr),
      .s2_tage_i     (s2_tage),
      .group_busy_i  (group_busy),
      .sweep_o       (sweep),
      .tage_pwr_off_o(tage_pwr_off),
      .l2_pwr_off_o  (l2_pwr_off),
      .l2_hold_o     (l2_hold),
      .clk_en_o      (clk_en)
  );

  `include "bkw_unit_time_check.svh"

  // FTQ POINTERS
  // Positions count entries from zero without wrapping, and the pointers the DUT sees are
  // taken modulo the queue depth with the lap parity as the wrap bit.
  int alloc_pos;
  int commit_pos;
  int train_pos;
  int commit_lag;  // commits seen by the training stage one cycle late

  function automatic ftq_ptr_t to_ptr(int pos);
    return {1'((pos / Depth) % 2), FtqIdxW'(pos % Depth)};
  endfunction

  always_comb begin
    alloc_ptr  = to_ptr(alloc_pos);
    commit_ptr = to_ptr(commit_pos);
    train_ptr  = to_ptr(train_pos);
  end

  // Traffic knobs, in percent per cycle
  int alloc_rate = 0;
  int commit_rate = 0;
  int train_rate = 0;
  int redirect_rate = 0;

  // Moves the pointers at a rising edge. Training follows commits one cycle late, as the
  // FTQ stages an entry after its commit.
  task automatic move_pointers();
    int stage_limit;
    stage_limit = commit_lag;
    commit_lag  = commit_pos;
    if (train_pos < stage_limit && $urandom_range(99) < train_rate) train_pos++;
    if (commit_pos < alloc_pos && $urandom_range(99) < commit_rate) commit_pos++;
    if (commit_pos < alloc_pos && $urandom_range(99) < commit_rate) commit_pos++;
    if (alloc_pos > commit_pos + 1 && $urandom_range(99) < redirect_rate) begin
      alloc_pos = $urandom_range(commit_pos + 1, alloc_pos - 1);
    end else if (alloc_pos - train_pos < Depth && $urandom_range(99) < alloc_rate) begin
      alloc_pos++;
    end
  endtask

  // REFERENCE MODEL
  // Written from the interface note (Maintenance, Reduced mode, Meeting requests, Reset) and
  // the sweep rules of the prediction note, one cycle at a time.
  typedef enum int {
    M_SWEEP,
    M_IDLE,
    M_DRAIN,
    M_PARK
  } m_phase_e;

  typedef enum int {
    K_RESET,
    K_MAINT,
    K_WAKE
  } m_kind_e;

  m_phase_e m_phase;
  m_kind_e m_kind;
  logic [NumGroups-1:0] m_active;
  logic [NumGroups-1:0] m_off;
  bit m_asid_only;
  asid_hash_t m_hash;
  int m_cycle;  // cycles spent in the current sweep
  int m_length;  // cycles of the current sweep
  bit m_first;  // first cycle after reset
  bit m_ready;
  bit m_done;
  bit m_ack;
  bit m_down;
  bit m_accepted;
  bkw_maint_req_t m_req;
  bit m_req_sampled;
  int m_commit_mark;
  int m_landed_at;  // cycle from which the sweep may start, or -1 while draining
  int m_now;
  bit [NumGroups-1:0] m_drop_set;
  bit [NumGroups-1:0] m_drop_taking;
  int m_drop_pos[NumGroups];
  bit m_hold;  // after a transfer edge, up to its done pulse

  function automatic void model_reset();
    m_phase = M_SWEEP;
    m_kind = K_RESET;
    m_active = Built;
    m_off = '0;
    m_asid_only = 0;
    m_hash = '0;
    m_cycle = 0;
    m_length = SweepCycles;
    m_first = 1;
    m_ready = 0;
    m_done = 0;
    m_ack = 0;
    m_down = 0;
    m_accepted = 0;
    m_drop_set = '0;
    m_drop_taking = '0;
    m_hold = 0;
  endfunction

  // Values the model shows in the current cycle
  function automatic logic [NumGroups-1:0] exp_active();
    return (m_first && m_req_sampled) ? (m_active & ~PowerGroups) : m_active;
  endfunction

  function automatic logic [NumGroups-1:0] exp_off();
    return (m_first && m_req_sampled) ? (m_off | PowerGroups) : m_off;
  endfunction

  function automatic int exp_drop_pos(int g);
    if (m_drop_taking[g]) return alloc_pos;
    return (alloc_pos < m_drop_pos[g]) ? alloc_pos : m_drop_pos[g];
  endfunction

  function automatic logic [NumGroups-1:0] exp_groups(bkw_maint_req_t req);
    return (req.op == MAINT_FLUSH_ALL) ? AllGroups : TargetGroups;
  endfunction

  // Entries allocated before a sweep ends drop their writes to the swept groups
  function automatic logic [NumGroups-1:0] exp_drop();
    logic [NumGroups-1:0] drop;
    for (int g = 0; g < NumGroups; g++) begin
      drop[g] = (m_drop_set[g] || m_drop_taking[g]) && train_pos < exp_drop_pos(g);
    end
    return drop;
  endfunction

  function automatic int exp_row();
    return m_asid_only ? m_cycle / 2 : m_cycle;
  endfunction

  // Advances the model over a rising edge, with the inputs of the ending cycle
  function automatic void model_edge();
    bit transfer;
    bit power_step;
    logic [NumGroups-1:0] active;
    logic [NumGroups-1:0] off;
    logic [NumGroups-1:0] drop;
    bit first;
    bit req_sampled;
    bit ack_before;
    bit done_before;
    m_phase_e phase_before;

    active = exp_active();
    off = exp_off();
    drop = exp_drop();
    first = m_first;
    req_sampled = m_req_sampled;
    transfer = maint_valid && m_ready;
    ack_before = m_ack;
    phase_before = m_phase;
    done_before = m_done;
    m_done = 0;

    // L2 hold
    if (transfer) begin
      m_hold = 1;
    end else if (done_before) begin
      m_hold = 0;
    end

    // drop positions
    for (int g = 0; g < NumGroups; g++) begin
      m_drop_pos[g] = exp_drop_pos(g);
      m_drop_set[g] = drop[g];
    end
    m_drop_taking = '0;

    m_active = active;
    m_off = off;
    if (first && req_sampled) m_down = 1;
    m_first = 0;

    case (m_phase)
      M_SWEEP: begin
        m_cycle++;
        if (m_cycle == m_length) begin
          m_phase = M_IDLE;
          m_active = '0;
          m_asid_only = 0;
          m_cycle = 0;
          if (m_kind == K_RESET) begin
            m_ack = off != '0 && req_sampled;
          end else begin
            m_drop_taking = active;
            if (m_kind == K_MAINT) m_done = 1;
            if (m_kind == K_WAKE) begin
              m_off = '0;
              m_ack = 0;
            end
          end
        end
      end
      M_IDLE: begin
        power_step = !m_ready && !m_accepted;
        if (m_accepted) begin
          m_phase = M_DRAIN;
          m_commit_mark = commit_pos;
          m_landed_at = (train_pos >= m_commit_mark) ? m_now + 8 : -1;
        end else if (power_step && !m_ack && req_sampled) begin
          m_phase = M_PARK;
          m_off   = off | PowerGroups;
        end else if (power_step && (m_ack || off != '0) && !req_sampled) begin
          m_phase = M_SWEEP;
          m_kind = K_WAKE;
          m_active = off;
          m_off = '0;
          m_length = SweepCycles;
          m_down = 0;
        end
      end
      M_DRAIN: begin
        // Every write of an entry accepted in cycle e has landed by e+8, and the train
        // pointer passes the mark in the cycle after the last acceptance.
        if (m_landed_at < 0 && train_pos >= m_commit_mark) m_landed_at = m_now + 8;
        if (m_landed_at >= 0 && m_now + 1 == m_landed_at) begin
          m_phase = M_SWEEP;
          m_kind = K_MAINT;
          m_active = exp_groups(m_req) & ~off;
          m_asid_only = m_req.op == MAINT_FLUSH_ASID;
          m_hash = asid_hash(m_req.asid);
          m_length = m_asid_only ? AsidSweepCycles : SweepCycles;
        end
      end
      default: begin
        if (!s2_tage) begin
          m_phase = M_IDLE;
          m_down  = 1;
          m_ack   = 1;
        end
      end
    endcase

    // Ready only while idle with no power step due
    m_ready = m_phase == M_IDLE && !transfer && !m_accepted && !m_done && (m_ack == ack_before) &&
        (((m_ack == req_sampled) && (m_ack || m_off == '0)) ||
         (phase_before != M_IDLE && maint_valid));
    m_accepted = transfer;
    if (transfer) m_req = maint;
    m_req_sampled = pwr_req;
    m_now++;
  endfunction

  // COMPARISON
  int compared = 0;

  function automatic void compare(string when);
    logic [NumGroups-1:0] active;
    logic [NumGroups-1:0] gated;
    active = exp_active();
    gated  = m_down ? m_off : '0;
    compared++;
    check(sweep.active == active, $sformatf(
          "%s: sweep groups %b, expected %b", when, sweep.active, active));
    check(sweep.off == exp_off(), $sformatf(
          "%s: parked groups %b, expected %b", when, sweep.off, exp_off()));
    check(sweep.drop == exp_drop(), $sformatf(
          "%s: drop groups %b, expected %b", when, sweep.drop, exp_drop()));
    if (active != '0) begin
      check(sweep.row == SweepRowW'(exp_row()), $sformatf(
            "%s: sweep row %0d, expected %0d", when, sweep.row, exp_row()));
      check(sweep.asid_only == m_asid_only, {when, ": ASID-only flag"});
      if (m_asid_only) check(sweep.asid_hash == m_hash, {when, ": ASID hash"});
    end
    check(maint_ready == m_ready, $sformatf(
          "%s: maint_ready %b, expected %b", when, maint_ready, m_ready));
    check(maint_done == m_done, $sformatf("%s: maint_done %b, expected %b", when, maint_done, m_done
          ));
    check(pwr_ack == m_ack, $sformatf("%s: pwr_ack %b, expected %b", when, pwr_ack, m_ack));
    check(tage_pwr_off == m_down, $sformatf(
          "%s: TAGE power-down %b, expected %b", when, tage_pwr_off, m_down));
    check(l2_pwr_off == m_down, $sformatf(
          "%s: L2 power-down %b, expected %b", when, l2_pwr_off, m_down));
    check(l2_hold == (m_hold || (maint_valid && m_ready)), $sformatf(
          "%s: L2 hold %b, expected %b", when, l2_hold, m_hold || (maint_valid && m_ready)));
    check(clk_en == ((group_busy & ~gated) | active), $sformatf(
          "%s: clock enables %b, expected %b", when, clk_en, (group_busy & ~gated) | active));
  endfunction

  // CYCLE LOOP
  // Inputs change just after the falling edge, the outputs are compared a little later, and
  // the model and the pointers move at the rising edge.
  bit in_reset;
  bit random_busy = 1;
  string phase_name = "start";

  always @(posedge clk) begin
    if (in_reset) begin
      model_reset();
      m_req_sampled = pwr_req;
    end else begin
      model_edge();
    end
  end

  always @(negedge clk) begin
    if (!in_reset) move_pointers();
  end

  task automatic cycle();
    @(negedge clk);
    if (random_busy) group_busy = NumGroups'($urandom()) & ~(m_down ? m_off : '0);
    #1;
    if (!in_reset) compare(phase_name);
  endtask

  task automatic cycles(int n);
    repeat (n) cycle();
  endtask

  // Reset across a few edges, released just after a rising edge
  task automatic apply_reset(int edges);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1;
    alloc_pos = 0;
    commit_pos = 0;
    train_pos = 0;
    commit_lag = 0;
    maint_valid = 1'b0;
    repeat (edges) begin
      @(negedge clk);
      #1;
      check(!maint_ready && !maint_done && !pwr_ack, "handshakes low in reset");
      check(!l2_hold, "L2 hold low in reset");
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    in_reset = 0;
  endtask

  // Holds the request until the transfer and returns the cycles waited
  task automatic request(maint_op_e op, asid_t asid, output int waited);
    waited = 0;
    @(negedge clk);
    maint_valid = 1'b1;
    maint.op = op;
    maint.asid = asid;
    forever begin
      #1;
      compare(phase_name);
      @(posedge clk);
      if (maint_ready) break;
      waited++;
      @(negedge clk);
    end
    @(negedge clk);
    maint_valid = 1'b0;
    maint = '0;
    #1;
    compare(phase_name);
  endtask

  // Cycles until maint_done, or -1 after the bound
  task automatic wait_done(int bound, output int took);
    took = -1;
    for (int n = 1; n <= bound && took < 0; n++) begin
      cycle();
      if (maint_done) took = n;
    end
  endtask

  task automatic wait_ack(logic level, int bound, output int took);
    took = -1;
    for (int n = 1; n <= bound && took < 0; n++) begin
      cycle();
      if (pwr_ack == level) took = n;
    end
  endtask

  task automatic quiet();
    alloc_rate = 0;
    commit_rate = 0;
    train_rate = 0;
    redirect_rate = 0;
    maint_valid = 1'b0;
    maint = '0;
    s2_tage = 1'b0;
  endtask

  // Every case starts from a reset with quiet traffic
  task automatic start_case(string name, logic request, int edges = 2);
    phase_name = name;
    quiet();
    pwr_req = request;
    apply_reset(edges);
  endtask

  // CASES
  // Post-reset sweep rows and the idle stretch after it, with a reset in the middle
  task automatic case_reset_sweep();
    start_case("post-reset sweep", 1'b0, 3);
    for (int n = 0; n < SweepCycles; n++) begin
      cycle();
      check(sweep.active == Built && sweep.row == SweepRowW'(n), $sformatf(
            "post-reset sweep row %0d", n));
    end
    cycles(50);
    check(maint_ready && sweep.active == '0, "ready after the post-reset sweep");
    apply_reset(2);
    cycles(200);
    apply_reset(1);
    cycles(SweepCycles + 20);
  endtask

  // Each operation after the sweep: groups, length, done timing and the drop position
  task automatic case_operation(maint_op_e op, asid_t asid);
    int waited;
    int took;
    int swept;
    int drop_cycles;
    logic [NumGroups-1:0] groups;
    start_case($sformatf("operation %s", op.name()), 1'b0);
    cycles(SweepCycles + 2);
    alloc_rate  = 60;
    commit_rate = 20;
    train_rate  = 100;
    cycles(100);
    // 20 committed entries wait for training when the request arrives
    alloc_pos = train_pos + 30;
    commit_pos = train_pos + 20;
    commit_lag = commit_pos;
    train_rate = 0;
    request(op, asid, waited);
    check(waited == 0, "operation accepted at once when idle");
    check(l2_hold, "the L2 is held after the transfer");
    cycles(30);
    check(sweep.active == '0, "no sweep while training lags the commit position");
    train_rate = 100;
    groups = '0;
    swept = 0;
    took = -1;
    for (int n = 1; n <= 2 * DoneBound && took < 0; n++) begin
      cycle();
      if (sweep.active != '0) begin
        swept++;
        groups = sweep.active;
      end
      check(l2_hold, "L2 held up to the done pulse");
      if (maint_done) took = n;
    end
    check(took >= 0, "maint_done pulses");
    cycle();
    check(!l2_hold, "L2 hold falls after the done pulse");
    check(groups == ((op == MAINT_FLUSH_ALL) ? AllGroups : TargetGroups), $sformatf(
          "groups swept %b", groups));
    check(sweep.asid_only == 1'b0, "ASID-only flag ends with the sweep");
    check(swept == ((op == MAINT_FLUSH_ASID) ? AsidSweepCycles : SweepCycles), $sformatf(
          "sweep length %0d", swept));
    // Entries allocated before the sweep ended drop the swept groups' writes when they train
    drop_cycles = 0;
    for (int n = 0; n < 400; n++) begin
      cycle();
      if (sweep.drop != '0) begin
        drop_cycles++;
        check(sweep.drop == groups, "drop groups are the swept groups");
      end
    end
    check(drop_cycles > 0, "entries allocated during the operation drop their writes");
    check(sweep.drop == '0, "drop ends once training reaches the recorded position");
  endtask

  // Done within 1,100 cycles of acceptance when 48 committed entries wait for training and
  // commits keep up
  task automatic case_done_bound();
    int waited;
    int took;
    start_case("done bound", 1'b0);
    cycles(SweepCycles + 2);
    alloc_pos   = Depth;
    commit_pos  = Depth;
    commit_lag  = Depth;
    alloc_rate  = 0;
    commit_rate = 100;
    train_rate  = 100;
    request(MAINT_FLUSH_ASID, 16'h1234, waited);
    wait_done(DoneBound, took);
    check(took >= 0 && took <= DoneBound, $sformatf(
          "flush by ASID done %0d cycles after acceptance, bound %0d", took, DoneBound));
  endtask

  // Reduced mode: park, hold for S2, power down, serve maintenance, wake
  task automatic case_reduced();
    int took;
    int waited;
    int swept;
    start_case("reduced mode", 1'b0);
    cycles(SweepCycles + 2);
    alloc_rate = 50;
    commit_rate = 40;
    train_rate = 100;
    s2_tage = 1'b1;
    @(negedge clk);
    pwr_req = 1'b1;
    cycles(4);
    check(sweep.off == PowerGroups && !maint_ready, "groups parked from the request");
    cycles(10);
    check(!pwr_ack && !tage_pwr_off, "macros stay up while S2 holds TAGE data");
    s2_tage = 1'b0;
    wait_ack(1'b1, 10, took);
    check(took >= 0 && tage_pwr_off, "acknowledge with the macros powered down");
    cycles(20);
    check(maint_ready, "maintenance served in reduced mode");
    request(MAINT_FLUSH_ALL, '0, waited);
    wait_done(DoneBound, took);
    check(took >= 0 && pwr_ack, "flush all in reduced mode keeps the acknowledge");
    cycles(5);
    // wake
    @(negedge clk);
    pwr_req = 1'b0;
    swept = 0;
    took = -1;
    for (int n = 1; n < 2 * SweepCycles && took < 0; n++) begin
      cycle();
      if ((sweep.active & PowerGroups) == PowerGroups) swept++;
      if (!pwr_ack) took = n;
    end
    check(swept == SweepCycles, $sformatf("wake sweep of %0d cycles", swept));
    check(took >= 0 && sweep.off == '0, "acknowledge falls and the groups open after wake");
    cycles(300);
  endtask

  // Power request and maintenance request in one idle cycle, and a power request during an
  // operation
  task automatic case_pairings();
    int waited;
    int took;
    start_case("pairings", 1'b0);
    cycles(SweepCycles + 2);
    @(negedge clk);
    pwr_req = 1'b1;
    maint_valid = 1'b1;
    maint.op = MAINT_FENCE_I;
    #1;
    compare(phase_name);
    @(negedge clk);
    maint_valid = 1'b0;
    #1;
    compare(phase_name);
    check(sweep.off == '0, "maintenance runs before parking");
    wait_done(DoneBound, took);
    check(took >= 0 && !pwr_ack, "operation done before the acknowledge");
    wait_ack(1'b1, 20, took);
    check(took >= 0, "power request served after the operation");
    // wake with a maintenance request waiting
    @(negedge clk);
    pwr_req = 1'b0;
    cycles(2);
    @(negedge clk);
    maint_valid = 1'b1;
    maint.op = MAINT_FLUSH_ALL;
    for (int n = 0; n < SweepCycles + 10; n++) begin
      #1;
      compare(phase_name);
      @(posedge clk);
      check(!maint_ready || !pwr_ack, "ready stays low during the wake sweep");
      @(negedge clk);
    end
    maint_valid = 1'b0;
    wait_done(DoneBound, took);
    check(took >= 0, "request after wake served");
  endtask

  // A maintenance request and a power request that both wait for the post-reset sweep are served
  // maintenance first
  task automatic case_both_wait();
    int took;
    start_case("both wait for the sweep", 1'b0);
    cycles(100);
    @(negedge clk);
    pwr_req = 1'b1;
    maint_valid = 1'b1;
    maint.op = MAINT_FLUSH_ASID;
    maint.asid = 16'h0042;
    took = -1;
    for (int n = 0; n < SweepCycles && took < 0; n++) begin
      #1;
      compare(phase_name);
      @(posedge clk);
      if (maint_ready) took = n;
      @(negedge clk);
    end
    maint_valid = 1'b0;
    #1;
    compare(phase_name);
    check(took >= 0 && !pwr_ack && sweep.off == '0, "maintenance accepted before parking");
    wait_done(2 * DoneBound, took);
    check(took >= 0 && !pwr_ack, "operation done before the acknowledge");
    wait_ack(1'b1, 20, took);
    check(took >= 0, "power request served after the operation");
    @(negedge clk);
    pwr_req = 1'b0;
    wait_ack(1'b0, 2 * SweepCycles, took);
  endtask

  // With the request high as reset ends, the power-down groups stay parked
  task automatic case_pwr_at_reset();
    int took;
    int swept;
    start_case("parked at reset", 1'b1);
    swept = 0;
    took  = -1;
    for (int n = 1; n < SweepCycles + 64 && took < 0; n++) begin
      cycle();
      if ((sweep.active & PowerGroups) != '0) swept++;
      if (pwr_ack) took = n;
    end
    check(swept == 0, "power-down groups stay out of the post-reset sweep");
    check(took == SweepCycles + 1, $sformatf("acknowledge %0d cycles after reset", took));
    @(negedge clk);
    pwr_req = 1'b0;
    wait_ack(1'b0, 2 * SweepCycles, took);
    check(took > SweepCycles, "wake sweeps the parked groups");
  endtask

  // A controller that lowers its request during the post-reset sweep gets no acknowledge, and
  // the parked groups are swept right after the post-reset sweep
  task automatic case_pwr_withdrawn_at_reset();
    int rose;
    int swept;
    start_case("request withdrawn in the post-reset sweep", 1'b1);
    cycles(100);
    @(negedge clk);
    pwr_req = 1'b0;
    rose = 0;
    swept = 0;
    for (int n = 0; n < 3 * SweepCycles; n++) begin
      cycle();
      if (pwr_ack) rose++;
      if ((sweep.active & PowerGroups) == PowerGroups) swept++;
    end
    check(rose == 0, "no acknowledge without a request");
    check(swept == SweepCycles, $sformatf("parked groups swept for %0d cycles", swept));
    check(sweep.off == '0 && sweep.active == '0, "every group open after both sweeps");
  endtask

  // Reset in the middle of each step starts over with the post-reset sweep
  task automatic case_reset_mid();
    int waited;
    for (int step = 0; step < 4; step++) begin
      start_case("reset mid-operation", 1'b0);
      cycles(SweepCycles + 2);
      alloc_rate  = 50;
      commit_rate = 40;
      train_rate  = 100;
      if (step < 2) begin
        request(MAINT_FLUSH_ASID, 16'h00a5, waited);
        cycles(step == 0 ? 3 : 300);
      end else begin
        @(negedge clk);
        pwr_req = 1'b1;
        cycles(step == 2 ? 2 : 40);
        if (step == 3) begin
          @(negedge clk);
          pwr_req = 1'b0;
          cycles(100);
        end
      end
      pwr_req = 1'b0;
      apply_reset(1);
      for (int n = 0; n < SweepCycles; n++) begin
        cycle();
        check(sweep.active == Built && sweep.row == SweepRowW'(n) && !maint_done, $sformatf(
              "post-reset sweep row %0d after reset in step %0d", n, step));
      end
      cycles(5);
    end
  endtask

  // Random requests, pointers, S2 contents and resets, checked against the model every cycle
  task automatic case_random(int length);
    int   done_pulses = 0;
    int   ack_rises = 0;
    int   asid_sweeps = 0;
    int   drop_cycles = 0;
    int   parked_ops = 0;
    logic ack_before = 1'b0;
    start_case("random", 1'b0);
    for (int n = 0; n < length; n++) begin
      @(negedge clk);
      alloc_rate = 60;
      commit_rate = $urandom_range(10, 90);
      train_rate = $urandom_range(30, 100);
      redirect_rate = 3;
      s2_tage = $urandom_range(99) < 70;
      group_busy = NumGroups'($urandom()) & ~(m_down ? m_off : '0);
      if (!maint_valid || maint_ready) begin
        maint_valid = $urandom_range(99) < 2;
        maint.op = maint_op_e'($urandom_range(0, 2));
        maint.asid = asid_t'($urandom());
      end
      // the controller changes its request only after the acknowledge has followed
      if (pwr_req == pwr_ack && $urandom_range(999) < 3) pwr_req = !pwr_req;
      #1;
      compare(phase_name);
      if (maint_done) done_pulses++;
      if (maint_done && pwr_ack) parked_ops++;
      if (pwr_ack && !ack_before) ack_rises++;
      if (sweep.asid_only && sweep.row == '0) asid_sweeps++;
      if (sweep.drop != '0) drop_cycles++;
      ack_before = pwr_ack;
      if ($urandom_range(19999) == 0) begin
        apply_reset(1 + $urandom_range(2));
      end
    end
    $display(
        "random run: %0d operations done (%0d in reduced mode), %0d acknowledges, %0d drop cycles",
        done_pulses, parked_ops, ack_rises, drop_cycles);
    check(done_pulses > 20 && parked_ops > 0 && ack_rises > 5 && asid_sweeps > 0 && drop_cycles > 0,
          "random run reaches every operation, reduced mode and the drop window");
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    in_reset = 1;
    quiet();
    pwr_req = 1'b0;
    group_busy = '0;
    alloc_pos = 0;
    commit_pos = 0;
    train_pos = 0;
    commit_lag = 0;
    #1;
    check(!maint_ready && !maint_done && !pwr_ack, "handshakes low at time zero");

    case_reset_sweep();
    case_operation(MAINT_FENCE_I, '0);
    case_operation(MAINT_FLUSH_ALL, '0);
    case_operation(MAINT_FLUSH_ASID, 16'hbeef);
    case_done_bound();
    case_reduced();
    case_pairings();
    case_pwr_at_reset();
    case_pwr_withdrawn_at_reset();
    case_both_wait();
    case_reset_mid();
    case_random(150000);

    if (failed != 0) begin
      $error("sweep controller mismatches");
    end
    $display("%0d cycles compared with the model", compared);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
