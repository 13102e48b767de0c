module tb_bpu;
  import bkw_pkg::BKW_CFG, bkw_pkg::bkw_fetch_t, bkw_pkg::bkw_resolve_t, bkw_pkg::bkw_commit_t,
      bkw_pkg::bkw_maint_req_t, bkw_pkg::bkw_ctx_t, bkw_pkg::GRP_TAGE;
  import bkw_ref_rules_pkg::*;
  import bkw_tb_pkg::*;

  localparam int Period = 8;  // time units, only the ratios matter
  localparam int DrainCycles = 400;
  localparam int WatchdogMin = 400_000;

  // DUT PORTS
  logic                 clk;
  logic                 rst_n;
  logic                 test_en;
  logic                 fetch_valid;
  logic                 fetch_ready;
  bkw_fetch_t           fetch;
  logic           [1:0] resolve_valid;
  bkw_resolve_t   [1:0] resolve;
  logic           [1:0] commit_valid;
  bkw_commit_t    [1:0] commit;
  logic                 maint_valid;
  logic                 maint_ready;
  bkw_maint_req_t       maint;
  logic                 maint_done;
  bkw_ctx_t             ctx;
  logic                 pwr_req;
  logic                 pwr_ack;
  int unsigned          mismatches;

  // RTL OUTPUTS
  logic                 rtl_fetch_valid;
  bkw_fetch_t           rtl_fetch;
  logic                 rtl_maint_ready;
  logic                 rtl_maint_done;
  logic                 rtl_pwr_ack;

  bkw_bpu #(
      .Cfg        (BKW_CFG),
      .fetch_t    (bkw_fetch_t),
      .resolve_t  (bkw_resolve_t),
      .commit_t   (bkw_commit_t),
      .maint_req_t(bkw_maint_req_t),
      .ctx_t      (bkw_ctx_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (test_en),
      .fetch_valid_o  (rtl_fetch_valid),
      .fetch_ready_i  (fetch_ready),
      .fetch_o        (rtl_fetch),
      .resolve_valid_i(resolve_valid),
      .resolve_i      (resolve),
      .commit_valid_i (commit_valid),
      .commit_i       (commit),
      .maint_valid_i  (maint_valid),
      .maint_ready_o  (rtl_maint_ready),
      .maint_i        (maint),
      .maint_done_o   (rtl_maint_done),
      .ctx_i          (ctx),
      .pwr_req_i      (pwr_req),
      .pwr_ack_o      (rtl_pwr_ack)
  );

  // The gate-level build runs the netlist beside the RTL. The netlist drives
  // the testbench and must match the RTL's outputs, while the RTL's internal
  // nets feed the monitor.
`ifdef BKW_GATE_NETLIST
  int unsigned gate_compared;

  bkw_tb_gate #(
      .SampleDelay(Period / 4)
  ) gate (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .test_en_i        (test_en),
      .fetch_ready_i    (fetch_ready),
      .resolve_valid_i  (resolve_valid),
      .resolve_i        (resolve),
      .commit_valid_i   (commit_valid),
      .commit_i         (commit),
      .maint_valid_i    (maint_valid),
      .maint_i          (maint),
      .ctx_i            (ctx),
      .pwr_req_i        (pwr_req),
      .rtl_fetch_valid_i(rtl_fetch_valid),
      .rtl_fetch_i      (rtl_fetch),
      .rtl_maint_ready_i(rtl_maint_ready),
      .rtl_maint_done_i (rtl_maint_done),
      .rtl_pwr_ack_i    (rtl_pwr_ack),
      .fetch_valid_o    (fetch_valid),
      .fetch_o          (fetch),
      .maint_ready_o    (maint_ready),
      .maint_done_o     (maint_done),
      .pwr_ack_o        (pwr_ack),
      .compared_o       (gate_compared)
  );
`else
  assign fetch_valid = rtl_fetch_valid;
  assign fetch = rtl_fetch;
  assign maint_ready = rtl_maint_ready;
  assign maint_done = rtl_maint_done;
  assign pwr_ack = rtl_pwr_ack;
