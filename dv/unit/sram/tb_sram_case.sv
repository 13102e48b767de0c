// Random traffic on one RAM wrapper shape against a model array.
module tb_sram_case #(
    parameter  int unsigned Depth  = 256,
    parameter  int unsigned Lanes  = 1,
    parameter  int unsigned LaneW  = 8,
    parameter  int unsigned Cycles = 4000,
    localparam int unsigned AddrW  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  logic                   ce;
  logic                   we;
  logic                   side;
  logic [      AddrW-1:0] addr;
  logic [      Lanes-1:0] lane_en;
  logic [Lanes*LaneW-1:0] wdata;
  logic [Lanes*LaneW-1:0] rdata;
  logic [Lanes*LaneW-1:0] side_rdata;
  logic                   pwr_off;

  bkw_sram_1rw #(
      .Depth(Depth),
      .Lanes(Lanes),
      .LaneW(LaneW)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ce_i        (ce),
      .we_i        (we),
      .side_i      (side),
      .addr_i      (addr),
      .lane_en_i   (lane_en),
      .wdata_i     (wdata),
      .rdata_o     (rdata),
      .side_rdata_o(side_rdata),
      .pwr_off_i   (pwr_off)
  );

  // MODEL
  logic [LaneW-1:0] model       [Depth] [Lanes];
  bit               known       [Depth] [Lanes];
  logic [LaneW-1:0] exp_data    [Lanes];
  bit               exp_known   [Lanes];
  bit               exp_lost    [Lanes];
  logic [LaneW-1:0] side_data   [Lanes];
  bit               side_known  [Lanes];
  bit               side_lost   [Lanes];
  bit               lost_once;

  // Side read driven in the cycle before
  bit               side_due;
  int               side_checks;

  function automatic logic [AddrW-1:0] pick_addr();
    // Half the accesses go to a few rows so reads often meet recent writes
    if ($urandom_range(1, 0) == 0) return AddrW'($urandom_range(3, 0));
    return AddrW'($urandom_range(Depth - 1, 0));
  endfunction

  task automatic check_output(string where);
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [LaneW-1:0] got;
      got = rdata[lane*LaneW+:LaneW];
      if (exp_lost[lane]) begin
`ifndef VERILATOR
        if (!$isunknown(got)) begin
          failed_o++;
          $error("%m %s lane %0d: lost data read as %h", where, lane, got);
        end else begin
          passed_o++;
        end
`endif
      end else if (exp_known[lane]) begin
        if (got !== exp_data[lane]) begin
          failed_o++;
          $error("%m %s lane %0d: got %h, expected %h", where, lane, got, exp_data[lane]);
        end else begin
          passed_o++;
        end
      end
    end
    if (side_due) check_side(where);
  endtask

  task automatic check_side(string where);
    side_checks++;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [LaneW-1:0] got;
      got = side_rdata[lane*LaneW+:LaneW];
      if (side_lost[lane]) begin
