// Unit testbench of the update engine against a cycle model of its queue.
module tb_update;
  import bkw_pkg::BKW_CFG, bkw_pkg::BtbSetW, bkw_pkg::BtbWayW, bkw_pkg::BtbTagW, bkw_pkg::BtbLongW, bkw_pkg::BimLanes,
      bkw_pkg::BimLaneW, bkw_pkg::TageIdxW, bkw_pkg::TageTagMaxW, bkw_pkg::TageCtrW,
      bkw_pkg::NumGroups, bkw_pkg::vaddr_t, bkw_pkg::off_t, bkw_pkg::priv_t, bkw_pkg::asid_hash_t,
      bkw_pkg::br_type_e, bkw_pkg::bkw_bim_row_t, bkw_pkg::bkw_ftq_entry_t,
      bkw_pkg::bkw_btb_entry_t, bkw_pkg::bkw_btb_wr_t, bkw_pkg::bkw_btb_row_t,
      bkw_pkg::bkw_vic_rd_t, bkw_pkg::bkw_l2_entry_t, bkw_pkg::bkw_l2_victim_t, bkw_pkg::bkw_bim_wr_t, bkw_pkg::bkw_tage_wr_t,
      bkw_pkg::bkw_bank_use_t, bkw_pkg::bkw_rd_req_t, bkw_pkg::tage_use_alt_t, bkw_pkg::bkw_sweep_t,
      bkw_pkg::BR_NONE, bkw_pkg::BR_COND, bkw_pkg::GRP_BTB, bkw_pkg::GRP_BIM, bkw_pkg::GRP_TAGE,
      bkw_pkg::GRP_L2;
  import bkw_ref_rules_pkg::*;

  localparam int unsigned Depth = 16;
  localparam int unsigned Bound = 8;
  localparam int unsigned DueAge = Bound - 2;  // early writes are forced from here outside a hold
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned WatchdogCycles = 60000;
  localparam int unsigned PoolSize = 6;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned RecordDelay = 2;  // cycles from acceptance to the first write
  localparam int unsigned NumTage = BKW_CFG.tage_tables;
  localparam int unsigned Ways = BKW_CFG.btb_ways;

  typedef bkw_tage_wr_t [NumTage-1:0] tage_set_t;
  typedef bkw_bank_use_t [NumTage-1:0] tage_bank_t;
  typedef logic [Ways-1:0] way_mask_t;
  typedef bkw_btb_entry_t [Ways-1:0] btb_row_entries_t;

  // DUT
  logic                           clk;
  logic                           rst_n;
  logic                           train_valid;
  bkw_ftq_entry_t                 train_entry;
  logic                           train_ready;
  bkw_rd_req_t                    s0_blk;
  bkw_rd_req_t                    s1_blk;
  tage_bank_t                     tage_bank;
  bkw_sweep_t                     sweep;
  logic                           be_redirect;
  logic                           s1_ready;
  logic                           s0_fire;
  logic                           stall_early;
  logic                           stall_late;
  bkw_btb_wr_t                    btb_wr;
  bkw_bim_wr_t                    bim_wr;
  tage_set_t                      tage_wr;
  tage_use_alt_t                  use_alt;
  logic           [NumGroups-1:0] group_busy;
  logic                           busy;
  bkw_vic_rd_t                    vic_rd;
  bkw_btb_row_t                   side_row;
  bkw_btb_row_t                   s1_row;
  bkw_l2_victim_t                 l2_vic;
  way_mask_t                      vic_lost;

  bkw_update dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .vic_rd_o     (vic_rd),
      .side_row_i   (side_row),
      .s1_row_i     (s1_row),
      .l2_vic_o     (l2_vic),
      .vic_lost_o   (vic_lost),
      .train_valid_i(train_valid),
      .train_entry_i(train_entry),
      .train_ready_o(train_ready),
      .s0_blk_i     (s0_blk),
      .s1_blk_i     (s1_blk),
      .tage_bank_i  (tage_bank),
      .sweep_i      (sweep),
      .be_redirect_i(be_redirect),
      .s0_fire_i    (s0_fire),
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

  // S0 fires as in the prediction pipe. S1 is driven free, so a hold can last several cycles.
  assign s0_fire = s1_ready && !stall_early;

  // MODEL
  typedef struct {
    bkw_btb_wr_t      btb;
    bkw_bim_wr_t      bim;
    tage_set_t        tage;
    bit               btb_pending;
    bit               bim_pending;
    bit [NumTage-1:0] tage_pending;
    way_mask_t        vic_known;
    btb_row_entries_t vic_entry;
    vaddr_t           pc;
    int               formed;
  } record_t;

  record_t queue[$];  // index 0 is the oldest record, with a few beyond the newest Depth kept

  tage_use_alt_t tage_counter;
  bit hold;  // S0 holds the first block after a back-end redirect
  int cycle;

  // Coverage of the cases the run must reach
  int pushes;
  int evictions;
  int forced_stalls;
  int late_stalls;
  int late_deferred;
  int tage_writes;
  int forced_free;
  int restart_held;
  int restart_stalls;
  int dead_forced;  // writes below DueAge forced by a redirect into S0's bank
  int long_holds;  // hold cycles after the first
  int hold_age;
  int sweep_drops;
  int fwd_hits;
  int prev_hits;
  int tail_hits;
  int beyond_hits;
  bit counting;  // the entry is accepted, so its forwarding counts

  int latency_hist[Bound+1];

  // Victims
  int vic_reads;
  int vic_offers;
  int vic_invalid;
  int vic_lost_count;
  int vic_closed;  // replace writes while the L2 group is closed
  int rule_reads;  // side reads for the record in the rule stage
  int vic_from_queue;  // victims known from an older record
  int side_captures;
  int s1_captures;
  int landing_captures;  // captures in the landing cycle
  int shared_reads;  // rows that give victims to two or more records

  // Main BTB as the engine's writes leave it, by set, for the rows read back and the victim
  // reference. A missing set reads as invalid ways.
  btb_row_entries_t btb_table[int];
  bit s0_reads;  // S0's block makes its read, so S1's row shows it in the next cycle
  bkw_btb_row_t side_next;
  bkw_btb_row_t s1_next;

  function automatic btb_row_entries_t table_row(logic [BtbSetW-1:0] set);
    return btb_table.exists(int'(set)) ? btb_table[int'(set)] : '0;
  endfunction

  function automatic void model_reset();
    queue.delete();
    tage_counter = '0;
    hold = 0;
    hold_age = 0;
    side_next = '0;
    s1_next = '0;
  endfunction

  // Victim of way w as offered to the L2
  function automatic bkw_l2_entry_t expect_victim(int w, bkw_btb_entry_t entry);
    bkw_l2_entry_t victim;
    victim.tag = entry.tag;
    victim.priv = entry.priv;
    victim.asid_hash = entry.asid_hash;
    victim.off = entry.off;
    victim.br_type = entry.br_type;
    victim.rvc = entry.rvc;
    victim.long_form = (w >= 2);
    victim.target = entry.target;
    if (w < 2) victim.target[BtbLongW-1:12] = '0;
    return victim;
  endfunction

  // A record can be written once it has reached slot 0
  function automatic bit visible(int i);
    return cycle - queue[i].formed >= RecordDelay;
  endfunction

  function automatic int oldest_btb();
    foreach (queue[i]) if (queue[i].btb_pending && visible(i)) return i;
    return -1;
  endfunction

  function automatic int oldest_bim();
    foreach (queue[i]) if (queue[i].bim_pending && visible(i)) return i;
    return -1;
  endfunction

  function automatic int oldest_tage(int t);
    foreach (queue[i]) if (queue[i].tage_pending[t] && visible(i)) return i;
    return -1;
  endfunction

  // Oldest index of the records that training still sees
  function automatic int window_start();
    return (queue.size() > Depth) ? queue.size() - Depth : 0;
  endfunction

  function automatic bit tage_left();
    for (int t = 0; t < NumTage; t++) if (oldest_tage(t) >= 0) return 1;
    return 0;
  endfunction

  // Rules of the stand-ins, written from their description. The BTB rule writes one way and
  // knows its victim when a record of the window wrote that way.
  function automatic bkw_btb_wr_t model_btb_rule(bkw_ftq_entry_t entry, output way_mask_t known,
                                                 output btb_row_entries_t victims);
    bkw_btb_wr_t wr = '0;
    int found = -1;
    int way = entry.block.slot[0].way;
    known = '0;
    victims = '0;
    wr.valid = entry.outcome.slot[0].valid;
    wr.set = btb_set(entry.block.start_pc);
    wr.way_en[way] = wr.valid;
    wr.entry[way].tag = btb_tag(entry.block.start_pc);
    for (int i = queue.size() - 1; i >= 0; i--) begin
      if (queue[i].btb.valid && queue[i].btb.set == wr.set && queue[i].btb.way_en[way]) begin
        found = i;
        break;
      end
    end
    wr.replace[way] = wr.valid && entry.block.slot[1].rvc;
    wr.move[way] = wr.valid && entry.meta.btb.slot_l2[0];
    if (found >= window_start()) begin
      wr.entry[way].tag = queue[found].btb.entry[way].tag + 1'b1;
      known[way] = wr.replace[way];
      if (wr.replace[way]) victims[way] = queue[found].btb.entry[way];
      if (counting && found == queue.size() - 1 && queue[found].formed == cycle - 1) prev_hits++;
      if (counting && queue.size() >= Depth && found == queue.size() - Depth) tail_hits++;
    end else if (counting && found >= 0 && found == queue.size() - Depth - 1) begin
      beyond_hits++;
    end
    wr.entry[way].priv = '0;
    wr.entry[way].asid_hash = entry.block.asid_hash;
    wr.entry[way].off = entry.block.slot[0].off;
    wr.entry[way].br_type = entry.block.slot[0].br_type;
    wr.entry[way].rvc = entry.block.slot[0].rvc;
    wr.entry[way].target = entry.outcome.slot[0].target[BtbLongW:1];
    return wr;
  endfunction

  function automatic bkw_bim_wr_t model_bim_rule(bkw_ftq_entry_t entry);
    bkw_bim_wr_t wr = '0;
    wr.valid = entry.outcome.slot[1].valid;
    wr.row = bim_row(entry.block.start_pc);
    wr.lane_en = entry.block.slot[1].off;
    wr.data = entry.meta.bim;
    for (int l = 0; l < BimLanes; l++) begin
      for (int i = queue.size() - 1; i >= window_start(); i--) begin
        if (queue[i].bim.valid && queue[i].bim.row == wr.row && queue[i].bim.lane_en[l]) begin
          wr.data[l] = queue[i].bim.data[l] + 1'b1;
          break;
        end
      end
    end
    return wr;
  endfunction

  function automatic tage_set_t model_tage_rule(bkw_ftq_entry_t entry);
    tage_set_t wr = '0;
    for (int t = 0; t < NumTage; t++) begin
      bit low_found = 0;
      bit high_found = 0;
      wr[t].valid = entry.meta.tage.read && entry.meta.tage.tag[t][0];
      wr[t].row = entry.meta.tage.index[t];
      wr[t].lane_en = entry.meta.tage.tag[t][4:1];
      wr[t].data[0].tag = entry.meta.tage.tag[t];
      wr[t].data[1].ctr = tage_counter[TageCtrW-1:0];
      for (int i = queue.size() - 1; i >= window_start(); i--) begin
        bkw_tage_wr_t rec = queue[i].tage[t];
        if (rec.valid && rec.row == wr[t].row) begin
          if (rec.lane_en[0] && !low_found) wr[t].data[0].tag[3:0] = rec.data[0].tag[3:0] + 1'b1;
          if (rec.lane_en[1] && !high_found) wr[t].data[0].tag[9:4] = rec.data[0].tag[9:4] + 1'b1;
          low_found  = low_found || rec.lane_en[0];
          high_found = high_found || rec.lane_en[1];
        end
      end
    end
    return wr;
  endfunction

  // Slots behind slot 0 hold the newest records formed three or more cycles ago
  function automatic bit tail_pending(int table_index);
    int behind[$];
    for (int i = queue.size() - 1; i >= 0; i--) begin
      if (cycle - queue[i].formed > RecordDelay) behind.push_back(i);
    end
    for (int n = Depth - 3; n < Depth; n++) begin
      if (n >= 0 && n < behind.size()) begin
        record_t rec = queue[behind[n]];
        if (table_index == 0 && rec.btb_pending) return 1;
        if (table_index == 1 && rec.bim_pending) return 1;
        if (table_index == 2 && rec.tage_pending != '0) return 1;
      end
    end
    return 0;
  endfunction

  // One cycle of the model, checked against the outputs before the edge
  function automatic void model_step();
    bit btb_swept = group_closed(sweep, GRP_BTB);
    bit bim_swept = group_closed(sweep, GRP_BIM);
    bit tage_swept = group_closed(sweep, GRP_TAGE);
    int tage_index[NumTage];
    bit [NumTage-1:0] tage_issue = '0;
    bit [NumTage-1:0] tage_forced = '0;
    bit [NumTage-1:0] tage_collide = '0;
    bit [NumTage-1:0] tage_keep;
    tage_set_t tage_rule;
    bit expect_late;
    bit any_keep;
    bit expect_ready;
    int btb_index = oldest_btb();
    int bim_index = oldest_bim();
    bit btb_issue = 0;
    bit bim_issue = 0;
    bit btb_forced = 0;
    bit bim_forced = 0;
    bit btb_collide = 0;
    bit bim_collide = 0;
    bit expect_stall;
    bkw_btb_wr_t btb_rule;
    bkw_bim_wr_t bim_rule;
    bit btb_keep;
    bit bim_keep;
    bit accept;
    bit push;
    bit victim_open = !btb_swept && !group_closed(sweep, GRP_L2);
    way_mask_t rule_known;
    btb_row_entries_t rule_victims;
    int serve_index = -1;
    int rule_index = -1;
    logic [BtbSetW-1:0] serve_set = '0;
    bit read = 0;
    bit side_hit = 0;
    bit s1_hit = 0;
    way_mask_t capture_ways[];  // by queue index
    btb_row_entries_t capture_entries[];
    int captured_records = 0;
    way_mask_t offer = '0;
    way_mask_t lost = '0;

    // Training stage
    expect_ready = !(tail_pending(0) && !btb_swept) && !(tail_pending(1) && !bim_swept) &&
        !(tail_pending(2) && !tage_swept);
    check(train_ready == expect_ready, "train_ready");
    check(use_alt == tage_counter, "use-alternate counter");

    counting  = train_valid && expect_ready;
    btb_rule  = model_btb_rule(train_entry, rule_known, rule_victims);
    bim_rule  = model_bim_rule(train_entry);
    tage_rule = model_tage_rule(train_entry);
    btb_keep  = btb_rule.valid && !btb_swept;
    bim_keep  = bim_rule.valid && !bim_swept;
    accept    = train_valid && expect_ready;
    for (int t = 0; t < NumTage; t++) begin
      tage_keep[t] = tage_rule[t].valid && !tage_swept;
      if (accept && tage_rule[t].valid && tage_swept) sweep_drops++;
      if (tage_rule[t].data[0].tag != train_entry.meta.tage.tag[t]) fwd_hits++;
    end
    any_keep = btb_keep || bim_keep || (tage_keep != '0);
    push     = accept && any_keep;
    if (accept && btb_rule.valid && btb_swept) sweep_drops++;
    if (accept && bim_rule.valid && bim_swept) sweep_drops++;
    if (btb_rule.entry[train_entry.block.slot[0].way].tag != btb_tag(train_entry.block.start_pc)) begin
      fwd_hits++;
    end

    // Write issue
    if (btb_index >= 0) begin
      int age = cycle - queue[btb_index].formed;
      check(age >= RecordDelay && age <= Bound, $sformatf("BTB write of age %0d", age));
      btb_forced = be_redirect || (hold ? (age == Bound) : (age >= DueAge));
      btb_collide = s0_blk.valid && btb_set(s0_blk.pc) [0] == queue[btb_index].btb.set[0];
      btb_issue = !btb_swept && (btb_forced || !btb_collide);
      if (hold && !be_redirect && !btb_swept && btb_collide && age >= DueAge && age < Bound) begin
        restart_held++;
      end
      if (be_redirect && !btb_swept && btb_collide && age < DueAge) dead_forced++;
    end

    // Side read for the rule stage's record when it misses a victim, else for the oldest queued
    // record that does
    foreach (queue[i]) begin
      if (queue[i].formed == cycle - 1 && queue[i].btb_pending &&
          (queue[i].btb.replace & ~queue[i].vic_known) != '0) begin
        rule_index = i;
      end
    end
    if (rule_index < 0) begin
      foreach (queue[i]) begin
        if (visible(i) && queue[i].btb_pending &&
            (queue[i].btb.replace & ~queue[i].vic_known) != '0) begin
          serve_index = i;
          break;
        end
      end
    end
    if (rule_index >= 0) serve_set = queue[rule_index].btb.set;
    else if (serve_index >= 0) serve_set = queue[serve_index].btb.set;
    read = victim_open && (serve_index >= 0 || rule_index >= 0) &&
           !(s0_blk.valid && btb_set(s0_blk.pc) [0] == serve_set[0]) &&
           !(btb_issue && queue[btb_index].btb.set[0] == serve_set[0]);
    if (read && rule_index >= 0) rule_reads++;

    // Capture from the rows read in the last cycle, by every queued record of the set read
    capture_ways = new[queue.size()];
    capture_entries = new[queue.size()];
    foreach (queue[i]) begin
      capture_ways[i] = '0;
      capture_entries[i] = '0;
      if (visible(i) && queue[i].btb_pending) begin
        side_hit = side_row.valid && side_row.set == queue[i].btb.set;
        s1_hit = s1_row.valid && s1_row.set == queue[i].btb.set;
        if (side_hit || s1_hit) begin
          capture_ways[i] = queue[i].btb.replace & ~queue[i].vic_known;
          capture_entries[i] = side_hit ? side_row.entry : s1_row.entry;
          if (capture_ways[i] != '0) begin
            if (side_hit) side_captures++;
            else s1_captures++;
            captured_records++;
          end
        end
      end
    end
    if (captured_records > 1) shared_reads++;

    // Victims of the landing write
    if (btb_issue && victim_open) begin
      bkw_btb_wr_t wr = queue[btb_index].btb;
      way_mask_t known = queue[btb_index].vic_known;
      btb_row_entries_t held = table_row(wr.set);
      known |= capture_ways[btb_index];
      if (capture_ways[btb_index] != '0) landing_captures++;
      for (int w = 0; w < Ways; w++) begin
        if (wr.replace[w]) begin
          bkw_btb_entry_t entry = queue[btb_index].vic_known[w] ?
              queue[btb_index].vic_entry[w] : capture_entries[btb_index][w];
          if (!known[w]) begin
            lost[w] = 1'b1;
          end else if (entry.br_type != BR_NONE) begin
            offer[w] = 1'b1;
            if (queue[btb_index].vic_known[w]) vic_from_queue++;
            if (l2_vic.valid[w]) begin
              check(l2_vic.entry[w] == expect_victim(w, entry), $sformatf(
                    "victim payload of way %0d", w));
              check(l2_vic.entry[w] == expect_victim(w, held[w]), $sformatf(
                    "victim of way %0d differs from the entry the way held", w));
            end
          end else begin
            vic_invalid++;
          end
        end
      end
      if (l2_vic.valid != '0) check(l2_vic.set == wr.set, "victim set");
    end
    if (btb_issue && !victim_open && queue[btb_index].btb.replace != '0) vic_closed++;

    if (bim_index >= 0) begin
      int age = cycle - queue[bim_index].formed;
      check(age >= RecordDelay && age <= Bound, $sformatf("bimodal write of age %0d", age));
      bim_forced  = be_redirect || (hold ? (age == Bound) : (age >= DueAge));
      bim_collide = s0_blk.valid && bim_row(s0_blk.pc) [0] == queue[bim_index].bim.row[0];
      bim_issue   = !bim_swept && (bim_forced || !bim_collide);
      if (hold && !be_redirect && !bim_swept && bim_collide && age >= DueAge && age < Bound) begin
        restart_held++;
      end
      if (be_redirect && !bim_swept && bim_collide && age < DueAge) dead_forced++;
    end

    check(vic_rd.valid == read, "victim read valid");
    if (read && vic_rd.valid) check(vic_rd.set == serve_set, "victim read set");
    check(l2_vic.valid == offer, $sformatf("victims offered %b, expected %b", l2_vic.valid, offer));
    check(vic_lost == lost, $sformatf("victims lost %b, expected %b", vic_lost, lost));
    if (read) vic_reads++;
    vic_offers += $countones(offer);
    vic_lost_count += $countones(lost);

    check(btb_wr.valid == btb_issue, "BTB write valid");
    if (btb_issue && btb_wr.valid) begin
      check(btb_wr == queue[btb_index].btb, "BTB write payload");
    end
    check(bim_wr.valid == bim_issue, "bimodal write valid");
    if (bim_issue && bim_wr.valid) begin
      check(bim_wr == queue[bim_index].bim, "bimodal write payload");
    end

    expect_stall = (btb_issue && btb_forced && btb_collide) ||
                   (bim_issue && bim_forced && bim_collide);
    check(stall_early == expect_stall, "stall_early");

    // Late tables
    expect_late = 0;
    for (int t = 0; t < NumTage; t++) begin
      tage_index[t] = oldest_tage(t);
      if (tage_index[t] >= 0) begin
        int age = cycle - queue[tage_index[t]].formed;
        check(age >= RecordDelay && age <= Bound, $sformatf("TAGE %0d write of age %0d", t, age));
        tage_forced[t] = (age == Bound);
        tage_collide[t] = tage_bank[t].valid &&
                          tage_bank[t].bank == queue[tage_index[t]].tage[t].row[0];
        tage_issue[t] = !tage_swept && (tage_forced[t] || !tage_collide[t]);
        if (!tage_issue[t] && tage_collide[t]) late_deferred++;
      end
      check(tage_wr[t].valid == tage_issue[t], $sformatf("TAGE %0d write valid", t));
      if (tage_issue[t] && tage_wr[t].valid) begin
        check(tage_wr[t] == queue[tage_index[t]].tage[t], $sformatf("TAGE %0d write payload", t));
      end
      if (tage_issue[t] && tage_forced[t] && tage_collide[t]) expect_late = 1;
    end
    check(stall_late == expect_late, "stall_late");
    if (expect_late) late_stalls++;
    tage_writes += $countones(tage_issue);

    check(busy == (btb_issue || read || bim_issue || tage_issue != '0 || offer != '0), "busy");
    begin
      logic [NumGroups-1:0] expect_busy = '0;
      expect_busy[GRP_BTB]  = btb_issue || read;
      expect_busy[GRP_BIM]  = bim_issue;
      expect_busy[GRP_TAGE] = tage_issue != '0;
      expect_busy[GRP_L2]   = offer != '0;
      check(group_busy == expect_busy, "group busy");
    end
    if (expect_stall) forced_stalls++;
    if (expect_stall && hold && !be_redirect) restart_stalls++;
    if (hold && !be_redirect && hold_age > 0) long_holds++;
    if ((btb_issue && btb_forced && !btb_collide) ||
        (bim_issue && bim_forced && !bim_collide)) begin
      forced_free++;
    end

    // State at the edge. The rows read now show the table before this cycle's write.
    side_next = '0;
    side_next.valid = read;
    side_next.set = serve_set;
    side_next.entry = table_row(serve_set);
    s1_next = '0;
    s1_next.valid = s0_blk.valid && s0_reads && !btb_swept;
    s1_next.set = btb_set(s0_blk.pc);
    s1_next.entry = table_row(s1_next.set);
    foreach (capture_ways[i]) begin
      for (int w = 0; w < Ways; w++) begin
        if (capture_ways[i][w]) queue[i].vic_entry[w] = capture_entries[i][w];
      end
      queue[i].vic_known |= capture_ways[i];
    end
    if (btb_swept) begin
      btb_table.delete();
    end else if (btb_issue) begin
      btb_row_entries_t row = table_row(queue[btb_index].btb.set);
      for (int w = 0; w < Ways; w++) begin
        if (queue[btb_index].btb.way_en[w]) row[w] = queue[btb_index].btb.entry[w];
      end
      btb_table[int'(queue[btb_index].btb.set)] = row;
    end
    if (btb_issue) begin
      queue[btb_index].btb_pending = 0;
      latency_hist[cycle-queue[btb_index].formed]++;
    end
    if (bim_issue) begin
      queue[bim_index].bim_pending = 0;
      latency_hist[cycle-queue[bim_index].formed]++;
    end
    for (int t = 0; t < NumTage; t++) begin
      if (tage_issue[t]) begin
        queue[tage_index[t]].tage_pending[t] = 0;
        latency_hist[cycle-queue[tage_index[t]].formed]++;
      end
    end
    foreach (queue[i]) begin
      if (btb_swept) begin
        queue[i].btb.valid   = 0;
        queue[i].btb_pending = 0;
      end
      if (bim_swept) begin
        queue[i].bim.valid   = 0;
        queue[i].bim_pending = 0;
      end
      if (tage_swept) begin
        for (int t = 0; t < NumTage; t++) queue[i].tage[t].valid = 0;
        queue[i].tage_pending = '0;
      end
    end
    if (push) begin
      record_t rec;
      if (queue.size() >= Depth) evictions++;
      if (queue.size() > Depth + 2) begin
        check(!queue[0].btb_pending && !queue[0].bim_pending && queue[0].tage_pending == '0,
              "eviction of a pending record");
        void'(queue.pop_front());
      end
      rec.btb = btb_rule;
      rec.btb.valid = btb_keep;
      rec.bim = bim_rule;
      rec.bim.valid = bim_keep;
      rec.btb_pending = btb_keep;
      rec.bim_pending = bim_keep;
      rec.tage = tage_rule;
      for (int t = 0; t < NumTage; t++) rec.tage[t].valid = tage_keep[t];
      rec.tage_pending = tage_keep;
      rec.vic_known = btb_keep ? rule_known : '0;
      rec.vic_entry = rule_victims;
      rec.pc = train_entry.block.start_pc;
      rec.formed = cycle;
      queue.push_back(rec);
      pushes++;
    end
    if (tage_swept) begin
      tage_counter = '0;
    end else if (push && tage_keep != '0) begin
      tage_counter++;
    end
    hold_age = (hold && !be_redirect) ? hold_age + 1 : 0;
    hold = be_redirect || (hold && !s0_fire);

  endfunction

  // STIMULUS
  typedef enum int {
    S0_IDLE,
    S0_RANDOM,
    S0_HOSTILE
  } s0_mode_e;

  vaddr_t         pool             [PoolSize];

  s0_mode_e       s0_mode;
  int             train_percent;
  int             write_percent;
  int             redirect_percent;
  int             stuck_percent;  // cycles in which S1 does not take S0's block
  int             sweep_left;
  logic     [3:0] sweep_groups;
  int             replace_percent;

  function automatic vaddr_t random_pc();
    return vaddr_t'({$urandom(), $urandom()}) & ~vaddr_t'(1);
  endfunction

  function automatic bkw_ftq_entry_t random_entry();
    bkw_ftq_entry_t entry = '0;
    entry.block.start_pc = pool[$urandom_range(0, PoolSize-1)];
    entry.block.asid_hash = asid_hash_t'($urandom());
    entry.block.slot[0].way = BtbWayW'($urandom_range(0, Ways - 1));
    entry.block.slot[0].off = off_t'($urandom());
    entry.block.slot[0].br_type = br_type_e'($urandom_range(1, 6));
    entry.block.slot[0].rvc = 1'($urandom());
    entry.block.slot[1].off = off_t'($urandom());
    entry.block.slot[1].rvc = ($urandom_range(0, 99) < replace_percent);
    entry.outcome.slot[0].valid = ($urandom_range(0, 99) < write_percent);
    entry.outcome.slot[0].target = random_pc();
    entry.outcome.slot[1].valid = ($urandom_range(0, 99) < write_percent);
    entry.meta.bim = bkw_bim_row_t'({$urandom(), $urandom()});
    entry.meta.tage.read = ($urandom_range(0, 3) != 0);
    for (int t = 0; t < NumTage; t++) begin
      entry.meta.tage.index[t] = TageIdxW'($urandom_range(0, 7));
      entry.meta.tage.tag[t] = TageTagMaxW'($urandom());
      entry.meta.tage.tag[t][0] = ($urandom_range(0, 99) < write_percent / 2);
    end
    return entry;
  endfunction

  // S0 block whose early banks meet the oldest pending writes
  function automatic bkw_rd_req_t hostile_blk();
    bkw_rd_req_t blk = '0;
    int btb_index = oldest_btb();
    int bim_index = oldest_bim();
    logic btb_bank = (btb_index >= 0) ? queue[btb_index].btb.set[0] : 1'($urandom());
    logic bim_bank = (bim_index >= 0) ? queue[bim_index].bim.row[0] : 1'($urandom());
    blk.valid = 1'b1;
    blk.pc = random_pc();
    blk.pc[15] = blk.pc[5] ^ btb_bank;
    blk.pc[14] = blk.pc[5] ^ bim_bank;
    if (btb_index >= 0 && $urandom_range(0, 3) == 0) blk.pc = queue[btb_index].pc;
    return blk;
  endfunction

  // Late banks that meet the oldest pending write of each table
  function automatic tage_bank_t hostile_tage_bank();
    tage_bank_t bank;
    for (int t = 0; t < NumTage; t++) begin
      int index = oldest_tage(t);
      bank[t].valid = 1'b1;
      bank[t].bank  = (index >= 0) ? queue[index].tage[t].row[0] : 1'($urandom());
    end
    return bank;
  endfunction

  function automatic void drive_cycle();
    if (!(train_valid && !train_ready)) begin
      train_valid = ($urandom_range(0, 99) < train_percent);
      train_entry = random_entry();
    end

    case (s0_mode)
      S0_IDLE: begin
        s0_blk = '0;
        tage_bank = '0;
      end
      S0_RANDOM: begin
        s0_blk.valid = 1'($urandom());
        s0_blk.pc = $urandom_range(0, 1) ? random_pc() : pool[$urandom_range(0, PoolSize-1)];
        tage_bank = tage_bank_t'($urandom());
      end
      default: begin
        s0_blk = hostile_blk();
        tage_bank = hostile_tage_bank();
      end
    endcase
    s1_blk.valid = 1'($urandom());
    s1_blk.pc = random_pc();
    s0_reads = ($urandom_range(0, 3) != 0);
    s1_ready = ($urandom_range(0, 99) >= stuck_percent);
    be_redirect = ($urandom_range(0, 99) < redirect_percent);

    if (sweep_left == 0 && $urandom_range(0, 999) < 4) begin
      sweep_left   = $urandom_range(1, 40);
      sweep_groups = 4'($urandom_range(1, 15));
    end
    sweep.active = '0;
    if (sweep_left > 0) begin
      sweep.active[GRP_BTB] = sweep_groups[0];
      sweep.active[GRP_BIM] = sweep_groups[1];
      sweep.active[GRP_TAGE] = sweep_groups[2];
      sweep.active[GRP_L2] = sweep_groups[3];
      sweep.row = sweep.row + 1'b1;
      sweep_left--;
    end
  endfunction

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    train_valid = 1'b0;
    sweep = '0;
    be_redirect = 1'b0;
    s1_ready = 1'b1;
    s0_blk = '0;
    tage_bank = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  // Drive at the falling edge, check and step the model before the rising one
  task automatic run_cycle();
    @(negedge clk);
    drive_cycle();
    #4;
    model_step();
    cycle++;
  endtask

  // DIRECTED CASES
  function automatic bkw_ftq_entry_t writing_entry();
    bkw_ftq_entry_t entry = random_entry();
    entry.meta.tage.read = 1'b1;
    for (int t = 0; t < NumTage; t++) entry.meta.tage.tag[t][0] = 1'b1;
    return entry;
  endfunction

  // S0 block that meets the early banks of one entry
  function automatic bkw_rd_req_t pressing_blk(bkw_ftq_entry_t entry);
    bkw_rd_req_t blk;
    blk.valid = 1'b1;
    blk.pc = random_pc();
    blk.pc[15] = blk.pc[5] ^ btb_set(entry.block.start_pc) [0];
    blk.pc[14] = blk.pc[5] ^ bim_row(entry.block.start_pc) [0];
    blk.priv = '0;
    blk.asid_hash = '0;
    return blk;
  endfunction

  // One record under constant bank pressure. Its early writes land at formation plus six and its
  // TAGE writes at formation plus eight.
  task automatic directed_bound();
    bkw_ftq_entry_t entry;
    int early_at = -1;
    int late_at = -1;
    reset_dut(3);
    s0_mode = S0_HOSTILE;
    train_percent = 0;
    write_percent = 100;

    @(negedge clk);
    entry = writing_entry();
    train_valid = 1'b1;
    train_entry = entry;
    s0_blk = '0;
    tage_bank = '0;
    sweep = '0;
    #4;
    model_step();
    cycle++;

    for (int step = 1; step <= Bound + 1; step++) begin
      @(negedge clk);
      train_valid = 1'b0;
      s0_blk = pressing_blk(entry);
      for (int t = 0; t < NumTage; t++) begin
        tage_bank[t] = '{valid: 1'b1, bank: entry.meta.tage.index[t][0]};
      end
      #4;
      if (btb_wr.valid) begin
        early_at = step;
        check(bim_wr.valid && stall_early, "forced writes raise stall_early");
      end else begin
        check(!bim_wr.valid && !stall_early, "early writes wait for a free bank");
      end
      if (tage_wr[0].valid) begin
        late_at = step;
        check(tage_wr[NumTage-1].valid && stall_late, "forced TAGE writes raise stall_late");
      end else begin
        for (int t = 0; t < NumTage; t++) begin
          check(!tage_wr[t].valid && !stall_late, "TAGE writes wait for a free bank");
        end
      end
      model_step();
      cycle++;
      if (late_at >= 0) break;
    end
    check(early_at == DueAge, $sformatf(
          "forced early write landed %0d cycles after the handshake", early_at));
    check(late_at == Bound, $sformatf(
          "forced TAGE write landed %0d cycles after the handshake", late_at));

    // With the bank free the next record lands two cycles after the handshake
    @(negedge clk);
    train_valid = 1'b1;
    train_entry = writing_entry();
    s0_blk = '0;
    tage_bank = '0;
    #4;
    model_step();
    cycle++;
    @(negedge clk);
    train_valid = 1'b0;
    #4;
    check(!btb_wr.valid && !bim_wr.valid, "no write in the rule stage's cycle");
    model_step();
    cycle++;
    @(negedge clk);
    #4;
    check(btb_wr.valid && bim_wr.valid && !stall_early, "free bank takes the write at once");
    for (int t = 0; t < NumTage; t++) begin
      check(tage_wr[t].valid && !stall_late, $sformatf("free TAGE %0d bank takes the write", t));
    end
    model_step();
    cycle++;
  endtask

  // Records of one block under constant early bank pressure. They are accepted in the first steps,
  // the back end redirects in the steps of redirect_at and S1 refuses S0's block in those of
  // stuck_at. Each mask has a bit per step after the first handshake.
  typedef logic [2*Bound:0] run_steps_t;

  task automatic pressure_run(int records, run_steps_t redirect_at, run_steps_t stuck_at,
                              output run_steps_t landed, output run_steps_t live_stalls);
    bkw_ftq_entry_t first;
    bkw_ftq_entry_t entry;
    landed = '0;
    live_stalls = '0;
    reset_dut(3);
    first = writing_entry();

    for (int step = 0; step <= 2 * Bound; step++) begin
      @(negedge clk);
      entry = writing_entry();
      entry.block.start_pc = first.block.start_pc;
      train_valid = (step < records);
      train_entry = (step == 0) ? first : entry;
      be_redirect = redirect_at[step];
      s1_ready = !stuck_at[step];
      s0_blk = (step == 0) ? '0 : pressing_blk(first);
      tage_bank = '0;
      sweep = '0;
      #4;
      check(btb_wr.valid == bim_wr.valid, "early writes of one block land together");
      landed[step] = btb_wr.valid;
      live_stalls[step] = hold && !be_redirect && stall_early;
      model_step();
      cycle++;
    end
    train_valid = 1'b0;
    be_redirect = 1'b0;
    s1_ready = 1'b1;
  endtask

  // A redirect forces the oldest write whatever its age. The next write, due while S0 holds the
  // restarted block, waits and the block issues, and a hold that S1 prolongs ends at the bound.
  // Redirects in alternate cycles over a backlog of four or five writes bring the last ones to the
  // bound in a hold cycle.
  task automatic directed_restart();
    localparam int Cases = 8;
    int records[Cases] = '{2, 2, 1, 1, 1, 1, 4, 5};
    run_steps_t redirect_at[Cases] = '{
        run_steps_t'(1) << 6,
        run_steps_t'(3) << 6,
        run_steps_t'(1) << 6,
        run_steps_t'(1) << 2,
        run_steps_t'(1) << 1,
        run_steps_t'(1) << 1,
        run_steps_t'(21) << 6,
        run_steps_t'(21) << 6
    };
    run_steps_t stuck_at[Cases] = '{0, 0, 0, 0, run_steps_t'(63) << 2, run_steps_t'(15) << 2, 0, 0};
    run_steps_t expect_landed[Cases] = '{
        run_steps_t'(5) << 6,
        run_steps_t'(3) << 6,
        run_steps_t'(1) << 6,
        run_steps_t'(1) << 2,
        run_steps_t'(1) << 8,
        run_steps_t'(1) << 7,
        run_steps_t'(53) << 6,
        run_steps_t'(117) << 6
    };
    run_steps_t expect_live[Cases] = '{
        0, 0, 0, 0, run_steps_t'(1) << 8, 0, run_steps_t'(1) << 11, run_steps_t'(3) << 11
    };
    run_steps_t landed;
    run_steps_t live_stalls;

    for (int n = 0; n < Cases; n++) begin
      pressure_run(records[n], redirect_at[n], stuck_at[n], landed, live_stalls);
      check(landed == expect_landed[n] && live_stalls == expect_live[n], $sformatf(
            "%0d records, redirects %b, S1 stuck %b: landed %b, hold stalls %b", records[n],
            redirect_at[n], stuck_at[n], landed, live_stalls));
    end
  endtask

  // FORWARDING CASES
  // The stand-in rules chain their values through the forwarded records: the BTB tag, each
  // bimodal lane and each TAGE tag column of the newest record in the window plus one.
  localparam vaddr_t HomePc = 39'h10_0000_0000;  // BTB set 0, bimodal row 0
  localparam int HomeIndex = 5;
  localparam logic [BtbTagW-1:0] HomeTag = 8'h08;
  localparam logic [TageTagMaxW-1:0] HomeTageTag = 10'h287;  // lanes 0 and 1 of slot 0

  bkw_btb_wr_t  btb_log [$];
  bkw_bim_wr_t  bim_log [$];
  bkw_tage_wr_t tage_log[$];  // table 1 only

  // Block in set k and row k for small k
  function automatic vaddr_t other_pc(int k);
    return HomePc | vaddr_t'(k << 5);
  endfunction

  function automatic bkw_ftq_entry_t case_entry(vaddr_t pc, int way, bit btb, logic [3:0] bim_lanes,
                                                int index, logic [3:0] tage_lanes);
    bkw_ftq_entry_t entry = '0;
    entry.block.start_pc = pc;
    entry.block.asid_hash = 4'h3;
    entry.block.slot[0].way = BtbWayW'(way);
    entry.block.slot[0].br_type = BR_COND;
    entry.outcome.slot[0].valid = btb;
    entry.outcome.slot[0].target = pc + 39'h40;
    entry.block.slot[1].off = bim_lanes;
    entry.outcome.slot[1].valid = bim_lanes != '0;
    for (int l = 0; l < BimLanes; l++) entry.meta.bim[l] = BimLaneW'(3 + l);
    entry.meta.tage.read = tage_lanes != '0;
    entry.meta.tage.index[0] = TageIdxW'(index);
    entry.meta.tage.tag[0] = {5'b10100, tage_lanes, tage_lanes != '0};
    return entry;
  endfunction

  function automatic bkw_ftq_entry_t home_entry();
    return case_entry(HomePc, 0, 1'b1, 4'b0001, HomeIndex, 4'b0011);
  endfunction

  function automatic bkw_ftq_entry_t other_entry(int k);
    return case_entry(other_pc(k), 0, 1'b1, 4'b0001, 100 + k, 4'b0011);
  endfunction

  function automatic bkw_ftq_entry_t silent_entry(vaddr_t pc);
    return case_entry(pc, 0, 1'b0, 4'b0000, HomeIndex, 4'b0000);
  endfunction

  // One directed cycle, checked by the model, with the issued writes logged
  task automatic case_cycle(bit valid, bkw_ftq_entry_t entry, logic [2:0] swept, bit hostile);
    @(negedge clk);
    train_valid = valid;
    train_entry = entry;
    be_redirect = 1'b0;
    sweep.active = '0;
    sweep.active[GRP_BTB] = swept[0];
    sweep.active[GRP_BIM] = swept[1];
    sweep.active[GRP_TAGE] = swept[2];
    s1_blk = '0;
    if (hostile) begin
      s0_blk = hostile_blk();
      tage_bank = hostile_tage_bank();
    end else begin
      s0_blk = '0;
      tage_bank = '0;
    end
    #4;
    if (btb_wr.valid) btb_log.push_back(btb_wr);
    if (bim_wr.valid) bim_log.push_back(bim_wr);
    if (tage_wr[0].valid) tage_log.push_back(tage_wr[0]);
    model_step();
    cycle++;
  endtask

  task automatic offer(bkw_ftq_entry_t entry);
    case_cycle(1'b1, entry, 3'b000, 1'b0);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) case_cycle(1'b0, '0, 3'b000, 1'b0);
  endtask

  task automatic case_start();
    reset_dut(2);
    btb_log.delete();
    bim_log.delete();
    tage_log.delete();
  endtask

  // Tag of the newest BTB write to set 0 way 0, and the lane 0 value of row 0
  function automatic logic [BtbTagW-1:0] home_btb_tag();
    for (int i = btb_log.size() - 1; i >= 0; i--) begin
      if (btb_log[i].set == '0 && btb_log[i].way_en[0]) return btb_log[i].entry[0].tag;
    end
    return 'x;
  endfunction

  function automatic logic [BimLaneW-1:0] home_bim_lane();
    for (int i = bim_log.size() - 1; i >= 0; i--) begin
      if (bim_log[i].row == '0 && bim_log[i].lane_en[0]) return bim_log[i].data[0];
    end
    return 'x;
  endfunction

  function automatic logic [TageTagMaxW-1:0] home_tage_tag();
    for (int i = tage_log.size() - 1; i >= 0; i--) begin
      if (tage_log[i].row == TageIdxW'(HomeIndex)) return tage_log[i].data[0].tag;
    end
    return 'x;
  endfunction

  // Home tag values after n chained home records
  function automatic logic [TageTagMaxW-1:0] chained_tage(int n);
    logic [5:0] high = HomeTageTag[9:4];
    logic [3:0] low = HomeTageTag[3:0];
    return {high + 6'(n), low + 4'(n)};
  endfunction

  function automatic void expect_home(int n, string what);
    logic [BtbTagW-1:0] btb_tag_seen = home_btb_tag();
    logic [BimLaneW-1:0] bim_seen = home_bim_lane();
    logic [TageTagMaxW-1:0] tage_seen = home_tage_tag();
    check(btb_tag_seen === HomeTag + BtbTagW'(n), $sformatf(
          "%s: BTB tag %h, expected %h", what, btb_tag_seen, HomeTag + BtbTagW'(n)));
    check(bim_seen === BimLaneW'(3 + n), $sformatf(
          "%s: bimodal lane %h, expected %h", what, bim_seen, BimLaneW'(3 + n)));
    check(tage_seen === chained_tage(n), $sformatf(
          "%s: TAGE tag %h, expected %h", what, tage_seen, chained_tage(n)));
  endfunction

  // Back-to-back entries on the same BTB set and way, bimodal lane and TAGE row and lanes
  task automatic directed_back_to_back();
    case_start();
    offer(home_entry());
    check(use_alt == 0, "use-alternate counter before the first rule stage");
    offer(home_entry());
    check(use_alt == 1, "S2 sees the entry in the rule stage");
    offer(home_entry());
    check(use_alt == 2, "S2 sees the second entry in the rule stage");
    idle(1);
    check(use_alt == 3, "S2 sees the third entry in the rule stage");
    idle(3);
    check(btb_log.size() == 3 && bim_log.size() == 3 && tage_log.size() == 3,
          "three back-to-back records land");
    if (btb_log.size() == 3) begin
      for (int n = 0; n < 3; n++) begin
        check(btb_log[n].entry[0].tag == HomeTag + BtbTagW'(n), $sformatf(
              "back-to-back record %0d chains the BTB way", n));
        check(bim_log[n].data[0] == BimLaneW'(3 + n), $sformatf(
              "back-to-back record %0d chains the bimodal lane", n));
        check(tage_log[n].data[0].tag == chained_tage(n), $sformatf(
              "back-to-back record %0d chains both TAGE columns", n));
      end
    end
  endtask

  // An entry without a record between two that write the same rows, and one that writes
  // another table only
  task automatic directed_dropped_between();
    case_start();
    offer(home_entry());
    offer(silent_entry(HomePc));
    offer(home_entry());
    idle(4);
    expect_home(1, "a dropped entry in between");
    check(use_alt == 2, "a dropped entry leaves the use-alternate counter");

    case_start();
    offer(home_entry());
    offer(case_entry(HomePc, 0, 1'b0, 4'b0000, HomeIndex, 4'b1100));
    offer(home_entry());
    idle(4);
    expect_home(1, "an entry writing the other slot's TAGE lanes in between");
    check(tage_log.size() == 3 && tage_log[2].data[0].tag == chained_tage(1),
          "the other slot's lanes do not forward slot 0's columns");
  endtask

  // Seventeen home records and others, ending with the oldest home record at the edge of
  // the window of the home entry. The record before it is a home record as well, so a
  // forward from one record too far shows as a different value.
  task automatic fill_edge(int others);
    case_start();
    offer(home_entry());
    offer(home_entry());
    for (int k = 1; k <= others; k++) offer(other_entry(k));
  endtask

  task automatic directed_tail();
    // The 16 records before the entry include the previous one, so the edge record is seen
    fill_edge(15);
    offer(home_entry());
    idle(4);
    expect_home(2, "oldest record of the window with the previous entry in the rule stage");

    // One more record pushes the edge record out
    fill_edge(16);
    offer(home_entry());
    idle(4);
    expect_home(0, "record pushed out by the previous entry");

    // The previous entry forms no record, so the edge record stays in the window
    fill_edge(15);
    offer(silent_entry(other_pc(16)));
    offer(home_entry());
    idle(4);
    expect_home(2, "tail with a dropped previous entry");

    // The same with a previous entry of another set that writes nothing
    fill_edge(15);
    offer(silent_entry(HomePc));
    offer(home_entry());
    idle(4);
    expect_home(2, "tail with a dropped previous entry of the same rows");

    // Gaps of one and two cycles, with the newest record in slot 0 or behind it
    for (int gap = 1; gap <= 3; gap++) begin
      fill_edge(15);
      idle(gap);
      offer(home_entry());
      idle(4);
      expect_home(2, $sformatf("tail after a gap of %0d cycles", gap));

      fill_edge(16);
      idle(gap);
      offer(home_entry());
      idle(4);
      expect_home(0, $sformatf("record one too old after a gap of %0d cycles", gap));
    end

    // Dropped entry followed by a gap
    fill_edge(15);
    offer(silent_entry(HomePc));
    idle(1);
    offer(home_entry());
    idle(4);
    expect_home(2, "tail after a dropped entry and a gap");

    // Back-to-back home entries across the edge, each chaining on the one before
    fill_edge(16);
    offer(home_entry());
    offer(home_entry());
    idle(4);
    expect_home(1, "second home entry past the edge chains on the first");
  endtask

  // Many records on one BTB set, bimodal row and TAGE row in the window. The expected
  // values follow the newest writer of each way, lane and column.
  function automatic logic [3:0] deep_lanes(int n);
    return 4'(1 << (n % BimLanes)) | ((n % 3 == 0) ? 4'b0001 : 4'b0000);
  endfunction

  function automatic logic [3:0] deep_columns(int n);
    return (n % 3 == 0) ? 4'b0011 : (n % 3 == 1) ? 4'b0001 : 4'b0010;
  endfunction

  task automatic directed_deep();
    localparam int Records = 12;
    int way_last[2];
    int lane_last[BimLanes];
    int low_last;
    int high_last;
    logic [BtbTagW-1:0] btb_expect[Records];
    logic [BimLaneW-1:0] bim_expect[Records][BimLanes];
    logic [TageTagMaxW-1:0] tage_expect[Records];
    case_start();
    way_last = '{-1, -1};
    foreach (lane_last[l]) lane_last[l] = -1;
    low_last  = -1;
    high_last = -1;
    for (int n = 0; n < Records; n++) begin
      logic [TageTagMaxW-1:0] own = {5'b10100, deep_columns(n), 1'b1};
      btb_expect[n] = (way_last[n%2] < 0) ? HomeTag : btb_expect[way_last[n%2]] + 1'b1;
      way_last[n%2] = n;
      for (int l = 0; l < BimLanes; l++) begin
        bim_expect[n][l] = (lane_last[l] < 0) ? BimLaneW'(3 + l) :
            bim_expect[lane_last[l]][l] + 1'b1;
      end
      for (int l = 0; l < BimLanes; l++) if (deep_lanes(n) [l]) lane_last[l] = n;
      tage_expect[n] = own;
      if (low_last >= 0) tage_expect[n][3:0] = tage_expect[low_last][3:0] + 1'b1;
      if (high_last >= 0) tage_expect[n][9:4] = tage_expect[high_last][9:4] + 1'b1;
      if (deep_columns(n) [0]) low_last = n;
      if (deep_columns(n) [1]) high_last = n;
      offer(case_entry(HomePc, n % 2, 1'b1, deep_lanes(n), HomeIndex, deep_columns(n)));
    end
    idle(4);
    check(btb_log.size() == Records && bim_log.size() == Records && tage_log.size() == Records,
          "twelve records on the same rows land");
    for (
        int n = 0;
        n < Records && n < btb_log.size() && n < bim_log.size() && n < tage_log.size();
        n++
    ) begin
      check(btb_log[n].entry[n%2].tag == btb_expect[n], $sformatf(
            "deep record %0d BTB tag %h, expected %h", n, btb_log[n].entry[n%2].tag, btb_expect[n]
            ));
      for (int l = 0; l < BimLanes; l++) begin
        if (deep_lanes(n) [l]) begin
          check(bim_log[n].data[l] == bim_expect[n][l], $sformatf(
                "deep record %0d bimodal lane %0d %h, expected %h",
                n,
                l,
                bim_log[n].data[l],
                bim_expect[n][l]
                ));
        end
      end
      check(tage_log[n].data[0].tag == tage_expect[n], $sformatf(
            "deep record %0d TAGE tag %h, expected %h", n, tage_log[n].data[0].tag, tage_expect[n]
            ));
    end
  endtask

  // Sweeps against the entry in the rule stage and the entry being accepted
  task automatic directed_sweep_stages();
    // All groups swept while the entry is in the rule stage
    case_start();
    offer(home_entry());
    case_cycle(1'b0, '0, 3'b111, 1'b0);
    idle(1);
    check(use_alt == 0, "sweep clears the use-alternate counter");
    offer(home_entry());
    idle(4);
    check(btb_log.size() == 1 && bim_log.size() == 1 && tage_log.size() == 1,
          "entry in the rule stage at a sweep writes nothing");
    expect_home(0, "after a sweep in the rule stage");
    check(btb_log.size() == 1, "one BTB write after a sweep in the rule stage");
    check(use_alt == 1, "only the entry after the sweep moves the counter");

    // BTB group swept in the rule stage, the other tables keep the record
    case_start();
    offer(home_entry());
    case_cycle(1'b0, '0, 3'b001, 1'b0);
    offer(home_entry());
    idle(4);
    check(btb_log.size() == 1 && bim_log.size() == 2 && tage_log.size() == 2,
          "BTB sweep in the rule stage drops the BTB write only");
    if (btb_log.size() == 1) begin
      check(btb_log[0].entry[0].tag == HomeTag,
            "BTB write after a sweep in the rule stage forwards nothing");
    end
    check(home_bim_lane() == BimLaneW'(4) && home_tage_tag() == chained_tage(1),
          "unswept tables still forward the record");

    // BTB group swept in the cycle of acceptance only
    case_start();
    case_cycle(1'b1, home_entry(), 3'b001, 1'b0);
    offer(home_entry());
    idle(4);
    check(btb_log.size() == 1 && bim_log.size() == 2 && tage_log.size() == 2,
          "BTB sweep at acceptance drops the BTB write only");
    if (btb_log.size() == 1) begin
      check(btb_log[0].entry[0].tag == HomeTag, "entry accepted in a BTB sweep forwards nothing");
    end

    // Sweep starts with one entry in the rule stage and another accepted
    case_start();
    offer(home_entry());
    case_cycle(1'b1, home_entry(), 3'b111, 1'b0);
    offer(home_entry());
    idle(4);
    check(btb_log.size() == 1 && bim_log.size() == 1 && tage_log.size() == 1,
          "entries in both stages at the first sweep cycle write nothing");
    expect_home(0, "after a sweep that met both stages");

    // Records from before a one-cycle sweep are not forwarded to the next entry
    case_start();
    offer(home_entry());
    idle(3);
    case_cycle(1'b0, '0, 3'b111, 1'b0);
    offer(home_entry());
    idle(4);
    check(btb_log.size() == 2, "both records land around the sweep");
    expect_home(0, "entry accepted right after a sweep");
  endtask

  // Reset alone while an entry is in the rule stage
  task automatic directed_reset_rule_stage();
    case_start();
    offer(home_entry());
    offer(home_entry());
    reset_dut(1);
    check(use_alt == 0, "reset clears the use-alternate counter");
    idle(4);
    check(btb_log.size() == 0 && bim_log.size() == 0 && tage_log.size() == 0,
          "reset drops the entries in both stages");
    offer(home_entry());
    idle(4);
    expect_home(0, "entry after a reset");
    check(btb_log.size() == 1, "one BTB write after a reset");
  endtask

  // A record in every cycle with every bank held by the prediction stages. Every write must
  // wait for the force and training must never stall.
  task automatic directed_pressure();
    int landed_before [Bound+1];
    int ready_low = 0;
    case_start();
    landed_before = latency_hist;
    for (int n = 0; n < 48; n++) begin
      case_cycle(1'b1, other_entry(n % 24), 3'b000, 1'b1);
      if (!train_ready) ready_low++;
    end
    repeat (Bound + 2) case_cycle(1'b0, '0, 3'b000, 1'b1);
    check(ready_low == 0, $sformatf("training stalled %0d times at full rate", ready_low));
    check(btb_log.size() == 48 && bim_log.size() == 48 && tage_log.size() == 48,
          "every record at full rate lands");
    for (int age = 0; age < Bound; age++) begin
      check(latency_hist[age] - landed_before[age] == ((age == DueAge) ? 2 * 48 : 0), $sformatf(
            "writes landed at age %0d under constant bank pressure", age));
    end
    check(latency_hist[Bound] - landed_before[Bound] == 48,
          "every TAGE write under pressure lands at the bound");
  endtask

  // VICTIM CASES
  // BTB-only records. Steps count cycles from the first handshake, so a record can be written
  // from step 2 and is forced at step 6. Each mask has a bit per step.
  typedef logic [Bound:0] steps_t;

  steps_t vic_rd_seen;
  steps_t vic_wr_seen;
  steps_t vic_offer_seen;
  steps_t vic_lost_seen;
  steps_t vic_stall_seen;
  bkw_l2_victim_t vic_log[$];

  function automatic bkw_ftq_entry_t victim_entry(int way, bit replace, vaddr_t pc = HomePc);
    bkw_ftq_entry_t entry = case_entry(pc, way, 1'b1, 4'b0000, HomeIndex, 4'b0000);
    entry.block.slot[1].rvc = replace;
    return entry;
  endfunction

  // Every way of the set holds a valid branch before the case starts
  function automatic btb_row_entries_t full_row(int seed);
    btb_row_entries_t row;
    for (int w = 0; w < Ways; w++) begin
      row[w].tag = BtbTagW'(seed * 37 + w);
      row[w].priv = priv_t'(w);
      row[w].asid_hash = asid_hash_t'(seed + w);
      row[w].off = off_t'(w * 5);
      row[w].br_type = br_type_e'(1 + w);
      row[w].rvc = 1'(w);
      row[w].target = BtbLongW'(32'hF_FFFF - seed * 7919 - w);
      if (w < 2) row[w].target[BtbLongW-1:12] = '0;
    end
    return row;
  endfunction

  // The first and second entries offered at the steps that offer_at gives. S0 holds a block on
  // the first entry's bank at the steps of press, reading that entry's own set at the steps of
  // own_set, and the L2 group is swept at the steps of closed.
  task automatic victim_run(bkw_ftq_entry_t first, bkw_ftq_entry_t second, steps_t offer_at,
                            steps_t press, steps_t own_set, steps_t closed);
    int offered = 0;
    case_start();
    btb_table.delete();
    btb_table[int'(btb_set(second.block.start_pc))] = full_row(2);
    btb_table[int'(btb_set(first.block.start_pc))] = full_row(1);
    vic_log.delete();
    vic_rd_seen = '0;
    vic_wr_seen = '0;
    vic_offer_seen = '0;
    vic_lost_seen = '0;
    vic_stall_seen = '0;
    s0_reads = 1'b1;
    for (int step = 0; step <= Bound; step++) begin
      @(negedge clk);
      train_valid = offer_at[step];
      train_entry = (offered == 0) ? first : second;
      if (offer_at[step]) offered++;
      be_redirect = 1'b0;
      sweep.active = '0;
      sweep.active[GRP_L2] = closed[step];
      s1_blk = '0;
      tage_bank = '0;
      s0_blk = press[step] ? pressing_blk(first) : '0;
      if (own_set[step]) begin
        s0_blk.valid = 1'b1;
        s0_blk.pc = first.block.start_pc;
      end
      #4;
      vic_rd_seen[step] = vic_rd.valid;
      vic_wr_seen[step] = btb_wr.valid;
      vic_offer_seen[step] = l2_vic.valid != '0;
      vic_lost_seen[step] = vic_lost != '0;
      vic_stall_seen[step] = stall_early;
      if (l2_vic.valid != '0) vic_log.push_back(l2_vic);
      model_step();
      cycle++;
    end
    idle(2);
  endtask

  function automatic void expect_steps(steps_t rd, steps_t wr, steps_t offered, steps_t lost,
                                       steps_t stall, string what);
    check(vic_rd_seen == rd, $sformatf("%s: reads at %b, expected %b", what, vic_rd_seen, rd));
    check(vic_wr_seen == wr, $sformatf("%s: writes at %b, expected %b", what, vic_wr_seen, wr));
    check(vic_offer_seen == offered, $sformatf(
          "%s: offers at %b, expected %b", what, vic_offer_seen, offered));
    check(vic_lost_seen == lost, $sformatf("%s: lost at %b, expected %b", what, vic_lost_seen, lost
          ));
    check(vic_stall_seen == stall, $sformatf(
          "%s: stalls at %b, expected %b", what, vic_stall_seen, stall));
  endfunction

  task automatic directed_victims();
    bkw_ftq_entry_t home2 = victim_entry(2, 1);
    bkw_ftq_entry_t away = victim_entry(1, 1, other_pc(1));
    btb_row_entries_t held = full_row(1);

    // Free banks: the rule stage reads, and the fill lands as early as without a victim and
    // takes it from the row read in the cycle before
    victim_run(victim_entry(1, 1), '0, 9'b0_0000_0001, '0, '0, '0);
    expect_steps(9'b0_0000_0010, 9'b0_0000_0100, 9'b0_0000_0100, '0, '0, "free banks");
    check(vic_log.size() == 1 && vic_log[0].valid == 4'b0010 &&
          vic_log[0].set == btb_set(HomePc) && vic_log[0].entry[1] == expect_victim(1, held[1]),
          "a victim of way 1 is offered with its set and short target field");

    // The bank is free once the rule stage has passed, so the fill lands before any read
    victim_run(home2, '0, 9'b0_0000_0001, 9'b0_0000_0110, '0, '0);
    expect_steps('0, 9'b0_0000_1000, '0, 9'b0_0000_1000, '0, "fill lands before a read");

    // Read at once, then the bank stays busy and the write is forced with its victim
    victim_run(victim_entry(3, 1), '0, 9'b0_0000_0001, 9'b1_1111_1100, '0, '0);
    expect_steps(9'b0_0000_0010, 9'b0_0100_0000, 9'b0_0100_0000, '0, 9'b0_0100_0000,
                 "forced after the read");
    check(vic_log.size() == 1 && vic_log[0].entry[3].long_form &&
          vic_log[0].entry[3] == expect_victim(3, held[3]),
          "a victim of way 3 is offered with the long flag");

    // No free cycle before the bound: the forced write loses its victim
    victim_run(home2, '0, 9'b0_0000_0001, 9'b1_1111_1110, '0, '0);
    expect_steps('0, 9'b0_0100_0000, '0, 9'b0_0100_0000, 9'b0_0100_0000,
                 "forced without a read");

    // S0 reads the set while the write waits, and S1's row gives the victim
    victim_run(home2, '0, 9'b0_0000_0001, 9'b1_1111_1110, 9'b0_0000_1000, '0);
    expect_steps('0, 9'b0_0100_0000, 9'b0_0100_0000, '0, 9'b0_0100_0000, "victim from S1's row");

    // S1's row arrives in the landing cycle and still counts
    victim_run(home2, '0, 9'b0_0000_0001, 9'b0_0000_0110, 9'b0_0000_0100, '0);
    expect_steps('0, 9'b0_0000_1000, 9'b0_0000_1000, '0, '0, "S1's row in the landing cycle");

    // A read made before the rule stage does not count
    victim_run(home2, '0, 9'b0_0000_0001, 9'b0_0000_0111, 9'b0_0000_0001, '0);
    expect_steps('0, 9'b0_0000_1000, '0, 9'b0_0000_1000, '0, "read before the rule stage");

    // L2 group closed: no read, no loss, the write goes at once
    victim_run(home2, '0, 9'b0_0000_0001, '0, '0, '1);
    expect_steps('0, 9'b0_0000_0100, '0, '0, '0, "L2 group closed");

    // L2 group closed after the read: the write goes on, with nothing offered or lost
    victim_run(home2, '0, 9'b0_0000_0001, '0, '0, 9'b1_1111_1100);
    expect_steps(9'b0_0000_0010, 9'b0_0000_0100, '0, '0, '0, "L2 group closed after the read");

    // A write without the replace flag reads nothing
    victim_run(victim_entry(2, 0), '0, 9'b0_0000_0001, '0, '0, '0);
    expect_steps('0, 9'b0_0000_0100, '0, '0, '0, "no replace flag");

    // Two records on one way: the second knows its victim from the first
    victim_run(home2, home2, 9'b0_0000_0011, '0, '0, '0);
    expect_steps(9'b0_0000_0010, 9'b0_0000_1100, 9'b0_0000_1100, '0, '0,
                 "two records on one way");
    check(vic_log.size() == 2 && vic_log[1].entry[2].tag == HomeTag,
          "the second victim is the first record's entry");

    // Two records on two ways with free banks: the first write takes the bank in the second
    // record's rule stage and the second lands in the next cycle, so no read can reach it
    victim_run(home2, victim_entry(3, 1), 9'b0_0000_0011, '0, '0, '0);
    expect_steps(9'b0_0000_0010, 9'b0_0000_1100, 9'b0_0000_0100, 9'b0_0000_1000, '0,
                 "lost when the write lands first");

    // Two records on two ways held by S0, which reads their set once both are formed. That row
    // gives both victims.
    victim_run(home2, victim_entry(3, 1), 9'b0_0000_0011, 9'b0_1111_1110, 9'b0_0000_1000, '0);
    expect_steps('0, 9'b0_1100_0000, 9'b0_1100_0000, '0, 9'b0_1100_0000,
                 "one row for two records");
    check(vic_log.size() == 2 && vic_log[0].valid == 4'b0100 && vic_log[1].valid == 4'b1000 &&
          vic_log[0].entry[2] == expect_victim(2, held[2]) &&
          vic_log[1].entry[3] == expect_victim(3, held[3]),
          "both victims come from the row S0 read");

    // A queued record behind a held write of the other bank reads on the side port. The L2
    // group is closed in its rule stage, so that read is made only once it is queued.
    victim_run(victim_entry(2, 0), away, 9'b0_0000_0011, 9'b1_1111_1110, '0, 9'b0_0000_0100);
    expect_steps(9'b0_0001_1000, 9'b0_1100_0000, 9'b0_1000_0000, '0, 9'b0_0100_0000,
                 "side read behind a held write");
    check(vic_log.size() == 1 && vic_log[0].set == btb_set(other_pc(1)) &&
          vic_log[0].entry[1] == expect_victim(1, full_row(2) [1]),
          "the victim read behind a held write");
    s0_reads = 1'b0;
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    train_valid = 1'b0;
    train_entry = '0;
    s0_blk = '0;
    s1_blk = '0;
    tage_bank = '0;
    sweep = '0;
    be_redirect = 1'b0;
    s1_ready = 1'b1;
    redirect_percent = 0;
    stuck_percent = 0;
    replace_percent = 0;
    side_row = '0;
    s1_row = '0;
    s0_reads = 1'b0;
    cycle = 0;
    sweep_left = 0;
    sweep_groups = '0;
    foreach (pool[i]) pool[i] = random_pc();
    model_reset();

    directed_bound();
    directed_restart();
    directed_back_to_back();
    directed_dropped_between();
    directed_tail();
    directed_deep();
    directed_sweep_stages();
    directed_reset_rule_stage();
    directed_pressure();
    directed_victims();

    reset_dut(2);
    for (int n = 0; n < RandomCycles; n++) begin
      if (n % 250 == 0) begin
        s0_mode = s0_mode_e'($urandom_range(0, 2));
        train_percent = $urandom_range(20, 100);
        write_percent = $urandom_range(10, 100);
        redirect_percent = $urandom_range(0, 3) * 10;
        stuck_percent = $urandom_range(0, 2) * 25;
        replace_percent = $urandom_range(0, 4) * 20;
        if (n % 4000 == 0) begin
          foreach (pool[i]) pool[i] = random_pc();
        end
        if (n != 0 && $urandom_range(0, 19) == 0) begin
          reset_dut($urandom_range(1, 3));
        end
      end
      run_cycle();
    end

    // Drain with idle banks, then every write must have landed
    s0_mode = S0_IDLE;
    train_percent = 0;
    for (int n = 0; n < 2 * Bound; n++) begin
      run_cycle();
    end
    check(oldest_btb() < 0 && oldest_bim() < 0 && !tage_left(), "writes left after the drain");

    // Reached cases
    check(pushes > 1000, $sformatf("%0d records formed", pushes));
    check(evictions > 100, $sformatf("%0d records evicted", evictions));
    check(forced_stalls > 100, $sformatf("%0d forced stalls", forced_stalls));
    check(forced_free > 10, $sformatf("%0d forced writes to a free bank", forced_free));
    check(restart_held > 100, $sformatf("%0d writes held back at a restart", restart_held));
    check(dead_forced > 100, $sformatf("%0d young writes forced in a redirect cycle", dead_forced));
    check(long_holds > 100, $sformatf("%0d hold cycles after the first", long_holds));
    check(restart_stalls > 10, $sformatf("%0d hold cycles stalled at the bound", restart_stalls));
    check(late_stalls > 100, $sformatf("%0d forced late stalls", late_stalls));
    check(late_deferred > 100, $sformatf("%0d TAGE writes held for S1", late_deferred));
    check(tage_writes > 1000, $sformatf("%0d TAGE writes", tage_writes));
    check(sweep_drops > 10, $sformatf("%0d writes dropped by sweeps", sweep_drops));
    check(fwd_hits > 100, $sformatf("%0d rule outputs built from forwarding", fwd_hits));
    check(prev_hits > 100, $sformatf("%0d forwarded from the record of the cycle before", prev_hits
          ));
    check(tail_hits > 10, $sformatf("%0d forwarded from the oldest record seen", tail_hits));
    check(beyond_hits > 10, $sformatf("%0d matches one record too old", beyond_hits));
    check(vic_reads > 1000, $sformatf("%0d victim reads", vic_reads));
    check(vic_offers > 500, $sformatf("%0d victims offered", vic_offers));
    check(vic_invalid > 10, $sformatf("%0d invalid victims not offered", vic_invalid));
    check(vic_lost_count > 10, $sformatf("%0d victims lost", vic_lost_count));
    check(vic_closed > 10, $sformatf("%0d replace writes with the L2 closed", vic_closed));
    check(vic_from_queue > 100, $sformatf("%0d victims known from older records", vic_from_queue));
    check(side_captures > 100, $sformatf("%0d victims captured on the side port", side_captures));
    check(s1_captures > 100, $sformatf("%0d victims captured from S1's row", s1_captures));
    check(landing_captures > 100, $sformatf("%0d captures in the landing cycle", landing_captures));
    check(shared_reads > 10, $sformatf("%0d rows giving victims to several records", shared_reads));
    check(rule_reads > 100, $sformatf("%0d victim reads in the rule stage", rule_reads));
    for (int age = RecordDelay; age <= Bound; age++) begin
      check(latency_hist[age] > 0, $sformatf("no write landed at age %0d", age));
    end
    $display(
        "records %0d, evictions %0d, forced stalls %0d early %0d late, sweep drops %0d, forwarded %0d",
        pushes, evictions, forced_stalls, late_stalls, sweep_drops, fwd_hits);
    $display("writes held back for a restarted block %0d, restarts stalled at the bound %0d",
             restart_held, restart_stalls);
    $display("young writes forced in a redirect cycle %0d, hold cycles after the first %0d",
             dead_forced, long_holds);
    $display("victim reads %0d, offered %0d, invalid %0d, lost %0d, with the L2 closed %0d",
             vic_reads, vic_offers, vic_invalid, vic_lost_count, vic_closed);
    $display("victims from older records %0d, side port %0d, S1 rows %0d, in the landing cycle %0d",
             vic_from_queue, side_captures, s1_captures, landing_captures);
    $display("rows giving victims to several records %0d", shared_reads);
    $display("forwarded from the cycle before %0d, from the oldest record %0d, one too old %0d",
             prev_hits, tail_hits, beyond_hits);

    if (failed != 0) begin
      $error("update engine mismatches");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // ROWS READ
  // The side port and S1 return the rows read in the last cycle. Invalid rows carry other data,
  // so a capture from them shows.
  always @(negedge clk) begin
    side_row = side_next;
    s1_row = s1_next;
    if (!side_row.valid) side_row.entry = ~table_row(side_row.set);
    if (!s1_row.valid) s1_row.entry = ~table_row(s1_row.set);
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
