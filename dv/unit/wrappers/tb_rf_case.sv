// Random reads and writes on one register file shape against a model array.
module tb_rf_case #(
    parameter  int unsigned Depth  = 32,
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Cycles = 3000,
    localparam int unsigned AddrW  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  logic             re;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] rdata;
  logic             we;
  logic [AddrW-1:0] waddr;
  logic [Width-1:0] wdata;

  bkw_rf_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  // MODEL
  logic [Width-1:0] model     [Depth];
  bit               known     [Depth];
  logic [Width-1:0] exp_data;
  bit               exp_known;

  function automatic logic [AddrW-1:0] pick_addr();
    if ($urandom_range(1, 0) == 0) return AddrW'($urandom_range(3, 0));
    return AddrW'($urandom_range(Depth - 1, 0));
  endfunction

  function automatic logic [Width-1:0] random_data();
    logic [Width-1:0] d = '0;
    for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
      d = (d << 32) | Width'($urandom());
    end
    return d;
  endfunction

  task automatic check_output(string where);
    if (!exp_known) return;
    if (rdata !== exp_data) begin
      failed_o++;
      $error("%m %s: got %h, expected %h", where, rdata, exp_data);
    end else begin
      passed_o++;
    end
  endtask

  // The read sees the array before this cycle's write
  task automatic drive(bit do_read, logic [AddrW-1:0] ra, bit do_write, logic [AddrW-1:0] wa,
                       logic [Width-1:0] wd);
    re = do_read;
    raddr = ra;
    we = do_write;
    waddr = wa;
    wdata = wd;
    if (do_read) begin
      exp_data  = model[ra];
      exp_known = known[ra];
    end
    if (do_write) begin
      model[wa] = wd;
      known[wa] = 1'b1;
    end
  endtask

  // STIMULUS
  initial begin
    done_o   = 1'b0;
    passed_o = 0;
    failed_o = 0;
    for (int a = 0; a < Depth; a++) known[a] = 1'b0;
    drive(1'b0, '0, 1'b0, '0, '0);
    exp_data  = '0;
    exp_known = 1'b1;
    @(posedge rst_ni);
    @(negedge clk_i);
    check_output("reset");

    // Directed: write, read back, same-address read and write, hold
    drive(1'b0, '0, 1'b1, AddrW'(2), random_data());
    @(negedge clk_i);
    drive(1'b1, AddrW'(2), 1'b1, AddrW'(2), random_data());
    @(negedge clk_i);
    check_output("old data on collision");
    drive(1'b1, AddrW'(2), 1'b0, '0, '0);
    @(negedge clk_i);
    check_output("new data after collision");
    drive(1'b0, '0, 1'b1, AddrW'(2), random_data());
    @(negedge clk_i);
    check_output("hold over write");

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      drive($urandom_range(99, 0) < 50, pick_addr(), $urandom_range(99, 0) < 50, pick_addr(),
            random_data());
      @(negedge clk_i);
      check_output("random");
    end

    drive(1'b0, '0, 1'b0, '0, '0);
    done_o = 1'b1;
  end

endmodule
