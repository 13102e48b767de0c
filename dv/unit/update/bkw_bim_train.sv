// Stand-in bimodal training rule that copies entry fields into one write.
module bkw_bim_train
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type wr_req_t = bkw_bim_wr_t
) (
    input  entry_t         entry_i,
    input  wr_req_t [15:0] fwd_i,
    output wr_req_t        wr_o
);

  // NEWEST MATCHING RECORD
  logic         [BimIdxW-1:0] row;
  logic                       hit;
  bkw_bim_row_t               hit_data;

  assign row = bim_row(entry_i.block.start_pc);

  always_comb begin
    hit = 1'b0;
    hit_data = '0;
    for (int k = 15; k >= 0; k--) begin
      if (fwd_i[k].valid && fwd_i[k].row == row) begin
        hit = 1'b1;
        hit_data = fwd_i[k].data;
      end
    end
  end

  // WRITE
  always_comb begin
    wr_o = '0;
    wr_o.valid = entry_i.outcome.slot[1].valid;
    wr_o.row = row;
    wr_o.lane_en = entry_i.block.slot[1].off;
    wr_o.data = hit ? hit_data + bkw_bim_row_t'(1) : entry_i.meta.bim;
  end

  logic unused_fields;  // most of the entry has no part in the stand-in
  assign unused_fields = ^{entry_i, Cfg};

endmodule
