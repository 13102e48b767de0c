// Stand-in bimodal training rule that steps each forwarded lane into one write.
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

  // NEWEST MATCHING RECORD PER LANE
  logic [BimIdxW-1:0] row;

  assign row = bim_row(entry_i.block.start_pc);

  always_comb begin
    wr_o = '0;
    wr_o.valid = entry_i.outcome.slot[1].valid;
    wr_o.row = row;
    wr_o.lane_en = entry_i.block.slot[1].off;
    wr_o.data = entry_i.meta.bim;
    for (int l = 0; l < BimLanes; l++) begin
      for (int k = Cfg.updq_entries - 1; k >= 0; k--) begin
        if (fwd_i[k].valid && fwd_i[k].row == row && fwd_i[k].lane_en[l]) begin
          wr_o.data[l] = fwd_i[k].data[l] + BimLaneW'(1);
        end
      end
    end
  end

  logic unused_fields;  // most of the entry has no part in the stand-in
  assign unused_fields = ^{entry_i, Cfg};

endmodule
