// Folds one cycle of landed writes into the record that a block keeps on its way to the FTQ.
module bkw_ftq_record
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG
) (
    // Only the low columns of the tagged writes are kept, and only the
    // context, the slots and the tagged indices of the block are compared.
    // verilator lint_off UNUSEDSIGNAL
    input  bkw_btb_wr_t                          btb_i,
    input  bkw_bim_wr_t                          bim_i,
    input  bkw_tage_wr_t   [Cfg.tage_tables-1:0] tage_i,
    input  bkw_block_t                           block_i,
    input  bkw_tage_meta_t                       tage_meta_i,
    // verilator lint_on UNUSEDSIGNAL
    input  bkw_btb_wr_t    [   Cfg.btb_ways-1:0] btb_record_i,   // newest write of each way
    input  bkw_btb_wr_t    [                1:0] slot_record_i,  // newest that holds each slot
    input  bkw_bim_wr_t                          bim_record_i,   // lane_en marks the lanes held
    input  bkw_tage_wr_t   [Cfg.tage_tables-1:0] tage_record_i,  // low columns only
    output bkw_btb_wr_t    [   Cfg.btb_ways-1:0] btb_record_o,
    output bkw_btb_wr_t    [                1:0] slot_record_o,
    output bkw_bim_wr_t                          bim_record_o,
    output bkw_tage_wr_t   [Cfg.tage_tables-1:0] tage_record_o
);

  localparam int unsigned NumWays = Cfg.btb_ways;
  localparam int unsigned NumTables = Cfg.tage_tables;

  // The lane of one way of a row write. Records keep single lanes, so records
  // of different ways never cover each other in the entry patch, and the other
  // lanes are constant.
  // verilator lint_off UNUSEDSIGNAL
  function automatic bkw_btb_wr_t way_lane(bkw_btb_wr_t wr, int unsigned way);
    bkw_btb_wr_t result;
    result = '0;
    result.valid = wr.valid;
    result.set = wr.set;
    result.way_en[way] = 1'b1;
    result.entry[way] = wr.entry[way];
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // BTB WAYS OF THE SET
  logic set_match;
  logic [NumWays-1:0] written_hit;

  assign set_match = btb_i.valid && (btb_i.set == btb_set(block_i.start_pc));

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      written_hit[w] = (btb_i.entry[w].br_type != BR_NONE) &&
          (btb_i.entry[w].tag == btb_tag(block_i.start_pc)) &&
          (btb_i.entry[w].priv == block_i.priv) && (btb_i.entry[w].asid_hash == block_i.asid_hash);
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      btb_record_o[w] = btb_record_i[w];
      if (set_match && btb_i.way_en[w]) begin
        btb_record_o[w] = way_lane(btb_i, w);
      end
    end
  end

  // A slot follows only a write that still holds its branch. Applied before
  // the way writes, it only shows when the newest write of the way does not
  // hold the branch. L2 slots of the block may collect writes to way 0 here
  // too, and the entry patch drops them.
  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      logic [BtbWayW-1:0] way;
      way = block_i.slot[s].way;
      slot_record_o[s] = slot_record_i[s];
      if (set_match && btb_i.way_en[way] && written_hit[way] && block_i.slot[s].valid &&
          (btb_i.entry[way].off == block_i.slot[s].off) &&
          (btb_i.entry[way].br_type == block_i.slot[s].br_type)) begin
        slot_record_o[s] = way_lane(btb_i, 32'(way));
      end
    end
  end

  // BIMODAL LANES OF THE ROW
  logic row_match;

  assign row_match = bim_i.valid && (bim_i.row == bim_row(block_i.start_pc));

  always_comb begin
    bim_record_o = bim_record_i;
    if (row_match) begin
      bim_record_o.valid = 1'b1;
      bim_record_o.row   = bim_i.row;
      for (int unsigned l = 0; l < BimLanes; l++) begin
        if (bim_i.lane_en[l]) begin
          bim_record_o.lane_en[l] = 1'b1;
          bim_record_o.data[l]    = bim_i.data[l];
        end
      end
    end
  end

  // LOW COLUMNS AT THE TAGGED INDICES
  always_comb begin
    for (int unsigned t = 0; t < NumTables; t++) begin
      tage_record_o[t] = tage_record_i[t];
      if (tage_meta_i.read && tage_i[t].valid && (tage_i[t].row == tage_meta_i.index[t])) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if (tage_i[t].lane_en[2*s]) begin
            tage_record_o[t].valid          = 1'b1;
            tage_record_o[t].row            = tage_i[t].row;
            tage_record_o[t].lane_en[2*s]   = 1'b1;
            tage_record_o[t].data[s].ctr    = tage_i[t].data[s].ctr;
            tage_record_o[t].data[s].useful = tage_i[t].data[s].useful;
          end
        end
      end
    end
  end

endmodule
