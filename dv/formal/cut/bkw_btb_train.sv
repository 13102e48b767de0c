// Cut BTB training rule that writes the BTB part of a free record to every way of its set.
module bkw_btb_train
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type wr_req_t = bkw_btb_wr_t,
    parameter type vic_t = bkw_btb_vic_fwd_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  entry_t                         entry_i,
    input  wr_req_t [Cfg.updq_entries-1:0] fwd_i,
    output wr_req_t                        wr_o,
    output vic_t                           vic_o
);

  always_comb begin
    wr_o         = '0;
    wr_o.valid   = entry_i.btb_valid;
    wr_o.set     = btb_set(entry_i.block.start_pc);
    wr_o.way_en  = {$bits(wr_o.way_en){entry_i.btb_valid}};
    wr_o.seq     = entry_i.btb_seq;
    wr_o.replace = {$bits(wr_o.replace){entry_i.btb_replace}};
  end

  // Victims are left to the capture from reads
  assign vic_o = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, fwd_i};

endmodule
