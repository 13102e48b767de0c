// L2 BTB victims, region reads, records and sweeps against a cycle model of the L2.
module tb_l2btb;
  import bkw_pkg::BKW_CFG, bkw_pkg::SweepRowW, bkw_pkg::vaddr_t, bkw_pkg::off_t, bkw_pkg::priv_t,
      bkw_pkg::asid_hash_t, bkw_pkg::window_t, bkw_pkg::epoch_t, bkw_pkg::br_type_e,
      bkw_pkg::bkw_l2_entry_t, bkw_pkg::bkw_l2_victim_t, bkw_pkg::bkw_l2_wr_t,
      bkw_pkg::bkw_l2_trig_t, bkw_pkg::bkw_l2_rd_t, bkw_pkg::bkw_pf_rec_t, bkw_pkg::bkw_sweep_t,
      bkw_pkg::BR_NONE, bkw_pkg::BR_COND, bkw_pkg::BR_JUMP, bkw_pkg::BR_CALL, bkw_pkg::GRP_BTB,
      bkw_pkg::GRP_L2;
  import bkw_ref_rules_pkg::*;

  localparam int RandomCycles = 30000;
  localparam int WatchdogCycles = 200000;
  localparam int MaxReports = 20;
  localparam int NumSets = BKW_CFG.l2_sets;
  localparam int NumWays = BKW_CFG.l2_ways;
  localparam int NumLanes = BKW_CFG.l2_banks;
  localparam int VicDepth = BKW_CFG.l2_victim_entries;
  localparam int PendingGroups = BKW_CFG.l2_pending_groups;
  localparam int FilterEntries = BKW_CFG.pf_filter_entries;
  localparam int BankRows = NumSets / NumLanes;
  localparam int SweepCycles = 300;  // the group stays swept past the L2's 256 rows
  localparam int DrainCycles = 64;
  localparam int RmwCycles = 7;  // a read and a write of at most three cycles, and the compare

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  bkw_l2_trig_t trig;
  bkw_l2_victim_t victim;
  epoch_t epoch;
  logic hold;
  bkw_sweep_t sweep;
  logic pwr_off;
  bkw_pf_rec_t [NumLanes-1:0] rec;
  bkw_l2_wr_t wr;
  bkw_l2_rd_t rd;
  logic [1:0] filtered;
  logic vic_drop;
  logic busy;

  bkw_l2btb dut (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .trig_i    (trig),
      .victim_i  (victim),
      .epoch_i   (epoch),
      .hold_i    (hold),
      .sweep_i   (sweep),
      .pwr_off_i (pwr_off),
      .rec_o     (rec),
      .wr_o      (wr),
      .rd_o      (rd),
      .filtered_o(filtered),
      .vic_drop_o(vic_drop),
      .busy_o    (busy)
  );

  always #5 clk = ~clk;

  `include "bkw_unit_cycle_check.svh"

  // REFERENCE HELPERS
  typedef struct packed {
    window_t    first;
    priv_t      priv;
    asid_hash_t asid_hash;
  } key_t;

  function automatic int set_of(window_t w);
    vaddr_t pc = {w, 5'b0};
    return int'(pc[14:5] ^ pc[24:15]);
  endfunction

  function automatic logic [7:0] tag_of(window_t w);
    vaddr_t pc = {w, 5'b0};
    return pc[22:15] ^ pc[32:25] ^ {2'b00, pc[38:33]};
  endfunction

  // Target from a k-bit field of target[k:1] and the branch address, in full-width arithmetic
  function automatic vaddr_t rebuild(vaddr_t br_pc, logic [19:0] stored, int k);
    longint unsigned mask = (64'd1 << k) - 1;
    longint unsigned t = longint'(stored) & mask;
    longint unsigned low = (longint'(br_pc) >> 1) & mask;
    longint unsigned d = (t - low) & mask;
    longint signed   disp = longint'(d);
    if (d >= (64'd1 << (k - 1))) disp -= longint'(64'd1 << k);
    return vaddr_t'(longint'(br_pc) + 2 * disp);
  endfunction

  function automatic vaddr_t entry_target(window_t w, bkw_l2_entry_t e);
    return rebuild({w, e.off, 1'b0}, e.target, e.long_form ? 20 : 12);
  endfunction

  function automatic bit entry_hits(bkw_l2_entry_t e, window_t w, priv_t priv, asid_hash_t ah);
    return e.br_type != BR_NONE && e.tag == tag_of(w) && e.priv == priv && e.asid_hash == ah;
  endfunction

  // L2 MODEL
  bkw_l2_entry_t mem[NumSets][NumWays];
  bkw_l2_victim_t vic_queue[$];
  int vic_deadline[$];  // last cycle for each queued victim's write
  key_t filter[$];
  bkw_l2_rd_t pending[$];
  bit asid_second = 0;

  // group in its compare cycle
  bit cmp_valid = 0;
  bkw_l2_rd_t cmp_rd;
  bit cmp_no_chain;
  bkw_pf_rec_t [NumLanes-1:0] cmp_rec;
  window_t cmp_chain[$];
  window_t chain_reg[$];
  bkw_l2_rd_t chain_reg_src;

  // read-modify-write of the head victim
  typedef enum int {
    RMW_IDLE,
    RMW_COMPARE,
    RMW_WRITE
  } rmw_state_e;
  rmw_state_e rmw_state = RMW_IDLE;
  int rmw_refused = 0;

  // EVENT COUNTS
  int n_rd = 0;
  int n_collide = 0;
  int n_rec = 0;
  int n_rec_blocked = 0;
  int n_filtered = 0;
  int n_filtered_trig = 0;  // regions of a trigger, without chained ones
  int n_cancel = 0;
  int n_chain = 0;
  int n_chain_rd = 0;
  int n_nofit = 0;
  int n_wr = 0;
  int n_wr_match = 0;
  int n_wr_invalid = 0;
  int n_wr_replace = 0;
  int n_drop = 0;
  int n_closed_vic = 0;
  int n_trig_drop = 0;
  int n_wait = 0;
  int n_refused = 0;
  int n_at_bound = 0;

  function automatic int victim_way(bkw_l2_victim_t v, output int kind);
    for (int w = 0; w < NumWays; w++) begin
      bkw_l2_entry_t e = mem[v.set][w];
      if (e.br_type != BR_NONE && e.tag == v.entry.tag && e.priv == v.entry.priv &&
          e.asid_hash == v.entry.asid_hash && e.off == v.entry.off) begin
        kind = 0;
        return w;
      end
    end
    for (int w = 0; w < NumWays; w++) begin
      if (mem[v.set][w].br_type == BR_NONE) begin
        kind = 1;
        return w;
      end
    end
    kind = 2;
    return int'(v.entry.off[1:0] ^ v.entry.off[3:2]);
  endfunction

  // Records and chained regions of a group, from the L2 as it is in the read cycle
  function automatic void read_group(bkw_l2_rd_t g);
    cmp_chain.delete();
    cmp_rec = '0;
    for (int k = 0; k < NumLanes; k++) begin
      window_t w = g.first + window_t'(k);
      int set = set_of(w);
      if (!g.win_valid[k]) continue;
      for (int way = 0; way < NumWays; way++) begin
        bkw_l2_entry_t e = mem[set][way];
        if (!entry_hits(e, w, g.priv, g.asid_hash)) continue;
        cmp_rec[k].valid = 1'b1;
        cmp_rec[k].branch[way].valid = 1'b1;
        cmp_rec[k].branch[way].off = e.off;
        cmp_rec[k].branch[way].br_type = e.br_type;
        cmp_rec[k].branch[way].rvc = e.rvc;
        cmp_rec[k].branch[way].target = entry_target(w, e) >> 1;
        if ((e.br_type == BR_JUMP || e.br_type == BR_CALL) && cmp_chain.size() < 2) begin
          vaddr_t t = entry_target(w, e);
          cmp_chain.push_back(t[38:5]);
        end
      end
      if (cmp_rec[k].valid) begin
        cmp_rec[k].window = w;
        cmp_rec[k].priv = g.priv;
        cmp_rec[k].asid_hash = g.asid_hash;
        cmp_rec[k].epoch = g.epoch;
      end
    end
  endfunction

  // A region through the filter into the pending groups
  function automatic void open_region(window_t first, int groups, priv_t priv, asid_hash_t ah,
                                      epoch_t ep, bit chained, inout int skipped);
    key_t key = '{first: first, priv: priv, asid_hash: ah};
    foreach (filter[i]) begin
      if (filter[i] == key) begin
        skipped++;
        n_filtered++;
        if (!chained) n_filtered_trig++;
        return;
      end
    end
    if (pending.size() + groups > PendingGroups) begin
      n_nofit++;
      return;
    end
    filter.push_back(key);
    if (filter.size() > FilterEntries) void'(filter.pop_front());
    for (int g = 0; g < groups; g++) begin
      bkw_l2_rd_t grp = '0;
      grp.first = first + window_t'(g * NumLanes);
      grp.priv = priv;
      grp.asid_hash = ah;
      grp.epoch = ep;
      grp.chained = chained;
      pending.push_back(grp);
    end
    if (chained) n_chain++;
  endfunction

  // One cycle: check the outputs for the inputs driven now, then advance to the next edge
  function automatic void model_step();
    bit closed = sweep.active[GRP_L2] || sweep.off[GRP_L2];
    bit clear = hold || sweep.active[GRP_BTB] || closed;
    bkw_l2_rd_t exp_rd = '0;
    logic [NumLanes-1:0] bank_used = '0;
    bit install;
    bit take;
    bit exp_drop;
    int skipped = 0;
    window_t chains[$];
    bkw_l2_rd_t chain_src;
    bit chain_ok;
    bit work;
    int queued = vic_queue.size();
    bit region_wait = rmw_refused == 2;
    bit step_due;
    bit step_made;
    bit exp_wr;

    // records of the group read in the cycle before
    install = cmp_valid && cmp_rd.epoch == epoch && !hold && !closed;
    for (int k = 0; k < NumLanes; k++) begin
      bit exp_valid = install && cmp_rec[k].valid;
      check(rec[k].valid == exp_valid && (!exp_valid || rec[k] == cmp_rec[k]), $sformatf(
            "record lane %0d got %p exp %p", k, rec[k], exp_valid ? cmp_rec[k] : '0));
      if (exp_valid) n_rec++;
      if (cmp_valid && !install && cmp_rec[k].valid) n_rec_blocked++;
    end
    chains = cmp_chain;
    chain_src = cmp_rd;
    chain_ok = install && !cmp_rd.chained && !cmp_no_chain;

    // region read, with the L2 as it is before this cycle's writes
    if (!clear && pending.size() > 0 && region_wait) n_wait++;
    if (!clear && pending.size() > 0 && !region_wait) begin
      exp_rd = pending.pop_front();
      exp_rd.valid = 1'b1;
      for (int k = 0; k < NumLanes; k++) begin
        int bank = set_of(exp_rd.first + window_t'(k)) % NumLanes;
        if (!bank_used[bank]) begin
          bank_used[bank] = 1'b1;
          exp_rd.win_valid[k] = 1'b1;
        end
      end
      n_rd++;
      if (exp_rd.win_valid != '1) n_collide++;
      if (exp_rd.chained) n_chain_rd++;
    end
    check(rd.valid == exp_rd.valid && (!exp_rd.valid || rd == exp_rd), $sformatf(
          "region read got %p exp %p", rd, exp_rd));
    cmp_valid = exp_rd.valid;
    if (exp_rd.valid) begin
      cmp_rd = exp_rd;
      read_group(exp_rd);
    end

    // victim write and offer
    exp_drop = victim.valid && !closed && vic_queue.size() == VicDepth;
    check(vic_drop == exp_drop, $sformatf("victim drop got %0b exp %0b", vic_drop, exp_drop));
    if (exp_drop) n_drop++;
    if (victim.valid && closed) n_closed_vic++;
    step_due = !closed && vic_queue.size() > 0 &&
        ((rmw_state == RMW_IDLE) || (rmw_state == RMW_WRITE));
    step_made = step_due && !bank_used[vic_queue[0].set%NumLanes];
    exp_wr = step_made && rmw_state == RMW_WRITE;
    if (step_due && !step_made) n_refused++;
    check(wr.valid == exp_wr, $sformatf(
          "victim write got %0b exp %0b in state %s, queue holds %0d",
          wr.valid,
          exp_wr,
          rmw_state.name(),
          vic_queue.size()
          ));
    if (exp_wr) begin
      int kind;
      int way = victim_way(vic_queue[0], kind);
      bkw_l2_victim_t head = vic_queue.pop_front();
      int deadline = vic_deadline.pop_front();
      if (wr.valid) begin
        check(wr.set == head.set && wr.entry == head.entry && int'(wr.way) == way, $sformatf(
              "victim write %p, head %p way %0d", wr, head, way));
      end
      check(cycle <= deadline, $sformatf("victim written past its bound %0d", deadline));
      if (cycle == deadline) n_at_bound++;
      mem[head.set][way] = head.entry;
      n_wr++;
      if (kind == 0) n_wr_match++;
      else if (kind == 1) n_wr_invalid++;
      else n_wr_replace++;
    end
    if (!closed && vic_deadline.size() > 0 && vic_deadline[0] <= cycle) begin
      check(0, $sformatf("victim not written by its bound %0d", vic_deadline[0]));
      vic_deadline[0] = WatchdogCycles;
    end

    // refused steps in a row, and the next state
    if (closed) begin
      rmw_state = RMW_IDLE;
    end else if (rmw_state == RMW_IDLE) begin
      if (step_made) rmw_state = RMW_COMPARE;
    end else if (rmw_state == RMW_COMPARE) begin
      rmw_state = RMW_WRITE;
    end else if (step_made) begin
      rmw_state = RMW_IDLE;
    end
    rmw_refused = (step_due && !step_made) ? ((rmw_refused < 2) ? rmw_refused + 1 : 2) : 0;

    if (closed) begin
      vic_queue.delete();
      vic_deadline.delete();
    end else if (victim.valid && !exp_drop) begin
      vic_queue.push_back(victim);
      vic_deadline.push_back(
          queued == 0 ? cycle + RmwCycles : cycle + RmwCycles * (queued + 1) - 1);
    end

    // sweeps
    if (sweep.active[GRP_L2] && sweep.row < BankRows) begin
      for (int b = 0; b < NumLanes; b++) begin
        int set = int'(sweep.row) * NumLanes + b;
        for (int w = 0; w < NumWays; w++) begin
          if (!sweep.asid_only) mem[set][w] = '0;
          else if (asid_second && mem[set][w].br_type != BR_NONE &&
                   mem[set][w].asid_hash == sweep.asid_hash)
            mem[set][w] = '0;
        end
      end
    end
    asid_second = sweep.active[GRP_L2] && sweep.asid_only && !asid_second;
    if (pwr_off) begin
      foreach (mem[s, w]) mem[s][w] = '0;
    end

    // busy covers every pending step
    // A parked or swept L2 ignores triggers and victims
    work = ((trig.valid || victim.valid) && !group_closed(sweep, GRP_L2)) ||
        vic_queue.size() > 0 || pending.size() > 0 ||
        cmp_valid || chain_reg.size() > 0 || sweep.active[GRP_L2] ||
        (clear && filter.size() > 0);
    check(busy || !work, "busy_o low with work pending");

    // trigger and chained regions
    take = trig.valid && trig.epoch == epoch && !clear;
    cmp_no_chain = take;
    if (trig.valid && !take) n_trig_drop++;
    if (clear) begin
      pending.delete();
      filter.delete();
    end else if (take) begin
      if (pending.size() > 0) n_cancel++;
      pending.delete();
      open_region(trig.target[38:5], BKW_CFG.pf_target_windows / NumLanes, trig.priv,
                  trig.asid_hash, trig.epoch, 0, skipped);
      if (trig.call) begin
        open_region(trig.ret_addr[38:5], BKW_CFG.pf_return_windows / NumLanes, trig.priv,
                    trig.asid_hash, trig.epoch, 0, skipped);
      end
    end else begin
      foreach (chain_reg[c]) begin
        open_region(chain_reg[c], BKW_CFG.pf_chain_windows / NumLanes, chain_reg_src.priv,
                    chain_reg_src.asid_hash, chain_reg_src.epoch, 1, skipped);
      end
    end
    // chained regions open in the cycle after their compare
    chain_reg.delete();
    if (chain_ok && !clear && !take) begin
      chain_reg = chains;
      chain_reg_src = chain_src;
    end
    check(int'(filtered) == skipped, $sformatf("filtered got %0d exp %0d", filtered, skipped));
  endfunction

  // STIMULUS
  localparam int NumBases = 4;
  localparam int PoolWindows = 12;

  window_t base[NumBases];
  priv_t ctx_priv[2] = '{2'd0, 2'd3};
  asid_hash_t ctx_asid[2] = '{4'h3, 4'ha};

  function automatic window_t pool_window();
    return base[$urandom_range(0, NumBases-1)] + window_t'($urandom_range(0, PoolWindows - 1));
  endfunction

  // Next cycle's inputs are set before tick and return to idle after it
  task automatic tick();
    #1;
    model_step();
    @(negedge clk);
    trig   = '0;
    victim = '0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  function automatic bkw_l2_entry_t make_entry(window_t w, int ctx, off_t off, br_type_e t,
                                               vaddr_t target, bit long_form, bit rvc);
    bkw_l2_entry_t e = '0;
    e.tag = tag_of(w);
    e.priv = ctx_priv[ctx];
    e.asid_hash = ctx_asid[ctx];
    e.off = off;
    e.br_type = t;
    e.rvc = rvc;
    e.long_form = long_form;
    e.target = long_form ? target[20:1] : {8'b0, target[12:1]};
    return e;
  endfunction

  function automatic void offer(window_t w, bkw_l2_entry_t e);
    victim.valid = 1'b1;
    victim.set   = 10'(set_of(w));
    victim.entry = e;
  endfunction

  // A random branch in window w, chaining into the pool when it is a jump or call
  function automatic bkw_l2_entry_t random_entry(window_t w, int ctx);
    br_type_e t = br_type_e'($urandom_range(1, 6));
    bit long_form = $urandom_range(0, 1);
    off_t off = 4'($urandom());
    vaddr_t br_pc = {w, off, 1'b0};
    vaddr_t target;
    if (long_form) target = {pool_window(), 4'($urandom()), 1'b0};
    else target = br_pc + vaddr_t'(($urandom_range(0, 2000) - 1000) * 2);
    return make_entry(w, ctx, off, t, target, long_form, $urandom_range(0, 1));
  endfunction

  function automatic void fire(vaddr_t target, bit call, vaddr_t ret_addr, int ctx);
    trig = '0;
    trig.valid = 1'b1;
    trig.epoch = epoch;
    trig.priv = ctx_priv[ctx];
    trig.asid_hash = ctx_asid[ctx];
    trig.target = target;
    trig.call = call;
    trig.ret_addr = ret_addr;
  endfunction

  task automatic l2_sweep(bit asid_only, asid_hash_t ah);
    int cycles = asid_only ? 2 * SweepCycles : SweepCycles;
    sweep.active[GRP_L2] = 1'b1;
    sweep.asid_only = asid_only;
    sweep.asid_hash = ah;
    for (int c = 0; c < cycles; c++) begin
      sweep.row = SweepRowW'(asid_only ? c / 2 : c);
      tick();
    end
    sweep = '0;
  endtask

  task automatic drain();
    idle(DrainCycles);
    check(vic_queue.size() == 0 && pending.size() == 0, $sformatf(
          "drained with %0d victims and %0d groups left", vic_queue.size(), pending.size()));
  endtask

  // DIRECTED: VICTIMS
  task automatic directed_victims();
    window_t w = base[0] + 3;
    int before_replace = n_wr_replace;
    int before_match = n_wr_match;
    int before_drop = n_drop;
    // five branches of one set, then the first again with a new target
    for (int i = 0; i < 5; i++) begin
      offer(w, make_entry(w, 0, off_t'(i * 3), BR_COND, {w, 5'b0}, 1'b0, 1'b0));
      tick();
    end
    drain();
    offer(w, make_entry(w, 0, off_t'(3), BR_JUMP, {base[1], 5'b0}, 1'b1, 1'b0));
    tick();
    drain();
    check(n_wr_replace == before_replace + 1, "fifth victim of a set replaces by offset");
    check(n_wr_match == before_match + 1, "a victim of a held branch takes its way");
    // back to back with region reads keeping banks busy
    fire({base[2], 5'b0}, 1'b1, {base[3], 5'b0}, 0);
    for (int i = 0; i < 3 * VicDepth; i++) begin
      window_t v = pool_window();
      if (i == 1) fire({base[1], 5'b0}, 1'b0, '0, 1);
      offer(v, random_entry(v, i % 2));
      tick();
    end
    drain();
    check(n_drop > before_drop, "victims offered at a full queue are dropped");
  endtask

  // DIRECTED: VICTIM BOUND
  // A trigger every cycle keeps a region read on all four banks in every cycle but the waits.
  // Sixteen target regions in turn keep the filter from skipping any.
  task automatic directed_victim_bound();
    int before_bound = n_at_bound;
    int before_wait = n_wait;
    int before_wr = n_wr;
    int before_drop = n_drop;
    for (int c = 0; c < 120; c++) begin
      fire({base[2] + window_t'(16 * (c % 16)), 5'b0}, 1'b0, '0, 0);
      if (c == 2 || (c >= 20 && c < 20 + 3 * VicDepth)) begin
        window_t v = pool_window();
        offer(v, random_entry(v, c % 2));
      end
      tick();
    end
    drain();
    check(n_wr - before_wr == 1 + 3 * VicDepth - (n_drop - before_drop), $sformatf(
          "%0d victims written under constant region reads, %0d dropped",
          n_wr - before_wr,
          n_drop - before_drop
          ));
    check(n_at_bound >= before_bound + 2, "victims written exactly at their bound");
    check(n_wait > before_wait, "region reads wait for refused victims");
    // the hold empties the filter for the next case
    hold = 1'b1;
    tick();
    hold = 1'b0;
  endtask

  // DIRECTED: REGIONS
  task automatic fill_pool(int count);
    for (int i = 0; i < count; i++) begin
      window_t v = pool_window();
      offer(v, random_entry(v, $urandom_range(0, 1)));
      tick();
      if (i % 4 == 3) idle(3);
    end
    drain();
  endtask

  task automatic directed_regions();
    int before_rec = n_rec;
    int before_filtered = n_filtered_trig;
    int before_collide = n_collide;
    int before_cancel = n_cancel;
    int before_chain = n_chain_rd;
    window_t wrap_first;
    fill_pool(120);

    // target and return regions with hits
    fire({base[0], 5'b0}, 1'b1, {base[1] + 2, 5'h6}, 0);
    tick();
    drain();
    check(n_rec > before_rec, "region reads install records");
    // the same trigger again is filtered whole
    // a chained region may meet the filter as well, so only a trigger's regions are counted
    before_filtered = n_filtered_trig;
    fire({base[0], 5'b0}, 1'b1, {base[1] + 2, 5'h6}, 0);
    tick();
    drain();
    check(n_filtered_trig == before_filtered + 2, "a repeated trigger is filtered");
    // return region equal to the target region
    fire({base[2] + 5, 5'b0}, 1'b1, {base[2] + 5, 5'h10}, 1);
    tick();
    drain();
    check(n_filtered_trig == before_filtered + 3, "a return region equal to the target is skipped");

    // a group across a multiple of 1,024 windows
    // lanes 2 and 3 fall on the banks of lanes 1 and 0 when window bits 11:10 go from 1 to 2
    wrap_first = {base[3][33:12], 2'b10, 10'd0} - window_t'(2);
    fire({wrap_first, 5'b0}, 1'b0, '0, 0);
    tick();
    drain();
    check(n_collide > before_collide, "a group across 1,024 windows skips a colliding lane");

    // a newer trigger cancels the second group of the older one
    fire({base[1] + 7, 5'b0}, 1'b0, '0, 1);
    tick();
    fire({base[3] + 1, 5'b0}, 1'b1, {base[0] + 9, 5'b0}, 1);
    tick();
    drain();
    check(n_cancel > before_cancel, "a newer trigger cancels pending groups");
    check(n_chain_rd > before_chain, "chained regions are read");
  endtask

  // DIRECTED: EPOCH AND HOLD AROUND A READ
  task automatic directed_epoch_hold();
    int before_blocked = n_rec_blocked;
    for (int kind = 0; kind < 2; kind++) begin
      for (int at = -1; at <= 3; at++) begin
        // the filter forgets the region during the hold, so each round reads it again
        fire({base[0] + 1, 5'b0}, 1'b1, {base[1] + 1, 5'b0}, 0);
        for (int c = -1; c <= 4; c++) begin
          if (c == at) begin
            if (kind == 0) hold = 1'b1;
            else epoch = epoch + 1'b1;
          end
          tick();
          hold = 1'b0;
        end
        drain();
        hold = 1'b1;
        tick();
        hold = 1'b0;
      end
    end
    // a trigger of an older epoch is dropped
    fire({base[2], 5'b0}, 1'b0, '0, 1);
    trig.epoch = epoch - 1'b1;
    tick();
    drain();
    check(n_rec_blocked > before_blocked, "stale or held reads install nothing");
  endtask

  // DIRECTED: SWEEPS AND PARKING
  task automatic directed_sweeps();
    int before_rec;
    fill_pool(80);
    l2_sweep(1'b1, ctx_asid[0]);
    hold = 1'b1;
    tick();
    hold = 1'b0;
    before_rec = n_rec;
    for (int b = 0; b < NumBases; b++) begin
      fire({base[b], 5'b0}, 1'b0, '0, 1);
      tick();
      drain();
    end
    check(n_rec > before_rec, "entries of other ASID hashes survive the ASID sweep");
    fill_pool(40);
    // a sweep in the middle of victim traffic and region reads
    fire({base[0], 5'b0}, 1'b1, {base[3], 5'b0}, 0);
    for (int i = 0; i < 4; i++) begin
      window_t v = pool_window();
      offer(v, random_entry(v, 0));
      tick();
    end
    l2_sweep(1'b0, '0);
    before_rec = n_rec;
    for (int b = 0; b < NumBases; b++) begin
      fire({base[b], 5'b0}, 1'b0, '0, b % 2);
      tick();
      drain();
    end
    check(n_rec == before_rec, "a full sweep leaves no entry");
  endtask

  task automatic directed_parking();
    int before_closed = n_closed_vic;
    int before_rec;
    fill_pool(40);
    sweep.off[GRP_L2] = 1'b1;
    for (int c = 0; c < 40; c++) begin
      pwr_off = c >= 3;
      if (c % 5 == 0) begin
        window_t v = pool_window();
        offer(v, random_entry(v, 0));
      end
      if (c == 7) fire({base[0], 5'b0}, 1'b1, {base[1], 5'b0}, 0);
      tick();
    end
    pwr_off = 1'b0;
    sweep.off[GRP_L2] = 1'b0;
    l2_sweep(1'b0, '0);
    check(n_closed_vic > before_closed, "victims offered while parked are discarded");
    before_rec = n_rec;
    fire({base[0], 5'b0}, 1'b1, {base[1], 5'b0}, 0);
    tick();
    drain();
    check(n_rec == before_rec, "the wake sweep leaves an empty L2");
  endtask

  // RANDOM
  task automatic random_traffic();
    for (int c = 0; c < RandomCycles; c++) begin
      int r = $urandom_range(0, 999);
      if ($urandom_range(0, 2) == 0) begin
        window_t v = pool_window();
        offer(v, random_entry(v, $urandom_range(0, 1)));
      end
      if ($urandom_range(0, 24) == 0) begin
        fire({pool_window(), 4'($urandom()), 1'b0}, $urandom_range(0, 1), {
             pool_window(), 4'($urandom()), 1'b0}, $urandom_range(0, 1));
        if ($urandom_range(0, 15) == 0) trig.epoch = epoch + 1'b1;
      end
      hold = r < 8;
      if (r >= 8 && r < 10) epoch = epoch + 1'b1;
      sweep.active[GRP_BTB] = (r >= 10 && r < 13);
      if (r == 13) begin
        sweep = '0;
        l2_sweep($urandom_range(0, 1), ctx_asid[$urandom_range(0, 1)]);
      end
      tick();
      hold  = 1'b0;
      sweep = '0;
    end
    drain();
  endtask

  // MAIN
  initial begin
    trig = '0;
    victim = '0;
    epoch = '0;
    hold = 1'b0;
    sweep = '0;
    pwr_off = 1'b0;
    foreach (mem[s, w]) mem[s][w] = '0;
    for (int b = 0; b < NumBases; b++) begin
      base[b] = window_t'({$urandom(), $urandom()}) & ~window_t'(15);
    end
    // two bases within reach of a long target field of each other
    base[1] = base[0] + window_t'(4096);
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    l2_sweep(1'b0, '0);
    directed_victims();
    directed_victim_bound();
    directed_regions();
    directed_epoch_hold();
    directed_sweeps();
    directed_parking();
    random_traffic();

    $display("reads %0d (collisions %0d, chained %0d), records %0d (blocked %0d)", n_rd, n_collide,
             n_chain_rd, n_rec, n_rec_blocked);
    $display(
        "filtered %0d, cancels %0d, chains %0d, regions without room %0d, triggers dropped %0d",
        n_filtered, n_cancel, n_chain, n_nofit, n_trig_drop);
    $display("victim writes %0d (match %0d, invalid %0d, replace %0d), drops %0d, parked %0d",
             n_wr, n_wr_match, n_wr_invalid, n_wr_replace, n_drop, n_closed_vic);
    $display("victim steps refused %0d, region waits %0d, writes at their bound %0d", n_refused,
             n_wait, n_at_bound);
    check(n_drop > 0 && n_trig_drop > 0 && n_wr_invalid > 100 && n_wr_replace > 100,
          "random traffic reached full victim queues, dropped triggers and full sets");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_l2btb failed");
    end
    $finish;
  end

endmodule
