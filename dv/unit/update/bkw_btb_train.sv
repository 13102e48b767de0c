// Stand-in BTB training rule that copies entry fields into one write.
module bkw_btb_train
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type wr_req_t = bkw_btb_wr_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  entry_t                         entry_i,
    input  wr_req_t [Cfg.updq_entries-1:0] fwd_i,
    output wr_req_t                        wr_o
);

  // NEWEST MATCHING RECORD
  logic [BtbSetW-1:0] set;
  logic               hit;
  logic [BtbTagW-1:0] hit_tag;

  assign set = btb_set(entry_i.block.start_pc);

  always_comb begin
    hit = 1'b0;
    hit_tag = '0;
    for (int k = Cfg.updq_entries - 1; k >= 0; k--) begin
      if (fwd_i[k].valid && fwd_i[k].set == set && fwd_i[k].way == entry_i.block.slot[0].way) begin
        hit = 1'b1;
        hit_tag = fwd_i[k].entry.tag;
      end
    end
  end

  // WRITE
  always_comb begin
    wr_o = '0;
    wr_o.valid = entry_i.outcome.slot[0].valid;
    wr_o.set = set;
    wr_o.way = entry_i.block.slot[0].way;
    wr_o.entry.tag = hit ? hit_tag + BtbTagW'(1) : btb_tag(entry_i.block.start_pc);
    wr_o.entry.asid_hash = entry_i.block.asid_hash;
    wr_o.entry.off = entry_i.block.slot[0].off;
    wr_o.entry.br_type = entry_i.block.slot[0].br_type;
    wr_o.entry.rvc = entry_i.block.slot[0].rvc;
    wr_o.entry.target = entry_i.outcome.slot[0].target[BtbLongW:1];
    wr_o.replace = entry_i.block.slot[1].rvc;
  end

  logic unused_fields;  // most of the entry has no part in the stand-in
  assign unused_fields = ^{entry_i, Cfg, clk_i, rst_ni};

endmodule
