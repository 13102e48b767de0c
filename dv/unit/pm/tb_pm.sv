// Unit testbench of the sweep and clock-enable controller.
module tb_pm;
  import bkw_pkg::*;

  localparam int unsigned SweepCycles = 512;
  localparam int unsigned WatchdogCycles = 9000;
  localparam int unsigned MaxReports = 20;
  localparam logic [NumGroups-1:0] Swept = 6'b011111;  // BTB, bimodal, TAGE, corrector and indirect groups

  // DUT
  logic                           clk;
  logic                           rst_n;
  logic                           maint_valid;
  logic                           maint_ready;
  bkw_maint_req_t                 maint;
  logic                           maint_done;
  logic                           pwr_req;
  logic                           pwr_ack;
  logic           [NumGroups-1:0] group_busy;
  bkw_sweep_t                     sweep;
  logic           [NumGroups-1:0] clk_en;

  bkw_pm dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .maint_valid_i(maint_valid),
      .maint_ready_o(maint_ready),
      .maint_i      (maint),
      .maint_done_o (maint_done),
      .pwr_req_i    (pwr_req),
      .pwr_ack_o    (pwr_ack),
      .group_busy_i (group_busy),
      .sweep_o      (sweep),
      .clk_en_o     (clk_en)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // RESULTS
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxReports) begin
        $display("FAIL at %0t: %s", $time, what);
      end
    end
  endfunction

  // STIMULUS
  function automatic void drive_random();
    group_busy = NumGroups'($urandom());
    maint_valid = 1'($urandom());
    maint.op = maint_op_e'($urandom_range(0, 2));
    maint.asid = asid_t'($urandom());
    pwr_req = 1'($urandom());
  endfunction

  function automatic void check_handshakes(string when);
    check(!maint_ready && !maint_done && !pwr_ack, {"handshake outputs low ", when});
  endfunction

  // Cycle n after reset, checked in the middle of the cycle
  task automatic check_cycle(int n);
    logic [NumGroups-1:0] expect_active;
    @(negedge clk);
    drive_random();
    #1;
    expect_active = (n < SweepCycles) ? Swept : '0;
    check(sweep.active == expect_active, $sformatf("sweep groups in cycle %0d", n));
    if (n < SweepCycles) begin
      check(sweep.row == SweepRowW'(n), $sformatf("sweep row %0d in cycle %0d", sweep.row, n));
    end
    check(clk_en == (group_busy | expect_active), $sformatf("clock enables in cycle %0d", n));
    check_handshakes("after reset");
  endtask

  // Assert reset across a few edges, then release it just after a rising edge
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      drive_random();
      #1;
      check_handshakes("in reset");
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // MAINTENANCE AND POWER PROBES
  // These follow the interface rules for maintenance and reduced mode, which the controller
  // does not serve yet, so they run only on request.
  localparam logic [NumGroups-1:0] PowerGroups = 6'b011100;  // TAGE, corrector, indirect
  localparam int unsigned DoneBound = 1100;

  task automatic quiet_inputs();
    maint_valid = 1'b0;
    maint = '0;
    pwr_req = 1'b0;
    group_busy = '0;
  endtask

  // A fence.i after the post-reset sweep is accepted, sweeps the BTB group and finishes in time
  task automatic probe_maint();
    int accepted = -1;
    int done = -1;
    bit btb_swept = 0;
    quiet_inputs();
    apply_reset(2);
    repeat (SweepCycles + 2) @(negedge clk);
    maint_valid = 1'b1;
    maint.op = MAINT_FENCE_I;
    for (int n = 0; n < 64 && accepted < 0; n++) begin
      @(posedge clk);
      if (maint_ready) accepted = n;
      @(negedge clk);
    end
    maint_valid = 1'b0;
    check(accepted >= 0, "fence.i is accepted after the post-reset sweep");
    for (int n = 0; n <= DoneBound && done < 0; n++) begin
      @(negedge clk);
      if (sweep.active[GRP_BTB]) btb_swept = 1;
      if (maint_done) done = n;
    end
    check(done >= 0, "maint_done pulses within 1,100 cycles of acceptance");
    check(btb_swept, "fence.i sweeps the BTB group");
  endtask

  // With pwr_req high as reset ends, the power-down groups stay out of the sweep and the
  // acknowledge rises once the other groups are swept
  task automatic probe_pwr_at_reset();
    int ack = -1;
    int swept_cycles = 0;
    quiet_inputs();
    pwr_req = 1'b1;
    apply_reset(2);
    for (int n = 0; n < SweepCycles + 64 && ack < 0; n++) begin
      @(negedge clk);
      #1;
      if (n < SweepCycles && (sweep.active & PowerGroups) != '0) swept_cycles++;
      if (pwr_ack) ack = n;
    end
    check(swept_cycles == 0, $sformatf(
          "power-down groups parked in the post-reset sweep (swept in %0d cycles)", swept_cycles));
    check(ack >= 0, "pwr_ack rises after the post-reset sweep of the other groups");

    // Wake sweeps the parked groups, then the acknowledge falls. The controller lowers its
    // request only after it has seen the acknowledge.
    if (ack >= 0) begin
      pwr_req = 1'b0;
      ack = 1;
      for (int n = 0; n < 2 * SweepCycles && ack != 0; n++) begin
        @(negedge clk);
        if (n == 4)
          check((sweep.active & PowerGroups & Swept) != '0, "wake sweeps the parked groups");
        ack = pwr_ack;
      end
      check(ack == 0, "pwr_ack falls after the wake sweep");
    end
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    maint_valid = 1'b0;
    maint = '0;
    pwr_req = 1'b0;
    group_busy = '0;
    #1;
    check_handshakes("at time zero");

    // Full sweep and a long idle stretch
    apply_reset(3);
    for (int n = 0; n < SweepCycles + 300; n++) begin
      check_cycle(n);
    end

    // Reset in the middle of a sweep starts it again from row 0
    apply_reset(2);
    for (int n = 0; n < 200; n++) begin
      check_cycle(n);
    end
    apply_reset(1);
    for (int n = 0; n < SweepCycles + 100; n++) begin
      check_cycle(n);
    end

    if ($test$plusargs("probe_pm_maint")) probe_maint();
    if ($test$plusargs("probe_pm_pwr_at_reset")) probe_pwr_at_reset();

    if (failed != 0) begin
      $error("sweep controller mismatches");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
