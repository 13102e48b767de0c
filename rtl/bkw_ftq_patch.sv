// Brings the saved table values of one FTQ entry up to date with a list of landed writes.
module bkw_ftq_patch
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t    Cfg     = BKW_CFG,
    parameter int unsigned Sources = 1         // writes of one cycle each, index 0 the newest
) (
    // Only the block context, the slots and the table metadata are read.
    // verilator lint_off UNUSEDSIGNAL
    input  bkw_ftq_entry_t                                    entry_i,
    input  bkw_btb_wr_t    [Sources-1:0]                      btb_i,
    input  bkw_bim_wr_t    [Sources-1:0]                      bim_i,
    input  bkw_tage_wr_t   [Sources-1:0][Cfg.tage_tables-1:0] tage_i,
    // verilator lint_on UNUSEDSIGNAL
    output bkw_ftq_entry_t                                    entry_o
);

  localparam int unsigned NumWays = Cfg.btb_ways;
  localparam int unsigned NumTables = Cfg.tage_tables;
  localparam int unsigned ShortWays = NumWays / 2;
  localparam int unsigned ShortW = Cfg.btb_short_bits;
  localparam int unsigned LongW = Cfg.btb_long_bits;

  typedef logic [BtbWayW-1:0] way_t;
  typedef logic [TageProvW-1:0] prov_t;
  typedef logic [TageCtrW-1:0] ctr_t;
  typedef logic [Sources-1:0] sources_t;

  // Newest matching source as a one-hot vector. Every field takes the newest
  // write that covers it, which equals applying the writes in landing order.
  function automatic sources_t newest(sources_t match);
    sources_t result;
    sources_t newer;
    newer = '0;
    for (int unsigned i = 0; i < Sources; i++) begin
      result[i] = match[i] && (newer == '0);
      newer[i]  = match[i];
    end
    return result;
  endfunction

  // Counter of the table that a provider or alternate field names, taken from
  // the newest write to that table's low column of the slot
  function automatic ctr_t named_ctr(ctr_t saved, prov_t named, int unsigned slot,
                                     sources_t [NumTables-1:0][1:0] low_match,
                                     bkw_tage_wr_t [Sources-1:0][NumTables-1:0] wr);
    sources_t match;
    sources_t pick;
    ctr_t [Sources-1:0] ctr;
    ctr_t result;
    match = '0;
    ctr   = '0;
    for (int unsigned t = 0; t < NumTables; t++) begin
      if (named == prov_t'(t + 1)) begin
        match = low_match[t][slot];
        for (int unsigned i = 0; i < Sources; i++) begin
          ctr[i] = wr[i][t].data[slot].ctr;
        end
      end
    end

    pick   = newest(match);
    result = saved;
    if (pick != '0) begin
      result = '0;
      for (int unsigned i = 0; i < Sources; i++) begin
        if (pick[i]) begin
          result |= ctr[i];
        end
      end
    end
    return result;
  endfunction

  // BLOCK CONTEXT
  // verilator lint_off UNUSEDSIGNAL
  bkw_block_t block;
  bkw_tage_meta_t tage;
  // verilator lint_on UNUSEDSIGNAL
  logic [BtbSetW-1:0] set;
  logic [BimIdxW-1:0] row;
  logic [BtbTagW-1:0] tag;

  assign block = entry_i.block;
  assign tage  = entry_i.meta.tage;
  assign set   = btb_set(block.start_pc);
  assign row   = bim_row(block.start_pc);
  assign tag   = btb_tag(block.start_pc);

  // MATCHES PER SOURCE
  sources_t [NumWays-1:0] way_match;
  sources_t [NumWays-1:0] written_valid;
  sources_t [NumWays-1:0] written_hit;
  sources_t [1:0] slot_match;
  sources_t [BimLanes-1:0] lane_match;
  sources_t [NumTables-1:0][1:0] low_match;

  always_comb begin
    for (int unsigned i = 0; i < Sources; i++) begin
      logic set_match;
      logic row_match;
      set_match = btb_i[i].valid && (btb_i[i].set == set);
      row_match = bim_i[i].valid && (bim_i[i].row == row);

      for (int unsigned w = 0; w < NumWays; w++) begin
        way_match[w][i] = set_match && btb_i[i].way_en[w];
        written_valid[w][i] = btb_i[i].entry[w].br_type != BR_NONE;
        written_hit[w][i] = written_valid[w][i] && (btb_i[i].entry[w].tag == tag) &&
            (btb_i[i].entry[w].priv == block.priv) &&
            (btb_i[i].entry[w].asid_hash == block.asid_hash);
      end

      // A slot follows its way only while the way holds the same branch. L2
      // slots belong to no way.
      for (int unsigned s = 0; s < 2; s++) begin
        way_t way;
        way = block.slot[s].way;
        slot_match[s][i] = way_match[way][i] && !entry_i.meta.btb.slot_l2[s] &&
            block.slot[s].valid && written_hit[way][i] &&
            (btb_i[i].entry[way].off == block.slot[s].off) &&
            (btb_i[i].entry[way].br_type == block.slot[s].br_type);
      end

      for (int unsigned l = 0; l < BimLanes; l++) begin
        lane_match[l][i] = row_match && bim_i[i].lane_en[l];
      end

      // Low columns of the tagged tables
      for (int unsigned s = 0; s < 2; s++) begin
        for (int unsigned t = 0; t < NumTables; t++) begin
          low_match[t][s][i] = tage.read && tage_i[i][t].valid &&
              (tage_i[i][t].row == tage.index[t]) && tage_i[i][t].lane_en[2*s];
        end
      end
    end
  end

  // UPDATED FIELDS
  always_comb begin
    entry_o = entry_i;

    // BTB ways and the slots read from them
    for (int unsigned w = 0; w < NumWays; w++) begin
      sources_t pick;
      pick = newest(way_match[w]);
      if (pick != '0) begin
        entry_o.meta.btb.way_valid[w] = (pick & written_valid[w]) != '0;
        entry_o.meta.btb.way_hit[w]   = (pick & written_hit[w]) != '0;
        entry_o.meta.btb.way_off[w]   = '0;
        for (int unsigned i = 0; i < Sources; i++) begin
          if (pick[i]) begin
            entry_o.meta.btb.way_off[w] |= btb_i[i].entry[w].off;
          end
        end
      end
    end

    for (int unsigned s = 0; s < 2; s++) begin
      sources_t pick;
      way_t way;
      logic rvc;
      logic [LongW-1:0] target;
      pick = newest(slot_match[s]);
      way = block.slot[s].way;
      rvc = 1'b0;
      target = '0;
      for (int unsigned i = 0; i < Sources; i++) begin
        if (pick[i]) begin
          rvc |= btb_i[i].entry[way].rvc;
          target |= btb_i[i].entry[way].target;
        end
      end
      if (pick != '0) begin
        entry_o.block.slot[s].rvc = rvc;
        if (32'(way) < ShortWays) begin
          entry_o.block.slot[s].target[ShortW:HalfW] = target[ShortW-1:0];
        end else begin
          entry_o.block.slot[s].target[LongW:HalfW] = target;
        end
      end
    end

    // Bimodal lanes
    for (int unsigned l = 0; l < BimLanes; l++) begin
      sources_t pick;
      pick = newest(lane_match[l]);
      if (pick != '0) begin
        entry_o.meta.bim[l] = '0;
        for (int unsigned i = 0; i < Sources; i++) begin
          if (pick[i]) begin
            entry_o.meta.bim[l] |= bim_i[i].data[l];
          end
        end
      end
    end

    // Useful bits and the provider and alternate counters
    for (int unsigned s = 0; s < 2; s++) begin
      sources_t pick;
      for (int unsigned t = 0; t < NumTables; t++) begin
        pick = newest(low_match[t][s]);
        if (pick != '0) begin
          entry_o.meta.tage.slot[s].useful[t] = 1'b0;
          for (int unsigned i = 0; i < Sources; i++) begin
            if (pick[i]) begin
              entry_o.meta.tage.slot[s].useful[t] |= tage_i[i][t].data[s].useful;
            end
          end
        end
      end

      entry_o.meta.tage.slot[s].provider_ctr =
          named_ctr(tage.slot[s].provider_ctr, tage.slot[s].provider, s, low_match, tage_i);
      entry_o.meta.tage.slot[s].alt_ctr =
          named_ctr(tage.slot[s].alt_ctr, tage.slot[s].alt, s, low_match, tage_i);
    end
  end

endmodule
