// Cut bimodal training rule that writes the bimodal part of a free record to the row of its block.
module bkw_bim_train
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type wr_req_t = bkw_bim_wr_t
) (
    input  entry_t                         entry_i,
    input  wr_req_t [Cfg.updq_entries-1:0] fwd_i,
    output wr_req_t                        wr_o
);

  always_comb begin
    wr_o       = '0;
    wr_o.valid = entry_i.bim_valid;
    wr_o.row   = bim_row(entry_i.block.start_pc);
    wr_o.seq   = entry_i.bim_seq;
  end

  logic unused_inputs;
  assign unused_inputs = ^fwd_i;

endmodule
