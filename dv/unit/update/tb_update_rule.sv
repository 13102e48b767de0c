// Update engine with the BTB training rule, for blocks whose slots came from the prefetch buffer.
module tb_update_rule;
  import bkw_pkg::BKW_CFG, bkw_pkg::BtbSetW, bkw_pkg::BtbWayW, bkw_pkg::BtbTagW, bkw_pkg::BtbLongW,
      bkw_pkg::NumGroups, bkw_pkg::vaddr_t, bkw_pkg::off_t, bkw_pkg::priv_t, bkw_pkg::asid_hash_t,
      bkw_pkg::br_type_e, bkw_pkg::bkw_ftq_entry_t, bkw_pkg::bkw_btb_entry_t, bkw_pkg::bkw_btb_wr_t,
      bkw_pkg::bkw_vic_rd_t, bkw_pkg::bkw_l2_victim_t, bkw_pkg::bkw_bim_wr_t,
      bkw_pkg::bkw_tage_wr_t, bkw_pkg::tage_use_alt_t, bkw_pkg::bkw_sweep_t, bkw_pkg::BR_NONE,
      bkw_pkg::BR_COND, bkw_pkg::BR_JUMP;
  import bkw_ref_rules_pkg::*;

  localparam int unsigned MaxReports = 20;
  localparam int unsigned WatchdogCycles = 2000;
  localparam int unsigned NumTage = BKW_CFG.tage_tables;
  localparam int unsigned NumWays = BKW_CFG.btb_ways;

  // DUT
  logic                           clk;
  logic                           rst_n;
  logic                           train_valid;
  bkw_ftq_entry_t                 train_entry;
  logic                           train_ready;
  bkw_sweep_t                     sweep;
  bkw_btb_wr_t                    btb_wr;
  bkw_vic_rd_t                    vic_rd;
  bkw_btb_entry_t                 vic_entry;
  bkw_l2_victim_t                 l2_vic;
  logic                           vic_lost;
  // verilator lint_off UNUSEDSIGNAL
  logic                           stall_early;
  logic                           stall_late;
  bkw_bim_wr_t                    bim_wr;
  bkw_tage_wr_t   [  NumTage-1:0] tage_wr;
  tage_use_alt_t                  use_alt;
  logic           [NumGroups-1:0] group_busy;
  logic                           busy;
  // verilator lint_on UNUSEDSIGNAL

  bkw_update dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .vic_rd_o     (vic_rd),
      .vic_entry_i  (vic_entry),
      .l2_vic_o     (l2_vic),
      .vic_lost_o   (vic_lost),
      .train_valid_i(train_valid),
      .train_entry_i(train_entry),
      .train_ready_o(train_ready),
      .s0_blk_i     ('0),
      .s1_blk_i     ('0),
      .tage_bank_i  ('0),
      .sweep_i      (sweep),
      .be_redirect_i(1'b0),
      .stall_early_o(stall_early),
      .stall_late_o (stall_late),
      .btb_wr_o     (btb_wr),
      .bim_wr_o     (bim_wr),
      .tage_wr_o    (tage_wr),
      .use_alt_o    (use_alt),
      .group_busy_o (group_busy),
      .busy_o       (busy)
  );

  `include "bkw_unit_time_check.svh"

  // BTB MODEL
  // One set is enough, since every case trains one block
  localparam vaddr_t BlockPc = 39'h01_2345_6000;  // start offset 0
  localparam priv_t BlockPriv = 2'd1;
  localparam asid_hash_t BlockAsid = 4'h7;
  localparam logic [BtbSetW-1:0] BlockSet = btb_set(BlockPc);
  localparam logic [BtbTagW-1:0] BlockTag = btb_tag(BlockPc);

  bkw_btb_entry_t ways[NumWays];
  bkw_btb_wr_t writes[$];
  bkw_l2_victim_t victims[$];
  int lost;

  always @(posedge clk) begin
    if (vic_rd.valid) begin
      check(vic_rd.set == BlockSet, "victim read of the block's set");
      vic_entry <= ways[vic_rd.way];
    end else begin
      vic_entry <= '1;
    end
    if (btb_wr.valid) begin
      check(btb_wr.set == BlockSet, "write to the block's set");
      ways[btb_wr.way] <= btb_wr.entry;
      writes.push_back(btb_wr);
    end
    if (l2_vic.valid) victims.push_back(l2_vic);
    if (vic_lost) lost++;
  end

  function automatic bkw_btb_entry_t stored(int off, br_type_e br_type, logic [BtbTagW-1:0] tag,
                                            logic [BtbLongW-1:0] field);
    return
    '{
        tag: tag,
        priv: BlockPriv,
        asid_hash: BlockAsid,
        off: off_t'(off),
        br_type: br_type,
        rvc: 1'b0,
        target: field
    }
    ;
  endfunction

  // Entry taken at slot 0, offset 6, with way metadata from the ways as they were at prediction.
  // The slot predicted the target that its way or record gave.
  function automatic bkw_ftq_entry_t taken_entry(bit buffered, int way, vaddr_t predicted,
                                                 vaddr_t target);
    bkw_ftq_entry_t entry = '0;
    entry.block.start_pc = BlockPc;
    entry.block.priv = BlockPriv;
    entry.block.asid_hash = BlockAsid;
    entry.block.end_off = 4'd6;
    entry.block.taken = 1'b1;
    entry.block.target = target;
    entry.block.slot[0] = '{
        valid: 1'b1,
        off: 4'd6,
        br_type: BR_JUMP,
        rvc: 1'b0,
        way: BtbWayW'(way),
        target: predicted
    };
    entry.outcome.slot[0] = '{valid: 1'b1, taken: 1'b1, target: target};
    entry.meta.btb.pf = buffered;
    for (int w = 0; w < NumWays; w++) begin
      entry.meta.btb.way_valid[w] = ways[w].br_type != BR_NONE;
      entry.meta.btb.way_hit[w] = ways[w].br_type != BR_NONE && ways[w].tag == BlockTag &&
                                  ways[w].priv == BlockPriv && ways[w].asid_hash == BlockAsid;
      entry.meta.btb.way_off[w] = ways[w].off;
    end
    return entry;
  endfunction

  task automatic start(bkw_btb_entry_t preset[NumWays]);
    @(negedge clk);
    rst_n = 1'b0;
    train_valid = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    foreach (ways[w]) ways[w] = preset[w];
    writes.delete();
    victims.delete();
    lost = 0;
  endtask

  // Entries offered in consecutive cycles, then time for every write to land
  task automatic train(bkw_ftq_entry_t entries[$]);
    foreach (entries[i]) begin
      @(negedge clk);
      train_valid = 1'b1;
      train_entry = entries[i];
      #1;
      check(train_ready, "training accepts the entry");
    end
    @(negedge clk);
    train_valid = 1'b0;
    repeat (12) @(negedge clk);
  endtask

  function automatic int holding(int off);
    int count = 0;
    foreach (ways[w]) begin
      if (ways[w].br_type != BR_NONE && ways[w].tag == BlockTag && ways[w].off == off_t'(off)) begin
        count++;
      end
    end
    return count;
  endfunction

  localparam vaddr_t NearTarget = BlockPc + 39'h100;  // fits a short way

  // CASES
  // Two buffer blocks of one window, both taken at offset 6 and predicted before either trains.
  // The first fills the lowest free way and the second finds it through the queue.
  task automatic free_set();
    bkw_btb_entry_t preset [NumWays];
    bkw_ftq_entry_t first;
    bkw_ftq_entry_t second;
    foreach (preset[w]) preset[w] = '0;
    start(preset);
    first  = taken_entry(1'b1, 0, NearTarget, NearTarget);
    second = taken_entry(1'b1, 0, NearTarget, NearTarget);
    train('{first, second});
    check(writes.size() == 1, $sformatf("free set: %0d writes, expected 1", writes.size()));
    if (writes.size() > 0) begin
      check(writes[0].way == 2'd0 && !writes[0].replace, "free set: fill of way 0");
      check(writes[0].entry == stored(6, BR_JUMP, BlockTag, 20'h00080),
            "free set: entry of the fill");
    end
    check(holding(6) == 1, "free set: one way holds the branch");
    check(victims.size() == 0 && lost == 0, "free set: no victim");
  endtask

  // The same in a full set of other branches. Offset 6 gives way 3, whose entry goes to the L2.
  task automatic full_set();
    bkw_btb_entry_t preset[NumWays];
    bkw_btb_entry_t old_way3;
    foreach (preset[w]) preset[w] = stored(w + 1, BR_COND, BlockTag ^ 8'h55, 20'h0_0100 * (w + 1));
    old_way3 = preset[3];
    start(preset);
    train('{taken_entry(1'b1, 0, NearTarget, NearTarget),
          taken_entry(1'b1, 0, NearTarget, NearTarget)});
    check(writes.size() == 1, $sformatf("full set: %0d writes, expected 1", writes.size()));
    if (writes.size() > 0) begin
      check(writes[0].way == 2'd3 && writes[0].replace, "full set: replace way 3");
    end
    check(holding(6) == 1, "full set: one way holds the branch");
    check(victims.size() == 1 && lost == 0, "full set: one victim offered");
    if (victims.size() > 0) begin
      check(
          victims[0].set == BlockSet && victims[0].entry.long_form &&
            victims[0].entry.tag == old_way3.tag && victims[0].entry.off == old_way3.off &&
            victims[0].entry.target == old_way3.target,
          "full set: the old way 3 is offered");
    end
  endtask

  // Way 0 and way 2 both hold the branch at offset 6. A buffer slot names way 0 only because
  // its way field is zero, so rule 2 updates the higher way. A block of the main BTB whose slot
  // was read from way 0 updates way 0 by rule 1.
  task automatic held_twice(bit buffered);
    bkw_btb_entry_t preset[NumWays];
    vaddr_t target;
    foreach (preset[w]) preset[w] = '0;
    preset[0] = stored(6, BR_JUMP, BlockTag, 20'h00010);
    preset[2] = stored(6, BR_JUMP, BlockTag, 20'h91a00);
    start(preset);
    target = BlockPc + 39'h200;
    // Way 0 gives the slot's target, and the buffer record gives the same
    train('{taken_entry(buffered, 0, BlockPc + 39'h20, target)});
    check(writes.size() == 1, $sformatf("held twice: %0d writes, expected 1", writes.size()));
    if (writes.size() > 0) begin
      check(int'(writes[0].way) == (buffered ? 2 : 0) && !writes[0].replace, $sformatf(
            "held twice, buffer %0d: way %0d updated", buffered, writes[0].way));
    end
    check(victims.size() == 0 && lost == 0, "held twice: no victim");
  endtask

  // A buffer block taken at offset 6 while way 0, filled after its prediction, holds that
  // branch with the same fields. Training never read the way, so rule 2 writes it in place.
  task automatic held_unread();
    bkw_btb_entry_t preset[NumWays];
    foreach (preset[w]) preset[w] = '0;
    preset[0] = stored(6, BR_JUMP, BlockTag, 20'h00080);
    start(preset);
    train('{taken_entry(1'b1, 0, NearTarget, NearTarget)});
    check(writes.size() == 1, $sformatf("held unread: %0d writes, expected 1", writes.size()));
    if (writes.size() > 0) begin
      check(writes[0].way == 2'd0 && !writes[0].replace, "held unread: way 0 in place");
    end
    check(holding(6) == 1, "held unread: one way holds the branch");
  endtask

  // A main-BTB block taken at offset 6, trained once marked as swept and once unmarked. The
  // marked entry forms no write and offers no victim. The unmarked one fills way 0 of a free
  // set or replaces way 3 of a full set.
  task automatic swept_mark(bit full);
    bkw_btb_entry_t preset[NumWays];
    bkw_ftq_entry_t entry;
    string what;
    what = full ? "swept mark, full set" : "swept mark, free set";
    foreach (preset[w]) begin
      preset[w] = full ? stored(w + 1, BR_COND, BlockTag ^ 8'h55, 20'h0_0100 * (w + 1)) : '0;
    end

    start(preset);
    entry = taken_entry(1'b0, 0, NearTarget, NearTarget);
    entry.meta.btb.swept = 1'b1;
    train('{entry});
    check(writes.size() == 0, $sformatf(
          "%s: marked entry gave %0d writes, expected 0", what, writes.size()));
    check(victims.size() == 0 && lost == 0, {what, ": marked entry offers no victim"});
    check(holding(6) == 0, {what, ": no way holds the marked branch"});

    start(preset);
    entry.meta.btb.swept = 1'b0;
    train('{entry});
    check(writes.size() == 1, $sformatf(
          "%s: unmarked entry gave %0d writes, expected 1", what, writes.size()));
    if (writes.size() > 0) begin
      check(writes[0].way == (full ? 2'd3 : 2'd0) && writes[0].replace == full, {
            what, ": unmarked entry fills the expected way"});
    end
    check(victims.size() == (full ? 1 : 0) && lost == 0, {what, ": victims of the unmarked entry"});
    check(holding(6) == 1, {what, ": one way holds the unmarked branch"});
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    train_valid = 1'b0;
    train_entry = '0;
    sweep = '0;
    vic_entry = '0;
    lost = 0;
    repeat (2) @(negedge clk);

    free_set();
    full_set();
    held_twice(1'b1);
    held_twice(1'b0);
    held_unread();
    swept_mark(1'b0);
    swept_mark(1'b1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "update rule test failed");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
