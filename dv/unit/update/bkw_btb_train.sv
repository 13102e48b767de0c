// Stand-in BTB training rule that copies entry fields into one way of a row write.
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

  // NEWEST MATCHING RECORD
  logic [BtbSetW-1:0] set;
  logic [BtbWayW-1:0] way;
  logic               hit;
  bkw_btb_entry_t     hit_entry;

  assign set = btb_set(entry_i.block.start_pc);
  assign way = entry_i.block.slot[0].way;

  always_comb begin
    hit = 1'b0;
    hit_entry = '0;
    for (int k = Cfg.updq_entries - 1; k >= 0; k--) begin
      if (fwd_i[k].valid && fwd_i[k].set == set && fwd_i[k].way_en[way]) begin
        hit = 1'b1;
        hit_entry = fwd_i[k].entry[way];
      end
    end
  end

  // WRITE
  always_comb begin
    wr_o = '0;
    wr_o.valid = entry_i.outcome.slot[0].valid;
    wr_o.set = set;
    wr_o.way_en[way] = wr_o.valid;
    wr_o.entry[way].tag = hit ? hit_entry.tag + BtbTagW'(1) : btb_tag(entry_i.block.start_pc);
    wr_o.entry[way].asid_hash = entry_i.block.asid_hash;
    wr_o.entry[way].off = entry_i.block.slot[0].off;
    wr_o.entry[way].br_type = entry_i.block.slot[0].br_type;
    wr_o.entry[way].rvc = entry_i.block.slot[0].rvc;
    wr_o.entry[way].target = entry_i.outcome.slot[0].target[BtbLongW:1];
    wr_o.replace[way] = wr_o.valid && entry_i.block.slot[1].rvc;
    wr_o.move[way] = wr_o.valid && entry_i.meta.btb.slot_l2[0];
  end

  // The replaced way is known when a forwarded record wrote it
  always_comb begin
    vic_o = '0;
    vic_o.known[way] = wr_o.replace[way] && hit;
    vic_o.entry[way] = vic_o.known[way] ? hit_entry : '0;
  end

  logic unused_fields;  // most of the entry has no part in the stand-in
  assign unused_fields = ^{entry_i, Cfg, clk_i, rst_ni};

endmodule
