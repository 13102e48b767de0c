// Update engine with the BTB training rule, for blocks with L2 slots and queued records of one set.
module tb_update_rule;
  import bkw_pkg::BKW_CFG, bkw_pkg::BtbSetW, bkw_pkg::BtbWayW, bkw_pkg::BtbTagW, bkw_pkg::BtbLongW,
      bkw_pkg::NumGroups, bkw_pkg::vaddr_t, bkw_pkg::off_t, bkw_pkg::priv_t, bkw_pkg::asid_hash_t,
      bkw_pkg::br_type_e, bkw_pkg::bkw_ftq_entry_t, bkw_pkg::bkw_btb_entry_t, bkw_pkg::bkw_btb_wr_t,
      bkw_pkg::bkw_btb_row_t, bkw_pkg::bkw_vic_rd_t, bkw_pkg::bkw_l2_victim_t, bkw_pkg::bkw_bim_wr_t,
      bkw_pkg::bkw_tage_wr_t, bkw_pkg::tage_use_alt_t, bkw_pkg::bkw_sweep_t, bkw_pkg::BR_NONE,
      bkw_pkg::BR_COND, bkw_pkg::BR_JUMP;
  import bkw_ref_rules_pkg::*;

  localparam int unsigned MaxReports = 20;
  localparam int unsigned WatchdogCycles = 4000;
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
  bkw_btb_row_t                   side_row;
  bkw_l2_victim_t                 l2_vic;
  logic           [  NumWays-1:0] vic_lost;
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
      .side_row_i   (side_row),
      .s1_row_i     ('0),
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

  // The side port returns the row as it was before the writes of its own cycle
  always @(posedge clk) begin
    side_row <= '0;
    if (vic_rd.valid) begin
      check(vic_rd.set == BlockSet, "victim read of the block's set");
      side_row.valid <= 1'b1;
      side_row.set <= vic_rd.set;
      foreach (ways[w]) side_row.entry[w] <= ways[w];
    end
    if (btb_wr.valid) begin
      check(btb_wr.set == BlockSet, "write to the block's set");
      foreach (ways[w]) begin
        if (btb_wr.way_en[w]) ways[w] <= btb_wr.entry[w];
      end
      writes.push_back(btb_wr);
    end
    if (l2_vic.valid != '0) victims.push_back(l2_vic);
    lost += $countones(vic_lost);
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

  // Stored target field of way w
  function automatic logic [BtbLongW-1:0] field(vaddr_t target, int way);
    return (way < 2) ? BtbLongW'(target[12:1]) : target[20:1];
  endfunction

  // Entry without slots, with way metadata from the ways as they are now
  function automatic bkw_ftq_entry_t plain_entry();
    bkw_ftq_entry_t entry = '0;
    entry.block.start_pc = BlockPc;
    entry.block.priv = BlockPriv;
    entry.block.asid_hash = BlockAsid;
    entry.block.end_off = 4'd15;
    for (int w = 0; w < NumWays; w++) begin
      entry.meta.btb.way_valid[w] = ways[w].br_type != BR_NONE;
      entry.meta.btb.way_hit[w] = ways[w].br_type != BR_NONE && ways[w].tag == BlockTag &&
                                  ways[w].priv == BlockPriv && ways[w].asid_hash == BlockAsid;
      entry.meta.btb.way_off[w] = ways[w].off;
    end
    return entry;
  endfunction

  // Slot s at off with a predicted target, from the L2 or from a main way. With an outcome
  // it resolved as given, and a taken slot ends the block.
  function automatic void add_slot(ref bkw_ftq_entry_t entry, input int s, bit from_l2, int way,
                                   int off, br_type_e br_type, vaddr_t predicted, bit resolved,
                                   bit taken, vaddr_t target);
    entry.block.slot[s] = '{
        valid: 1'b1,
        off: off_t'(off),
        br_type: br_type,
        rvc: 1'b0,
        way: from_l2 ? '0 : BtbWayW'(way),
        target: predicted
    };
    entry.meta.btb.slot_l2[s] = from_l2;
    entry.outcome.slot[s] = '{valid: resolved, taken: taken, target: taken ? target : '0};
    if (taken) begin
      entry.block.taken = 1'b1;
      entry.block.taken_slot = 1'(s);
      entry.block.end_off = off_t'(off);
      entry.block.target = target;
    end
  endfunction

  // Entry taken at slot 0, offset 6. The slot predicted the target that its way or the L2 gave.
  function automatic bkw_ftq_entry_t taken_entry(bit from_l2, int way, vaddr_t predicted,
                                                 vaddr_t target);
    bkw_ftq_entry_t entry = plain_entry();
    add_slot(entry, 0, from_l2, way, 6, BR_JUMP, predicted, 1'b1, 1'b1, target);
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
    repeat (16) @(negedge clk);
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

  function automatic bit row_is(bkw_btb_wr_t wr, logic [NumWays-1:0] way_en,
                                logic [NumWays-1:0] replace, logic [NumWays-1:0] move);
    return wr.way_en == way_en && wr.replace == replace && wr.move == move;
  endfunction

  function automatic string row_text(bkw_btb_wr_t wr);
    return $sformatf("way_en %b replace %b move %b", wr.way_en, wr.replace, wr.move);
  endfunction

  // The L2 victim of way w is the given main-BTB entry
  function automatic bit offered(bkw_l2_victim_t victim, int way, bkw_btb_entry_t entry);
    return victim.valid[way] && victim.set == BlockSet && victim.entry[way].tag == entry.tag &&
           victim.entry[way].off == entry.off && victim.entry[way].br_type == entry.br_type &&
           victim.entry[way].target == entry.target && victim.entry[way].long_form == (way >= 2);
  endfunction

  function automatic void full_preset(ref bkw_btb_entry_t preset[NumWays]);
    foreach (preset[w]) preset[w] = stored(w + 8, BR_COND, BlockTag ^ 8'h55, 20'h0_0100 * (w + 1));
  endfunction

  localparam vaddr_t NearTarget = BlockPc + 39'h100;  // fits a short way
  localparam vaddr_t NearCond = BlockPc + 39'h40;
  localparam vaddr_t NearJump = BlockPc + 39'h80;

  // CASES
  // Two L2 blocks of one window, both taken at offset 6 and predicted before either trains.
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
      check(row_is(writes[0], 4'b0001, 4'b0000, 4'b0001), {
            "free set: move into way 0, ", row_text(writes[0])});
      check(writes[0].entry[0] == stored(6, BR_JUMP, BlockTag, 20'h00080),
            "free set: entry of the fill");
    end
    check(holding(6) == 1, "free set: one way holds the branch");
    check(victims.size() == 0 && lost == 0, "free set: no victim");
  endtask

  // The same in a full set of other branches. Offset 6 gives way 3, whose entry goes to the L2.
  task automatic full_set();
    bkw_btb_entry_t preset[NumWays];
    full_preset(preset);
    start(preset);
    train('{taken_entry(1'b1, 0, NearTarget, NearTarget),
          taken_entry(1'b1, 0, NearTarget, NearTarget)});
    check(writes.size() == 1, $sformatf("full set: %0d writes, expected 1", writes.size()));
    if (writes.size() > 0) begin
      check(row_is(writes[0], 4'b1000, 4'b1000, 4'b1000), {
            "full set: replace way 3, ", row_text(writes[0])});
    end
    check(holding(6) == 1, "full set: one way holds the branch");
    check(victims.size() == 1 && lost == 0, "full set: one victim offered");
    if (victims.size() > 0) begin
      check(victims[0].valid == 4'b1000 && offered(victims[0], 3, preset[3]),
            "full set: the old way 3 is offered");
    end
  endtask

  // Way 0 and way 2 both hold the branch at offset 6. An L2 slot names way 0 only because its
  // way field is zero, so rule 2 updates the higher way. A block whose slot was read from
  // way 0 updates way 0 by rule 1.
  task automatic held_twice(bit from_l2);
    bkw_btb_entry_t preset[NumWays];
    vaddr_t target;
    foreach (preset[w]) preset[w] = '0;
    preset[0] = stored(6, BR_JUMP, BlockTag, 20'h00010);
    preset[2] = stored(6, BR_JUMP, BlockTag, 20'h91a00);
    start(preset);
    target = BlockPc + 39'h200;
    train('{taken_entry(from_l2, 0, BlockPc + 39'h20, target)});
    check(writes.size() == 1, $sformatf("held twice: %0d writes, expected 1", writes.size()));
    if (writes.size() > 0) begin
      check(writes[0].way_en == (from_l2 ? 4'b0100 : 4'b0001) && writes[0].replace == '0,
            $sformatf("held twice, L2 %0d: %s", from_l2, row_text(writes[0])));
      check(writes[0].move == (from_l2 ? 4'b0100 : 4'b0000), "held twice: move only for L2");
    end
    check(victims.size() == 0 && lost == 0, "held twice: no victim");
  endtask

  // An L2 block taken at offset 6 while way 0, filled after its prediction, holds that branch
  // with the same fields. Training never read the way, so rule 2 writes it in place.
  task automatic held_unread();
    bkw_btb_entry_t preset[NumWays];
    foreach (preset[w]) preset[w] = '0;
    preset[0] = stored(6, BR_JUMP, BlockTag, 20'h00080);
    start(preset);
    train('{taken_entry(1'b1, 0, NearTarget, NearTarget)});
    check(writes.size() == 1, $sformatf("held unread: %0d writes, expected 1", writes.size()));
    if (writes.size() > 0) begin
      check(row_is(writes[0], 4'b0001, 4'b0000, 4'b0001), {
            "held unread: way 0 in place, ", row_text(writes[0])});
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
    if (full) full_preset(preset);
    else foreach (preset[w]) preset[w] = '0;

    start(preset);
    entry = taken_entry(1'b0, 0, NearTarget, NearTarget);
    entry.meta.btb.swept = 1'b1;
    add_slot(entry, 1, 1'b1, 0, 9, BR_COND, NearCond, 1'b1, 1'b0, '0);
    train('{entry});
    check(writes.size() == 0, $sformatf(
          "%s: marked entry gave %0d writes, expected 0", what, writes.size()));
    check(victims.size() == 0 && lost == 0, {what, ": marked entry offers no victim"});
    check(holding(6) == 0, {what, ": no way holds the marked branch"});

    start(preset);
    entry = taken_entry(1'b0, 0, NearTarget, NearTarget);
    train('{entry});
    check(writes.size() == 1, $sformatf(
          "%s: unmarked entry gave %0d writes, expected 1", what, writes.size()));
    if (writes.size() > 0) begin
      check(writes[0].way_en == (full ? 4'b1000 : 4'b0001) &&
            writes[0].replace == (full ? 4'b1000 : 4'b0000) && writes[0].move == '0, {
            what, ": unmarked entry fills the expected way"});
    end
    check(victims.size() == (full ? 1 : 0) && lost == 0, {what, ": victims of the unmarked entry"});
    check(holding(6) == 1, {what, ": one way holds the unmarked branch"});
  endtask

  // A not-taken L2 slot at offset 2 ahead of the taken main slot at offset 6 in way 0. The
  // final branch is unchanged, and the L2 slot moves into the lowest free way.
  task automatic not_taken_moved();
    bkw_btb_entry_t preset[NumWays];
    bkw_ftq_entry_t entry;
    foreach (preset[w]) preset[w] = '0;
    preset[0] = stored(6, BR_JUMP, BlockTag, field(NearJump, 0));
    start(preset);
    entry = plain_entry();
    add_slot(entry, 0, 1'b1, 0, 2, BR_COND, NearCond, 1'b1, 1'b0, '0);
    add_slot(entry, 1, 1'b0, 0, 6, BR_JUMP, NearJump, 1'b1, 1'b1, NearJump);
    train('{entry});
    check(writes.size() == 1, $sformatf("not-taken move: %0d writes, expected 1", writes.size()));
    if (writes.size() > 0) begin
      check(row_is(writes[0], 4'b0010, 4'b0000, 4'b0010), {
            "not-taken move: way 1 only, ", row_text(writes[0])});
      check(writes[0].entry[1] == stored(2, BR_COND, BlockTag, field(NearCond, 1)),
            "not-taken move: entry holds the predicted fields");
    end
    check(holding(2) == 1 && holding(6) == 1, "not-taken move: both branches held");
    check(victims.size() == 0 && lost == 0, "not-taken move: no victim");
  endtask

  // Two not-taken L2 slots at offsets 1 and 2 of a full set replace their own ways 1 and 2,
  // and both victims go to the L2 with the one write.
  task automatic two_moves_full();
    bkw_btb_entry_t preset[NumWays];
    bkw_ftq_entry_t entry;
    full_preset(preset);
    start(preset);
    entry = plain_entry();
    add_slot(entry, 0, 1'b1, 0, 1, BR_COND, NearCond, 1'b1, 1'b0, '0);
    add_slot(entry, 1, 1'b1, 0, 2, BR_COND, NearJump, 1'b1, 1'b0, '0);
    train('{entry});
    check(writes.size() == 1, $sformatf("two moves: %0d writes, expected 1", writes.size()));
    if (writes.size() > 0) begin
      check(row_is(writes[0], 4'b0110, 4'b0110, 4'b0110), {
            "two moves: ways 1 and 2 replaced, ", row_text(writes[0])});
      check(writes[0].entry[1] == stored(1, BR_COND, BlockTag, field(NearCond, 1)) &&
            writes[0].entry[2] == stored(2, BR_COND, BlockTag, field(NearJump, 2)),
            "two moves: entries of ways 1 and 2");
    end
    check(victims.size() == 1 && lost == 0, "two moves: victims offered with the write");
    if (victims.size() > 0) begin
      check(victims[0].valid == 4'b0110 && offered(victims[0], 1, preset[1]) &&
            offered(victims[0], 2, preset[2]), "two moves: old ways 1 and 2 offered");
    end
  endtask

  // Offsets 1 and 4 both give replacement way 1 in a full set, so slot 1 finds no way. Then a
  // final extra branch at offset 11 takes way 1 ahead of the L2 slot at offset 1.
  task automatic move_skipped();
    bkw_btb_entry_t preset[NumWays];
    bkw_ftq_entry_t entry;
    full_preset(preset);
    start(preset);
    entry = plain_entry();
    add_slot(entry, 0, 1'b1, 0, 1, BR_COND, NearCond, 1'b1, 1'b0, '0);
    add_slot(entry, 1, 1'b1, 0, 4, BR_COND, NearJump, 1'b1, 1'b0, '0);
    train('{entry});
    check(writes.size() == 1, $sformatf("skipped move: %0d writes, expected 1", writes.size()));
    if (writes.size() > 0) begin
      check(row_is(writes[0], 4'b0010, 4'b0010, 4'b0010), {
            "skipped move: slot 0 only, ", row_text(writes[0])});
    end
    check(holding(1) == 1 && holding(4) == 0, "skipped move: offset 4 not held");

    start(preset);
    entry = plain_entry();
    add_slot(entry, 0, 1'b1, 0, 1, BR_COND, NearCond, 1'b1, 1'b0, '0);
    entry.block.taken = 1'b1;
    entry.block.end_off = 4'd11;
    entry.block.target = NearTarget;
    entry.outcome.truncated = 1'b1;
    entry.outcome.extra = '{
        valid: 1'b1,
        off: 4'd11,
        br_type: BR_JUMP,
        rvc: 1'b0,
        taken: 1'b1,
        target: NearTarget
    };
    train('{entry});
    check(writes.size() == 1, $sformatf("move behind final: %0d writes, expected 1",
                                        writes.size()));
    if (writes.size() > 0) begin
      check(row_is(writes[0], 4'b0010, 4'b0010, 4'b0000), {
            "move behind final: way 1 takes the final branch, ", row_text(writes[0])});
    end
    check(holding(11) == 1 && holding(1) == 0, "move behind final: offset 1 not held");
  endtask

  // A trapped entry at offset 6 writes no final branch and moves only the L2 slot before the
  // trap offset, though the slot at the trap offset has an outcome.
  task automatic trapped_moves();
    bkw_btb_entry_t preset[NumWays];
    bkw_ftq_entry_t entry;
    foreach (preset[w]) preset[w] = '0;
    start(preset);
    entry = plain_entry();
    add_slot(entry, 0, 1'b1, 0, 2, BR_COND, NearCond, 1'b1, 1'b0, '0);
    add_slot(entry, 1, 1'b1, 0, 6, BR_JUMP, NearJump, 1'b1, 1'b1, NearJump);
    entry.outcome.trap = 1'b1;
    entry.outcome.truncated = 1'b1;
    train('{entry});
    check(writes.size() == 1, $sformatf("trapped: %0d writes, expected 1", writes.size()));
    if (writes.size() > 0) begin
      check(row_is(writes[0], 4'b0001, 4'b0000, 4'b0001), {
            "trapped: slot 0 only, ", row_text(writes[0])});
      check(writes[0].entry[0] == stored(2, BR_COND, BlockTag, field(NearCond, 0)),
            "trapped: entry of slot 0");
    end
    check(holding(6) == 0, "trapped: no way holds the trap offset");
  endtask

  // An L2 slot without a resolve is never moved
  task automatic no_outcome();
    bkw_btb_entry_t preset[NumWays];
    bkw_ftq_entry_t entry;
    foreach (preset[w]) preset[w] = '0;
    start(preset);
    entry = plain_entry();
    add_slot(entry, 0, 1'b1, 0, 2, BR_COND, NearCond, 1'b0, 1'b0, '0);
    train('{entry});
    check(writes.size() == 0, $sformatf("no outcome: %0d writes, expected 0", writes.size()));
  endtask

  // The first entry replaces way 3 of a full set with its branch at offset 6. The second,
  // predicted before the first trained, replaces way 3 again with a branch at offset 9. Its
  // victim is the first entry's branch, which the rule finds in the queued record.
  task automatic queued_victim();
    bkw_btb_entry_t preset[NumWays];
    bkw_ftq_entry_t first;
    bkw_ftq_entry_t second;
    full_preset(preset);
    start(preset);
    first = taken_entry(1'b1, 0, NearTarget, NearTarget);
    second = plain_entry();
    add_slot(second, 0, 1'b1, 0, 9, BR_JUMP, NearJump, 1'b1, 1'b1, NearJump);
    train('{first, second});
    check(writes.size() == 2, $sformatf("queued victim: %0d writes, expected 2", writes.size()));
    if (writes.size() > 1) begin
      check(row_is(writes[0], 4'b1000, 4'b1000, 4'b1000) &&
            row_is(writes[1], 4'b1000, 4'b1000, 4'b1000), {
            "queued victim: way 3 replaced twice, ", row_text(writes[1])});
    end
    check(victims.size() == 2 && lost == 0, "queued victim: two victims offered");
    if (victims.size() > 1) begin
      check(offered(victims[0], 3, preset[3]), "queued victim: the old way 3 first");
      check(offered(victims[1], 3, stored(6, BR_JUMP, BlockTag, field(NearTarget, 3))),
            "queued victim: the first entry's branch second");
    end
    check(holding(9) == 1 && holding(6) == 0, "queued victim: way 3 holds offset 9");
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    train_valid = 1'b0;
    train_entry = '0;
    sweep = '0;
    lost = 0;
    repeat (2) @(negedge clk);

    free_set();
    full_set();
    held_twice(1'b1);
    held_twice(1'b0);
    held_unread();
    swept_mark(1'b0);
    swept_mark(1'b1);
    not_taken_moved();
    two_moves_full();
    move_skipped();
    trapped_moves();
    no_outcome();
    queued_victim();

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