`endif

  bkw_tb_monitor monitor (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (test_en),
      .fetch_valid_i  (fetch_valid),
      .fetch_ready_i  (fetch_ready),
      .fetch_i        (fetch),
      .resolve_valid_i(resolve_valid),
      .resolve_i      (resolve),
      .commit_valid_i (commit_valid),
      .commit_i       (commit),
      .maint_valid_i  (maint_valid),
      .maint_ready_i  (maint_ready),
      .maint_i        (maint),
      .maint_done_i   (maint_done),
      .ctx_i          (ctx),
      .pwr_req_i      (pwr_req),
      .pwr_ack_i      (pwr_ack),
      .early_rd_i     (dut.early_rd),
      .bim_rd_i       (dut.bim_rd),
      .late_rd_i      (dut.late_rd),
      .s1_redirect_i  (dut.s1_redirect),
      .s2_redirect_i  (dut.s2_redirect),
      .be_redirect_i  (dut.be_redirect),
      .ftq_wr_i       (dut.ftq_wr),
      .btb_wr_i       (dut.btb_wr),
      .bim_wr_i       (dut.bim_wr),
      .tage_wr_i      (dut.tage_wr),
      .sc_wr_i        (dut.sc_wr),
      .imli_wr_i      (dut.imli_wr),
      .spec_i         (dut.spec),
      .ind_rd_i       (dut.ind_rd),
      .ind_wr_i       (dut.ind_wr),
      .ras_train_i    (dut.ras_train),
      .rule_valid_i   (dut.rule_valid),
      .ras_s0_addr_i  (dut.ras_s0_addr),
      .train_valid_i  (dut.train_valid),
      .train_ready_i  (dut.train_ready),
      .train_entry_i  (dut.train_entry),
      .sweep_i        (dut.sweep),
      .l2_hold_i      (dut.l2_hold),
      .l2_trig_i      (dut.l2_trig),
      .l2_load_i      (dut.l2_load),
      .vic_rd_i       (dut.vic_rd),
      .l2_vic_i       (dut.l2_vic),
      .vic_lost_i     (dut.vic_lost),
      .l2_wr_i        (dut.l2_wr),
      .l2_vic_drop_i  (dut.l2_vic_drop),
      .l2_rd_i        (dut.l2_rd),
      .mismatches_o   (mismatches)
  );

  bkw_tb_cover cover_points (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // INVARIANTS AT THE TOP
  // The early read is not flagged during a sweep, so a sweep excuses the restart. A second
  // redirect in the next cycle discards S0's block, which may then stall.
  a_restart_next_cycle :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    dut.be_redirect.valid ##1 !dut.be_redirect.valid |-> (|dut.sweep.active) ||
        (dut.early_rd.valid && dut.early_rd.pc == $past(
      dut.be_redirect.target
  )))
  else check(0, "S0 did not restart at the redirect target in the next cycle");

  a_fetch_held :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    fetch_valid && !fetch_ready && !dut.be_redirect.valid |=> fetch_valid && $stable(
      fetch
  ))
  else check(0, "the fetch entry was withdrawn or changed before its transfer");

  // REDUCED MODE
  // The parked groups' macros are down from the rise of the acknowledge until the first cycle
  // of the wake sweep, and must see no enable then. Every macro instance checks this through
  // the bound watch.
  logic macros_down;
  logic wake_seen;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) wake_seen <= 1'b0;
    else wake_seen <= pwr_ack && (wake_seen || dut.sweep.active[GRP_TAGE]);

  assign macros_down = pwr_ack && !wake_seen && !dut.sweep.active[GRP_TAGE];

  bind fakeram7_128x64 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram7_2048x39 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram7_256x256 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram7_256x32 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram7_256x34 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram7_64x21 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram7_64x25 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram7_64x256 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram7_64x28 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram_256x128 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram_256x64 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram_32x46 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram_512x8 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram_64x20 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeram_64x22 bkw_tb_macro_watch macro_watch (.enable_i(ce_in));
  bind fakeregfile_128x64 bkw_tb_macro_watch macro_watch (.enable_i(wen_in | ren_in));
  bind fakeregfile_32x46 bkw_tb_macro_watch macro_watch (.enable_i(wen_in | ren_in));
  bind fakeregfile_64x64 bkw_tb_macro_watch macro_watch (.enable_i(wen_in | ren_in));

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  // STIMULUS AND CHECKS
  bkw_env  env;
  bkw_test test;
  bit      trace_on;
  int      since_release;  // rising edges since rst_ni rose
  int      watchdog_limit;
  bit      reset_due;  // a mid-test reset is still to come

  function automatic bkw_sample_t observe();
    bkw_sample_t seen;
    seen.rst_n = rst_n;
    seen.fetch_valid = fetch_valid;
    seen.fetch_ready = fetch_ready;
    seen.fetch = fetch;
    seen.maint_valid = maint_valid;
    seen.maint_ready = maint_ready;
    seen.maint_done = maint_done;
    seen.pwr_ack = pwr_ack;
    seen.pwr_req = pwr_req;
    seen.ctx = ctx;
    seen.early_rd = dut.early_rd;
    seen.bim_rd = dut.bim_rd;
    seen.s1_redirect = dut.s1_redirect;
    seen.s2_redirect = dut.s2_redirect;
    seen.be_redirect = dut.be_redirect;
    seen.ftq_wr = dut.ftq_wr;
    seen.btb_wr = dut.btb_wr;
    seen.bim_wr = dut.bim_wr;
    seen.train_valid = dut.train_valid;
    seen.train_ready = dut.train_ready;
    seen.train_entry = dut.train_entry;
    seen.stall_early = dut.stall_early;
    seen.stall_late = dut.stall_late;
    seen.sweep = dut.sweep;
    seen.sweeping = |dut.sweep.active;
    seen.tage_wr = dut.tage_wr;
    seen.sc_wr = dut.sc_wr;
    seen.imli_wr = dut.imli_wr;
    seen.l2_hold = dut.l2_hold;
    seen.l2_trig = dut.l2_trig;
    seen.l2_load = dut.l2_load;
    seen.vic_rd = dut.vic_rd;
    seen.l2_vic = dut.l2_vic;
    seen.vic_lost = dut.vic_lost;
    seen.l2_wr = dut.l2_wr;
    seen.l2_vic_drop = dut.l2_vic_drop;
    seen.l2_rd = dut.l2_rd;
    seen.since_release = rst_n ? since_release : 0;
    return seen;
  endfunction

  function automatic void print_cycle(bkw_sample_t seen);
    $display(
        "%0t rst %0d wr %0b %0d %h-%0d>%h | fetch %0b%0b %0d %h | res %0b%0b %0d@%0d:%0b %0d@%0d:%0b | com %0b%0b | be %0b %h | s0 %0b %h | s1 %0b s2 %0b | train %0b%0b",
        $time, seen.since_release, seen.ftq_wr.valid, seen.ftq_wr.idx,
        seen.ftq_wr.entry.block.start_pc, seen.ftq_wr.entry.block.end_off,
        seen.ftq_wr.entry.block.target, seen.fetch_valid, seen.fetch_ready, seen.fetch.ftq_idx,
        seen.fetch.start_pc, resolve_valid[0], resolve_valid[1], resolve[0].ftq_idx,
        resolve[0].off, resolve[0].mispredict, resolve[1].ftq_idx, resolve[1].off,
        resolve[1].mispredict, commit_valid[0], commit_valid[1], seen.be_redirect.valid,
        seen.be_redirect.target, seen.early_rd.valid, seen.early_rd.pc, seen.s1_redirect,
        seen.s2_redirect, seen.train_valid, seen.train_ready);
  endfunction

  task automatic idle_inputs();
    resolve_valid = '0;
    resolve = '0;
    commit_valid = '0;
    commit = '0;
    maint_valid = 1'b0;
    maint = '0;
    pwr_req = 1'b0;
  endtask

  // Inputs change at the falling edge and are sampled a quarter period later, so every value
  // seen here is the one the design captures at the next rising edge.
  task automatic run_cycle(bit stop_fetch);
    bkw_sample_t seen;
    @(negedge clk);
    if (!rst_n) since_release = 0;
    else if (since_release < 1_000_000) since_release++;
    if (rst_n && since_release >= 3) env.backend.stale_phase = 0;
    if (!rst_n && !env.backend.stale_phase) begin
      idle_inputs();
    end else begin
      env.backend.drive(resolve_valid, resolve, commit_valid, commit);
      env.maint.drive(maint_valid, maint);
      pwr_req = env.pwr.drive();
    end
    ctx = env.backend.ctx;
    fetch_ready = stop_fetch ? 1'b0 : env.fetch.ready();
    #(Period / 4);
    seen = observe();
    if (trace_on) print_cycle(seen);
    if (env.model == null) env.model = monitor.model;
    env.scoreboard.causes.model = env.model;
    env.scoreboard.step(seen);
    env.maint.observe(seen);
    env.pwr.observe(seen, env.maint.pending_before, env.maint.waiting_before);
    test.on_cycle(env, seen);
    env.backend.observe(rst_n && since_release >= 2 && fetch_valid && fetch_ready, fetch);
    test.observe_cycle(seen, env.backend);
  endtask

  // Reset is asserted and released between the sample and the next rising edge, away from
  // both clock edges.
  task automatic apply_reset(int cycles, bit keep_stale);
    #(Period / 8);
    rst_n = 1'b0;
    env.backend.unit_reset(keep_stale);
    env.scoreboard.reset_seen(env.image.boot_addr);
    repeat (cycles) run_cycle(1'b0);
    #(Period / 8);
    rst_n = 1'b1;
  endtask

  initial begin
    string name;
    int    seed;
    int    cycles;
    rst_n = 1'b0;
    since_release = 0;
    watchdog_limit = WatchdogMin;
    test_en = 1'b0;
    fetch_ready = 1'b0;
    ctx = '0;
    idle_inputs();

    if (!$value$plusargs("test=%s", name)) name = "random";
    trace_on = $test$plusargs("print_cycles");
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom_range(32'h7fff_ffff, 1));
    test = create_test(name);
    if (test == null) abort($sformatf("unknown test %s", name));
    env = new(test, seed);
    env.setup();
    ctx = env.ctx;
    cycles = test.cycles;
    reset_due = test.reset_at >= 0;
    void'($value$plusargs("cycles=%d", cycles));
    if (cycles + DrainCycles + 1000 > watchdog_limit) watchdog_limit = cycles + DrainCycles + 1000;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("ready_pct=%d", env.fetch.ready_pct));
    $display("test %s seed %0d boot %h program %0d instructions", name, seed, env.image.boot_addr,
             env.image.starts.size());

    env.scoreboard.reset_seen(env.image.boot_addr);
    repeat (4) run_cycle(1'b0);
    #(Period / 8);
    rst_n = 1'b1;

    // A reset that keeps stale indices waits until the back end holds a block, so that there is
    // stale traffic to send.
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (reset_due && cycle >= test.reset_at &&
          (!test.unit_reset || env.backend.blocks.size() != 0)) begin
        apply_reset(3 + $urandom_range(4, 0), test.unit_reset);
        reset_due = 1'b0;
      end
      if (test.reset_request) begin
        test.reset_request = 1'b0;
        apply_reset(3 + $urandom_range(4, 0), test.unit_reset);
      end
      run_cycle(1'b0);
      if (env.trace_consumed()) break;
    end
    repeat (DrainCycles) run_cycle(1'b1);

    // FINAL CHECKS
    begin
      automatic int untrained = 0;
      foreach (env.scoreboard.alloc[k]) if (env.scoreboard.alloc[k].committed) untrained++;
      check(untrained == 0, $sformatf("%0d committed entries were never trained", untrained));
    end
    check(env.backend.blocks_committed > 100, "fewer than 100 blocks committed");
    check(env.scoreboard.trains > 100, "fewer than 100 entries trained");
    check(mismatches == 0, $sformatf("the monitor reports %0d mismatches", mismatches));
`ifdef BKW_GATE_NETLIST
    check(gate_compared > 1000, $sformatf("the netlist was compared in only %0d cycles",
                                          gate_compared));
`endif
    test.final_checks(env.backend, env.scoreboard);
    env.final_checks_pm();
    env.report();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "test %s failed", name);
    $finish;
  end

  // WATCHDOG
  // The limit is read every cycle because the test sets it after time zero.
  initial begin
    automatic int elapsed = 0;
    forever begin
      @(posedge clk);
      elapsed++;
      if (elapsed >= watchdog_limit)
        abort($sformatf("watchdog expired after %0d cycles", watchdog_limit));
    end
  end

endmodule
