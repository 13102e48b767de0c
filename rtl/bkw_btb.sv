// Main BTB with S1 slot selection over the main and L2 ways, and whole-row side reads.
module bkw_btb
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type rd_req_t = bkw_rd_req_t,
    parameter type resp_t = bkw_btb_resp_t,
    parameter type wr_req_t = bkw_btb_wr_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  rd_req_t      rd_i,
    output resp_t        resp_o,
    input  wr_req_t      wr_i,
    input  bkw_sweep_t   sweep_i,
    input  bkw_l2_resp_t l2_i,        // ways of the block that S0 fired in the last cycle
    output logic         l2_load_o,
    input  bkw_vic_rd_t  vic_rd_i,    // from the update engine
    output bkw_btb_row_t side_row_o,  // in the cycle after the side read
    output bkw_btb_row_t s1_row_o,    // in the cycle after S0's read
    output logic         busy_o
);

  localparam int unsigned NumWays = Cfg.btb_ways;
  localparam int unsigned NumL2Ways = Cfg.l2_ways;
  localparam int unsigned NumCands = NumL2Ways + NumWays;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned WaysPerRam = 2;
  localparam int unsigned NumRams = NumWays / WaysPerRam;
  localparam int unsigned BankRows = Cfg.btb_sets / NumBanks;
  localparam int unsigned RowW = $clog2(BankRows);
  localparam int unsigned ShortW = Cfg.btb_short_bits;
  localparam int unsigned LongW = Cfg.btb_long_bits;
  localparam int unsigned EntryW = $bits(bkw_btb_entry_t);
  localparam int unsigned HeadW = EntryW - LongW;  // every field but the target
  localparam int unsigned ShortLaneW = HeadW + ShortW;
  localparam int unsigned LongLaneW = HeadW + LongW;

  typedef logic [BtbSetW-1:0] set_t;
  typedef logic [RowW-1:0] row_t;

  // REQUEST DECODE
  logic sweep_on;
  logic sweep_all;  // every way of the row is cleared
  logic sweep_asid;  // rows are read, then the matching ways cleared
  logic sweep_second_q;
  logic l2_closed;  // L2 group swept or parked
  logic read_en;
  logic write_en;
  set_t rd_set;
  row_t rd_row;
  row_t wr_row;
  row_t sweep_row;
  row_t vic_row;
  logic rd_bank;
  logic wr_bank;
  logic vic_bank;

  assign sweep_on = sweep_i.active[GRP_BTB];
  assign sweep_all = sweep_on && !sweep_i.asid_only;
  assign sweep_asid = sweep_on && sweep_i.asid_only;
  assign l2_closed = group_closed(sweep_i, GRP_L2);
  assign read_en = rd_i.valid && !sweep_on;
  assign write_en = wr_i.valid && !sweep_on;
  assign rd_set = btb_set(rd_i.pc);
  assign rd_bank = rd_set[0];
  assign rd_row = rd_set[BtbSetW-1:1];
  assign wr_bank = wr_i.set[0];
  assign wr_row = wr_i.set[BtbSetW-1:1];
  assign sweep_row = sweep_i.row[RowW-1:0];
  assign vic_bank = vic_rd_i.set[0];
  assign vic_row = vic_rd_i.set[BtbSetW-1:1];

  // ARRAYS
  bkw_btb_entry_t [NumBanks-1:0][NumWays-1:0] bank_entry;
  bkw_btb_entry_t [NumBanks-1:0][NumWays-1:0] side_entry;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic bank_read;
    logic bank_write;
    logic bank_side;  // side read of the whole row

    assign bank_read  = read_en && (rd_bank == 1'(bank));
    assign bank_write = write_en && (wr_bank == 1'(bank));
    assign bank_side  = vic_rd_i.valid && (vic_bank == 1'(bank));

    for (genvar ram = 0; ram < NumRams; ram++) begin : gen_ram
      localparam int unsigned LaneW = (ram == 0) ? ShortLaneW : LongLaneW;
      localparam int unsigned TargetW = (ram == 0) ? ShortW : LongW;

      logic ram_write;
      logic ram_ce;
      logic addr_from_rd;
      row_t other_addr;
      row_t ram_addr;
      logic [WaysPerRam-1:0] way_en;
      logic [WaysPerRam-1:0] lane_en;
      logic [WaysPerRam-1:0] lane_match;
      logic [WaysPerRam-1:0][LaneW-1:0] wdata;
      logic [WaysPerRam-1:0][LaneW-1:0] rdata;
      logic [WaysPerRam-1:0][LaneW-1:0] side_rdata;

      // ASID sweep match on the row read in the cycle before
      for (genvar lane = 0; lane < WaysPerRam; lane++) begin : gen_match
        assign lane_match[lane] =
            (bank_entry[bank][ram*WaysPerRam+lane].br_type != BR_NONE) &&
            (bank_entry[bank][ram*WaysPerRam+lane].asid_hash == sweep_i.asid_hash);
        assign way_en[lane] = wr_i.way_en[ram*WaysPerRam+lane];
      end

      assign ram_write = sweep_all || (sweep_asid && sweep_second_q && (lane_match != '0)) ||
          (bank_write && (way_en != '0));
      assign ram_ce = bank_read || ram_write || bank_side || (sweep_asid && !sweep_second_q);

      // Only one mux level is left on the S0 row, because the other sources come from registers
      assign addr_from_rd = !sweep_on && !bank_write && !bank_side;
      assign other_addr = sweep_on ? sweep_row : (bank_write ? wr_row : vic_row);
      assign ram_addr = addr_from_rd ? rd_row : other_addr;

      always_comb begin
        lane_en = way_en;
        if (sweep_all) begin
          lane_en = '1;
        end else if (sweep_asid) begin
          lane_en = lane_match;
        end
      end

      for (genvar lane = 0; lane < WaysPerRam; lane++) begin : gen_pack
        assign wdata[lane] = sweep_on ? '0 : {
          wr_i.entry[ram*WaysPerRam+lane][EntryW-1:LongW],
          wr_i.entry[ram*WaysPerRam+lane].target[TargetW-1:0]
        };
      end

      bkw_sram_1rw #(
          .Depth(BankRows),
          .Lanes(WaysPerRam),
          .LaneW(LaneW)
      ) u_sram (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .ce_i        (ram_ce),
          .we_i        (ram_write),
          .side_i      (bank_side),
          .addr_i      (ram_addr),
          .lane_en_i   (lane_en),
          .wdata_i     (wdata),
          .rdata_o     (rdata),
          .side_rdata_o(side_rdata),
          .pwr_off_i   (1'b0)
      );

      // Unpack, short targets zero-extended
      for (genvar lane = 0; lane < WaysPerRam; lane++) begin : gen_unpack
        assign bank_entry[bank][ram*WaysPerRam+lane] = {
          rdata[lane][LaneW-1:TargetW], LongW'(rdata[lane][TargetW-1:0])
        };
        assign side_entry[bank][ram*WaysPerRam+lane] = {
          side_rdata[lane][LaneW-1:TargetW], LongW'(side_rdata[lane][TargetW-1:0])
        };
      end
    end
  end

  // SIDE READ
  logic side_valid_q;
  set_t side_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= 1'b0;
      side_set_q   <= '0;
    end else begin
      side_valid_q <= vic_rd_i.valid;
      if (vic_rd_i.valid) begin
        side_set_q <= vic_rd_i.set;
      end
    end
  end

  assign side_row_o.valid = side_valid_q;
  assign side_row_o.set   = side_set_q;
  assign side_row_o.entry = side_entry[side_set_q[0]];

  // REQUEST REGISTER
  logic       rd_seen_q;
  logic       first_q;  // first cycle after the read
  logic       resp_valid_q;
  logic       l2_open_q;  // no L2 sweep or park since the read
  logic       l2_read_q;  // the block in S1 made its L2 read
  set_t       set_q;
  vaddr_t     pc_q;
  priv_t      priv_q;
  asid_hash_t asid_hash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_seen_q      <= 1'b0;
      first_q        <= 1'b0;
      sweep_second_q <= 1'b0;
      resp_valid_q   <= 1'b0;
      l2_open_q      <= 1'b0;
      l2_read_q      <= 1'b0;
      set_q          <= '0;
      pc_q           <= '0;
      priv_q         <= '0;
      asid_hash_q    <= '0;
    end else begin
      rd_seen_q <= rd_i.valid;
      first_q <= read_en;
      sweep_second_q <= sweep_asid && !sweep_second_q;
      // Any sweep cycle voids the held response because swept ways must not predict.
      if (rd_i.valid || sweep_on) begin
        resp_valid_q <= read_en;
      end
      if (rd_i.valid || l2_closed) begin
        l2_open_q <= !l2_closed;
      end
      if (first_q) begin
        l2_read_q <= l2_i.valid;
      end
      if (read_en) begin
        set_q       <= rd_set;
        pc_q        <= rd_i.pc;
        priv_q      <= rd_i.priv;
        asid_hash_q <= rd_i.asid_hash;
      end
    end
  end

  assign busy_o = rd_i.valid || wr_i.valid || vic_rd_i.valid || sweep_on || rd_seen_q ||
      side_valid_q;

  // The register voids the response from the second sweep cycle on. In the first one the block
  // held in S1 read before the sweep, and it must see no valid way either.
  logic resp_live;
  logic l2_live;
  logic l2_read;

  assign resp_live = resp_valid_q && !sweep_on;
  assign l2_live   = resp_live && l2_i.valid && l2_open_q && !l2_closed;

  // The L2 drops its response at the end of a closed cycle, so the read flag is kept here for a
  // block that S1 holds longer.
  assign l2_read = resp_live && (first_q ? l2_i.valid : l2_read_q);

  // S1 ROW
  bkw_btb_entry_t [NumWays-1:0] way_entry;

  assign way_entry = set_q[0] ? bank_entry[1] : bank_entry[0];

  assign s1_row_o.valid = first_q && !sweep_on;
  assign s1_row_o.set = set_q;
  assign s1_row_o.entry = way_entry;

  // CANDIDATES
  // L2 ways take the low indices and main ways the high ones, so the higher index wins every
  // tie at one offset, main over L2 included.
  logic [NumCands-1:0] candidate;
  logic [NumCands-1:0][OffW-1:0] cand_off;
  logic [NumCands-1:0][BtbLongW-1:0] cand_field;
  logic [NumCands-1:0] cand_long;
  br_type_e [NumCands-1:0] cand_type;
  logic [NumCands-1:0] cand_rvc;
  logic [NumWays-1:0] way_hit;
  logic [NumWays-1:0] way_valid;
  logic [BtbTagW-1:0] req_tag;
  off_t start_off;

  assign req_tag   = btb_tag(pc_q);
  assign start_off = pc_q[WinLsb-1:HalfW];

  // The bank register has a large fan-out, so the compares run on both banks and it picks
  // their results at the end.
  logic [NumBanks-1:0][NumWays-1:0] bank_valid;
  logic [NumBanks-1:0][NumWays-1:0] bank_match;  // tag and context
  logic [NumBanks-1:0][NumWays-1:0] bank_reach;  // at or after the start offset
  logic [NumBanks-1:0][NumCands-1:0][OffW-1:0] bank_off;
  logic [NumBanks-1:0][NumCands-1:0][NumCands-1:0] bank_lower;  // [d][c]: d below c
  logic [NumBanks-1:0][NumCands-1:0][NumCands-1:0] bank_same;
  logic [NumCands-1:0][NumCands-1:0] lower;
  logic [NumCands-1:0][NumCands-1:0] same;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int l = 0; l < NumL2Ways; l++) begin
        bank_off[b][l] = l2_i.entry[l].off;
      end
      for (int w = 0; w < NumWays; w++) begin
        bank_valid[b][w] = bank_entry[b][w].br_type != BR_NONE;
        bank_match[b][w] = bank_valid[b][w] && (bank_entry[b][w].tag == req_tag) &&
            (bank_entry[b][w].priv == priv_q) && (bank_entry[b][w].asid_hash == asid_hash_q);
        bank_reach[b][w] = bank_entry[b][w].off >= start_off;
        bank_off[b][NumL2Ways+w] = bank_entry[b][w].off;
      end
      for (int d = 0; d < NumCands; d++) begin
        for (int c = 0; c < NumCands; c++) begin
          bank_lower[b][d][c] = bank_off[b][d] < bank_off[b][c];
          bank_same[b][d][c] = bank_off[b][d] == bank_off[b][c];
        end
      end
    end
  end

  // Pairs of two L2 ways need no bank select
  always_comb begin
    for (int d = 0; d < NumCands; d++) begin
      for (int c = 0; c < NumCands; c++) begin
        if (d < NumL2Ways && c < NumL2Ways) begin
          lower[d][c] = bank_lower[0][d][c];
          same[d][c]  = bank_same[0][d][c];
        end else begin
          lower[d][c] = set_q[0] ? bank_lower[1][d][c] : bank_lower[0][d][c];
          same[d][c]  = set_q[0] ? bank_same[1][d][c] : bank_same[0][d][c];
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NumL2Ways; l++) begin
      candidate[l] = l2_live && (l2_i.entry[l].br_type != BR_NONE) &&
          (l2_i.entry[l].tag == req_tag) && (l2_i.entry[l].priv == priv_q) &&
          (l2_i.entry[l].asid_hash == asid_hash_q) && (l2_i.entry[l].off >= start_off);
      cand_off[l] = l2_i.entry[l].off;
      cand_field[l] = l2_i.entry[l].target;
      cand_long[l] = l2_i.entry[l].long_form;
      cand_type[l] = l2_i.entry[l].br_type;
      cand_rvc[l] = l2_i.entry[l].rvc;
    end
    for (int w = 0; w < NumWays; w++) begin
      way_valid[w] = resp_live && bank_valid[set_q[0]][w];
      way_hit[w] = resp_live && bank_match[set_q[0]][w];
      candidate[NumL2Ways+w] = resp_live &&
          (set_q[0] ? bank_match[1][w] && bank_reach[1][w] : bank_match[0][w] && bank_reach[0][w]);
      cand_off[NumL2Ways+w] = way_entry[w].off;
      cand_field[NumL2Ways+w] = way_entry[w].target;
      cand_long[NumL2Ways+w] = (w >= WaysPerRam);
      cand_type[NumL2Ways+w] = way_entry[w].br_type;
      cand_rvc[NumL2Ways+w] = way_entry[w].rvc;
    end
  end

  // DUPLICATES
  logic [NumCands-1:0] kept;

  always_comb begin
    for (int c = 0; c < NumCands; c++) begin
      kept[c] = candidate[c];
      for (int d = c + 1; d < NumCands; d++) begin
        if (candidate[d] && same[d][c]) begin
          kept[c] = 1'b0;
        end
      end
    end
  end

  // SLOT ORDER
  // A kept candidate takes slot 0 with no candidate below it, and slot 1 with candidates below
  // it at one offset only. Both tests look at candidates rather than kept ones, and the pair
  // orders come from the RAM data, so the hits pass through a single sum of products.
  logic [NumCands-1:0] has_below;
  logic [NumCands-1:0] two_below;  // two candidates below at different offsets
  logic [NumCands-1:0] slot0_sel;
  logic [NumCands-1:0] slot1_sel;
  logic cut;

  always_comb begin
    for (int c = 0; c < NumCands; c++) begin
      has_below[c] = 1'b0;
      two_below[c] = 1'b0;
      for (int d = 0; d < NumCands; d++) begin
        has_below[c] = has_below[c] | (candidate[d] && lower[d][c]);
        for (int e = d + 1; e < NumCands; e++) begin
          two_below[c] = two_below[c] |
              (candidate[d] && candidate[e] && lower[d][c] && lower[e][c] && !same[e][d]);
        end
      end
      slot0_sel[c] = kept[c] && !has_below[c];
      slot1_sel[c] = kept[c] && has_below[c] && !two_below[c];
    end
    cut = (candidate & two_below) != '0;
  end

  // TARGET REBUILD
  vaddr_t [NumCands-1:0] cand_target;

  for (genvar c = 0; c < NumCands; c++) begin : gen_rebuild
    assign cand_target[c] = rebuild_target(
        pc_q[VaW-1:WinLsb], cand_off[c], cand_field[c], cand_long[c]
    );
  end

  // SLOT SELECT
  bkw_slot_t [1:0] slot;
  logic [1:0] slot_l2;
  logic [NumCands-1:0][1:0] sel;

  always_comb begin
    slot = '0;
    slot_l2 = '0;
    for (int c = 0; c < NumCands; c++) begin
      sel[c] = {slot1_sel[c], slot0_sel[c]};
      for (int s = 0; s < 2; s++) begin
        slot[s].valid = slot[s].valid | sel[c][s];
        slot[s].off = slot[s].off | ({OffW{sel[c][s]}} & cand_off[c]);
        slot[s].br_type =
            br_type_e'(slot[s].br_type | ({$bits(br_type_e) {sel[c][s]}} & cand_type[c]));
        slot[s].rvc = slot[s].rvc | (sel[c][s] & cand_rvc[c]);
        slot[s].target = slot[s].target | ({VaW{sel[c][s]}} & cand_target[c]);
        if (c >= NumL2Ways) begin
          slot[s].way = slot[s].way | ({BtbWayW{sel[c][s]}} & BtbWayW'(c - NumL2Ways));
        end else begin
          slot_l2[s] = slot_l2[s] | sel[c][s];
        end
      end
    end
  end

  // RESPONSE
  always_comb begin
    resp_o = '0;
    resp_o.valid = resp_live;
    resp_o.slot = slot;
    resp_o.cut = cut;
    resp_o.meta.way_valid = way_valid;
    resp_o.meta.way_hit = way_hit;
    resp_o.meta.way_off = cand_off[NumCands-1:NumL2Ways];
    resp_o.meta.l2_read = l2_read;
    resp_o.meta.slot_l2 = slot_l2;
  end

  assign l2_load_o = first_q && (slot_l2 != '0);

  // Parking, training and victim fields are for the pipeline and the update engine
  logic unused_fields;

  assign unused_fields = ^{sweep_i.off, sweep_i.drop, wr_i.replace, wr_i.move};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NumWays == NumRams * WaysPerRam && NumRams == 2)
    else $fatal(1, "BTB expects one short and one long RAM per bank");
    assert (BankRows == (1 << SweepRowW))
    else $fatal(1, "BTB bank depth must match the sweep row range");
    assert (Cfg.btb_short_bits == BtbShortW && Cfg.btb_long_bits == BtbLongW)
    else $fatal(1, "BTB target widths must match the package's, which the rebuild uses");
  end

  for (genvar c = 0; c < NumCands; c++) begin : gen_cand_assert
    a_target_rebuild :
    assert property (@(posedge clk_i) disable iff (!rst_ni) kept[c] |->
      (cand_target[c] == field_target(
        {pc_q[VaW-1:WinLsb], cand_off[c], 1'b0}, cand_field[c], cand_long[c]
    )))
    else $error("BTB target rebuild differs from field_target");

    if (c < NumL2Ways) begin : gen_l2
      for (genvar w = 0; w < NumWays; w++) begin : gen_main
        a_main_wins :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          (candidate[NumL2Ways+w] && (cand_off[NumL2Ways+w] == cand_off[c])) |->
            !slot0_sel[c] && !slot1_sel[c])
        else $error("BTB L2 way takes a slot beside a main way at the same offset");
      end
    end
  end

  a_vic_bank_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vic_rd_i.valid |-> !(rd_i.valid && (rd_bank == vic_bank)) &&
                       !(wr_i.valid && (wr_bank == vic_bank)))
  else $error("BTB victim read meets a read or write of its bank");

  logic vic_closed;

  assign vic_closed = group_closed(sweep_i, GRP_BTB) || group_closed(sweep_i, GRP_L2);

  a_vic_groups_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vic_rd_i.valid |-> !vic_closed)
  else $error("BTB victim read while the BTB or L2 group is closed");

  a_bank_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_i.valid && wr_i.valid) |-> (rd_bank != wr_bank))
  else $error("BTB read and write hit the same bank");

  // Slot rule over the kept candidates, as the rule is written
  logic [NumCands-1:0][NumCands-1:0] rule_below;
  logic [NumCands-1:0] rule_slot0;
  logic [NumCands-1:0] rule_slot1;

  always_comb begin
    for (int c = 0; c < NumCands; c++) begin
      for (int d = 0; d < NumCands; d++) begin
        rule_below[c][d] = (d != c) && kept[d] && (cand_off[d] < cand_off[c]);
      end
      rule_slot0[c] = kept[c] && (rule_below[c] == '0);
      rule_slot1[c] = kept[c] && $onehot(rule_below[c]);
    end
  end

  a_slot_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slot0_sel == rule_slot0) && (slot1_sel == rule_slot1) &&
    (cut == ((kept & ~rule_slot0 & ~rule_slot1) != '0)))
  else $error("BTB slot select differs from the slot rule");

  a_slot0_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot0_sel))
  else $error("BTB slot 0 select is not one-hot");

  a_slot1_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot1_sel))
  else $error("BTB slot 1 select is not one-hot");

  a_slot_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot0_sel & slot1_sel) == '0)
  else $error("BTB candidate selected for both slots");

  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_o.slot[1].valid |-> resp_o.slot[0].valid && (resp_o.slot[0].off < resp_o.slot[1].off))
  else $error("BTB slots out of order");

  a_l2_slot_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(slot_l2[0] && (resp_o.slot[0].way != '0)) && !(slot_l2[1] && (resp_o.slot[1].way != '0)))
  else $error("BTB L2 slot with a way other than 0");

  a_cut_needs_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_o.cut |-> resp_o.slot[1].valid)
  else $error("BTB cut without two slots");
`endif

endmodule
