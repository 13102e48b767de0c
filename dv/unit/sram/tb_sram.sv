// Unit test of the RAM wrapper on flop and macro shapes.
module tb_sram;

  localparam int unsigned NumCases = 6;
  localparam int unsigned MaxCycles = 20000;

  logic clk;
  logic rst_n;
  logic [NumCases-1:0] done;
  int passed[NumCases];
  int failed[NumCases];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  // CASES
  tb_sram_case #(
      .Depth(64),
      .Lanes(2),
      .LaneW(8)
  ) u_flops (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  tb_sram_case #(
      .Depth(48),
      .Lanes(1),
      .LaneW(13)
  ) u_flops_odd (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  tb_sram_case #(
      .Depth(256),
      .Lanes(4),
      .LaneW(5)
  ) u_macro_narrow (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  tb_sram_case #(
      .Depth(512),
      .Lanes(2),
      .LaneW(34)
  ) u_macro_rows (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[3]),
      .passed_o(passed[3]),
      .failed_o(failed[3])
  );

  tb_sram_case #(
      .Depth(512),
      .Lanes(2),
      .LaneW(42)
  ) u_macro_tiled (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[4]),
      .passed_o(passed[4]),
      .failed_o(failed[4])
  );

  tb_sram_case #(
      .Depth(2048),
      .Lanes(1),
      .LaneW(39)
  ) u_macro_deep (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[5]),
      .passed_o(passed[5]),
      .failed_o(failed[5])
  );

  // SHAPE CHOICE
  // Expected macro tiling per case, worked out by hand from the shape list
  int shape_passed;
  int shape_failed;

  task automatic check_shape(string name, int got_shape, int got_rows, int got_cols, int shape,
                             int rows, int cols);
    if (got_shape == shape && got_rows == rows && got_cols == cols) begin
      shape_passed++;
    end else begin
      shape_failed++;
      $error("%s: shape %0d rows %0d cols %0d, expected %0d %0d %0d", name, got_shape, got_rows,
             got_cols, shape, rows, cols);
    end
  endtask

  // Shapes: 3 is 256x34, 10 is 256x64, 12 is 512x8, 0 is 2048x39
  initial begin
    shape_passed = 0;
    shape_failed = 0;
    check_shape("256x4x5", u_macro_narrow.u_dut.Shape, u_macro_narrow.u_dut.Rows,
                u_macro_narrow.u_dut.Cols, 12, 1, 1);
    check_shape("512x2x34", u_macro_rows.u_dut.Shape, u_macro_rows.u_dut.Rows,
                u_macro_rows.u_dut.Cols, 3, 2, 1);
    check_shape("512x2x42", u_macro_tiled.u_dut.Shape, u_macro_tiled.u_dut.Rows,
                u_macro_tiled.u_dut.Cols, 10, 2, 1);
    check_shape("2048x1x39", u_macro_deep.u_dut.Shape, u_macro_deep.u_dut.Rows,
                u_macro_deep.u_dut.Cols, 0, 1, 1);
    if (u_flops.u_dut.UseMacros || u_flops_odd.u_dut.UseMacros) begin
      shape_failed++;
      $error("small arrays must use flops");
    end else begin
      shape_passed++;
    end
  end

  // END OF TEST
  initial begin
    int total_passed;
    int total_failed;
    fork
      wait (&done);
      begin
        repeat (MaxCycles) @(posedge clk);
        $fatal(1, "watchdog: test did not finish in %0d cycles", MaxCycles);
      end
    join_any
    total_passed = shape_passed;
    total_failed = shape_failed;
    for (int i = 0; i < NumCases; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "sram test failed");
    $finish;
  end

endmodule