`ifndef VERILATOR
        if (!$isunknown(got)) begin
          failed_o++;
          $error("%m %s lane %0d: lost data side read as %h", where, lane, got);
        end else begin
          passed_o++;
        end
`endif
      end else if (side_known[lane]) begin
        if (got !== side_data[lane]) begin
          failed_o++;
          $error("%m %s lane %0d: side read got %h, expected %h", where, lane, got,
                 side_data[lane]);
        end else begin
          passed_o++;
        end
      end
    end
  endtask

  // Each operation is driven after a falling edge and its result checked after the next one
  task automatic drive_idle();
    side_due = 1'b0;
    ce = 1'b0;
    we = 1'b0;
    side = 1'b0;
    addr = '0;
    lane_en = '0;
    wdata = '0;
  endtask

  task automatic drive_write(logic [AddrW-1:0] a, logic [Lanes-1:0] en, logic [Lanes*LaneW-1:0] d);
    side_due = 1'b0;
    ce = 1'b1;
    we = 1'b1;
    side = 1'b0;
    addr = a;
    lane_en = en;
    wdata = d;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (en[lane]) begin
        model[a][lane] = d[lane*LaneW+:LaneW];
        known[a][lane] = 1'b1;
      end
    end
  endtask

  task automatic drive_read(logic [AddrW-1:0] a);
    side_due = 1'b0;
    ce = 1'b1;
    we = 1'b0;
    side = 1'b0;
    addr = a;
    lane_en = Lanes'($urandom());
    wdata = (Lanes * LaneW)'({$urandom(), $urandom(), $urandom(), $urandom()});
    for (int lane = 0; lane < Lanes; lane++) begin
      exp_data[lane]  = model[a][lane];
      exp_known[lane] = known[a][lane];
      exp_lost[lane]  = !known[a][lane] && lost_once;
    end
  endtask

  // Leaves the expected rdata_o of the read before
  task automatic drive_side_read(logic [AddrW-1:0] a);
    side_due = 1'b1;
    ce = 1'b1;
    we = 1'b0;
    side = 1'b1;
    addr = a;
    lane_en = Lanes'($urandom());
    wdata = (Lanes * LaneW)'({$urandom(), $urandom(), $urandom(), $urandom()});
    for (int lane = 0; lane < Lanes; lane++) begin
      side_data[lane]  = model[a][lane];
      side_known[lane] = known[a][lane];
      side_lost[lane]  = !known[a][lane] && lost_once;
    end
  endtask

  function automatic logic [Lanes*LaneW-1:0] random_data();
    logic [Lanes*LaneW-1:0] d = '0;
    for (int bit_index = 0; bit_index < Lanes * LaneW; bit_index += 32) begin
      d = (d << 32) | (Lanes * LaneW)'($urandom());
    end
    return d;
  endfunction

  // STIMULUS
  initial begin
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    lost_once = 1'b0;
    side_checks = 0;
    pwr_off = 1'b0;
    drive_idle();
    for (int a = 0; a < Depth; a++) begin
      for (int lane = 0; lane < Lanes; lane++) known[a][lane] = 1'b0;
    end

    // Output is zero out of reset
    for (int lane = 0; lane < Lanes; lane++) begin
      exp_data[lane]  = '0;
      exp_known[lane] = 1'b1;
      exp_lost[lane]  = 1'b0;
    end
    @(posedge rst_ni);
    @(negedge clk_i);
    check_output("reset");

    // Directed: full write, lane write, read back, hold across idle and write
    drive_write(AddrW'(1), '1, random_data());
    @(negedge clk_i);
    check_output("write keeps output");
    drive_write(AddrW'(1), Lanes'(1), random_data());
    @(negedge clk_i);
    drive_read(AddrW'(1));
    @(negedge clk_i);
    check_output("read after lane write");
    drive_idle();
    @(negedge clk_i);
    check_output("hold over idle");
    drive_write(AddrW'(1), '1, random_data());
    @(negedge clk_i);
    check_output("hold over write");

    // Directed side reads: after a read, after a write, after idle, back to back, and a read
    // right after a side read
    drive_write(AddrW'(2), '1, random_data());
    @(negedge clk_i);
    drive_read(AddrW'(1));
    @(negedge clk_i);
    drive_side_read(AddrW'(2));
    @(negedge clk_i);
    check_output("side read after a read");
    drive_write(AddrW'(1), '1, random_data());
    @(negedge clk_i);
    check_output("write after a side read");
    drive_side_read(AddrW'(1));
    @(negedge clk_i);
    check_output("side read after a write");
    drive_idle();
    @(negedge clk_i);
    check_output("idle after a side read");
    drive_side_read(AddrW'(2));
    @(negedge clk_i);
    check_output("side read after idle");
    drive_side_read(AddrW'(1));
    @(negedge clk_i);
    check_output("side read after a side read");
    drive_read(AddrW'(2));
    @(negedge clk_i);
    check_output("read after a side read");
    drive_side_read(AddrW'(2));
    @(negedge clk_i);
    check_output("side read of the row just read");
    drive_idle();
    @(negedge clk_i);
    check_output("hold after side reads");

    // Random traffic with one power-off period in the middle
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      int unsigned choice;
      if (cycle == Cycles / 2) begin
        drive_idle();
        pwr_off = 1'b1;
        for (int a = 0; a < Depth; a++) begin
          for (int lane = 0; lane < Lanes; lane++) known[a][lane] = 1'b0;
        end
        lost_once = 1'b1;
        repeat ($urandom_range(5, 1)) @(negedge clk_i);
        check_output("hold while off");
        pwr_off = 1'b0;
      end

      choice = $urandom_range(99, 0);
      if (choice < 30) drive_read(pick_addr());
      else if (choice < 45) drive_side_read(pick_addr());
      else if (choice < 80) drive_write(pick_addr(), Lanes'($urandom()), random_data());
      else drive_idle();
      @(negedge clk_i);
      check_output("random");
    end

    if (side_checks < Cycles / 10) begin
      failed_o++;
      $error("%m: only %0d side reads checked", side_checks);
    end
    drive_idle();
    done_o = 1'b1;
  end

endmodule
