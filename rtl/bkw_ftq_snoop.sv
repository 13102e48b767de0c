// Registered table writes and the newest of them for the blocks in S1 and S2.
module bkw_ftq_snoop
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  bkw_btb_wr_t                          btb_wr_i,
    input  bkw_bim_wr_t                          bim_wr_i,
    input  bkw_tage_wr_t   [Cfg.tage_tables-1:0] tage_wr_i,
    // Only the group flags of the sweep are needed.
    // verilator lint_off UNUSEDSIGNAL
    input  bkw_sweep_t                           sweep_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                 s0_fire_i,      // a block enters S1
    input  logic                                 s1_fire_i,      // the S1 block enters S2
    // The valid flag and the full targets are not needed.
    // verilator lint_off UNUSEDSIGNAL
    input  bkw_rd_req_t                          s1_blk_i,
    input  bkw_slot_t      [                1:0] s1_slot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                 write_i,        // the allocate entry is written
    input  bkw_ftq_entry_t                       write_entry_i,  // the S2 block
    output bkw_btb_wr_t                          btb_o,          // writes of the last cycle
    output bkw_bim_wr_t                          bim_o,
    output bkw_tage_wr_t   [Cfg.tage_tables-1:0] tage_o,
    output bkw_ftq_entry_t                       fresh_entry_o   // entry of the last cycle, updated
);

  localparam int unsigned NumTables = Cfg.tage_tables;

  typedef struct packed {
    logic [TageCtrW-1:0] ctr;
    logic                useful;
  } tage_low_t;

  typedef struct packed {
    logic [TageIdxW-1:0] row;
    logic [1:0]          lane_en;  // low column of slot 0 and slot 1
    tage_low_t [1:0]     data;
  } tage_low_wr_t;

  // Only the low columns of the tagged tables are applied, and the valid bit
  // travels apart.
  // verilator lint_off UNUSEDSIGNAL
  function automatic tage_low_wr_t tage_compress(bkw_tage_wr_t wr);
    tage_low_wr_t result;
    result.lane_en = {wr.lane_en[2], wr.lane_en[0]};
    result.row     = wr.row;
    for (int unsigned s = 0; s < 2; s++) begin
      result.data[s].ctr    = wr.data[s].ctr;
      result.data[s].useful = wr.data[s].useful;
    end
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic bkw_tage_wr_t tage_expand(logic valid, tage_low_wr_t slot);
    bkw_tage_wr_t result;
    result = '0;
    result.valid = valid;
    result.row = slot.row;
    result.lane_en[0] = slot.lane_en[0];
    result.lane_en[2] = slot.lane_en[1];
    for (int unsigned s = 0; s < 2; s++) begin
      result.data[s].ctr    = slot.data[s].ctr;
      result.data[s].useful = slot.data[s].useful;
    end
    return result;
  endfunction

  // WRITES OF THE LAST CYCLE
  logic btb_valid_q;
  logic bim_valid_q;
  logic [NumTables-1:0] tage_valid_q;
  bkw_btb_wr_t btb_q;
  bkw_bim_wr_t bim_q;
  tage_low_wr_t [NumTables-1:0] tage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btb_valid_q  <= 1'b0;
      bim_valid_q  <= 1'b0;
      tage_valid_q <= '0;
    end else begin
      btb_valid_q <= btb_wr_i.valid;
      bim_valid_q <= bim_wr_i.valid;
      for (int unsigned t = 0; t < NumTables; t++) begin
        tage_valid_q[t] <= tage_wr_i[t].valid && (tage_wr_i[t].lane_en[0] || tage_wr_i[t].lane_en[2]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (btb_wr_i.valid) begin
      btb_q <= btb_wr_i;
    end
    if (bim_wr_i.valid) begin
      bim_q <= bim_wr_i;
    end
    for (int unsigned t = 0; t < NumTables; t++) begin
      if (tage_wr_i[t].valid) begin
        tage_q[t] <= tage_compress(tage_wr_i[t]);
      end
    end
  end

  always_comb begin
    btb_o = btb_q;
    btb_o.valid = btb_valid_q;
    bim_o = bim_q;
    bim_o.valid = bim_valid_q;
    for (int unsigned t = 0; t < NumTables; t++) begin
      tage_o[t] = tage_expand(tage_valid_q[t], tage_q[t]);
    end
  end

  // BLOCKS IN FLIGHT
  // Each block between its early read and the FTQ keeps the newest landed
  // write of each BTB way of its set, the newest that still holds each of its
  // slots, the bimodal lanes of its row and, once it has read them, the low
  // columns of the tagged tables at its indices. All of it is kept for the
  // block in S2 and for the entry written in the last cycle. The S1 block is
  // followed one cycle late, from registered copies of its context and slots,
  // which keeps the compares off the BTB read path.
  typedef struct packed {
    bkw_btb_wr_t [Cfg.btb_ways-1:0] btb;
    bkw_btb_wr_t [1:0]              slot;
    bkw_bim_wr_t                    bim;
    logic [NumTables-1:0]           tage_valid;
    tage_low_wr_t [NumTables-1:0]   tage;
  } record_t;

  // A sweep drops the writes from before it
  function automatic record_t record_clear(record_t record, logic btb_swept, logic bim_swept,
                                           logic tage_swept);
    record_t result;
    result = record;
    if (btb_swept) begin
      for (int unsigned w = 0; w < Cfg.btb_ways; w++) begin
        result.btb[w].valid = 1'b0;
      end
      for (int unsigned s = 0; s < 2; s++) begin
        result.slot[s].valid = 1'b0;
      end
    end
    if (bim_swept) begin
      result.bim.valid   = 1'b0;
      result.bim.lane_en = '0;
    end
    if (tage_swept) begin
      result.tage_valid = '0;
      for (int unsigned t = 0; t < NumTables; t++) begin
        result.tage[t].lane_en = '0;
      end
    end
    return result;
  endfunction

  // S1 block of the last cycle
  logic entered_q;  // a block entered S1 in the last cycle
  logic entered_late_q;  // a block entered S1 two cycles ago
  logic advanced_q;  // a block entered S2 in the last cycle
  bkw_block_t s1_block;
  bkw_block_t s1_block_q;
  logic btb_late_valid_q;  // writes that landed two cycles ago
  logic bim_late_valid_q;
  bkw_btb_wr_t btb_late_q;
  bkw_bim_wr_t bim_late_q;
  bkw_btb_wr_t btb_late;
  bkw_bim_wr_t bim_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q <= 1'b0;
      entered_late_q <= 1'b0;
      advanced_q <= 1'b0;
      btb_late_valid_q <= 1'b0;
      bim_late_valid_q <= 1'b0;
    end else begin
      entered_q <= s0_fire_i;
      entered_late_q <= entered_q;
      advanced_q <= s1_fire_i;
      btb_late_valid_q <= btb_o.valid && !sweep_i.active[GRP_BTB];
      bim_late_valid_q <= bim_o.valid && !sweep_i.active[GRP_BIM];
    end
  end

  always_comb begin
    s1_block = '0;
    s1_block.start_pc = s1_blk_i.pc;
    s1_block.priv = s1_blk_i.priv;
    s1_block.asid_hash = s1_blk_i.asid_hash;
    for (int unsigned s = 0; s < 2; s++) begin
      s1_block.slot[s].valid = s1_slot_i[s].valid;
      s1_block.slot[s].off = s1_slot_i[s].off;
      s1_block.slot[s].br_type = s1_slot_i[s].br_type;
      s1_block.slot[s].way = s1_slot_i[s].way;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_block_q <= s1_block;
    btb_late_q <= btb_o;
    bim_late_q <= bim_o;
  end

  always_comb begin
    btb_late = btb_late_q;
    btb_late.valid = btb_late_valid_q;
    bim_late = bim_late_q;
    bim_late.valid = bim_late_valid_q;
  end

  // RECORDS
  record_t s1_record_q;  // S1 block of the last cycle, writes up to two cycles ago
  record_t s2_record_q;
  record_t fresh_record_q;  // entry written in the last cycle
  // verilator lint_off UNUSEDSIGNAL
  record_t s1_base;  // S1 keeps no tagged writes
  // verilator lint_on UNUSEDSIGNAL
  record_t s1_record;
  record_t s2_base;
  record_t s2_record;
  bkw_tage_wr_t [NumTables-1:0] s2_tage_base;
  bkw_tage_wr_t [NumTables-1:0] s2_tage;
  // verilator lint_off UNUSEDSIGNAL
  bkw_tage_wr_t [NumTables-1:0] s1_tage_unused;  // S1 reads no tagged table
  // verilator lint_on UNUSEDSIGNAL

  // The S1 block of the last cycle read in the cycle before when it had just
  // entered, so the writes of that cycle are its first.
  always_comb begin
    s1_base = s1_record_q;
    if (entered_late_q) begin
      s1_base = '0;
    end
  end

  bkw_ftq_record #(
      .Cfg(Cfg)
  ) u_s1_record (
      .btb_i        (btb_late),
      .bim_i        (bim_late),
      .tage_i       ('0),
      .block_i      (s1_block_q),
      .tage_meta_i  ('0),
      .btb_record_i (s1_base.btb),
      .slot_record_i(s1_base.slot),
      .bim_record_i (s1_base.bim),
      .tage_record_i('0),
      .btb_record_o (s1_record.btb),
      .slot_record_o(s1_record.slot),
      .bim_record_o (s1_record.bim),
      .tage_record_o(s1_tage_unused)
  );

  always_comb begin
    s1_record.tage_valid = '0;
    s1_record.tage = '0;
  end

  // A block that entered S2 in the last cycle continues the S1 record, which
  // holds the writes up to two cycles ago, and takes the tagged writes from
  // its own read on.
  always_comb begin
    s2_base = advanced_q ? s1_record : s2_record_q;
    for (int unsigned t = 0; t < NumTables; t++) begin
      s2_tage_base[t] = tage_expand(s2_base.tage_valid[t], s2_base.tage[t]);
    end
  end

  bkw_ftq_record #(
      .Cfg(Cfg)
  ) u_s2_record (
      .btb_i        (btb_o),
      .bim_i        (bim_o),
      .tage_i       (tage_o),
      .block_i      (write_entry_i.block),
      .tage_meta_i  (write_entry_i.meta.tage),
      .btb_record_i (s2_base.btb),
      .slot_record_i(s2_base.slot),
      .bim_record_i (s2_base.bim),
      .tage_record_i(s2_tage_base),
      .btb_record_o (s2_record.btb),
      .slot_record_o(s2_record.slot),
      .bim_record_o (s2_record.bim),
      .tage_record_o(s2_tage)
  );

  always_comb begin
    for (int unsigned t = 0; t < NumTables; t++) begin
      s2_record.tage_valid[t] = s2_tage[t].valid;
      s2_record.tage[t] = tage_compress(s2_tage[t]);
    end
  end

  // Valid bits and lane enables are reset, and they guard the rest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_record_q <= '0;
      s2_record_q <= '0;
      fresh_record_q <= '0;
    end else begin
      s1_record_q <= record_clear(
          s1_record, sweep_i.active[GRP_BTB], sweep_i.active[GRP_BIM], 1'b1
      );
      s2_record_q <= record_clear(
          s2_record, sweep_i.active[GRP_BTB], sweep_i.active[GRP_BIM], sweep_i.active[GRP_TAGE]
      );
      if (write_i) begin
        fresh_record_q <= record_clear(s2_record, sweep_i.active[GRP_BTB], sweep_i.active[GRP_BIM],
                                       sweep_i.active[GRP_TAGE]);
      end
    end
  end

  // NEWEST ENTRY
  // The entry written in the last cycle takes its record and then the writes
  // of the last cycle. The way writes rank above the slot writes, which only
  // show where the newest write of the way no longer holds the slot.
  localparam int unsigned Sources = Cfg.btb_ways + 3;

  bkw_ftq_entry_t fresh_entry_q;
  bkw_btb_wr_t [Sources-1:0] btb_source;
  bkw_bim_wr_t [Sources-1:0] bim_source;
  bkw_tage_wr_t [Sources-1:0][NumTables-1:0] tage_source;

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      fresh_entry_q <= write_entry_i;
    end
  end

  always_comb begin
    btb_source = '0;
    bim_source = '0;
    tage_source = '0;
    btb_source[0] = btb_o;
    bim_source[0] = bim_o;
    tage_source[0] = tage_o;
    for (int unsigned w = 0; w < Cfg.btb_ways; w++) begin
      btb_source[w+1] = fresh_record_q.btb[w];
    end
    for (int unsigned s = 0; s < 2; s++) begin
      btb_source[Cfg.btb_ways+1+s] = fresh_record_q.slot[s];
    end
    bim_source[1] = fresh_record_q.bim;
    for (int unsigned t = 0; t < NumTables; t++) begin
      tage_source[1][t] = tage_expand(fresh_record_q.tage_valid[t], fresh_record_q.tage[t]);
    end
  end

  bkw_ftq_patch #(
      .Cfg    (Cfg),
      .Sources(Sources)
  ) u_fresh_patch (
      .entry_i(fresh_entry_q),
      .btb_i  (btb_source),
      .bim_i  (bim_source),
      .tage_i (tage_source),
      .entry_o(fresh_entry_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The records count on no training write landing in a table under sweep
  a_no_btb_write_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_i.active[GRP_BTB] |-> !btb_wr_i.valid);

  a_no_bim_write_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_i.active[GRP_BIM] |-> !bim_wr_i.valid);

  for (genvar t = 0; t < NumTables; t++) begin : gen_tage_checks
    a_no_tage_write_in_sweep :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sweep_i.active[GRP_TAGE] |-> !tage_wr_i[t].valid);

    // The newest entry holds tagged writes of its own indices only
    a_fresh_tage_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fresh_record_q.tage_valid[t] |-> fresh_entry_q.meta.tage.read &&
                     (fresh_record_q.tage[t].row == fresh_entry_q.meta.tage.index[t]));
  end

  // And BTB and bimodal writes of its own set and row
  logic [BtbSetW-1:0] fresh_set;
  logic [BimIdxW-1:0] fresh_row;

  assign fresh_set = btb_set(fresh_entry_q.block.start_pc);
  assign fresh_row = bim_row(fresh_entry_q.block.start_pc);

  for (genvar w = 0; w < Cfg.btb_ways; w++) begin : gen_way_checks
    a_fresh_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fresh_record_q.btb[w].valid |->
                     (fresh_record_q.btb[w].set == fresh_set) &&
                     $onehot(fresh_record_q.btb[w].way_en) && fresh_record_q.btb[w].way_en[w]);
  end

  for (genvar s = 0; s < 2; s++) begin : gen_slot_checks
    a_fresh_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fresh_record_q.slot[s].valid |-> (fresh_record_q.slot[s].set == fresh_set) &&
                     $onehot(fresh_record_q.slot[s].way_en));
  end

  a_fresh_bim_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fresh_record_q.bim.valid |-> fresh_record_q.bim.row == fresh_row);
`endif

endmodule
