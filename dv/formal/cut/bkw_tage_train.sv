// Cut TAGE training rule that writes the TAGE part of a free record to the rows it indexes.
module bkw_tage_train
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type wr_req_t = bkw_tage_wr_t
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      clear_i,
    input  entry_t                                                    entry_i,
    input  wr_req_t       [Cfg.updq_entries-1:0][Cfg.tage_tables-1:0] fwd_i,
    input  logic                                                      accept_i,
    output wr_req_t       [ Cfg.tage_tables-1:0]                      wr_o,
    output tage_use_alt_t                                             use_alt_o,
    output tage_use_alt_t                                             use_alt_next_o
);

  always_comb begin
    wr_o = '0;
    for (int t = 0; t < Cfg.tage_tables; t++) begin
      wr_o[t].valid = entry_i.tage_valid[t];
      wr_o[t].row   = entry_i.meta.tage.index[t];
      wr_o[t].seq   = entry_i.tage_seq[t];
    end
  end

  assign use_alt_o      = '0;
  assign use_alt_next_o = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, clear_i, fwd_i, accept_i};

endmodule
