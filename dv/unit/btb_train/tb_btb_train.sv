// BTB training rule with its moves and victims, against a rule model and directed cases.
module tb_btb_train;
  import bkw_pkg::BKW_CFG, bkw_pkg::BtbSetW, bkw_pkg::BtbTagW, bkw_pkg::vaddr_t, bkw_pkg::off_t,
      bkw_pkg::priv_t, bkw_pkg::asid_hash_t, bkw_pkg::br_type_e, bkw_pkg::bkw_ftq_entry_t,
      bkw_pkg::bkw_final_branch_t, bkw_pkg::bkw_btb_entry_t, bkw_pkg::bkw_btb_wr_t,
      bkw_pkg::bkw_btb_vic_fwd_t, bkw_pkg::BR_NONE, bkw_pkg::BR_COND, bkw_pkg::BR_JUMP,
      bkw_pkg::BR_CALL, bkw_pkg::BR_IND;
  import bkw_ref_rules_pkg::*;

  localparam int RandomEntries = 4000;
  localparam int WatchdogCycles = 20000;
  localparam int MaxReports = 20;
  localparam int NumWays = BKW_CFG.btb_ways;
  localparam int NumFwd = BKW_CFG.updq_entries;

  typedef bkw_btb_wr_t [NumFwd-1:0] records_t;

  // DUT
  logic clk;
  logic rst_ni;
  bkw_ftq_entry_t entry;
  records_t fwd;
  bkw_btb_wr_t wr;
  bkw_btb_vic_fwd_t vic;

  bkw_btb_train dut (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .entry_i(entry),
      .fwd_i  (fwd),
      .wr_o   (wr),
      .vic_o  (vic)
  );

  `include "bkw_unit_time_check.svh"

  // BLOCK CONTEXT
  localparam vaddr_t BlockPc = 39'h01_2345_6700;  // start offset 0
  localparam priv_t BlockPriv = 2'd1;
  localparam asid_hash_t BlockAsid = 4'h9;
  localparam logic [BtbSetW-1:0] BlockSet = btb_set(BlockPc);
  localparam logic [BtbTagW-1:0] BlockTag = btb_tag(BlockPc);

  // TARGET FIELDS
  function automatic logic [19:0] field(vaddr_t target, int way);
    return (way < 2) ? 20'(target[12:1]) : target[20:1];
  endfunction

  function automatic bkw_btb_entry_t trim(bkw_btb_entry_t stored, int way);
    bkw_btb_entry_t result = stored;
    if (way < 2) result.target[19:12] = '0;
    return result;
  endfunction

  // The distance is taken modulo 2^39, as the address wraps
  function automatic bit short_fit(vaddr_t br_pc, vaddr_t target);
    vaddr_t wrapped = target - br_pc;
    longint signed distance = longint'(wrapped);
    if (wrapped[38]) distance -= longint'(1) <<< 39;
    return distance >= -4096 && distance < 4096;
  endfunction

  function automatic bit allowed(int way, bit fits);
    return fits || way >= 2;
  endfunction

  function automatic int own_way(off_t off, bit fits);
    int r = int'(off[1:0] ^ off[3:2]);
    return fits ? r : 2 + r % 2;
  endfunction

  // RULE MODEL
  typedef struct {
    bkw_btb_wr_t      wr;
    bkw_btb_vic_fwd_t vic;
    int               replaced;  // placements over a valid way
    int               moved;     // moves written
    int               dropped;   // placements in place that change nothing
    int               skipped;   // moves without a way left
  } expect_t;

  typedef struct {
    bit             valid[NumWays];
    bit             hit[NumWays];
    off_t           off[NumWays];
    bit             known[NumWays];
    bit             queued[NumWays];
    bkw_btb_entry_t held[NumWays];
    bit             used[NumWays];
  } ways_t;

  function automatic void place(ref expect_t result, ref ways_t ways, input int way,
                                bkw_btb_entry_t fresh, bit in_place, bit replace, bit move);
    bkw_btb_entry_t written = trim(fresh, way);
    ways.used[way] = 1'b1;
    if (in_place && ways.known[way] && ways.held[way] == written) begin
      result.dropped++;
      return;
    end
    result.wr.way_en[way] = 1'b1;
    result.wr.replace[way] = replace && ways.valid[way];
    result.wr.move[way] = move;
    result.wr.entry[way] = written;
    if (replace && ways.valid[way]) result.replaced++;
    if (move) result.moved++;
  endfunction

  function automatic expect_t rule_model(bkw_ftq_entry_t e, records_t records);
    expect_t result = '{wr: '0, vic: '0, default: 0};
    ways_t ways;
    logic [BtbSetW-1:0] set = btb_set(e.block.start_pc);
    logic [BtbTagW-1:0] tag = btb_tag(e.block.start_pc);
    bkw_final_branch_t final_branch = find_final_branch(e.block, e.outcome);
    result.wr.set = set;
    if (e.meta.btb.swept) return result;

    // Way state after queued records
    for (int w = 0; w < NumWays; w++) begin
      ways.valid[w] = e.meta.btb.way_valid[w];
      ways.hit[w] = e.meta.btb.way_hit[w];
      ways.off[w] = e.meta.btb.way_off[w];
      ways.known[w] = 1'b0;
      ways.queued[w] = 1'b0;
      ways.held[w] = '0;
      ways.used[w] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (e.block.slot[s].valid && !e.meta.btb.slot_l2[s] && int'(e.block.slot[s].way) == w) begin
          ways.known[w] = 1'b1;
          ways.held[w] = trim('{
              tag: tag,
              priv: e.block.priv,
              asid_hash: e.block.asid_hash,
              off: e.block.slot[s].off,
              br_type: e.block.slot[s].br_type,
              rvc: e.block.slot[s].rvc,
              target: e.block.slot[s].target[20:1]
          }, w);
        end
      end
      for (int k = 0; k < NumFwd; k++) begin
        if (!ways.queued[w] && records[k].valid && records[k].set == set &&
            records[k].way_en[w]) begin
          ways.queued[w] = 1'b1;
          ways.known[w] = 1'b1;
          ways.held[w] = trim(records[k].entry[w], w);
          ways.valid[w] = ways.held[w].br_type != BR_NONE;
          ways.hit[w] = ways.valid[w] && ways.held[w].tag == tag &&
              ways.held[w].priv == e.block.priv && ways.held[w].asid_hash == e.block.asid_hash;
          ways.off[w] = ways.held[w].off;
        end
      end
    end

    // Final taken branch
    if (final_branch.found) begin
      vaddr_t br_pc = slot_pc(e.block.start_pc, e.block.end_off);
      bit fits = short_fit(br_pc, final_branch.target);
      bit from_l2 = !final_branch.extra && e.meta.btb.slot_l2[final_branch.slot];
      int held_way = int'(final_branch.way);
      int way = -1;
      bit in_place = 1'b1;
      bit replace = 1'b0;
      bkw_btb_entry_t fresh = '{
          tag: tag,
          priv: e.block.priv,
          asid_hash: e.block.asid_hash,
          off: e.block.end_off,
          br_type: final_branch.br_type,
          rvc: final_branch.rvc,
          target: final_branch.target[20:1]
      };
      if (!final_branch.extra && !from_l2 && ways.hit[held_way] &&
          ways.off[held_way] == e.block.end_off && allowed(held_way, fits)) begin
        way = held_way;
      end
      if (way < 0) begin
        for (int w = 0; w < NumWays; w++) begin
          if (ways.hit[w] && ways.off[w] == e.block.end_off && allowed(w, fits)) way = w;
        end
      end
      if (way < 0) begin
        in_place = 1'b0;
        for (int w = NumWays - 1; w >= 0; w--) begin
          if (!ways.valid[w] && allowed(w, fits)) way = w;
        end
      end
      if (way < 0) begin
        way = own_way(e.block.end_off, fits);
        replace = 1'b1;
      end
      place(result, ways, way, fresh, in_place, replace, from_l2);
    end

    // Moves of L2 slots
    for (int s = 0; s < 2; s++) begin
      vaddr_t br_pc = slot_pc(e.block.start_pc, e.block.slot[s].off);
      bit fits = short_fit(br_pc, e.block.slot[s].target);
      int way = -1;
      bit in_place = 1'b0;
      bit replace = 1'b0;
      bkw_btb_entry_t fresh = '{
          tag: tag,
          priv: e.block.priv,
          asid_hash: e.block.asid_hash,
          off: e.block.slot[s].off,
          br_type: e.block.slot[s].br_type,
          rvc: e.block.slot[s].rvc,
          target: e.block.slot[s].target[20:1]
      };
      if (!e.block.slot[s].valid || !e.meta.btb.slot_l2[s] || !e.outcome.slot[s].valid) continue;
      if (!trained_off(e.block.slot[s].off, e.block.end_off, e.outcome.trap)) continue;
      if (final_branch.found && !final_branch.extra && final_branch.slot_hit[s]) continue;

      for (int w = 0; w < NumWays; w++) begin
        if (!ways.used[w] && ways.hit[w] && ways.off[w] == e.block.slot[s].off &&
            allowed(w, fits)) begin
          way = w;
          in_place = 1'b1;
        end
      end
      if (way < 0) begin
        for (int w = NumWays - 1; w >= 0; w--) begin
          if (!ways.used[w] && !ways.valid[w] && allowed(w, fits)) way = w;
        end
      end
      if (way < 0 && !ways.used[own_way(e.block.slot[s].off, fits)]) begin
        way = own_way(e.block.slot[s].off, fits);
        replace = 1'b1;
      end
      if (way < 0) begin
        result.skipped++;
        continue;
      end
      place(result, ways, way, fresh, in_place, replace, 1'b1);
    end
    result.wr.valid = result.wr.way_en != '0;

    // Victims from queued records
    for (int w = 0; w < NumWays; w++) begin
      if (result.wr.replace[w] && ways.queued[w]) begin
        result.vic.known[w] = 1'b1;
        result.vic.entry[w] = ways.held[w];
      end
    end
    return result;
  endfunction

  // COMPARE
  function automatic bit same_write(bkw_btb_wr_t seen, bkw_btb_wr_t expected);
    if (seen.valid != expected.valid || seen.way_en != expected.way_en) return 1'b0;
    if (!expected.valid) return 1'b1;
    if (seen.set != expected.set || seen.replace != expected.replace ||
        seen.move != expected.move)
      return 1'b0;
    for (int w = 0; w < NumWays; w++) begin
      if (expected.way_en[w] && seen.entry[w] != expected.entry[w]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit same_victims(bkw_btb_vic_fwd_t seen, bkw_btb_vic_fwd_t expected);
    if (seen.known != expected.known) return 1'b0;
    for (int w = 0; w < NumWays; w++) begin
      if (expected.known[w] && seen.entry[w] != expected.entry[w]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void show(expect_t expected);
    $display("  seen     valid %0b set %0d en %b rep %b mv %b vic %b", wr.valid, wr.set, wr.way_en,
             wr.replace, wr.move, vic.known);
    $display("  expected valid %0b set %0d en %b rep %b mv %b vic %b", expected.wr.valid,
             expected.wr.set, expected.wr.way_en, expected.wr.replace, expected.wr.move,
             expected.vic.known);
    for (int w = 0; w < NumWays; w++) begin
      if (wr.way_en[w] || expected.wr.way_en[w]) begin
        $display("  way %0d seen %p", w, wr.entry[w]);
        $display("  way %0d expected %p", w, expected.wr.entry[w]);
      end
    end
  endfunction

  function automatic expect_t model_agrees(string what);
    expect_t expected = rule_model(entry, fwd);
    bit write_ok = same_write(wr, expected.wr);
    bit victims_ok = same_victims(vic, expected.vic);
    check(write_ok, {what, ": row write as the model"});
    check(victims_ok, {what, ": victims as the model"});
    if (!(write_ok && victims_ok) && failed <= MaxReports) show(expected);
    return expected;
  endfunction

  // DIRECTED ENTRIES
  bkw_btb_entry_t row[NumWays];  // the block's set as the BTB holds it

  function automatic bkw_btb_entry_t stored(int off, br_type_e kind, logic [BtbTagW-1:0] tag,
                                            logic [19:0] target_field);
    return '{
        tag: tag,
        priv: BlockPriv,
        asid_hash: BlockAsid,
        off: off_t'(off),
        br_type: kind,
        rvc: 1'b0,
        target: target_field
    };
  endfunction

  function automatic bkw_ftq_entry_t blank_entry();
    bkw_ftq_entry_t e = '0;
    e.block.start_pc = BlockPc;
    e.block.end_off = 4'd15;
    e.block.priv = BlockPriv;
    e.block.asid_hash = BlockAsid;
    return e;
  endfunction

  // Way metadata from the row
  function automatic bkw_ftq_entry_t row_entry();
    bkw_ftq_entry_t e = blank_entry();
    for (int w = 0; w < NumWays; w++) begin
      e.meta.btb.way_valid[w] = row[w].br_type != BR_NONE;
      e.meta.btb.way_hit[w] = row[w].br_type != BR_NONE && row[w].tag == BlockTag &&
          row[w].priv == BlockPriv && row[w].asid_hash == BlockAsid;
      e.meta.btb.way_off[w] = row[w].off;
    end
    return e;
  endfunction

  // Main slot s held in way, taken with the resolved target
  function automatic bkw_ftq_entry_t slot_entry(int s, int off, int way, br_type_e kind,
                                                vaddr_t predicted, vaddr_t resolved);
    bkw_ftq_entry_t e = blank_entry();
    e.block.taken = 1'b1;
    e.block.taken_slot = 1'(s);
    e.block.end_off = off_t'(off);
    e.block.target = resolved;
    e.block.slot[s] = '{
        valid: 1'b1,
        off: off_t'(off),
        br_type: kind,
        rvc: 1'b0,
        way: 2'(way),
        target: predicted
    };
    e.meta.btb.way_valid[way] = 1'b1;
    e.meta.btb.way_hit[way] = 1'b1;
    e.meta.btb.way_off[way] = off_t'(off);
    e.outcome.slot[s] = '{valid: 1'b1, taken: 1'b1, target: resolved};
    return e;
  endfunction

  // Truncated by a taken branch that the BTB did not know
  function automatic bkw_ftq_entry_t extra_entry(int off, br_type_e kind, vaddr_t resolved);
    bkw_ftq_entry_t e = blank_entry();
    e.block.taken = 1'b1;
    e.block.end_off = off_t'(off);
    e.block.target = resolved;
    e.outcome.truncated = 1'b1;
    e.outcome.extra = '{
        valid: 1'b1,
        off: off_t'(off),
        br_type: kind,
        rvc: 1'b1,
        taken: 1'b1,
        target: resolved
    };
    return e;
  endfunction

  // L2 slot s with an outcome, taken or not
  function automatic void add_l2_slot(ref bkw_ftq_entry_t e, input int s, int off, br_type_e kind,
                                      vaddr_t target, bit resolved, bit taken);
    e.block.slot[s] = '{
        valid: 1'b1,
        off: off_t'(off),
        br_type: kind,
        rvc: 1'b0,
        way: '0,
        target: target
    };
    e.meta.btb.slot_l2[s] = 1'b1;
    e.outcome.slot[s] = '{valid: resolved, taken: taken, target: taken ? target : '0};
    if (taken) begin
      e.block.taken = 1'b1;
      e.block.taken_slot = 1'(s);
      e.block.end_off = off_t'(off);
      e.block.target = target;
    end
  endfunction

  // Queued record of one way
  function automatic bkw_btb_wr_t record(int way, vaddr_t pc, int off, br_type_e kind,
                                         vaddr_t target, priv_t priv, asid_hash_t asid_hash);
    bkw_btb_wr_t result = '0;
    result.valid = 1'b1;
    result.set = btb_set(pc);
    result.way_en[way] = 1'b1;
    result.entry[way] = '{
        tag: btb_tag(pc),
        priv: priv,
        asid_hash: asid_hash,
        off: off_t'(off),
        br_type: kind,
        rvc: 1'b0,
        target: field(target, way)
    };
    return result;
  endfunction

  function automatic vaddr_t at(int off);
    return slot_pc(BlockPc, off_t'(off));
  endfunction

  // EXPECTATIONS
  // Every case is held over a rising edge because the rule's assertions are clocked.
  task automatic expect_write(int way, vaddr_t target, br_type_e kind, string what);
    #1;
    check(wr.valid && wr.way_en == 4'(1 << way) && wr.move == '0 && wr.set == BlockSet &&
          wr.entry[way].tag == BlockTag && wr.entry[way].priv == BlockPriv &&
          wr.entry[way].asid_hash == BlockAsid && wr.entry[way].br_type == kind &&
          wr.entry[way].off == entry.block.end_off && wr.entry[way].target == field(target, way),
          what);
    void'(model_agrees(what));
    @(negedge clk);
  endtask

  task automatic expect_none(string what);
    #1;
    check(!wr.valid && wr.way_en == '0, what);
    void'(model_agrees(what));
    @(negedge clk);
  endtask

  task automatic expect_row(string what, logic [3:0] enables, logic [3:0] replaced,
                            logic [3:0] moved);
    #1;
    check(wr.valid == (enables != '0) && wr.way_en == enables && wr.replace == replaced &&
          wr.move == moved, what);
    void'(model_agrees(what));
    @(negedge clk);
  endtask

  // Lane of the last case, still applied
  task automatic expect_lane(string what, int way, int off, br_type_e kind, vaddr_t target);
    check(wr.way_en[way] && wr.entry[way] == stored(off, kind, BlockTag, field(target, way)), what);
  endtask

  // FINAL TAKEN BRANCH CASES
  task automatic final_branch_cases();
    bkw_ftq_entry_t e;
    vaddr_t near = at(6) + 39'h100;
    vaddr_t far = at(6) + 39'h1_0000;

    fwd = '0;

    // In-place updates of a held slot
    entry = slot_entry(0, 6, 1, BR_COND, near, near + 39'h20);
    expect_write(1, near + 39'h20, BR_COND, "held slot with a new target is updated in place");
    entry = slot_entry(0, 6, 1, BR_COND, near, near);
    expect_none("held slot with the same target writes nothing");
    entry = slot_entry(1, 6, 3, BR_JUMP, far, far);
    expect_none("held long slot with the same target writes nothing");

    // Far target in a short way
    entry = slot_entry(0, 6, 0, BR_IND, near, far);
    entry.meta.btb.way_valid = 4'b1111;
    expect_write(3, far, BR_IND, "long target leaves the short slot and replaces way 3");
    entry.meta.btb.way_hit[3] = 1'b1;
    entry.meta.btb.way_off[3] = 4'd6;
    expect_write(3, far, BR_IND, "long target goes to a long way that hits at the offset");

    // Fills of free ways
    entry = extra_entry(9, BR_JUMP, at(9) + 39'h80);
    entry.meta.btb.way_valid = 4'b0011;
    expect_write(2, at(9) + 39'h80, BR_JUMP, "short fit fills the lowest invalid way");
    entry.meta.btb.way_valid = 4'b0010;
    expect_write(0, at(9) + 39'h80, BR_JUMP, "short fit may use way 0");
    entry = extra_entry(9, BR_JUMP, at(9) + 39'h8_0000);
    entry.meta.btb.way_valid = 4'b0100;
    expect_write(3, at(9) + 39'h8_0000, BR_JUMP, "long-only fill skips free short ways");

    // Fit limits
    entry = extra_entry(9, BR_JUMP, at(9) + 39'(2 * 2047));
    expect_write(0, at(9) + 39'(2 * 2047), BR_JUMP, "+2047 halfwords fits a short way");
    entry = extra_entry(9, BR_JUMP, at(9) + 39'(2 * 2048));
    expect_write(2, at(9) + 39'(2 * 2048), BR_JUMP, "+2048 halfwords needs a long way");
    entry = extra_entry(9, BR_JUMP, at(9) - 39'(2 * 2048));
    expect_write(0, at(9) - 39'(2 * 2048), BR_JUMP, "-2048 halfwords fits a short way");
    entry = extra_entry(9, BR_JUMP, at(9) - 39'(2 * 2049));
    expect_write(2, at(9) - 39'(2 * 2049), BR_JUMP, "-2049 halfwords needs a long way");
    entry = extra_entry(6, BR_IND, at(6) + 39'(2 * (2 ** 19 - 1)));
    entry.meta.btb.way_valid = 4'b0001;
    entry.meta.btb.way_hit = 4'b0001;
    entry.meta.btb.way_off[0] = 4'd6;
    expect_write(2, at(6) + 39'(2 * (2 ** 19 - 1)), BR_IND,
                 "+2^19-1 halfwords skips the short hit");
    entry = extra_entry(6, BR_IND, at(6) + 39'(2 * (2 ** 19)));
    entry.meta.btb.way_valid = 4'b0101;
    entry.meta.btb.way_hit = 4'b0100;
    entry.meta.btb.way_off[2] = 4'd6;
    expect_write(2, at(6) + 39'(2 * (2 ** 19)), BR_IND,
                 "a far indirect updates its long way in place");

    // Hit outside the slots, contents unknown
    entry = extra_entry(9, BR_JUMP, at(9) + 39'h80);
    entry.meta.btb.way_valid = 4'b1111;
    entry.meta.btb.way_hit = 4'b0010;
    entry.meta.btb.way_off[1] = 4'd9;
    expect_write(1, at(9) + 39'h80, BR_JUMP, "hit at the offset outside the slots is rewritten");

    // Replacement way of a full set
    entry = extra_entry(11, BR_CALL, at(11) + 39'h40);
    entry.meta.btb.way_valid = 4'b1111;
    expect_write(1, at(11) + 39'h40, BR_CALL, "offset 11 replaces way 1");
    check(wr.replace == 4'b0010, "a fill over a valid way is marked replace");
    expect_write(1, at(11) + 39'h40, BR_CALL, "offset 11 replaces way 1 after an accepted fill");
    entry = extra_entry(5, BR_CALL, at(5) + 39'h40);
    entry.meta.btb.way_valid = 4'b1111;
    expect_write(0, at(5) + 39'h40, BR_CALL, "offset 5 replaces way 0");
    entry = extra_entry(8, BR_CALL, at(8) + 39'h40);
    entry.meta.btb.way_valid = 4'b1111;
    expect_write(2, at(8) + 39'h40, BR_CALL, "offset 8 replaces way 2");
    entry = extra_entry(12, BR_CALL, at(12) + 39'h40);
    entry.meta.btb.way_valid = 4'b1111;
    expect_write(3, at(12) + 39'h40, BR_CALL, "offset 12 replaces way 3");
    entry = extra_entry(11, BR_CALL, at(11) + 39'h10_0000);
    entry.meta.btb.way_valid = 4'b1111;
    expect_write(3, at(11) + 39'h10_0000, BR_CALL, "long-only victim is way {1, r[0]} with r 1");
    entry = extra_entry(8, BR_CALL, at(8) + 39'h10_0000);
    entry.meta.btb.way_valid = 4'b1111;
    expect_write(2, at(8) + 39'h10_0000, BR_CALL, "long-only victim is way {1, r[0]} with r 2");

    // Queued records over the metadata
    entry  = slot_entry(0, 6, 1, BR_COND, near, near);
    fwd[3] = record(1, BlockPc, 6, BR_COND, near - 39'h40, BlockPriv, BlockAsid);
    expect_write(1, near, BR_COND, "queued record with another target makes the write a change");
    fwd[0] = record(1, BlockPc, 6, BR_COND, near, BlockPriv, BlockAsid);
    expect_none("newest queued record equal to the new entry writes nothing");
    fwd[0] = record(1, BlockPc ^ 39'h40_0000_0000, 6, BR_COND, near, BlockPriv, BlockAsid);
    entry.meta.btb.way_valid = 4'b0011;
    expect_write(2, near, BR_COND, "queued record with another tag evicts the slot");
    fwd[5] = record(2, BlockPc, 2, BR_JUMP, near, 2'd2, BlockAsid);
    expect_write(3, near, BR_COND, "queued record fills way 2 for another context");
    fwd[0] = record(1, BlockPc, 6, BR_NONE, near, BlockPriv, BlockAsid);
    expect_write(1, near, BR_COND, "queued invalidation frees way 1");
    fwd[0] = record(1, BlockPc ^ 39'h20, 6, BR_COND, near, BlockPriv, BlockAsid);
    expect_write(1, near, BR_COND, "record for another set is ignored and the older one applies");
    entry.meta.btb.way_valid = 4'b1111;
    fwd[3] = record(1, BlockPc, 6, BR_COND, near, BlockPriv, BlockAsid);
    expect_none("older queued record equal to the new entry writes nothing");
    fwd = '0;

    // Nothing to train
    entry = slot_entry(0, 6, 1, BR_COND, near, near + 39'h20);
    entry.outcome.trap = 1'b1;
    expect_none("trapped entry");
    entry = slot_entry(0, 6, 1, BR_COND, near, near + 39'h20);
    entry.block.taken = 1'b0;
    expect_none("not-taken block");
    entry = slot_entry(0, 6, 1, BR_COND, near, near + 39'h20);
    entry.outcome.slot[0].valid = 1'b0;
    expect_none("taken slot without an outcome");
    entry = extra_entry(9, BR_JUMP, at(9) + 39'h80);
    entry.outcome.extra.taken = 1'b0;
    entry.block.taken = 1'b0;
    expect_none("not-taken extra branch never allocates");
    entry = slot_entry(0, 6, 1, BR_COND, near, near + 39'h20);
    entry.meta.btb.swept = 1'b1;
    expect_none("swept entry");

    // Truncation at slot 0 after slot 1 was predicted taken
    e = slot_entry(1, 10, 3, BR_JUMP, far, far);
    e.block.slot[0] = '{
        valid: 1'b1,
        off: 4'd4,
        br_type: BR_COND,
        rvc: 1'b0,
        way: 2'd0,
        target: at(4) + 39'h60
    };
    e.meta.btb.way_valid[0] = 1'b1;
    e.meta.btb.way_hit[0] = 1'b1;
    e.meta.btb.way_off[0] = 4'd4;
    e.block.end_off = 4'd4;
    e.block.target = at(4) + 39'h70;
    e.outcome.truncated = 1'b1;
    e.outcome.slot[0] = '{valid: 1'b1, taken: 1'b1, target: at(4) + 39'h70};
    e.outcome.mispredict[0] = 1'b1;
    entry = e;
    expect_write(0, at(4) + 39'h70, BR_COND, "truncated entry trains the slot at the end offset");
  endtask

  // BACK-TO-BACK FILLS
  // Entries accepted in consecutive cycles, each of its own tag in a full set. The record of
  // the entry before arrives as the newest queued record.
  task automatic back_to_back_fills();
    vaddr_t pc[4];
    int offsets[4] = '{11, 5, 8, 12};
    int bank[4] = '{0, 0, 1, 0};
    int expected_way[4] = '{1, 0, 2, 3};
    bkw_btb_wr_t previous[$];
    pc[0] = BlockPc;
    pc[1] = BlockPc ^ 39'h02_0000_0000;  // same set, other tag
    pc[2] = BlockPc ^ 39'h00_0000_0020;  // other bank
    pc[3] = BlockPc ^ 39'h04_0000_0000;

    fwd = '0;
    for (int n = 0; n < 4; n++) begin
      bkw_ftq_entry_t e = extra_entry(offsets[n], BR_CALL, at(offsets[n]) + 39'h40);
      e.block.start_pc = pc[n];
      e.block.target = slot_pc(pc[n], off_t'(offsets[n])) + 39'h40;
      e.outcome.extra.target = e.block.target;
      e.meta.btb.way_valid = 4'b1111;
      entry = e;
      fwd = '0;
      for (int k = 0; k < previous.size() && k < NumFwd; k++) begin
        fwd[k] = previous[previous.size()-1-k];
      end
      #1;
      check(wr.valid && wr.way_en == 4'(1 << expected_way[n]) && int'(wr.set[0]) == bank[n],
            $sformatf("fill %0d in consecutive cycles uses way %0d of bank %0d, seen ways %b", n,
                      expected_way[n], bank[n], wr.way_en));
      void'(model_agrees($sformatf("fill %0d in consecutive cycles", n)));
      previous.push_back(wr);
      @(negedge clk);
    end
    check(vic.known == 4'b0000, "fills over ways that no record holds give no queued victim");

    // In-place update in between
    fwd = '0;
    entry = slot_entry(0, 6, 1, BR_COND, at(6) + 39'h100, at(6) + 39'h120);
    expect_row("in-place update between fills", 4'b0010, 4'b0000, 4'b0000);
    entry = extra_entry(11, BR_CALL, at(11) + 39'h40);
    entry.meta.btb.way_valid = 4'b1111;
    expect_row("offset 11 still replaces way 1", 4'b0010, 4'b0010, 4'b0000);
  endtask

  // MOVE CASES
  task automatic move_cases();
    bkw_ftq_entry_t e;
    vaddr_t near1 = BlockPc + 39'h40;
    vaddr_t near2 = BlockPc + 39'h80;
    vaddr_t far = BlockPc + 39'h4_0000;

    fwd = '0;

    // Not-taken L2 slot ahead of a held taken main slot
    foreach (row[w]) row[w] = '0;
    row[0] = stored(6, BR_JUMP, BlockTag, field(near2, 0));
    e = row_entry();
    add_l2_slot(e, 0, 2, BR_COND, near1, 1'b1, 1'b0);
    e.block.slot[1] = '{
        valid: 1'b1,
        off: 4'd6,
        br_type: BR_JUMP,
        rvc: 1'b0,
        way: 2'd0,
        target: near2
    };
    e.outcome.slot[1] = '{valid: 1'b1, taken: 1'b1, target: near2};
    e.block.taken = 1'b1;
    e.block.taken_slot = 1'b1;
    e.block.end_off = 4'd6;
    e.block.target = near2;
    entry = e;
    expect_row("not-taken L2 slot moved to way 1", 4'b0010, 4'b0000, 4'b0010);
    expect_lane("moved entry", 1, 2, BR_COND, near1);
    e.outcome.slot[1].target = near2 + 39'h10;
    e.block.target = near2 + 39'h10;
    entry = e;
    expect_row("final in place and move", 4'b0011, 4'b0000, 4'b0010);

    // Two moves into a full set of other branches
    foreach (row[w]) row[w] = stored(w + 8, BR_COND, BlockTag ^ 8'h55, 20'h100 * (w + 1));
    e = row_entry();
    add_l2_slot(e, 0, 1, BR_COND, near1, 1'b1, 1'b0);
    add_l2_slot(e, 1, 2, BR_COND, near2, 1'b1, 1'b0);
    entry = e;
    expect_row("two moves replace ways 1 and 2", 4'b0110, 4'b0110, 4'b0110);
    expect_lane("slot 0 in way 1", 1, 1, BR_COND, near1);
    expect_lane("slot 1 in way 2", 2, 2, BR_COND, near2);
    check(vic.known == '0, "no queued victims");

    // The same with ways 0 and 2 queued
    fwd[3].valid = 1'b1;
    fwd[3].set = BlockSet;
    fwd[3].way_en = 4'b0101;
    fwd[3].entry[2] = stored(9, BR_JUMP, BlockTag ^ 8'h11, 20'h12345);
    fwd[3].entry[0] = stored(8, BR_JUMP, BlockTag ^ 8'h11, 20'h00345);
    fwd[1].valid = 1'b1;
    fwd[1].set = BlockSet;
    fwd[1].way_en = 4'b0100;
    fwd[1].entry[2] = stored(10, BR_CALL, BlockTag ^ 8'h22, 20'h54321);
    expect_row("two moves with queued ways", 4'b0110, 4'b0110, 4'b0110);
    check(vic.known == 4'b0100 && vic.entry[2] == stored(10, BR_CALL, BlockTag ^ 8'h22, 20'h54321),
          "victim of way 2 from the newest record");
    fwd = '0;

    // Offsets 1 and 4 share replacement way 1
    e = row_entry();
    add_l2_slot(e, 0, 1, BR_COND, near1, 1'b1, 1'b0);
    add_l2_slot(e, 1, 4, BR_COND, near2, 1'b1, 1'b0);
    entry = e;
    expect_row("second move skipped", 4'b0010, 4'b0010, 4'b0010);

    // Final extra branch at offset 11 takes way 1 first
    e = row_entry();
    add_l2_slot(e, 0, 1, BR_COND, near1, 1'b1, 1'b0);
    e.block.taken = 1'b1;
    e.block.end_off = 4'd11;
    e.block.target = BlockPc + 39'h200;
    e.outcome.extra = '{
        valid: 1'b1,
        off: 4'd11,
        br_type: BR_JUMP,
        rvc: 1'b0,
        taken: 1'b1,
        target: BlockPc + 39'h200
    };
    entry = e;
    expect_row("move skipped behind the final branch", 4'b0010, 4'b0010, 4'b0000);
    expect_lane("final branch in way 1", 1, 11, BR_JUMP, BlockPc + 39'h200);

    // Trapped at offset 6
    foreach (row[w]) row[w] = '0;
    e = row_entry();
    add_l2_slot(e, 0, 2, BR_COND, near1, 1'b1, 1'b0);
    add_l2_slot(e, 1, 6, BR_JUMP, near2, 1'b1, 1'b1);
    e.outcome.trap = 1'b1;
    entry = e;
    expect_row("trapped entry moves before the trap only", 4'b0001, 4'b0000, 4'b0001);
    expect_lane("trapped move", 0, 2, BR_COND, near1);
    e.outcome.trap = 1'b0;
    entry = e;
    expect_row("untrapped: final L2 branch then slot 0", 4'b0011, 4'b0000, 4'b0011);
    expect_lane("final L2 branch in way 0", 0, 6, BR_JUMP, near2);
    expect_lane("slot 0 in way 1", 1, 2, BR_COND, near1);

    // No outcome, or swept
    e = row_entry();
    add_l2_slot(e, 0, 2, BR_COND, near1, 1'b0, 1'b0);
    entry = e;
    expect_row("slot without outcome", 4'b0000, 4'b0000, 4'b0000);
    e = row_entry();
    add_l2_slot(e, 0, 2, BR_COND, near1, 1'b1, 1'b0);
    e.meta.btb.swept = 1'b1;
    entry = e;
    expect_row("swept entry", 4'b0000, 4'b0000, 4'b0000);

    // Far target only in long ways
    row[2] = stored(9, BR_COND, BlockTag ^ 8'h55, 20'h100);
    e = row_entry();
    add_l2_slot(e, 0, 2, BR_JUMP, far, 1'b1, 1'b0);
    entry = e;
    expect_row("long move fills way 3", 4'b1000, 4'b0000, 4'b1000);
    expect_lane("long move entry", 3, 2, BR_JUMP, far);

    // Held by a queued record with the same fields
    foreach (row[w]) row[w] = stored(w + 8, BR_COND, BlockTag ^ 8'h55, 20'h100 * (w + 1));
    e = row_entry();
    add_l2_slot(e, 0, 1, BR_COND, near1, 1'b1, 1'b0);
    add_l2_slot(e, 1, 5, BR_COND, near2, 1'b1, 1'b0);
    fwd[0].valid = 1'b1;
    fwd[0].set = BlockSet;
    fwd[0].way_en = 4'b0010;
    fwd[0].entry[1] = stored(1, BR_COND, BlockTag, field(near1, 1));
    entry = e;
    expect_row("held move dropped, offset 5 replaces way 0", 4'b0001, 4'b0001, 4'b0001);

    // A dropped move keeps its way from a later move
    add_l2_slot(e, 1, 4, BR_COND, near2, 1'b1, 1'b0);
    entry = e;
    expect_row("offset 4 finds way 1 held and is skipped", 4'b0000, 4'b0000, 4'b0000);
    fwd = '0;

    // The unchanged final branch keeps its way from a move
    row[1] = stored(6, BR_JUMP, BlockTag, field(near2, 1));
    e = row_entry();
    add_l2_slot(e, 0, 1, BR_COND, near1, 1'b1, 1'b0);
    e.block.slot[1] = '{
        valid: 1'b1,
        off: 4'd6,
        br_type: BR_JUMP,
        rvc: 1'b0,
        way: 2'd1,
        target: near2
    };
    e.outcome.slot[1] = '{valid: 1'b1, taken: 1'b1, target: near2};
    e.block.taken = 1'b1;
    e.block.taken_slot = 1'b1;
    e.block.end_off = 4'd6;
    e.block.target = near2;
    entry = e;
    expect_row("offset 1 finds way 1 held by the final branch and is skipped", 4'b0000, 4'b0000,
               4'b0000);
  endtask

  // RANDOM ENTRIES
  function automatic vaddr_t random_target(vaddr_t br_pc);
    case ($urandom_range(0, 3))
      0: return br_pc + 39'($signed(12'($urandom())) * 2);
      1: return br_pc + 39'($signed(20'($urandom())) * 2);
      2: return br_pc + 39'($signed(21'($urandom())) * 2);
      default: return {$urandom(), $urandom()} & 39'h7F_FFFF_FFFE;
    endcase
  endfunction

  // Offsets biased to the block's branches
  function automatic off_t random_off(bkw_ftq_entry_t e);
    case ($urandom_range(0, 3))
      0: return e.block.end_off;
      1: return e.block.slot[0].off;
      2: return e.block.slot[1].off;
      default: return off_t'($urandom());
    endcase
  endfunction

  function automatic bkw_ftq_entry_t random_entry(vaddr_t windows[4]);
    bkw_ftq_entry_t e = '0;
    int end_slot = $urandom_range(0, 1);
    e.block.start_pc = windows[$urandom_range(0, 3)];
    e.block.priv = 2'($urandom_range(0, 1));
    e.block.asid_hash = 4'($urandom_range(0, 1));
    e.block.end_off = off_t'($urandom());
    e.block.taken = $urandom_range(0, 5) != 0;

    // Slots around the end offset, from the L2 or from main ways
    for (int s = 0; s < 2; s++) begin
      int off = int'(e.block.end_off);
      if (s < end_slot) off = $urandom_range(0, 15) % (off + 1) - 1;
      if (s > end_slot) off = (off == 15) ? -1 : $urandom_range(off + 1, 15);
      if (off >= 0 && $urandom_range(0, 3) != 0) begin
        vaddr_t br_pc = slot_pc(e.block.start_pc, off_t'(off));
        bit from_l2 = $urandom_range(0, 2) == 0;
        e.block.slot[s] = '{
            valid: 1'b1,
            off: off_t'(off),
            br_type: br_type_e'($urandom_range(1, 6)),
            rvc: 1'($urandom()),
            way: from_l2 ? 2'd0 : 2'(2 * s + $urandom_range(0, 1)),
            target: random_target(br_pc)
        };
        e.meta.btb.slot_l2[s] = from_l2;
        e.outcome.slot[s] = '{
            valid: $urandom_range(0, 7) != 0,
            taken: $urandom_range(0, 7) != 0,
            target: ($urandom_range(0, 1) == 0) ? e.block.slot[s].target : random_target(br_pc)
        };
        if (!from_l2) begin
          e.meta.btb.way_valid[e.block.slot[s].way] = 1'b1;
          e.meta.btb.way_hit[e.block.slot[s].way] = 1'b1;
          e.meta.btb.way_off[e.block.slot[s].way] = off_t'(off);
        end
      end
    end

    // Branch that the BTB did not know
    if ($urandom_range(0, 3) == 0) begin
      vaddr_t br_pc = slot_pc(e.block.start_pc, e.block.end_off);
      e.outcome.extra = '{
          valid: 1'b1,
          off: ($urandom_range(0, 3) != 0) ? e.block.end_off : off_t'($urandom()),
          br_type: br_type_e'($urandom_range(1, 6)),
          rvc: 1'($urandom()),
          taken: $urandom_range(0, 3) != 0,
          target: random_target(br_pc)
      };
    end
    e.outcome.trap = $urandom_range(0, 9) == 0;
    e.meta.btb.swept = $urandom_range(0, 19) == 0;

    // Other ways of the set
    for (int w = 0; w < NumWays; w++) begin
      if ($urandom_range(0, 2) == 0) e.meta.btb.way_valid[w] = 1'($urandom());
      if (e.meta.btb.way_valid[w] && $urandom_range(0, 3) == 0) begin
        e.meta.btb.way_hit[w] = 1'($urandom());
        e.meta.btb.way_off[w] = random_off(e);
      end
      if (!e.meta.btb.way_valid[w]) e.meta.btb.way_hit[w] = 1'b0;
    end
    return e;
  endfunction

  function automatic records_t random_records(vaddr_t windows[4], bkw_ftq_entry_t e);
    records_t records = '0;
    for (int k = 0; k < NumFwd; k++) begin
      if ($urandom_range(0, 4) == 0) begin
        vaddr_t pc = ($urandom_range(0, 1) == 0) ? e.block.start_pc :
                                                    windows[$urandom_range(0, 3)];
        records[k].valid = 1'b1;
        records[k].set = btb_set(pc);
        records[k].way_en = ($urandom_range(0, 2) == 0) ? 4'($urandom_range(1, 15)) :
                                                          4'(1 << $urandom_range(0, 3));
        for (int w = 0; w < NumWays; w++) begin
          if (records[k].way_en[w]) begin
            records[k].entry[w] = '{
                tag: btb_tag(pc),
                priv: 2'($urandom_range(0, 1)),
                asid_hash: 4'($urandom_range(0, 1)),
                off: random_off(e),
                br_type: br_type_e'($urandom_range(0, 6)),
                rvc: 1'($urandom()),
                target: field(random_target(slot_pc(pc, e.block.end_off)), w)
            };
          end
        end
      end
    end
    return records;
  endfunction

  task automatic random_training();
    vaddr_t windows[4];
    int no_write = 0;
    int writes = 0;
    int replaced = 0;
    int moved = 0;
    int dropped = 0;
    int skipped = 0;
    int victims = 0;
    windows[0] = {$urandom(), $urandom()} & 39'h7F_FFFF_FFE0;
    windows[1] = windows[0] ^ 39'h02_0000_0000;  // same set, other tag
    windows[2] = {$urandom(), $urandom()} & 39'h7F_FFFF_FFE0;
    windows[3] = windows[2] ^ 39'h20;  // same row, other bank

    for (int n = 0; n < RandomEntries; n++) begin
      expect_t expected;
      entry = random_entry(windows);
      fwd = random_records(windows, entry);
      #1;
      expected = model_agrees($sformatf("random entry %0d", n));
      if (expected.wr.valid) writes++;
      else no_write++;
      replaced += expected.replaced;
      moved += expected.moved;
      dropped += expected.dropped;
      skipped += expected.skipped;
      if (expected.vic.known != '0) victims++;
      @(negedge clk);
    end

    $display("random entries: %0d writes, %0d without, %0d with queued victims", writes, no_write,
             victims);
    $display("random placements: %0d replaced, %0d moved, %0d dropped, %0d moves skipped",
             replaced, moved, dropped, skipped);
    check(writes > 100 && no_write > 100 && replaced > 100 && moved > 100 && dropped > 20 &&
          skipped > 5 && victims > 20, "random entries reach every kind of placement");
  endtask

  // MAIN
  initial begin
    rst_ni = 1'b0;
    entry = '0;
    fwd = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    @(negedge clk);

    final_branch_cases();
    back_to_back_fills();
    move_cases();
    random_training();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "BTB training rule test failed");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
