// L2 BTB window, reads, victim queue and sweeps against a cycle model of the L2.
module tb_l2btb;
  import bkw_pkg::BKW_CFG, bkw_pkg::SweepRowW, bkw_pkg::vaddr_t, bkw_pkg::off_t, bkw_pkg::priv_t,
      bkw_pkg::asid_hash_t, bkw_pkg::window_t, bkw_pkg::br_type_e, bkw_pkg::bkw_l2_entry_t,
      bkw_pkg::bkw_l2_victim_t, bkw_pkg::bkw_l2_wr_t, bkw_pkg::bkw_l2_rd_t,
      bkw_pkg::bkw_l2_resp_t, bkw_pkg::bkw_rd_req_t, bkw_pkg::bkw_sweep_t, bkw_pkg::BR_NONE,
      bkw_pkg::BR_COND, bkw_pkg::BR_JUMP, bkw_pkg::GRP_L2;

  localparam int RandomCycles = 40000;
  localparam int WatchdogCycles = 200000;
  localparam int MaxReports = 20;
  localparam int NumSets = BKW_CFG.l2_sets;
  localparam int NumWays = BKW_CFG.l2_ways;
  localparam int NumBanks = BKW_CFG.l2_banks;
  localparam int NumVictims = BKW_CFG.btb_ways;
  localparam int VicDepth = BKW_CFG.l2_victim_entries;
  localparam int Window = BKW_CFG.l2_window;
  localparam int RefusedLimit = BKW_CFG.l2_refused;
  localparam int BankRows = NumSets / NumBanks;
  localparam int SweepCycles = 300;  // the group stays swept past the L2's 256 rows
  localparam int DrainCycles = 80;
  localparam int RmwCycles = 7;  // a read and a write of at most three cycles, and the compare

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  bkw_rd_req_t rd_req;
  logic s0_fire;
  logic trig;
  logic load;
  logic hold;
  bkw_sweep_t sweep;
  logic pwr_off;
  bkw_l2_victim_t victim;
  bkw_l2_resp_t resp;
  bkw_l2_rd_t rd;
  bkw_l2_wr_t wr;
  logic [NumVictims-1:0] vic_drop;
  logic busy;

  bkw_l2btb dut (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .rd_i      (rd_req),
      .s0_fire_i (s0_fire),
      .trig_i    (trig),
      .load_i    (load),
      .hold_i    (hold),
      .sweep_i   (sweep),
      .pwr_off_i (pwr_off),
      .victim_i  (victim),
      .resp_o    (resp),
      .rd_o      (rd),
      .wr_o      (wr),
      .vic_drop_o(vic_drop),
      .busy_o    (busy)
  );

  always #5 clk = ~clk;

  `include "bkw_unit_cycle_check.svh"

  // REFERENCE HELPERS
  typedef struct {
    int            set;  // main-BTB set
    bkw_l2_entry_t entry;
  } queued_t;

  function automatic int set_of(window_t w);
    vaddr_t pc = {w, 5'b0};
    return int'(pc[14:5] ^ pc[24:15]);
  endfunction

  function automatic logic [7:0] tag_of(window_t w);
    vaddr_t pc = {w, 5'b0};
    return pc[22:15] ^ pc[32:25] ^ {2'b00, pc[38:33]};
  endfunction

  function automatic int l2_set_of(int set, logic [7:0] tag);
    return (set ^ (int'(tag) << 2) ^ (int'(tag[1:0]) << 8) ^ int'(tag[7:2])) % NumSets;
  endfunction

  function automatic bit same_branch(bkw_l2_entry_t a, bkw_l2_entry_t b);
    return a.br_type != BR_NONE && a.tag == b.tag && a.priv == b.priv &&
        a.asid_hash == b.asid_hash && a.off == b.off;
  endfunction

  // L2 MODEL
  bkw_l2_entry_t mem[NumSets][NumWays];
  int count = 0;
  queued_t vic_queue[$];
  int vic_deadline[$];  // last cycle for each queued victim's write
  typedef enum int {
    RMW_IDLE,
    RMW_COMPARE,
    RMW_WRITE
  } rmw_state_e;
  rmw_state_e rmw_state = RMW_IDLE;
  int refused = 0;
  bit resp_valid = 0;
  bkw_l2_entry_t resp_entry[NumWays];
  bit asid_second = 0;

  // EVENT COUNTS
  int n_rd = 0;
  int n_rd_closed = 0;  // early reads outside the window, held or closed
  int n_resp = 0;
  int n_yield = 0;
  int n_refused = 0;
  int n_forced = 0;
  int n_wr = 0;
  int n_wr_match = 0;
  int n_wr_invalid = 0;
  int n_wr_replace = 0;
  int n_taken = 0;
  int n_multi = 0;  // cycles that took several victims
  int n_drop = 0;
  int n_drop_partial = 0;  // cycles that took some victims and dropped others
  int n_closed_vic = 0;
  int n_at_bound = 0;
  int n_load = 0;

  function automatic int victim_way(queued_t v, output int kind);
    int set = l2_set_of(v.set, v.entry.tag);
    for (int w = 0; w < NumWays; w++) begin
      if (same_branch(mem[set][w], v.entry)) begin
        kind = 0;
        return w;
      end
    end
    for (int w = 0; w < NumWays; w++) begin
      if (mem[set][w].br_type == BR_NONE) begin
        kind = 1;
        return w;
      end
    end
    kind = 2;
    return int'(v.entry.off[1:0] ^ v.entry.off[3:2]);
  endfunction

  // One cycle: check the outputs for the inputs driven now, then advance to the next edge
  function automatic void model_step();
    bit closed = sweep.active[GRP_L2] || sweep.off[GRP_L2];
    bit open = count != 0 || trig;
    int read_set = l2_set_of(set_of(rd_req.pc[38:5]), tag_of(rd_req.pc[38:5]));
    int head_bank = -1;
    bit wanted;
    bit yield;
    bit made;
    bit step_due;
    bit step_refused;
    bit step_made;
    bit exp_wr = 0;
    int queued = vic_queue.size();
    int room = VicDepth - vic_queue.size();
    int taken = 0;
    int dropped = 0;
    logic [NumVictims-1:0] exp_drop = '0;
    bit work;

    if (vic_queue.size() > 0) head_bank = l2_set_of(vic_queue[0].set, vic_queue[0].entry.tag) %
        NumBanks;

    // busy covers every pending step and the response register
    work = ((trig || load || victim.valid != '0) && !closed) || count != 0 || resp_valid ||
        vic_queue.size() > 0 || sweep.active[GRP_L2] || asid_second;
    check(busy == work, $sformatf("busy_o got %0b exp %0b", busy, work));

    // response of the last read
    check(resp.valid == resp_valid, $sformatf("response valid got %0b exp %0b", resp.valid,
                                              resp_valid));
    if (resp_valid) begin
      n_resp++;
      for (int w = 0; w < NumWays; w++) begin
        check(resp.entry[w] === resp_entry[w], $sformatf(
              "response way %0d got %p exp %p", w, resp.entry[w], resp_entry[w]));
      end
    end

    // S0 read
    wanted = rd_req.valid && open && !closed && !hold;
    yield = wanted && refused == RefusedLimit && head_bank == read_set % NumBanks;
    made = wanted && !yield;
    check(rd.valid == made && rd.yield == yield, $sformatf(
          "read got valid %0b yield %0b exp %0b %0b", rd.valid, rd.yield, made, yield));
    if ((made || yield) && rd.set != 10'(read_set)) begin
      check(0, $sformatf("read set got %0d exp %0d", rd.set, read_set));
    end
    if (made) n_rd++;
    if (yield) n_yield++;
    if (rd_req.valid && !wanted) n_rd_closed++;

    // victim step
    step_due = (rmw_state == RMW_IDLE && vic_queue.size() > 0) || rmw_state == RMW_WRITE;
    step_refused = step_due && made && head_bank == read_set % NumBanks;
    step_made = step_due && !closed && !step_refused;
    if (step_refused) n_refused++;
    if (step_made && refused == RefusedLimit) n_forced++;
    if (refused == RefusedLimit) begin
      check(step_made || closed, "a step refused twice is made in the third cycle");
    end
    exp_wr = step_made && rmw_state == RMW_WRITE;
    check(wr.valid == exp_wr, $sformatf("victim write got %0b exp %0b in state %s, queue holds %0d",
                                        wr.valid, exp_wr, rmw_state.name(), vic_queue.size()));
    if (exp_wr) begin
      int kind;
      int way = victim_way(vic_queue[0], kind);
      queued_t head = vic_queue.pop_front();
      int deadline = vic_deadline.pop_front();
      int set = l2_set_of(head.set, head.entry.tag);
      if (wr.valid) begin
        check(int'(wr.set) == set && wr.entry == head.entry && int'(wr.way) == way, $sformatf(
              "victim write %p, exp set %0d way %0d entry %p", wr, set, way, head.entry));
      end
      check(cycle <= deadline, $sformatf("victim written past its bound %0d", deadline));
      if (cycle == deadline) n_at_bound++;
      mem[set][way] = head.entry;
      n_wr++;
      if (kind == 0) n_wr_match++;
      else if (kind == 1) n_wr_invalid++;
      else n_wr_replace++;
    end
    if (!closed && vic_deadline.size() > 0 && vic_deadline[0] < cycle) begin
      check(0, $sformatf("victim not written by its bound %0d", vic_deadline[0]));
      vic_deadline[0] = WatchdogCycles;
    end

    // victim intake, in way order
    for (int w = 0; w < NumVictims; w++) begin
      if (!victim.valid[w]) continue;
      if (closed) begin
        n_closed_vic++;
      end else if (taken < room) begin
        int ahead = queued + taken;
        queued_t v;
        v.set = int'(victim.set);
        v.entry = victim.entry[w];
        vic_queue.push_back(v);
        vic_deadline.push_back(queued == 0 ? cycle + RmwCycles * (ahead + 1) :
                               cycle + RmwCycles * ahead + RmwCycles - 1);
        taken++;
      end else begin
        exp_drop[w] = 1'b1;
        dropped++;
      end
    end
    check(vic_drop == exp_drop, $sformatf("victim drop got %b exp %b", vic_drop, exp_drop));
    n_taken += taken;
    n_drop += dropped;
    if (taken > 1) n_multi++;
    if (taken > 0 && dropped > 0) n_drop_partial++;

    // registers at the edge
    if (rd_req.valid || closed) begin
      resp_valid = made;
      if (made) begin
        for (int w = 0; w < NumWays; w++) resp_entry[w] = mem[read_set][w];
      end
    end
    if (hold || closed) count = 0;
    else if (trig || load) count = Window;
    else if (s0_fire && count != 0) count--;
    if (load) n_load++;

    if (closed) begin
      rmw_state = RMW_IDLE;
    end else if (rmw_state == RMW_IDLE) begin
      if (step_made) rmw_state = RMW_COMPARE;
    end else if (rmw_state == RMW_COMPARE) begin
      rmw_state = RMW_WRITE;
    end else if (step_made) begin
      rmw_state = RMW_IDLE;
    end
    refused = step_refused ? refused + 1 : 0;
    if (closed) begin
      vic_queue.delete();
      vic_deadline.delete();
    end

    // sweeps
    if (sweep.active[GRP_L2] && sweep.row < BankRows) begin
      for (int b = 0; b < NumBanks; b++) begin
        int set = int'(sweep.row) * NumBanks + b;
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
  endfunction

  // STIMULUS
  localparam int NumBases = 4;
  localparam int PoolWindows = 24;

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
    rd_req  = '0;
    s0_fire = 1'b0;
    trig    = 1'b0;
    load    = 1'b0;
    victim  = '0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  function automatic void fire(window_t w, int ctx);
    rd_req.valid = 1'b1;
    rd_req.pc = {w, 4'($urandom()), 1'b0};
    rd_req.priv = ctx_priv[ctx];
    rd_req.asid_hash = ctx_asid[ctx];
    s0_fire = 1'b1;
  endfunction

  function automatic bkw_l2_entry_t make_entry(window_t w, int ctx, off_t off, br_type_e t);
    bkw_l2_entry_t e = '0;
    e.tag = tag_of(w);
    e.priv = ctx_priv[ctx];
    e.asid_hash = ctx_asid[ctx];
    e.off = off;
    e.br_type = t;
    e.rvc = $urandom_range(0, 1);
    e.long_form = $urandom_range(0, 1);
    e.target = e.long_form ? 20'($urandom()) : {8'b0, 12'($urandom())};
    return e;
  endfunction

  function automatic bkw_l2_entry_t random_entry(window_t w, int ctx);
    return make_entry(w, ctx, 4'($urandom()), br_type_e'($urandom_range(1, 6)));
  endfunction

  // Victims of one row write share the main set, and each carries the tag of its old window.
  // Windows base + 1,024 k share the main set of base.
  function automatic window_t same_set_window(window_t w);
    return w + window_t'(1024 * $urandom_range(0, 3));
  endfunction

  function automatic void offer_way(int way, window_t w, bkw_l2_entry_t e);
    victim.valid[way] = 1'b1;
    victim.set = 10'(set_of(w));
    victim.entry[way] = e;
  endfunction

  function automatic void offer_row(window_t w, logic [NumVictims-1:0] mask);
    for (int way = 0; way < NumVictims; way++) begin
      if (mask[way]) begin
        window_t v = same_set_window(w);
        offer_way(way, w, random_entry(v, $urandom_range(0, 1)));
      end
    end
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
    check(vic_queue.size() == 0, $sformatf("drained with %0d victims left", vic_queue.size()));
  endtask

  task automatic fill_pool(int rows);
    for (int i = 0; i < rows; i++) begin
      offer_row(pool_window(), NumVictims'($urandom_range(1, 15)));
      tick();
      idle(4 * 7);
    end
    drain();
  endtask

  // DIRECTED: ACTIVITY WINDOW
  task automatic directed_window();
    int reads_at_start;
    window_t w = base[0];

    // closed without a trigger
    reads_at_start = n_rd;
    for (int i = 0; i < 5; i++) begin
      fire(w + window_t'(i), 0);
      tick();
    end
    check(n_rd == reads_at_start, "no read while the window is closed");

    // a trigger reads its own block and opens the window for 64 more fired blocks
    reads_at_start = n_rd;
    trig = 1'b1;
    fire(w, 0);
    tick();
    for (int i = 0; i < 2 * Window; i++) begin
      if (i % 3 != 2) fire(w + window_t'(i), 0);
      tick();
    end
    check(n_rd == reads_at_start + Window + 1, $sformatf(
          "%0d reads after a trigger", n_rd - reads_at_start));

    // a slot load restarts the count, an early read without a fired block counts nothing
    reads_at_start = n_rd;
    load = 1'b1;
    tick();
    for (int i = 0; i < Window + 10; i++) begin
      fire(w, 0);
      if (i < 5) s0_fire = 1'b0;
      tick();
    end
    check(n_rd == reads_at_start + Window + 5, $sformatf(
          "%0d reads after a slot load", n_rd - reads_at_start));

    // hold and a sweep of the L2 close the window at once
    trig = 1'b1;
    tick();
    fire(w, 0);
    hold = 1'b1;
    tick();
    hold = 1'b0;
    reads_at_start = n_rd;
    fire(w, 0);
    tick();
    check(n_rd == reads_at_start && count == 0, "a hold clears the count and blocks the read");
    trig = 1'b1;
    hold = 1'b1;
    fire(w, 0);
    tick();
    hold = 1'b0;
    check(n_rd == reads_at_start && count == 0, "a trigger under hold opens nothing");
    load = 1'b1;
    tick();
    sweep.active[GRP_L2] = 1'b1;
    sweep.row = SweepRowW'(BankRows);  // past the L2 rows, so the table is kept
    fire(w, 0);
    tick();
    sweep = '0;
    fire(w, 0);
    tick();
    check(n_rd == reads_at_start && count == 0, "a closed group clears the count");
  endtask

  // DIRECTED: VICTIM WRITES
  task automatic directed_victims();
    window_t w = base[1] + 3;
    int before_replace = n_wr_replace;
    int before_match = n_wr_match;
    int before_invalid = n_wr_invalid;
    int before_drop = n_drop;
    int before_multi = n_multi;
    bkw_l2_entry_t e[5];

    // five branches of one L2 set over two cycles, then the second again with a new target
    for (int i = 0; i < 5; i++) e[i] = make_entry(w, 0, off_t'(i * 3), BR_COND);
    for (int i = 0; i < NumVictims; i++) offer_way(i, w, e[i]);
    tick();
    offer_way(2, w, e[4]);
    tick();
    drain();
    check(n_wr_invalid >= before_invalid + 4, "victims fill the invalid ways first");
    check(n_wr_replace == before_replace + 1, "the fifth victim of a set replaces by offset");
    e[1].br_type = BR_JUMP;
    offer_way(3, w, e[1]);
    tick();
    drain();
    check(n_wr_match == before_match + 1, "a victim of a held branch takes its way");
    check(n_multi > before_multi, "several victims are taken in one cycle");

    // three full rows in a row fill the queue, and the last row is dropped
    for (int i = 0; i < 3; i++) begin
      offer_row(pool_window(), '1);
      tick();
    end
    drain();
    check(n_drop >= before_drop + 4, "victims beyond a full queue are dropped");
    before_drop = n_drop;
    offer_row(pool_window(), '1);
    tick();
    offer_row(pool_window(), 4'b1011);
    tick();
    offer_row(pool_window(), 4'b0111);
    tick();
    drain();
    check(n_drop == before_drop + 2 && n_drop_partial > 0, "a row is cut at the free room");
  endtask

  // DIRECTED: REFUSED STEPS AND YIELDS
  // S0 reads the head victim's bank in every cycle, so each step is refused twice and then
  // forced, and the block of the third cycle yields.
  task automatic directed_yield();
    int before_yield = n_yield;
    int before_bound = n_at_bound;
    int before_forced = n_forced;
    int before_wr = n_wr;
    int before_drop = n_drop;
    window_t w = base[2];
    trig = 1'b1;
    for (int c = 0; c < 200; c++) begin
      window_t r = w + window_t'($urandom_range(0, 15));
      if (c == 2 || (c >= 20 && c < 24) || c == 60) begin
        offer_row(pool_window(), NumVictims'($urandom_range(1, 15)));
      end
      if (c % 40 == 0) load = 1'b1;
      if (vic_queue.size() > 0) begin
        // the next window whose L2 set lands on the head's bank
        int head_bank = l2_set_of(vic_queue[0].set, vic_queue[0].entry.tag) % NumBanks;
        while (l2_set_of(set_of(r), tag_of(r)) % NumBanks != head_bank) r = r + 1;
      end
      fire(r, 0);
      tick();
    end
    drain();
    check(n_wr - before_wr + n_drop - before_drop >= 8, "victims written under constant reads");
    check(n_yield > before_yield && n_forced > before_forced, "forced steps make blocks yield");
    check(n_at_bound > before_bound, "victims written exactly at their bound");
  endtask

  // DIRECTED: RESPONSE HELD OVER VICTIM STEPS
  // The block stays in S1 while victim reads and writes use its bank, and the response keeps
  // the ways it read.
  task automatic directed_response();
    window_t w = base[3] + 5;
    int resp_at_start = n_resp;
    fill_pool(8);
    offer_row(w, '1);
    tick();
    trig = 1'b1;
    fire(w, 1);
    tick();
    idle(60);
    check(n_resp >= resp_at_start + 60, "the response stays valid while S0 fires nothing");
    fire(w + 1, 1);
    s0_fire = 1'b0;
    tick();
    fire(w, 1);
    tick();
    hold = 1'b1;
    tick();
    hold = 1'b0;
    check(resp_valid, "a hold keeps the response of the block in S1");
  endtask

  // DIRECTED: SWEEPS AND PARKING
  task automatic directed_sweeps();
    int before_closed;
    fill_pool(30);
    l2_sweep(1'b1, ctx_asid[0]);
    fill_pool(10);
    // a sweep in the middle of victim traffic and reads
    trig = 1'b1;
    for (int i = 0; i < 4; i++) begin
      offer_row(pool_window(), '1);
      fire(pool_window(), 0);
      tick();
    end
    l2_sweep(1'b0, '0);
    trig = 1'b1;
    for (int i = 0; i < 40; i++) begin
      fire(pool_window(), i % 2);
      tick();
    end

    // parking, with the macros down, and the wake sweep
    fill_pool(10);
    before_closed = n_closed_vic;
    trig = 1'b1;
    fire(pool_window(), 0);
    offer_row(pool_window(), '1);
    tick();
    sweep.off[GRP_L2] = 1'b1;
    for (int c = 0; c < 40; c++) begin
      pwr_off = c >= 3;
      if (c % 5 == 0) offer_row(pool_window(), '1);
      if (c % 7 == 0) trig = 1'b1;
      if (c % 9 == 0) load = 1'b1;
      fire(pool_window(), 0);
      tick();
    end
    pwr_off = 1'b0;
    sweep.off[GRP_L2] = 1'b0;
    l2_sweep(1'b0, '0);
    check(n_closed_vic > before_closed, "victims offered while parked are discarded");
  endtask

  // DIRECTED: CLOSED AT A VICTIM'S BOUND
  // S0 reads the head victim's bank until its write is forced, and the group closes in that
  // cycle. The victim is then cleared, not written, and no bound is missed.
  task automatic directed_closed_bound(bit park);
    int before_wr = n_wr;
    int head_bank;
    window_t r = base[2];

    offer_row(pool_window(), 4'b0001);
    tick();
    head_bank = l2_set_of(vic_queue[0].set, vic_queue[0].entry.tag) % NumBanks;
    while (l2_set_of(set_of(r), tag_of(r)) % NumBanks != head_bank) r = r + 1;
    trig = 1'b1;
    for (int c = 0; c < RmwCycles - 1; c++) begin
      fire(r, 0);
      tick();
    end
    check(rmw_state == RMW_WRITE && refused == RefusedLimit && vic_deadline[0] == cycle,
          "victim write forced at its bound");

    fire(r, 0);
    if (park) begin
      sweep.off[GRP_L2] = 1'b1;
      idle(4);
      sweep = '0;
    end
    l2_sweep(1'b0, '0);
    check(n_wr == before_wr && vic_queue.size() == 0, "a closing group clears the victim");
  endtask

  // RANDOM
  task automatic random_traffic();
    for (int c = 0; c < RandomCycles; c++) begin
      int r = $urandom_range(0, 999);
      if ($urandom_range(0, 5) == 0) begin
        offer_row(pool_window(), NumVictims'($urandom_range(1, 15)));
      end
      if ($urandom_range(0, 3) != 0) begin
        fire(pool_window(), $urandom_range(0, 1));
        if ($urandom_range(0, 9) == 0) s0_fire = 1'b0;
      end else if ($urandom_range(0, 9) == 0) begin
        s0_fire = 1'b1;
      end
      trig = $urandom_range(0, 59) == 0;
      load = resp_valid && $urandom_range(0, 4) == 0;
      hold = r < 8;
      if (r == 13) begin
        sweep = '0;
        l2_sweep($urandom_range(0, 1), ctx_asid[$urandom_range(0, 1)]);
      end
      if (r == 14) begin
        sweep.off[GRP_L2] = 1'b1;
        idle($urandom_range(1, 5));
        sweep = '0;
        l2_sweep(1'b0, '0);
      end
      tick();
      hold  = 1'b0;
      sweep = '0;
    end
    drain();
  endtask

  // MAIN
  initial begin
    rd_req = '0;
    s0_fire = 1'b0;
    trig = 1'b0;
    load = 1'b0;
    hold = 1'b0;
    sweep = '0;
    pwr_off = 1'b0;
    victim = '0;
    foreach (mem[s, w]) mem[s][w] = '0;
    foreach (resp_entry[w]) resp_entry[w] = '0;
    for (int b = 0; b < NumBases; b++) begin
      base[b] = window_t'({$urandom(), $urandom()}) & ~window_t'(31);
    end
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    l2_sweep(1'b0, '0);
    directed_window();
    directed_victims();
    directed_yield();
    directed_response();
    directed_sweeps();
    random_traffic();
    directed_closed_bound(1'b1);
    directed_closed_bound(1'b0);

    $display("reads %0d (early reads without one %0d), responses %0d, yields %0d, loads %0d",
             n_rd, n_rd_closed, n_resp, n_yield, n_load);
    $display("victims taken %0d (cycles with several %0d), dropped %0d (cut rows %0d), parked %0d",
             n_taken, n_multi, n_drop, n_drop_partial, n_closed_vic);
    $display("victim writes %0d (match %0d, invalid %0d, replace %0d)", n_wr, n_wr_match,
             n_wr_invalid, n_wr_replace);
    $display("victim steps refused %0d, forced %0d, writes at their bound %0d", n_refused,
             n_forced, n_at_bound);
    check(n_drop > 0 && n_yield > 0 && n_wr_match > 10 && n_wr_invalid > 100 &&
          n_wr_replace > 100, "random traffic reached drops, yields and every way choice");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_l2btb failed");
    end
    $finish;
  end

endmodule
