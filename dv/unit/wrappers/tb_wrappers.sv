// Unit test of the register file, clock gate and reset synchronizer wrappers.
module tb_wrappers;

  localparam int unsigned NumCases = 4;
  localparam int unsigned MaxCycles = 20000;

  logic clk;
  logic rst_n;
  logic [NumCases-1:0] done;
  int passed[NumCases];
  int failed[NumCases];
  int local_passed;
  int local_failed;
  bit local_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  task automatic expect_bit(string what, logic got, logic expected);
    if (got !== expected) begin
      local_failed++;
      $error("%s: got %b, expected %b at %0t", what, got, expected, $time);
    end else begin
      local_passed++;
    end
  endtask

  // REGISTER FILES
  tb_rf_case #(
      .Depth(32),
      .Width(16)
  ) u_rf_flops (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  tb_rf_case #(
      .Depth(128),
      .Width(64)
  ) u_rf_macro (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  tb_rf_case #(
      .Depth(48),
      .Width(100)
  ) u_rf_wide (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  tb_rf_case #(
      .Depth(256),
      .Width(46)
  ) u_rf_deep (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[3]),
      .passed_o(passed[3]),
      .failed_o(failed[3])
  );

  // Hand-derived tiling: 128x64 is one macro, 48x100 takes two 64x64
  // columns, 256x46 takes eight 32x46 rows
  initial begin
    local_passed = 0;
    local_failed = 0;
    expect_bit("128x64 uses macros", u_rf_macro.u_dut.UseMacros, 1'b1);
    expect_bit("128x64 one row", u_rf_macro.u_dut.Rows == 1, 1'b1);
    expect_bit("48x100 shape 64x64", u_rf_wide.u_dut.Shape == 2, 1'b1);
    expect_bit("48x100 two columns", u_rf_wide.u_dut.Cols == 2, 1'b1);
    expect_bit("256x46 shape 32x46", u_rf_deep.u_dut.Shape == 1, 1'b1);
    expect_bit("256x46 eight rows", u_rf_deep.u_dut.Rows == 8, 1'b1);
    expect_bit("32x16 uses flops", u_rf_flops.u_dut.UseMacros, 1'b0);
  end

  // CLOCK GATE
  logic gate_en;
  logic gate_test_en;
  logic gated_clk;
  int   gated_edges;

  bkw_clock_gate u_clock_gate (
      .clk_i    (clk),
      .en_i     (gate_en),
      .test_en_i(gate_test_en),
      .clk_o    (gated_clk)
  );

  always @(posedge gated_clk) gated_edges++;

  // RESET SYNCHRONIZER
  logic sync_rst_n;
  logic sync_test_en;
  logic sync_rst_out_n;

  bkw_reset_sync u_reset_sync (
      .clk_i    (clk),
      .rst_ni   (sync_rst_n),
      .test_en_i(sync_test_en),
      .rst_no   (sync_rst_out_n)
  );

  initial begin
    int expected_edges;
    bit enabled;

    gate_en = 1'b0;
    gate_test_en = 1'b0;
    gated_edges = 0;
    sync_rst_n = 1'b0;
    sync_test_en = 1'b0;
    local_done = 1'b0;
    @(posedge rst_n);

    // Enable changes in the low phase take effect at the next rising edge,
    // and changes in the high phase must not reach clk_o
    expected_edges = 0;
    for (int cycle = 0; cycle < 400; cycle++) begin
      @(negedge clk);
      #1;
      gate_en = $urandom_range(1, 0);
      gate_test_en = ($urandom_range(7, 0) == 0);
      enabled = gate_en | gate_test_en;
      @(posedge clk);
      #1;
      expect_bit("gated clock high phase", gated_clk, enabled);
      gate_en = ~gate_en;
      gate_test_en = 1'b0;
      #2;
      expect_bit("gated clock ignores high-phase enable", gated_clk, enabled);
      if (enabled) expected_edges++;
    end
    @(negedge clk);
    expect_bit("gated edge count", gated_edges == expected_edges, 1'b1);
    gate_en = 1'b0;

    // Asynchronous assertion and release on the second rising edge
    @(negedge clk);
    sync_rst_n = 1'b1;
    @(posedge clk);
    #1;
    expect_bit("reset held after first edge", sync_rst_out_n, 1'b0);
    @(posedge clk);
    #1;
    expect_bit("reset released after second edge", sync_rst_out_n, 1'b1);
    #2;
    sync_rst_n = 1'b0;
    #1;
    expect_bit("reset asserts without a clock", sync_rst_out_n, 1'b0);
    @(negedge clk);
    sync_rst_n = 1'b1;
    #1;
    expect_bit("reset stays low at release", sync_rst_out_n, 1'b0);
    repeat (2) @(posedge clk);
    #1;
    expect_bit("reset released again", sync_rst_out_n, 1'b1);

    // Test mode passes the raw reset through
    sync_test_en = 1'b1;
    #1;
    sync_rst_n = 1'b0;
    #1;
    expect_bit("test mode assert", sync_rst_out_n, 1'b0);
    sync_rst_n = 1'b1;
    #1;
    expect_bit("test mode release", sync_rst_out_n, 1'b1);
    sync_test_en = 1'b0;
    #1;
    expect_bit("internal reset after test mode", sync_rst_out_n, 1'b0);
    local_done = 1'b1;
  end

  // END OF TEST
  initial begin
    int total_passed;
    int total_failed;
    fork
      wait (&done && local_done);
      begin
        repeat (MaxCycles) @(posedge clk);
        $fatal(1, "watchdog: test did not finish in %0d cycles", MaxCycles);
      end
    join_any
    total_passed = local_passed;
    total_failed = local_failed;
    for (int i = 0; i < NumCases; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "wrapper test failed");
    $finish;
  end

endmodule
