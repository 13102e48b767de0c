// Enable watch that tb_bpu binds into every macro model.
module bkw_tb_macro_watch
  import bkw_pkg::GRP_TAGE, bkw_pkg::GRP_SC, bkw_pkg::GRP_IND;
  import bkw_ref_rules_pkg::*;
  import bkw_tb_pkg::*;
(
    input logic enable_i
);

  // GROUP BY INSTANCE PATH
  int group = -1;
  bit power_down = 1'b0;  // the macro belongs to a group that reduced mode parks

  initial begin
    static string path = $sformatf("%m");
    group = macro_group(path);
    power_down = group == GRP_TAGE || group == GRP_SC || group == GRP_IND;
  end

  // ENABLES IN REDUCED MODE
  always @(posedge tb_bpu.clk)
    if (tb_bpu.rst_n && tb_bpu.macros_down === 1'b1 && enable_i === 1'b1 && group >= 0)
      macro_enables_reduced[group]++;

  a_parked_macro_idle :
  assert property (@(posedge tb_bpu.clk) disable iff (!tb_bpu.rst_n)
    !(tb_bpu.macros_down && power_down && enable_i))
  else check(0, $sformatf("%m: a powered-down macro is enabled while pwr_ack_o is high"));

endmodule
