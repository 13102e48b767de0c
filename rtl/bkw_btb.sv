// Main BTB with slot selection and target rebuild for S1, victim reads and the prefetch buffer.
module bkw_btb
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type rd_req_t = bkw_rd_req_t,
    parameter type resp_t = bkw_btb_resp_t,
    parameter type wr_req_t = bkw_btb_wr_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  rd_req_t                           rd_i,
    output resp_t                             resp_o,
    input  wr_req_t                           wr_i,
    input  bkw_sweep_t                        sweep_i,
    input  bkw_vic_rd_t                       vic_rd_i,     // from the update engine
    output bkw_btb_entry_t                    vic_entry_o,  // in the cycle after the read
    input  bkw_pf_rec_t    [Cfg.l2_banks-1:0] rec_i,        // installed at the end of the cycle
    input  epoch_t                            epoch_i,
    input  logic                              hold_i,
    output logic                              busy_o
);

  localparam int unsigned NumWays = Cfg.btb_ways;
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

    assign bank_read  = read_en && (rd_bank == 1'(bank));
    assign bank_write = write_en && (wr_bank == 1'(bank));

    for (genvar ram = 0; ram < NumRams; ram++) begin : gen_ram
      localparam int unsigned LaneW = (ram == 0) ? ShortLaneW : LongLaneW;
      localparam int unsigned TargetW = (ram == 0) ? ShortW : LongW;

      logic ram_write;
      logic ram_side;  // victim read of a way in this RAM
      logic ram_ce;
      logic addr_from_rd;
      row_t other_addr;
      row_t ram_addr;
      logic [WaysPerRam-1:0] lane_en;
      logic [WaysPerRam-1:0] lane_match;
      logic [LaneW-1:0] lane_wdata;
      logic [WaysPerRam-1:0][LaneW-1:0] wdata;
      logic [WaysPerRam-1:0][LaneW-1:0] rdata;
      logic [WaysPerRam-1:0][LaneW-1:0] side_rdata;

      // ASID sweep match on the row read in the cycle before
      for (genvar lane = 0; lane < WaysPerRam; lane++) begin : gen_match
        assign lane_match[lane] =
            (bank_entry[bank][ram*WaysPerRam+lane].br_type != BR_NONE) &&
            (bank_entry[bank][ram*WaysPerRam+lane].asid_hash == sweep_i.asid_hash);
      end

      assign ram_write = sweep_all || (sweep_asid && sweep_second_q && (lane_match != '0)) ||
          (bank_write && (wr_i.way[BtbWayW-1] == 1'(ram)));
      assign ram_side = vic_rd_i.valid && (vic_bank == 1'(bank)) &&
          (vic_rd_i.way[BtbWayW-1] == 1'(ram));
      assign ram_ce = bank_read || ram_write || ram_side || (sweep_asid && !sweep_second_q);

      // Only one mux level is left on the S0 row, because the other sources come from registers
      assign addr_from_rd = !sweep_on && !bank_write && !ram_side;
      assign other_addr = sweep_on ? sweep_row : (bank_write ? wr_row : vic_row);
      assign ram_addr = addr_from_rd ? rd_row : other_addr;

      always_comb begin
        lane_en = '0;
        lane_en[wr_i.way[0]] = 1'b1;
        if (sweep_all) begin
          lane_en = '1;
        end else if (sweep_asid) begin
          lane_en = lane_match;
        end
      end

      assign lane_wdata = sweep_on ? '0 :
          {wr_i.entry[EntryW-1:LongW], wr_i.entry.target[TargetW-1:0]};
      assign wdata = {WaysPerRam{lane_wdata}};

      bkw_sram_1rw #(
          .Depth(BankRows),
          .Lanes(WaysPerRam),
          .LaneW(LaneW)
      ) u_sram (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .ce_i        (ram_ce),
          .we_i        (ram_write),
          .side_i      (ram_side),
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

  // VICTIM READ
  logic vic_bank_q;
  logic [BtbWayW-1:0] vic_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vic_bank_q <= 1'b0;
      vic_way_q  <= '0;
    end else if (vic_rd_i.valid) begin
      vic_bank_q <= vic_bank;
      vic_way_q  <= vic_rd_i.way;
    end
  end

  assign vic_entry_o = side_entry[vic_bank_q][vic_way_q];

  // PREFETCH BUFFER
  logic pf_clear;
  logic pf_hit;
  bkw_slot_t [1:0] pf_slot;
  logic pf_cut;
  logic pf_busy;

  assign pf_clear = hold_i || sweep_on || sweep_i.active[GRP_L2] || sweep_i.off[GRP_L2];

  bkw_pf_buf #(
      .Cfg(Cfg)
  ) u_pf_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lookup_i   (read_en),
      .window_i   (rd_i.pc[VaW-1:WinLsb]),
      .start_off_i(rd_i.pc[WinLsb-1:HalfW]),
      .priv_i     (rd_i.priv),
      .asid_hash_i(rd_i.asid_hash),
      .epoch_i    (epoch_i),
      .rec_i      (rec_i),
      .clear_i    (pf_clear),
      .hit_o      (pf_hit),
      .slot_o     (pf_slot),
      .cut_o      (pf_cut),
      .busy_o     (pf_busy)
  );

  // REQUEST REGISTER
  logic       rd_seen_q;
  logic       resp_valid_q;
  logic       bank_q;
  vaddr_t     pc_q;
  priv_t      priv_q;
  asid_hash_t asid_hash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_seen_q      <= 1'b0;
      sweep_second_q <= 1'b0;
      resp_valid_q   <= 1'b0;
      bank_q         <= 1'b0;
      pc_q           <= '0;
      priv_q         <= '0;
      asid_hash_q    <= '0;
    end else begin
      rd_seen_q <= rd_i.valid;
      sweep_second_q <= sweep_asid && !sweep_second_q;
      // Any sweep cycle voids the held response because swept ways must not predict.
      if (rd_i.valid || sweep_on) begin
        resp_valid_q <= read_en;
      end
      if (read_en) begin
        bank_q      <= rd_bank;
        pc_q        <= rd_i.pc;
        priv_q      <= rd_i.priv;
        asid_hash_q <= rd_i.asid_hash;
      end
    end
  end

  assign busy_o = rd_i.valid || wr_i.valid || vic_rd_i.valid || sweep_on || rd_seen_q || pf_busy;

  // The register voids the response from the second sweep cycle on. In the first one the block
  // held in S1 read before the sweep, and it must see no valid way either.
  logic resp_live;

  assign resp_live = resp_valid_q && !sweep_on;

  // WAY MATCH
  bkw_btb_entry_t [NumWays-1:0] way_entry;
  logic [NumWays-1:0] way_valid;
  logic [NumWays-1:0] way_hit;
  logic [NumWays-1:0][OffW-1:0] way_off;
  logic [NumWays-1:0] candidate;
  logic [NumWays-1:0] kept;
  logic [BtbTagW-1:0] req_tag;
  off_t start_off;

  assign way_entry = bank_q ? bank_entry[1] : bank_entry[0];
  assign req_tag   = btb_tag(pc_q);
  assign start_off = pc_q[WinLsb-1:HalfW];

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      way_valid[w] = resp_live && (way_entry[w].br_type != BR_NONE);
      way_hit[w] = way_valid[w] && (way_entry[w].tag == req_tag) &&
                   (way_entry[w].priv == priv_q) && (way_entry[w].asid_hash == asid_hash_q);
      way_off[w] = way_entry[w].off;
      candidate[w] = way_hit[w] && (way_off[w] >= start_off);
    end
  end

  // Duplicate offsets go to the higher way
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      kept[w] = candidate[w];
      for (int v = w + 1; v < NumWays; v++) begin
        if (candidate[v] && (way_off[v] == way_off[w])) begin
          kept[w] = 1'b0;
        end
      end
    end
  end

  // SLOT ORDER
  logic [NumWays-1:0][BtbWayW-1:0] rank;
  logic [NumWays-1:0] slot0_sel;
  logic [NumWays-1:0] slot1_sel;
  logic cut;

  always_comb begin
    cut = 1'b0;
    for (int w = 0; w < NumWays; w++) begin
      rank[w] = '0;
      for (int v = 0; v < NumWays; v++) begin
        if (v != w && kept[v] && (way_off[v] < way_off[w])) begin
          rank[w] = rank[w] + 1'b1;
        end
      end
      slot0_sel[w] = kept[w] && (rank[w] == BtbWayW'(0));
      slot1_sel[w] = kept[w] && (rank[w] == BtbWayW'(1));
      if (kept[w] && (rank[w] == BtbWayW'(2))) begin
        cut = 1'b1;
      end
    end
  end

  // TARGET REBUILD
  vaddr_t [NumWays-1:0] way_target;

  for (genvar w = 0; w < NumWays; w++) begin : gen_rebuild
    assign way_target[w] = rebuild_target(
        pc_q[VaW-1:WinLsb], way_off[w], way_entry[w].target, 1'(w >= WaysPerRam)
    );
  end

  // WAY SLOTS
  bkw_slot_t [1:0] way_slot;

  always_comb begin
    way_slot = '0;
    for (int w = 0; w < NumWays; w++) begin
      if (slot0_sel[w]) begin
        way_slot[0].valid   = 1'b1;
        way_slot[0].off     = way_off[w];
        way_slot[0].br_type = way_entry[w].br_type;
        way_slot[0].rvc     = way_entry[w].rvc;
        way_slot[0].way     = BtbWayW'(w);
        way_slot[0].target  = way_target[w];
      end
      if (slot1_sel[w]) begin
        way_slot[1].valid   = 1'b1;
        way_slot[1].off     = way_off[w];
        way_slot[1].br_type = way_entry[w].br_type;
        way_slot[1].rvc     = way_entry[w].rvc;
        way_slot[1].way     = BtbWayW'(w);
        way_slot[1].target  = way_target[w];
      end
    end
  end

  // RESPONSE
  // Buffer slots come formed from their register and pass only the final select
  logic use_pf;

  assign use_pf = resp_live && pf_hit && (way_hit == '0);

  always_comb begin
    resp_o = '0;
    resp_o.valid = resp_live;
    resp_o.slot = use_pf ? pf_slot : way_slot;
    resp_o.cut = use_pf ? pf_cut : cut;
    resp_o.meta.way_valid = way_valid;
    resp_o.meta.way_hit = way_hit;
    resp_o.meta.way_off = way_off;
    resp_o.meta.pf = use_pf;
  end

  // Parking, training and victim fields are for the pipeline and the update engine
  logic unused_fields;

  assign unused_fields = ^{sweep_i.off, sweep_i.drop, wr_i.replace};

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

  for (genvar w = 0; w < NumWays; w++) begin : gen_target_assert
    a_target_rebuild :
    assert property (@(posedge clk_i) disable iff (!rst_ni) kept[w] |->
      (way_target[w] == field_target(
        {pc_q[VaW-1:WinLsb], way_off[w], 1'b0}, way_entry[w].target, 1'(w >= WaysPerRam)
    )))
    else $error("BTB target rebuild differs from field_target");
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

  a_slot0_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot0_sel))
  else $error("BTB slot 0 select is not one-hot");

  a_slot1_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot1_sel))
  else $error("BTB slot 1 select is not one-hot");

  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_o.slot[1].valid |-> resp_o.slot[0].valid && (resp_o.slot[0].off < resp_o.slot[1].off))
  else $error("BTB slots out of order");

  a_cut_needs_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_o.cut |-> resp_o.slot[1].valid)
  else $error("BTB cut without two slots");
`endif

endmodule
