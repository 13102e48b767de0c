// Micro-BTB lookups and training against an entry model and hand-written sequences.
module tb_ubtb;
  import bkw_pkg::BKW_CFG, bkw_pkg::vaddr_t, bkw_pkg::priv_t, bkw_pkg::asid_hash_t,
      bkw_pkg::br_type_e, bkw_pkg::bkw_rd_req_t, bkw_pkg::bkw_ubtb_resp_t,
      bkw_pkg::bkw_ubtb_train_t, bkw_pkg::bkw_sweep_t, bkw_pkg::GRP_BTB;
  import bkw_ref_rules_pkg::*;

  localparam int RandomCycles = 20000;
  localparam int WatchdogCycles = 40000;
  localparam int MaxReports = 20;
  localparam int Entries = BKW_CFG.ubtb_entries;
  localparam int PoolSize = 44;

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  bkw_rd_req_t lookup;
  bkw_ubtb_resp_t resp;
  bkw_ubtb_train_t train;
  logic flush;
  logic asid_sweep;
  asid_hash_t sweep_hash;
  bkw_sweep_t sweep;

  bkw_ubtb dut (
      .clk_i   (clk),
      .rst_ni  (rst_ni),
      .lookup_i(lookup),
      .resp_o  (resp),
      .train_i (train),
      .sweep_i (sweep)
  );

  always #5 clk = ~clk;

  `include "bkw_unit_cycle_check.svh"

  // A flush is a sweep of the BTB group, and an ASID sweep one with the ASID-only flag
  always_comb begin
    sweep = '0;
    sweep.active[GRP_BTB] = flush || asid_sweep;
    sweep.asid_only = asid_sweep && !flush;
    sweep.asid_hash = sweep_hash;
    sweep.row = 9'(cycle);
  end

  // ENTRY MODEL
  class ubtb_model;
    bit valid[Entries];
    bit used[Entries];
    int ctr[Entries];
    bkw_ubtb_train_t data[Entries];

    function new();
      flush();
    endfunction

    function void flush();
      foreach (valid[i]) begin
        valid[i] = 0;
        used[i]  = 0;
      end
    endfunction

    // Entries that hold the hash after the training of the same cycle are cleared
    function void drop_asid(asid_hash_t ah);
      foreach (valid[i]) begin
        if (valid[i] && data[i].asid_hash == ah) begin
          valid[i] = 0;
          used[i]  = 0;
        end
      end
    endfunction

    function int find(vaddr_t pc, priv_t priv, asid_hash_t ah);
      for (int i = 0; i < Entries; i++) begin
        if (valid[i] && data[i].pc[38:1] == pc[38:1] && data[i].priv == priv &&
            data[i].asid_hash == ah) begin
          return i;
        end
      end
      return -1;
    endfunction

    function bkw_ubtb_resp_t lookup(bkw_rd_req_t rd);
      bkw_ubtb_resp_t r = '0;
      int i = find(rd.pc, rd.priv, rd.asid_hash);
      if (!rd.valid || i < 0) return r;
      if (ctr[i] >= 2) begin
        r.hit = 1'b1;
        r.taken_slot = data[i].taken_slot;
        r.end_off = data[i].end_off;
        r.br_type = data[i].br_type;
        r.rvc = data[i].rvc;
        r.target = data[i].target;
        r.imli_clear = data[i].imli_clear;
        r.imli_inc = data[i].imli_inc;
      end else begin
        r.imli_clear = data[i].imli_clear || data[i].imli_inc;
      end
      return r;
    endfunction

    function void mark_used(int i);
      bit all = 1;
      used[i] = 1;
      foreach (used[j]) all &= used[j];
      if (all) foreach (used[j]) used[j] = (j == i);
    endfunction

    function void train(bkw_ubtb_train_t t);
      int i;
      if (!t.valid) return;
      i = find(t.pc, t.priv, t.asid_hash);
      if (!t.taken) begin
        if (i >= 0) begin
          if (ctr[i] > 0) ctr[i]--;
          mark_used(i);
        end
        return;
      end
      if (i >= 0) begin
        ctr[i] = (ctr[i] < 2) ? 2 : 3;
      end else begin
        for (int j = Entries - 1; j >= 0; j--) begin
          if (!used[j]) i = j;
        end
        for (int j = Entries - 1; j >= 0; j--) begin
          if (!valid[j]) i = j;
        end
        if (i < 0) $fatal(1, "model: no entry for a fill");
        ctr[i] = 2;
      end
      valid[i] = 1;
      data[i]  = t;
      mark_used(i);
    endfunction
  endclass

  ubtb_model model = new();

  // CYCLE DRIVER
  bkw_rd_req_t next_lookup = '0;
  bkw_ubtb_train_t next_train = '0;
  bit next_flush = 0;
  bit next_asid_sweep = 0;
  asid_hash_t next_sweep_hash = '0;
  bit asid_sweep_before = 0;  // the ASID sweep ran in the cycle before
  bkw_ubtb_train_t pending = '0;  // registered training, written at the next edge

  task automatic step();
    bkw_ubtb_resp_t exp;
    @(negedge clk);
    lookup = next_lookup;
    train = next_train;
    flush = next_flush;
    asid_sweep = next_asid_sweep;
    sweep_hash = next_sweep_hash;
    #1;
    exp = model.lookup(lookup);
    check(resp.hit == exp.hit && resp.imli_clear == exp.imli_clear &&
          resp.imli_inc == exp.imli_inc && (!exp.hit || resp == exp), "micro-BTB response");
    if ((resp.hit != exp.hit || resp.imli_clear != exp.imli_clear) && failed <= MaxReports) begin
      $display("  got %p", resp);
      $display("  exp %p", exp);
    end
    @(posedge clk);
    if (flush) begin
      // a full sweep cycle drops the registered training, the offered one is registered
      model.flush();
      pending = train;
    end else if (asid_sweep) begin
      // an ASID sweep cycle drops the matching entries and a registered training of that hash
      if (pending.valid && pending.asid_hash != sweep_hash) model.train(pending);
      model.drop_asid(sweep_hash);
      pending = train;
    end else begin
      if (pending.valid) model.train(pending);
      pending = train;
    end
    asid_sweep_before = asid_sweep || flush;
    next_lookup = '0;
    next_train = '0;
    next_flush = 0;
    next_asid_sweep = 0;
  endtask

  // KEYS
  vaddr_t pool[PoolSize];

  // Every fourth key lives in a second address space
  function automatic asid_hash_t hash_of(int key);
    return (key % 4 == 3) ? 4'h3 : 4'h7;
  endfunction

  function automatic bkw_ubtb_train_t block_of(int key, bit taken);
    bkw_ubtb_train_t t;
    t.valid = 1'b1;
    t.pc = pool[key];
    t.priv = 2'd0;
    t.asid_hash = hash_of(key);
    t.taken = taken;
    t.taken_slot = 1'($urandom());
    t.end_off = 4'($urandom());
    t.br_type = br_type_e'($urandom_range(1, 6));
    t.rvc = 1'($urandom());
    t.target = {$urandom(), $urandom()} & 39'h7F_FFFF_FFFE;
    t.imli_clear = 1'($urandom());
    t.imli_inc = 1'($urandom());
    return t;
  endfunction

  function automatic bkw_rd_req_t read_of(int key);
    return '{valid: 1'b1, pc: pool[key], priv: 2'd0, asid_hash: hash_of(key)};
  endfunction

  // Training is registered first, so one idle cycle lets it land.
  task automatic train_block(bkw_ubtb_train_t t);
    next_train = t;
    step();
    step();
  endtask

  task automatic fill(int key);
    train_block(block_of(key, 1'b1));
  endtask

  task automatic probe(int key, bit hit, string what);
    next_lookup = read_of(key);
    step();
    check(resp.hit == hit, what);
  endtask

  // DIRECTED SEQUENCES
  task automatic directed();
    bkw_ubtb_train_t t;

    for (int k = 0; k < Entries; k++) fill(k);
    for (int k = 0; k < Entries; k++) probe(k, 1, "filled entry hits");

    // The last fill would set every used bit, so only its own stays set
    fill(32);
    probe(0, 0, "first victim is entry 0");
    probe(32, 1, "new block hits");
    fill(33);
    probe(1, 0, "second victim is entry 1");
    train_block(block_of(3, 1'b1));
    fill(34);
    probe(2, 0, "third victim is entry 2");
    probe(3, 1, "entry retrained since the reset of the used bits is kept");
    fill(35);
    probe(4, 0, "fourth victim skips the used entry 3");

    // overwrite of a matching entry
    t = block_of(7, 1'b1);
    t.target = 39'h11_2233_4450;
    t.end_off = 4'd9;
    train_block(t);
    next_lookup = read_of(7);
    step();
    check(resp.hit && resp.target == 39'h11_2233_4450 && resp.end_off == 4'd9,
          "matching entry overwritten");

    // context mismatch and a halfword difference miss
    next_lookup = read_of(7);
    next_lookup.priv = 2'd3;
    step();
    check(!resp.hit, "privilege mismatch misses");
    next_lookup = read_of(7);
    next_lookup.asid_hash = 4'h6;
    step();
    check(!resp.hit, "ASID hash mismatch misses");
    next_lookup = read_of(7);
    next_lookup.pc = next_lookup.pc ^ 39'h2;
    step();
    check(!resp.hit, "pc bit 1 takes part in the match");
    next_lookup = read_of(7);
    next_lookup.valid = 1'b0;
    step();
    check(!resp.hit && !resp.imli_clear, "no hit without a lookup");

    // a write is seen two cycles after its training
    next_train  = block_of(40, 1'b1);
    next_lookup = read_of(40);
    step();
    check(!resp.hit, "training is not seen in its own cycle");
    probe(40, 0, "training not seen in the next cycle");
    probe(40, 1, "training seen two cycles later");

    // flush clears the entries and the used bits
    next_train = block_of(42, 1'b1);
    step();
    next_flush = 1;
    next_train = block_of(41, 1'b1);
    step();
    probe(42, 0, "registered training is dropped by a flush");
    probe(41, 1, "training offered in the last flush cycle lands after it");
    flush_all();
    for (int k = 0; k < Entries; k++) probe(k, 0, "flushed entry misses");
    for (int k = 0; k <= Entries; k++) fill(k);
    probe(0, 0, "victim is entry 0 again after a flush");
    probe(1, 1, "entry 1 kept");
  endtask

  // LOOP EXIT AND RE-ENTRY
  // A loop branch trained taken twice survives one exit, and a weak entry still matches, so it
  // clears the IMLI count while it predicts the fall-through and hits again on re-entry.
  task automatic directed_counter();
    bkw_ubtb_train_t loop;
    bkw_ubtb_train_t loop_exit;
    bkw_ubtb_train_t plain;

    flush_all();
    loop = block_of(20, 1'b1);
    loop.imli_inc = 1'b1;
    loop.imli_clear = 1'b0;
    loop_exit = loop;
    loop_exit.taken = 1'b0;
    train_block(loop);
    probe(20, 1, "a new entry starts at counter 2 and hits");
    train_block(loop);
    train_block(loop_exit);
    probe(20, 1, "counter 3 survives one not-taken block");
    train_block(loop_exit);
    next_lookup = read_of(20);
    step();
    check(!resp.hit && resp.imli_clear && !resp.imli_inc,
          "counter 1 predicts the fall-through and clears the IMLI count");
    train_block(loop_exit);
    train_block(loop_exit);
    next_lookup = read_of(20);
    step();
    check(!resp.hit && resp.imli_clear, "counter 0 saturates and the entry stays valid");
    train_block(loop);
    next_lookup = read_of(20);
    step();
    check(resp.hit && resp.imli_inc && !resp.imli_clear, "re-entry hits after one taken block");
    train_block(loop_exit);
    next_lookup = read_of(20);
    step();
    check(!resp.hit && resp.imli_clear, "exit after re-entry from counter 2 drops to 1");

    // a weak entry whose block passes a not-taken backward branch also clears
    plain = block_of(21, 1'b1);
    plain.imli_inc = 1'b0;
    plain.imli_clear = 1'b1;
    train_block(plain);
    plain.taken = 1'b0;
    train_block(plain);
    next_lookup = read_of(21);
    step();
    check(!resp.hit && resp.imli_clear, "weak entry with the clear bit clears");
    plain = block_of(22, 1'b1);
    plain.imli_inc = 1'b0;
    plain.imli_clear = 1'b0;
    train_block(plain);
    plain.taken = 1'b0;
    train_block(plain);
    next_lookup = read_of(22);
    step();
    check(!resp.hit && !resp.imli_clear, "weak entry without IMLI bits predicts no operation");

    // a not-taken block without an entry changes nothing, the table fills as before
    train_block(block_of(23, 1'b0));
    probe(23, 0, "not-taken block without an entry allocates nothing");
    for (int k = 0; k < Entries - 3; k++) fill((k < 20) ? k : k + 4);
    for (int k = 0; k < Entries - 3; k++) probe((k < 20) ? k : k + 4, 1, "29 more blocks fit");
    next_lookup = read_of(20);
    step();
    check(!resp.hit && resp.imli_clear, "weak loop entry kept beside them");
  endtask

  // HOT ENTRY UNDER REPLACEMENT
  // One block trained between every two fills keeps its used bit, so a stream of new blocks
  // never evicts it, and a not-taken training counts as a use too.
  function automatic int other_key(int n, int hot);
    int key = n % (PoolSize - 1);
    return (key >= hot) ? key + 1 : key;
  endfunction

  task automatic directed_hot();
    bkw_ubtb_train_t loop_exit;

    flush_all();
    for (int k = 0; k < Entries; k++) fill(k);
    for (int n = 0; n < 3 * PoolSize; n++) begin
      train_block(block_of(5, 1'b1));
      fill(other_key(n, 5));
      probe(5, 1, "hot entry survives the fills");
    end

    loop_exit = block_of(6, 1'b1);
    loop_exit.imli_inc = 1'b1;
    train_block(loop_exit);
    loop_exit.taken = 1'b0;
    for (int n = 0; n < 3 * PoolSize; n++) begin
      train_block(loop_exit);
      fill(other_key(n, 6));
      next_lookup = read_of(6);
      step();
      check(!resp.hit && resp.imli_clear, "entry trained not taken survives the fills");
    end
  endtask

  // TRAININGS THAT MEET ON ONE ENTRY
  task automatic flush_all();
    next_flush = 1;
    step();
    step();
  endtask

  task automatic directed_meets();
    bkw_ubtb_train_t first;
    bkw_ubtb_train_t second;
    bkw_ubtb_train_t other_priv;

    // the same block twice in a row makes one entry, so 31 more blocks fit without a victim
    flush_all();
    first = block_of(40, 1'b1);
    second = block_of(40, 1'b1);
    second.target = first.target ^ 39'h40;
    next_train = first;
    step();
    next_train = second;
    step();
    step();
    next_lookup = read_of(40);
    step();
    check(resp.hit && resp.target == second.target,
          "second training of a block overwrites the first");
    for (int k = 0; k < Entries - 1; k++) fill(k);
    for (int k = 0; k < Entries - 1; k++) probe(k, 1, "block kept beside the retrained one");
    next_lookup = read_of(40);
    step();
    check(resp.hit && resp.target == second.target, "retrained block holds one entry");

    // taken then not taken in consecutive cycles leaves a weak entry, and the reverse a new one
    flush_all();
    first = block_of(41, 1'b1);
    first.imli_inc = 1'b1;
    next_train = first;
    step();
    first.taken = 1'b0;
    next_train = first;
    step();
    step();
    next_lookup = read_of(41);
    step();
    check(!resp.hit && resp.imli_clear, "not-taken training right after a fill leaves counter 1");
    next_train = block_of(43, 1'b0);
    step();
    next_train = block_of(43, 1'b1);
    step();
    step();
    probe(43, 1, "fill right after a not-taken training lands");

    // one start PC in two privilege levels holds two entries, each with its own block
    flush_all();
    first = block_of(42, 1'b1);
    other_priv = block_of(42, 1'b1);
    other_priv.priv = 2'd3;
    other_priv.target = first.target ^ 39'h1000;
    train_block(first);
    train_block(other_priv);
    next_lookup = read_of(42);
    step();
    check(resp.hit && resp.target == first.target, "lookup in the first privilege");
    next_lookup = read_of(42);
    next_lookup.priv = 2'd3;
    step();
    check(resp.hit && resp.target == other_priv.target, "lookup in the second privilege");
    other_priv.taken = 1'b0;
    train_block(other_priv);
    probe(42, 1, "not-taken block in one privilege leaves the other");
  endtask

  // RESET IN MID-TRAFFIC
  // Reset lands while a training is registered and another is offered. Neither is written,
  // every entry is invalid from the reset on, and a fill in the first cycle after reset lands.
  task automatic reset_mid_traffic();
    for (int k = 0; k < 4; k++) fill(k);
    next_train = block_of(5, 1'b1);
    step();
    @(negedge clk);
    train  = block_of(6, 1'b1);
    lookup = read_of(0);
    #2;
    rst_ni = 1'b0;
    #1;
    check(!resp.hit, "reset invalidates every entry at once");
    @(negedge clk);
    @(negedge clk);
    train  = '0;
    rst_ni = 1'b1;
    model.flush();
    pending = '0;
    for (int k = 0; k < 7; k++) probe(k, 0, "entry written before the reset misses");
    next_train  = block_of(7, 1'b1);
    next_lookup = read_of(7);
    step();
    probe(7, 0, "first fill after reset is registered");
    probe(7, 1, "first fill after reset lands");
  endtask

  // FLUSH BY ASID
  // The first sweep cycle drops the matching entries, keeps the other address space, and
  // later sweep cycles change nothing.
  task automatic directed_asid();
    flush_all();
    for (int k = 0; k < 8; k++) fill(k);
    next_train = block_of(11, 1'b1);  // registered in the first sweep cycle, dropped
    step();
    next_asid_sweep = 1;
    next_sweep_hash = 4'h3;
    step();
    for (int n = 0; n < 5; n++) begin
      next_asid_sweep = 1;
      next_sweep_hash = 4'h3;
      next_lookup = read_of(n);
      step();
      check(resp.hit == (n % 4 != 3), "first sweep cycle drops only the matching entries");
    end
    for (int k = 0; k < 8; k++) probe(k, k % 4 != 3, "ASID sweep keeps the other ASID hash");
    probe(11, 0, "training of the flushed hash registered in a sweep cycle is dropped");
    // a fill during a later cycle of the sweep lands
    next_asid_sweep = 1;
    next_sweep_hash = 4'h3;
    step();
    next_asid_sweep = 1;
    next_sweep_hash = 4'h3;
    next_train = block_of(12, 1'b1);
    step();
    next_asid_sweep = 1;
    next_sweep_hash = 4'h3;
    next_train = block_of(15, 1'b1);
    step();
    next_asid_sweep = 1;
    next_sweep_hash = 4'h3;
    step();
    probe(12, 1, "fill of another hash during the sweep lands");
    probe(15, 0, "fill of the flushed hash during the sweep is dropped");
    probe(4, 1, "entries of the other hash kept through the ASID sweep");
    // a fill registered during a full sweep is dropped, one offered in its last cycle lands
    next_flush = 1;
    next_train = block_of(16, 1'b1);
    step();
    next_flush = 1;
    step();
    step();
    probe(16, 0, "fill registered during a full sweep is dropped");
    probe(0, 0, "full sweep clears every entry");
    next_flush = 1;
    next_train = block_of(17, 1'b1);
    step();
    step();
    probe(17, 1, "fill offered in the last sweep cycle lands");

    // A fill of another hash lands in the first sweep cycle on the victim entry 3, which the
    // flush clears in that cycle. The fill stays, and the used bits that it sets all are reset
    // before the clear.
    flush_all();
    for (int k = 0; k < Entries; k++) fill(k);
    for (int k = 0; k < Entries - 1; k++) begin
      if (k != 3) train_block(block_of(k, 1'b1));
    end
    next_train = block_of(32, 1'b1);
    step();
    next_asid_sweep = 1;
    next_sweep_hash = 4'h3;
    step();
    probe(32, 1, "fill into an entry cleared in the same cycle stays");
    probe(3, 0, "victim entry evicted");
    probe(7, 0, "other entries of the flushed hash cleared");
    probe(4, 1, "entries of the other hash kept");
    // The seven cleared entries refill first, then the victims skip entries 3 and 7 to 31,
    // which are used, so the fourth victim is entry 4.
    for (int k = 33; k < 40; k++) fill(k);
    for (int k = 40; k < 44; k++) fill(k);
    probe(0, 0, "entry 0 is the first victim after the refill");
    probe(32, 1, "entry filled in the sweep cycle kept its used bit");
    probe(4, 0, "entry 4 is the fourth victim");
    probe(5, 1, "entry 5 kept");

    // a not-taken training registered in a full sweep cycle is dropped with its entry
    flush_all();
    fill(20);
    next_train = block_of(20, 1'b0);
    step();
    next_flush = 1;
    step();
    train_block(block_of(20, 1'b1));
    probe(20, 1, "entry refilled at counter 2 after the dropped training");
  endtask

  // RANDOM TRAFFIC
  int asid_sweep_len = 0;

  task automatic random_traffic();
    for (int n = 0; n < RandomCycles; n++) begin
      int key = $urandom_range(0, PoolSize - 1);
      if ($urandom_range(0, 3) != 0) begin
        next_lookup = read_of($urandom_range(0, PoolSize - 1));
        if ($urandom_range(0, 15) == 0) next_lookup.priv = 2'($urandom());
      end
      if ($urandom_range(0, 1) == 0) begin
        next_train = block_of(key, $urandom_range(0, 2) != 0);
        // retrain an entry with its stored fields now and then
        if ($urandom_range(0, 3) == 0 && model.find(pool[key], 2'd0, hash_of(key)) >= 0) begin
          next_train = model.data[model.find(pool[key], 2'd0, hash_of(key))];
        end
      end
      next_flush = $urandom_range(0, 2999) == 0;
      // ASID sweeps of a few cycles, for either address space
      if (asid_sweep_len == 0 && $urandom_range(0, 999) == 0) begin
        asid_sweep_len  = $urandom_range(1, 40);
        next_sweep_hash = $urandom_range(0, 1) ? 4'h3 : 4'h7;
      end
      next_asid_sweep = asid_sweep_len != 0;
      if (asid_sweep_len != 0) asid_sweep_len--;
      step();
    end
  endtask

  // MAIN
  initial begin
    lookup = '0;
    train = '0;
    flush = 1'b0;
    asid_sweep = 1'b0;
    sweep_hash = '0;
    foreach (pool[i]) pool[i] = {$urandom(), $urandom()} & 39'h7F_FFFF_FFFE;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    directed();
    directed_counter();
    directed_hot();
    directed_meets();
    directed_asid();
    reset_mid_traffic();
    random_traffic();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_ubtb failed");
    end
    $finish;
  end

endmodule
