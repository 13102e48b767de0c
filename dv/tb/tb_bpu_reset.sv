// Power-up of the top level from unknown state, checking the control outputs.
module tb_bpu_reset;
  import bkw_pkg::bkw_fetch_t, bkw_pkg::bkw_resolve_t, bkw_pkg::bkw_commit_t,
      bkw_pkg::bkw_maint_req_t, bkw_pkg::bkw_ctx_t, bkw_pkg::vaddr_t, bkw_pkg::priv_t;
  import bkw_ref_rules_pkg::*;

  localparam int Period = 8;
  localparam int ResetCycles = 4;
  localparam int RunCycles = 1500;  // covers the 512-cycle post-reset sweep
  localparam int FirstFetchCycle = 10;  // the first block is offered four cycles after release
  localparam int SweepEndCycle = 600;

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

`ifdef BKW_GATE_NETLIST
  bkw_bpu_gate dut (
`else
  bkw_bpu dut (
`endif
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (test_en),
      .fetch_valid_o  (fetch_valid),
      .fetch_ready_i  (fetch_ready),
      .fetch_o        (fetch),
      .resolve_valid_i(resolve_valid),
      .resolve_i      (resolve),
      .commit_valid_i (commit_valid),
      .commit_i       (commit),
      .maint_valid_i  (maint_valid),
      .maint_ready_o  (maint_ready),
      .maint_i        (maint),
      .maint_done_o   (maint_done),
      .ctx_i          (ctx),
      .pwr_req_i      (pwr_req),
      .pwr_ack_o      (pwr_ack)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  // CHECKS
  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("%0t CHECK FAILED: %s", $time, message);
    end
  endfunction

  // STIMULUS
  // Every register begins unknown, and the reset input is low from power-up.
  // Inputs are idle. Values change at the falling edge and are sampled a
  // quarter period later.
  initial begin
    int first_fetch;
    int sweep_end;
    int unknown_payload;
    rst_n = 1'b0;
    test_en = 1'b0;
    fetch_ready = 1'b1;
    resolve_valid = '0;
    resolve = '0;
    commit_valid = '0;
    commit = '0;
    maint_valid = 1'b0;
    maint = '0;
    pwr_req = 1'b0;
    ctx = '0;
    ctx.boot_addr = vaddr_t'(64'h8000_0000);
    ctx.priv = priv_t'(3);
    first_fetch = -1;
    sweep_end = -1;
    unknown_payload = 0;

    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      #(Period / 4);
      check(!$isunknown({fetch_valid, maint_ready, maint_done, pwr_ack}),
            $sformatf("control outputs unknown in reset cycle %0d: %b", cycle,
                      {fetch_valid, maint_ready, maint_done, pwr_ack}));
      check({fetch_valid, maint_ready, maint_done, pwr_ack} === 4'b0000,
            "a control output is high during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      #(Period / 4);
      check(!$isunknown({fetch_valid, maint_ready, maint_done, pwr_ack}),
            $sformatf("control outputs unknown in cycle %0d after reset: %b", cycle,
                      {fetch_valid, maint_ready, maint_done, pwr_ack}));
      check(maint_done !== 1'b1 && pwr_ack !== 1'b1,
            $sformatf("maint_done_o or pwr_ack_o high without a request in cycle %0d", cycle));
      if (fetch_valid === 1'b1 && first_fetch < 0) first_fetch = cycle;
      if (maint_ready === 1'b1 && sweep_end < 0) sweep_end = cycle;
      if (fetch_valid === 1'b1 && $isunknown(fetch)) unknown_payload++;
    end

    check(first_fetch >= 0 && first_fetch <= FirstFetchCycle,
          $sformatf("the first block was offered in cycle %0d after reset", first_fetch));
    check(sweep_end >= 0 && sweep_end <= SweepEndCycle,
          $sformatf("maint_ready_o first rose in cycle %0d after reset", sweep_end));
    $display("METRIC first_fetch_cycle %0d", first_fetch);
    $display("METRIC maint_ready_cycle %0d", sweep_end);
    $display("METRIC fetch_unknown_payload_cycles %0d", unknown_payload);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "reset test failed");
    $finish;
  end

endmodule
