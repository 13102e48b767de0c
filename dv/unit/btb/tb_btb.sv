// Main BTB, prefetch buffer, victim reads and training rule against a model and directed cases.
module tb_btb;
  import bkw_pkg::BKW_CFG, bkw_pkg::vaddr_t, bkw_pkg::off_t, bkw_pkg::priv_t, bkw_pkg::asid_hash_t,
      bkw_pkg::epoch_t, bkw_pkg::br_type_e, bkw_pkg::bkw_slot_t, bkw_pkg::bkw_spec_op_t,
      bkw_pkg::bkw_ftq_entry_t, bkw_pkg::bkw_btb_entry_t, bkw_pkg::bkw_btb_wr_t,
      bkw_pkg::bkw_btb_vic_fwd_t, bkw_pkg::bkw_vic_rd_t, bkw_pkg::bkw_pf_branch_t,
      bkw_pkg::bkw_pf_rec_t, bkw_pkg::bkw_rd_req_t,
      bkw_pkg::bkw_btb_resp_t, bkw_pkg::bkw_sweep_t, bkw_pkg::BR_NONE, bkw_pkg::BR_COND,
      bkw_pkg::BR_JUMP, bkw_pkg::BR_CALL, bkw_pkg::BR_RET, bkw_pkg::BR_IND, bkw_pkg::BR_INDCALL,
      bkw_pkg::GRP_BTB, bkw_pkg::GRP_L2;
  import bkw_ref_rules_pkg::*;

  localparam int RandomCycles = 20000;
  localparam int WatchdogCycles = 70000;
  localparam int MaxReports = 20;
  localparam int NumSets = BKW_CFG.btb_sets;
  localparam int NumWays = BKW_CFG.btb_ways;
  localparam int NumFwd = BKW_CFG.updq_entries;
  localparam int SweepRows = NumSets / 2;
  localparam int NumRecords = BKW_CFG.pf_records;
  localparam int NumLanes = BKW_CFG.l2_banks;
  localparam int NumBranches = BKW_CFG.l2_ways;

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  bkw_rd_req_t rd;
  bkw_btb_resp_t resp;
  bkw_btb_wr_t wr;
  bkw_sweep_t sweep;
  bkw_vic_rd_t vic_rd;
  bkw_btb_entry_t vic_entry;
  bkw_pf_rec_t [NumLanes-1:0] rec;
  epoch_t epoch;
  logic hold;
  logic busy;

  bkw_btb dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .rd_i       (rd),
      .resp_o     (resp),
      .wr_i       (wr),
      .sweep_i    (sweep),
      .vic_rd_i   (vic_rd),
      .vic_entry_o(vic_entry),
      .rec_i      (rec),
      .epoch_i    (epoch),
      .hold_i     (hold),
      .busy_o     (busy)
  );

  bkw_ftq_entry_t train_entry;
  bkw_btb_wr_t [NumFwd-1:0] train_fwd;
  bkw_btb_wr_t train_wr;
  bkw_btb_vic_fwd_t train_vic;

  bkw_btb_train train (
      .clk_i   (clk),
      .rst_ni  (rst_ni),
      .entry_i (train_entry),
      .fwd_i   (train_fwd),
      .wr_o    (train_wr),
      .vic_o   (train_vic)
  );

  // Block formation from the slots of the held response
  vaddr_t form_pc;
  bkw_slot_t [1:0] form_slot;
  logic [1:0] form_dir;
  logic form_cut;
  logic form_taken;
  logic form_taken_slot;
  off_t form_end_off;
  vaddr_t form_target;
  bkw_spec_op_t form_op;

  bkw_pred_form form (
      .pc_i        (form_pc),
      .slot_i      (form_slot),
      .dir_i       (form_dir),
      .cut_i       (form_cut),
      .taken_o     (form_taken),
      .taken_slot_o(form_taken_slot),
      .end_off_o   (form_end_off),
      .target_o    (form_target),
      .op_o        (form_op)
  );

  always #5 clk = ~clk;

  `include "bkw_unit_cycle_check.svh"

  // TABLE MODEL
  class btb_model;
    bkw_btb_entry_t mem[NumSets][NumWays];

    function new();
      foreach (mem[s, w]) mem[s][w] = '0;
    endfunction

    static function int set_of(vaddr_t pc);
      return int'(pc[14:5] ^ pc[24:15]);
    endfunction

    static function logic [7:0] tag_of(vaddr_t pc);
      return pc[22:15] ^ pc[32:25] ^ {2'b00, pc[38:33]};
    endfunction

    static function int target_bits(int way);
      return (way < 2) ? 12 : 20;
    endfunction

    function void write(bkw_btb_wr_t w);
      bkw_btb_entry_t e = w.entry;
      if (w.way < 2) e.target[19:12] = '0;
      mem[w.set][w.way] = e;
    endfunction

    function void sweep(int row);
      for (int w = 0; w < NumWays; w++) begin
        mem[2*row][w]   = '0;
        mem[2*row+1][w] = '0;
      end
    endfunction

    // Flush by ASID: the valid ways of both sets of the row with this ASID hash
    function void sweep_asid(int row, asid_hash_t ah);
      for (int set = 2 * row; set <= 2 * row + 1; set++) begin
        for (int w = 0; w < NumWays; w++) begin
          if (mem[set][w].br_type != BR_NONE && mem[set][w].asid_hash == ah) mem[set][w] = '0;
        end
      end
    endfunction

    // Target rebuild in full-width arithmetic
    static function vaddr_t rebuild(vaddr_t br_pc, logic [19:0] stored, int k);
      longint unsigned mask = (64'd1 << k) - 1;
      longint unsigned t = longint'(stored) & mask;
      longint unsigned low = (longint'(br_pc) >> 1) & mask;
      longint unsigned d = (t - low) & mask;
      longint signed   disp = longint'(d);
      if (d >= (64'd1 << (k - 1))) disp -= longint'(64'd1 << k);
      return vaddr_t'(longint'(br_pc) + 2 * disp);
    endfunction

    function bkw_btb_resp_t lookup(vaddr_t pc, priv_t priv, asid_hash_t ah);
      bkw_btb_resp_t r = '0;
      int set = set_of(pc);
      int start = int'(pc[4:1]);
      int order[$];
      r.valid = 1'b1;
      for (int w = 0; w < NumWays; w++) begin
        bkw_btb_entry_t e = mem[set][w];
        r.meta.way_valid[w] = e.br_type != BR_NONE;
        r.meta.way_hit[w] = r.meta.way_valid[w] && e.tag == tag_of(pc) && e.priv == priv &&
            e.asid_hash == ah;
        r.meta.way_off[w] = e.off;
      end
      // walk offsets upward, the highest hitting way at each offset wins
      for (int o = 0; o < 16; o++) begin
        int pick = -1;
        if (o < start) continue;
        for (int w = 0; w < NumWays; w++) begin
          if (r.meta.way_hit[w] && int'(mem[set][w].off) == o) pick = w;
        end
        if (pick >= 0) order.push_back(pick);
      end
      for (int s = 0; s < 2 && s < order.size(); s++) begin
        bkw_btb_entry_t e = mem[set][order[s]];
        vaddr_t br_pc = {pc[38:5], e.off, 1'b0};
        r.slot[s].valid = 1'b1;
        r.slot[s].off = e.off;
        r.slot[s].br_type = e.br_type;
        r.slot[s].rvc = e.rvc;
        r.slot[s].way = 2'(order[s]);
        r.slot[s].target = rebuild(br_pc, e.target, target_bits(order[s]));
      end
      r.cut = order.size() > 2;
      return r;
    endfunction
  endclass

  btb_model model = new();

  // PREFETCH BUFFER MODEL
  class pf_model;
    bkw_pf_rec_t recs[NumRecords];
    int next;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (recs[r]) recs[r] = '0;
      next = 0;
    endfunction

    function bit empty();
      if (next != 0) return 0;
      foreach (recs[r]) if (recs[r].valid) return 0;
      return 1;
    endfunction

    static function bit same_place(bkw_pf_rec_t a, bkw_pf_rec_t b);
      return a.window == b.window && a.priv == b.priv && a.asid_hash == b.asid_hash;
    endfunction

    // Lanes in order, each first dropping its old copy
    function void install(bkw_pf_rec_t [NumLanes-1:0] lanes);
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!lanes[lane].valid) continue;
        foreach (recs[r]) if (recs[r].valid && same_place(recs[r], lanes[lane])) recs[r].valid = 0;
        recs[next] = lanes[lane];
        next = (next + 1) % NumRecords;
      end
    endfunction

    function int find(vaddr_t pc, priv_t priv, asid_hash_t ah, epoch_t ep);
      foreach (recs[r]) begin
        if (recs[r].valid && recs[r].window == pc[38:5] && recs[r].priv == priv &&
            recs[r].asid_hash == ah && recs[r].epoch == ep)
          return r;
      end
      return -1;
    endfunction

    // Slots of a hit record from the start offset on, every target a 20-bit field
    function void slots(int r, vaddr_t pc, output bkw_slot_t [1:0] slot, output logic cut);
      int order[$];
      int start = int'(pc[4:1]);
      slot = '0;
      for (int o = start; o < 16; o++) begin
        int pick = -1;
        for (int b = 0; b < NumBranches; b++) begin
          if (recs[r].branch[b].valid && int'(recs[r].branch[b].off) == o) pick = b;
        end
        if (pick >= 0) order.push_back(pick);
      end
      for (int k = 0; k < 2 && k < order.size(); k++) begin
        bkw_pf_branch_t br = recs[r].branch[order[k]];
        slot[k].valid = 1'b1;
        slot[k].off = br.off;
        slot[k].br_type = br.br_type;
        slot[k].rvc = br.rvc;
        slot[k].way = '0;
        slot[k].target = btb_model::rebuild({pc[38:5], br.off, 1'b0}, br.target, 20);
      end
      cut = order.size() > 2;
    endfunction
  endclass

  pf_model pf = new();

  // The main BTB's response, with the buffer slots when no way hits
  function automatic bkw_btb_resp_t expect_resp(vaddr_t pc, priv_t priv, asid_hash_t ah,
                                                epoch_t ep);
    bkw_btb_resp_t r = model.lookup(pc, priv, ah);
    int hit = pf.find(pc, priv, ah, ep);
    if (r.meta.way_hit == '0 && hit >= 0) begin
      pf.slots(hit, pc, r.slot, r.cut);
      r.meta.pf = 1'b1;
    end
    return r;
  endfunction

  function automatic void compare_resp(bkw_btb_resp_t exp, string what);
    bit ok = resp.valid == exp.valid && resp.cut == exp.cut &&
             resp.meta.way_valid == exp.meta.way_valid && resp.meta.way_hit == exp.meta.way_hit &&
             resp.meta.pf == exp.meta.pf;
    for (int w = 0; w < NumWays; w++) begin
      if (exp.meta.way_valid[w] && resp.meta.way_off[w] != exp.meta.way_off[w]) ok = 0;
    end
    for (int s = 0; s < 2; s++) begin
      if (resp.slot[s].valid != exp.slot[s].valid) ok = 0;
      else if (exp.slot[s].valid && resp.slot[s] != exp.slot[s]) ok = 0;
    end
    if (!ok && failed < MaxReports) begin
      $display("  got %p", resp);
      $display("  exp %p", exp);
    end
    check(ok, what);
  endfunction

  // BLOCK FORMATION MODEL
  typedef struct packed {
    logic   taken;
    logic   taken_slot;
    off_t   end_off;
    vaddr_t target;
    logic   taken_op;
    vaddr_t br_pc;
    vaddr_t op_target;
    logic   call;
    logic   ret;
    vaddr_t ret_addr;
    logic   imli_clear;
    logic   imli_inc;
  } form_t;

  int formed_cuts = 0;
  int formed_clears = 0;
  int formed_wraps = 0;

  function automatic form_t form_model(vaddr_t pc, bkw_slot_t [1:0] slot, logic [1:0] dir,
                                       logic cut);
    form_t f = '0;
    int pick = -1;
    for (int s = 0; s < 2; s++) begin
      if (pick < 0 && slot[s].valid && (slot[s].br_type != BR_COND || dir[s])) pick = s;
    end
    if (pick >= 0) begin
      vaddr_t br = {pc[38:5], slot[pick].off, 1'b0};
      f.taken = 1'b1;
      f.taken_slot = 1'(pick);
      f.end_off = slot[pick].off;
      f.target = slot[pick].target;
      f.taken_op = 1'b1;
      f.br_pc = br;
      f.op_target = slot[pick].target;
      f.call = slot[pick].br_type inside {BR_CALL, BR_INDCALL};
      f.ret = slot[pick].br_type == BR_RET;
      if (f.call) f.ret_addr = br + (slot[pick].rvc ? 39'd2 : 39'd4);
      f.imli_inc = slot[pick].br_type == BR_COND && slot[pick].target < br;
    end else if (cut) begin
      f.end_off = slot[1].off;
      f.target  = {pc[38:5], slot[1].off, 1'b0} + (slot[1].rvc ? 39'd2 : 39'd4);
    end else begin
      f.end_off = 4'd15;
      f.target  = {pc[38:5] + 34'd1, 5'b0};
    end
    for (int s = 0; s < 2; s++) begin
      vaddr_t br = {pc[38:5], slot[s].off, 1'b0};
      if (slot[s].valid && slot[s].br_type == BR_COND && !dir[s] && slot[s].off <= f.end_off &&
          slot[s].target < br) begin
        f.imli_clear = 1'b1;
      end
    end
    return f;
  endfunction

  // The valid flag of the operation is left out, because the rules define only its effects.
  function automatic void check_form(string what);
    form_t exp = form_model(form_pc, form_slot, form_dir, form_cut);
    form_t got = '{
        taken: form_taken,
        taken_slot: form_taken_slot,
        end_off: form_end_off,
        target: form_target,
        taken_op: form_op.taken,
        br_pc: form_op.br_pc,
        op_target: form_op.target,
        call: form_op.call,
        ret: form_op.ret,
        ret_addr: form_op.ret_addr,
        imli_clear: form_op.imli_clear,
        imli_inc: form_op.imli_inc
    };
    // The branch address and target of an operation without a taken branch, and the return
    // address of one without a call, are left unchecked.
    if (!exp.taken_op) begin
      got.br_pc = '0;
      got.op_target = '0;
    end
    if (!exp.call) got.ret_addr = '0;
    check(got == exp, what);
    if (got != exp && failed <= MaxReports) begin
      $display("  got %p", got);
      $display("  exp %p", exp);
    end
    if (form_cut && !exp.taken) formed_cuts++;
    if (exp.imli_clear) formed_clears++;
    if (form_cut && !exp.taken && exp.target[38:5] != form_pc[38:5]) formed_wraps++;
  endfunction

  // CYCLE DRIVER
  // Inputs change at the falling edge. The response of a read is checked at the falling edge
  // after it, and the model takes the writes of a cycle after its read was predicted.
  bkw_btb_resp_t held_exp = '0;
  bit read_pending = 0;
  bkw_rd_req_t next_rd = '0;
  bkw_btb_wr_t next_wr = '0;
  bkw_sweep_t next_sweep = '0;
  bkw_vic_rd_t next_vic = '0;
  bkw_pf_rec_t [NumLanes-1:0] next_rec = '0;
  epoch_t next_epoch = '0;
  logic next_hold = 1'b0;
  int vic_checks = 0;
  int pf_slots_used = 0;
  bit busy_prev_read = 0;
  bit asid_second = 0;  // second cycle of a row of the ASID sweep
  vaddr_t held_pc = '0;

  task automatic step();
    bkw_btb_resp_t exp;
    bkw_btb_entry_t exp_vic;
    bit sweeping;
    bit pf_clear;
    bit pf_install;
    @(negedge clk);
    rd = next_rd;
    wr = next_wr;
    sweep = next_sweep;
    vic_rd = next_vic;
    rec = next_rec;
    epoch = next_epoch;
    hold = next_hold;
    sweeping = sweep.active[GRP_BTB];
    pf_clear = hold || sweeping || sweep.active[GRP_L2] || sweep.off[GRP_L2];
    pf_install = 0;
    foreach (rec[lane]) if (rec[lane].valid) pf_install = 1;
    if (vic_rd.valid) exp_vic = model.mem[vic_rd.set][vic_rd.way];
    #1;
    check(busy == (rd.valid || wr.valid || vic_rd.valid || sweeping || busy_prev_read ||
                   pf_install || (pf_clear && !pf.empty())), "busy_o");
    // a block held in S1 sees no valid way from the first sweep cycle on
    if (sweeping) begin
      check(!resp.valid && resp.meta.way_valid == '0 && !resp.slot[0].valid,
            "no valid way while the BTB group is swept");
    end
    if (rd.valid && !sweeping) exp = expect_resp(rd.pc, rd.priv, rd.asid_hash, epoch);
    @(posedge clk);
    #1;
    busy_prev_read = rd.valid;
    if (pf_clear) pf.clear();
    else pf.install(rec);
    if (vic_rd.valid) begin
      check(vic_entry == exp_vic, $sformatf("victim read of set %0d way %0d", vic_rd.set,
                                            vic_rd.way));
      vic_checks++;
    end
    if (sweeping && sweep.asid_only) begin
      if (asid_second) model.sweep_asid(int'(sweep.row), sweep.asid_hash);
    end else if (sweeping) begin
      model.sweep(int'(sweep.row));
    end else if (wr.valid) begin
      model.write(wr);
    end
    asid_second = sweeping && sweep.asid_only && !asid_second;
    if (rd.valid || sweeping) begin
      held_exp = (rd.valid && !sweeping) ? exp : '0;
    end
    compare_resp(held_exp, "BTB response");
    if (resp.meta.pf && resp.slot[0].valid) pf_slots_used++;
    if (rd.valid && !sweeping) held_pc = rd.pc;
    form_pc   = held_pc;
    form_slot = resp.slot;
    form_cut  = resp.cut;
    form_dir  = 2'($urandom());
    #1;
    check_form("block formed from the held response");
    next_rd = '0;
    next_wr = '0;
    next_sweep = '0;
    next_vic = '0;
    next_rec = '0;
    next_hold = 1'b0;
  endtask

  task automatic full_sweep();
    for (int row = 0; row < SweepRows; row++) begin
      next_sweep.active[GRP_BTB] = 1'b1;
      next_sweep.row = 9'(row);
      step();
    end
  endtask

  task automatic put(vaddr_t pc, int way, int off, br_type_e kind, logic rvc, vaddr_t target,
                     priv_t priv, asid_hash_t ah);
    next_wr = '0;
    next_wr.valid = 1'b1;
    next_wr.set = 10'(btb_model::set_of(pc));
    next_wr.way = 2'(way);
    next_wr.entry.tag = btb_model::tag_of(pc);
    next_wr.entry.priv = priv;
    next_wr.entry.asid_hash = ah;
    next_wr.entry.off = 4'(off);
    next_wr.entry.br_type = kind;
    next_wr.entry.rvc = rvc;
    next_wr.entry.target = target[20:1];
    step();
  endtask

  task automatic get(vaddr_t pc, priv_t priv, asid_hash_t ah);
    next_rd = '{valid: 1'b1, pc: pc, priv: priv, asid_hash: ah};
    step();
  endtask

  // FLUSH BY ASID
  // Ways of three ASID hashes fill the table, and a flush of one hash reads and writes back
  // every row in two cycles. The other hashes keep every way.
  task automatic asid_sweep(asid_hash_t ah);
    for (int n = 0; n < 2 * SweepRows; n++) begin
      next_sweep.active[GRP_BTB] = 1'b1;
      next_sweep.asid_only = 1'b1;
      next_sweep.asid_hash = ah;
      next_sweep.row = 9'(n / 2);
      step();
    end
  endtask

  task automatic directed_asid_sweep();
    localparam int Blocks = 300;
    vaddr_t pcs[Blocks];
    asid_hash_t hashes[Blocks];
    priv_t privs[Blocks];
    int hits_before[3];
    int hits_after[3];
    asid_hash_t kinds[3] = '{4'h2, 4'h5, 4'h9};

    full_sweep();
    for (int b = 0; b < Blocks; b++) begin
      int kind = $urandom_range(0, 2);
      // blocks share sets now and then, so one row holds several hashes
      pcs[b] = (b > 0 && $urandom_range(0, 2) == 0) ?
          (pcs[b-1] ^ (39'(kind + 1) << 25)) : ({$urandom(), $urandom()} & 39'h7F_FFFF_FFE0);
      hashes[b] = kinds[kind];
      privs[b] = 2'($urandom_range(0, 1) * 3);
      put(pcs[b], $urandom_range(0, 3), $urandom_range(0, 15), br_type_e'($urandom_range(1, 6)),
          1'($urandom()), pcs[b] + 39'h100, privs[b], hashes[b]);
    end
    foreach (hits_before[k]) begin
      hits_before[k] = 0;
      hits_after[k]  = 0;
    end
    for (int b = 0; b < Blocks; b++) begin
      get(pcs[b], privs[b], hashes[b]);
      for (int k = 0; k < 3; k++)
      if (hashes[b] == kinds[k] && resp.meta.way_hit != '0) hits_before[k]++;
    end
    asid_sweep(4'h5);
    for (int b = 0; b < Blocks; b++) begin
      get(pcs[b], privs[b], hashes[b]);
      for (int k = 0; k < 3; k++)
      if (hashes[b] == kinds[k] && resp.meta.way_hit != '0) hits_after[k]++;
    end
    check(hits_before[1] > 50 && hits_after[1] == 0, $sformatf(
          "flush by ASID invalidates the matching ways (hits %0d before, %0d after)",
          hits_before[1],
          hits_after[1]
          ));
    check(
        hits_before[0] > 50 && hits_after[0] == hits_before[0] &&
          hits_before[2] > 50 && hits_after[2] == hits_before[2],
        "flush by ASID keeps the ways of other ASID hashes");
    // a held response from before the sweep is voided
    get(pcs[0], privs[0], hashes[0]);
    asid_sweep(4'h2);
    check(!resp.valid && resp.meta.way_valid == '0, "ASID sweep voids the held response");
  endtask

  // DIRECTED LOOKUPS
  localparam vaddr_t WinA = 39'h12_3456_7880;

  task automatic directed_lookup();
    vaddr_t br_pc;
    vaddr_t target;

    // duplicate offsets go to the higher way
    put(WinA, 0, 5, BR_COND, 1'b0, WinA + 39'h40, 2'd1, 4'h3);
    put(WinA, 2, 5, BR_JUMP, 1'b1, WinA + 39'h8000, 2'd1, 4'h3);
    get(WinA, 2'd1, 4'h3);
    check(
        resp.slot[0].valid && resp.slot[0].way == 2'd2 && resp.slot[0].br_type == BR_JUMP &&
          !resp.slot[1].valid && !resp.cut,
        "duplicate offset uses the higher way");

    // three branches cut the block
    put(WinA, 0, 3, BR_COND, 1'b0, WinA + 39'h100, 2'd1, 4'h3);
    put(WinA, 1, 9, BR_COND, 1'b1, WinA - 39'h100, 2'd1, 4'h3);
    put(WinA, 3, 12, BR_CALL, 1'b0, WinA + 39'h4_0000, 2'd1, 4'h3);
    put(WinA, 2, 7, BR_IND, 1'b0, WinA + 39'h20, 2'd1, 4'h3);
    get(WinA, 2'd1, 4'h3);
    check(
        resp.slot[0].off == 4'd3 && resp.slot[0].way == 2'd0 && resp.slot[1].off == 4'd7 &&
          resp.slot[1].way == 2'd2 && resp.cut,
        "three branches cut after slot 1");

    // start offset past some ways
    get(WinA | 39'(4 << 1), 2'd1, 4'h3);
    check(resp.slot[0].off == 4'd7 && resp.slot[1].off == 4'd9 && resp.cut,
          "start offset 4 drops the branch at 3");
    get(WinA | 39'(8 << 1), 2'd1, 4'h3);
    check(resp.slot[0].off == 4'd9 && resp.slot[1].off == 4'd12 && !resp.cut,
          "start offset 8 leaves two slots");
    get(WinA | 39'(13 << 1), 2'd1, 4'h3);
    check(!resp.slot[0].valid && resp.meta.way_hit == 4'b1111, "start offset 13 has no slot");

    // context mismatches
    get(WinA, 2'd3, 4'h3);
    check(!resp.slot[0].valid && resp.meta.way_hit == 4'b0000, "privilege mismatch");
    get(WinA, 2'd1, 4'h4);
    check(!resp.slot[0].valid && resp.meta.way_hit == 4'b0000, "ASID hash mismatch");
    get(WinA ^ 39'h2_0000_0000, 2'd1, 4'h3);
    check(!resp.slot[0].valid && resp.meta.way_valid == 4'b1111, "tag mismatch");

    // short target edges, with carries and borrows into bit 13
    br_pc  = 39'h12_3456_1FFE;
    target = br_pc + 39'(2 * 2047);
    put(br_pc, 0, 15, BR_COND, 1'b0, target, 2'd0, 4'h0);
    get(window_base(br_pc), 2'd0, 4'h0);
    check(resp.slot[0].target == target && target[13] != br_pc[13],
          "short +2047 carries into bit 13");

    br_pc  = 39'h12_3456_2000;
    target = br_pc - 39'(2 * 2048);
    put(br_pc, 1, 0, BR_COND, 1'b0, target, 2'd0, 4'h0);
    get(br_pc, 2'd0, 4'h0);
    check(resp.slot[0].target == target && resp.slot[0].way == 2'd1,
          "short -2048 borrows from bit 13");

    br_pc  = 39'h12_3456_5000;
    target = br_pc + 39'(2 * 2047);
    put(br_pc, 0, 0, BR_COND, 1'b0, target, 2'd0, 4'h0);
    get(br_pc, 2'd0, 4'h0);
    check(resp.slot[0].target == target, "short +2047 without carry");

    br_pc  = 39'h12_3456_7FFE;
    target = br_pc - 39'(2 * 2048);
    put(br_pc, 1, 15, BR_COND, 1'b0, target, 2'd0, 4'h0);
    get(window_base(br_pc), 2'd0, 4'h0);
    check(resp.slot[0].target == target, "short -2048 without borrow");

    // long target edges, with carries and borrows into bit 21
    br_pc  = 39'h45_679F_FFFE;
    target = br_pc + 39'(2 * (2 ** 19 - 1));
    put(br_pc, 2, 15, BR_JUMP, 1'b0, target, 2'd3, 4'hF);
    get(window_base(br_pc), 2'd3, 4'hF);
    check(resp.slot[0].target == target && target[21] != br_pc[21],
          "long +2^19-1 carries into bit 21");

    br_pc  = 39'h45_6780_0000;
    target = br_pc - 39'(2 * (2 ** 19));
    put(br_pc, 3, 0, BR_CALL, 1'b1, target, 2'd3, 4'hF);
    get(br_pc, 2'd3, 4'hF);
    check(resp.slot[0].target == target && resp.slot[0].rvc, "long -2^19 borrows from bit 21");

    // wrap at the top of the address space
    br_pc  = 39'h7F_FFFF_FFFE;
    target = 39'h2;
    put(br_pc, 0, 15, BR_JUMP, 1'b0, target, 2'd0, 4'h0);
    get(window_base(br_pc), 2'd0, 4'h0);
    check(resp.slot[0].target == target, "target wraps past the top of the address space");

    // a sweep clears its rows and voids the held response
    next_sweep.active[GRP_BTB] = 1'b1;
    next_sweep.row = 9'(btb_model::set_of(WinA) >> 1);
    step();
    check(!resp.valid && resp.meta.way_valid == '0, "sweep voids the held response");
    get(WinA, 2'd1, 4'h3);
    check(resp.valid && resp.meta.way_valid == '0, "swept row reads empty");
  endtask

  // TAG FOLD
  // Flipping bits 15 and 5 keeps the set, and the tag differs only through the set bits that it
  // folds in. Each window hits its own way and never the other's.
  localparam vaddr_t WinC = 39'h1A_2B3C_4D60;
  localparam vaddr_t WinD = WinC ^ (39'd1 << 15) ^ (39'd1 << 5);

  task automatic directed_tag_fold();
    logic [7:0] old_tag_c = WinC[32:25] ^ {2'b00, WinC[38:33]};
    logic [7:0] old_tag_d = WinD[32:25] ^ {2'b00, WinD[38:33]};
    check(btb_model::set_of(WinC) == btb_model::set_of(WinD) && old_tag_c == old_tag_d,
          "tag fold: the windows share set and old tag");
    next_sweep.active[GRP_BTB] = 1'b1;
    next_sweep.row = 9'(btb_model::set_of(WinC) >> 1);
    step();

    put(WinC, 0, 4, BR_JUMP, 1'b0, WinC + 39'h80, 2'd1, 4'h6);
    get(WinC, 2'd1, 4'h6);
    check(resp.meta.way_hit == 4'b0001 && resp.slot[0].valid && resp.slot[0].way == 2'd0,
          "tag fold: first window hits its way");
    get(WinD, 2'd1, 4'h6);
    check(resp.meta.way_valid == 4'b0001 && resp.meta.way_hit == 4'b0000 && !resp.slot[0].valid,
          "tag fold: second window misses the first window's way");

    put(WinD, 2, 4, BR_CALL, 1'b0, WinD + 39'h4_0000, 2'd1, 4'h6);
    get(WinC, 2'd1, 4'h6);
    check(resp.meta.way_hit == 4'b0001 && resp.slot[0].way == 2'd0 && !resp.slot[1].valid,
          "tag fold: first window ignores the second window's way");
    get(WinD, 2'd1, 4'h6);
    check(resp.meta.way_hit == 4'b0100 && resp.slot[0].way == 2'd2 && !resp.slot[1].valid,
          "tag fold: second window hits its own way");
  endtask

  // MULTI-HIT, CUT AND LATE START OFFSETS
  localparam vaddr_t WinB = 39'h3C_0F0F_1A40;

  task automatic put_way(int way, int off, br_type_e kind, logic rvc, vaddr_t target);
    put(WinB, way, off, kind, rvc, target, 2'd2, 4'hA);
  endtask

  task automatic get_at(int start);
    get(WinB | 39'(start << 1), 2'd2, 4'hA);
  endtask

  // Forms the block of the held response with the given directions
  task automatic form_with(logic [1:0] dir, vaddr_t pc);
    form_pc   = pc;
    form_slot = resp.slot;
    form_cut  = resp.cut;
    form_dir  = dir;
    #1;
    check_form("directed block formation");
  endtask

  task automatic directed_multihit();
    // all four ways at one offset leave one slot, from way 3
    put_way(0, 6, BR_COND, 1'b0, WinB + 39'h100);
    put_way(1, 6, BR_JUMP, 1'b1, WinB + 39'h200);
    put_way(2, 6, BR_CALL, 1'b0, WinB + 39'h300);
    put_way(3, 6, BR_IND, 1'b1, WinB + 39'h400);
    get_at(0);
    check(
        resp.slot[0].valid && resp.slot[0].way == 2'd3 && resp.slot[0].br_type == BR_IND &&
          resp.slot[0].target == WinB + 39'h400 && !resp.slot[1].valid && !resp.cut,
        "four hits at one offset give one slot from way 3");

    // a duplicate below two more offsets still cuts after the second offset
    put_way(2, 4, BR_COND, 1'b0, WinB + 39'h300);
    put_way(1, 4, BR_COND, 1'b0, WinB - 39'h80);
    put_way(0, 9, BR_COND, 1'b0, WinB + 39'h100);
    put_way(3, 12, BR_JUMP, 1'b0, WinB + 39'h1_0000);
    get_at(0);
    check(
        resp.slot[0].off == 4'd4 && resp.slot[0].way == 2'd2 && resp.slot[1].off == 4'd9 &&
          resp.slot[1].way == 2'd0 && resp.cut,
        "duplicate at slot 0, cut by the third offset");
    form_with(2'b00, WinB);
    check(!form_taken && form_end_off == 4'd9 && form_target == slot_pc(WinB, 4'd9) + 39'd4,
          "cut block ends at slot 1 and continues after it");

    // a duplicate at the second offset is no third branch
    put_way(3, 9, BR_RET, 1'b1, WinB + 39'h20);
    get_at(0);
    check(
        resp.slot[0].way == 2'd2 && resp.slot[1].off == 4'd9 && resp.slot[1].way == 2'd3 &&
          resp.slot[1].br_type == BR_RET && !resp.cut,
        "duplicate at slot 1 does not cut");

    // a higher way that misses on context does not shadow a hit
    put(WinB, 3, 4, BR_JUMP, 1'b0, WinB + 39'h40, 2'd3, 4'hA);
    get_at(0);
    check(
        resp.slot[0].off == 4'd4 && resp.slot[0].way == 2'd2 && resp.slot[1].off == 4'd9 &&
          resp.slot[1].way == 2'd0 && !resp.cut,
        "a way of another context shadows nothing");

    // start offsets near the end of the window
    put_way(0, 14, BR_COND, 1'b0, WinB - 39'h200);
    put_way(1, 15, BR_COND, 1'b0, WinB - 39'h100);
    put_way(2, 13, BR_JUMP, 1'b1, WinB + 39'h40);
    put_way(3, 15, BR_COND, 1'b0, WinB - 39'h300);
    get_at(14);
    check(
        resp.slot[0].off == 4'd14 && resp.slot[0].way == 2'd0 && resp.slot[1].off == 4'd15 &&
          resp.slot[1].way == 2'd3 && !resp.cut,
        "start 14 takes offsets 14 and 15");
    form_with(2'b00, WinB | 39'(14 << 1));
    check(!form_taken && form_end_off == 4'd15 && form_target == next_window(WinB
          ) && form_op.imli_clear, "start 14, both backward slots not taken, falls through");
    get_at(15);
    check(resp.slot[0].off == 4'd15 && resp.slot[0].way == 2'd3 && !resp.slot[1].valid && !resp.cut,
          "start 15 keeps the higher way at offset 15");
    form_with(2'b01, WinB | 39'(15 << 1));
    check(
        form_taken && form_end_off == 4'd15 && form_target == WinB - 39'h300 &&
          form_op.imli_inc && !form_op.imli_clear,
        "start 15, taken backward branch");

    // cut at offset 15 and 14 with 4-byte slot 1 crosses into the next window
    put_way(2, 2, BR_COND, 1'b0, WinB + 39'h40);
    put_way(1, 10, BR_COND, 1'b0, WinB + 39'h80);
    get_at(0);
    check(resp.slot[0].off == 4'd2 && resp.slot[1].off == 4'd10 && resp.cut,
          "offsets 2, 10, 14 and 15 cut after 10");
    get_at(3);
    check(resp.slot[0].off == 4'd10 && resp.slot[1].off == 4'd14 && resp.cut,
          "start 3 cuts after 14");
    form_with(2'b00, WinB | 39'(3 << 1));
    check(form_end_off == 4'd14 && form_target == next_window(WinB),
          "4-byte slot 1 at 14 continues at the next window");
    put_way(2, 11, BR_COND, 1'b0, WinB + 39'h80);
    get_at(11);
    check(resp.slot[0].off == 4'd11 && resp.slot[1].off == 4'd14 && resp.cut,
          "start 11 cuts after 14");
    put_way(0, 14, BR_COND, 1'b1, WinB + 39'h80);
    put_way(2, 12, BR_COND, 1'b0, WinB + 39'h80);
    get_at(11);
    check(resp.slot[0].off == 4'd12 && resp.slot[1].off == 4'd14 && resp.cut,
          "start 11 cuts after the compressed slot 1 at 14");
    form_with(2'b00, WinB | 39'(11 << 1));
    check(form_end_off == 4'd14 && form_target == (WinB | 39'(15 << 1)),
          "2-byte slot 1 at 14 continues at offset 15");
    put_way(2, 13, BR_COND, 1'b0, WinB + 39'h80);
    put_way(0, 14, BR_COND, 1'b0, WinB + 39'h80);
    put_way(3, 5, BR_COND, 1'b0, WinB + 39'h80);
    put_way(1, 15, BR_COND, 1'b0, WinB + 39'h80);
    get_at(0);
    check(resp.slot[0].off == 4'd5 && resp.slot[1].off == 4'd13 && resp.cut,
          "four offsets cut after the second");
    get_at(13);
    check(resp.slot[0].off == 4'd13 && resp.slot[1].off == 4'd14 && resp.cut,
          "start 13 cuts after 14");
    get_at(14);
    check(resp.slot[0].off == 4'd14 && resp.slot[1].off == 4'd15 && !resp.cut,
          "start 14 leaves two slots");
    form_with(2'b00, WinB | 39'(14 << 1));
    check(form_end_off == 4'd15 && form_target == next_window(WinB) && !form_op.imli_clear,
          "forward not-taken slots fall through without a clear");
  endtask

  // RESET IN MID-TRAFFIC
  // Reset lands with a read and a write in flight. The response is void from the reset on, the
  // sweep that follows reset runs, and the first read after it sees empty ways.
  task automatic reset_mid_traffic();
    put_way(0, 3, BR_JUMP, 1'b0, WinB + 39'h40);
    get_at(0);
    check(resp.valid && resp.slot[0].valid, "read before the reset hits");
    @(negedge clk);
    rd = '{valid: 1'b1, pc: WinB, priv: 2'd2, asid_hash: 4'hA};
    wr = '0;
    #2;
    rst_ni = 1'b0;
    #1;
    check(
        !resp.valid && resp.meta.way_valid == '0 && resp.meta.way_hit == '0 &&
          !resp.slot[0].valid && !resp.slot[1].valid && !resp.cut,
        "reset voids the held response at once");
    repeat (2) begin
      @(negedge clk);
      #1;
      check(!resp.valid && !resp.slot[0].valid, "response stays void in reset");
    end
    rd = '0;
    rst_ni = 1'b1;
    held_exp = '0;
    busy_prev_read = 0;
    pf.clear();

    // first cycle after reset: a read meets the first sweep row and is dropped
    next_rd = '{valid: 1'b1, pc: WinB, priv: 2'd2, asid_hash: 4'hA};
    next_sweep.active[GRP_BTB] = 1'b1;
    next_sweep.row = 9'd0;
    step();
    check(!resp.valid && !resp.slot[0].valid, "read in the first sweep cycle gives nothing");
    for (int row = 1; row < SweepRows; row++) begin
      next_sweep.active[GRP_BTB] = 1'b1;
      next_sweep.row = 9'(row);
      step();
    end
    get_at(0);
    check(resp.valid && resp.meta.way_valid == '0 && !resp.slot[0].valid,
          "first read after the post-reset sweep sees empty ways");
  endtask

  // SWEEP MEETS FILL
  task automatic sweep_meets_fill();
    int row = btb_model::set_of(WinB) >> 1;

    // a fill in a sweep cycle is dropped, one cycle later it lands
    next_sweep.active[GRP_BTB] = 1'b1;
    next_sweep.row = 9'(row);
    next_wr.valid = 1'b1;
    next_wr.set = 10'(btb_model::set_of(WinB));
    next_wr.way = 2'd1;
    next_wr.entry = '{
        tag: btb_model::tag_of(WinB),
        priv: 2'd2,
        asid_hash: 4'hA,
        off: 4'd7,
        br_type: BR_JUMP,
        rvc: 1'b0,
        target: 20'h00123
    };
    step();
    get_at(0);
    check(resp.valid && resp.meta.way_valid == '0, "fill in the sweep cycle of its row is dropped");
    next_sweep.active[GRP_BTB] = 1'b1;
    next_sweep.row = 9'(row ^ 1);
    next_wr.valid = 1'b1;
    next_wr.set = 10'(btb_model::set_of(WinB));
    next_wr.way = 2'd1;
    next_wr.entry.off = 4'd7;
    next_wr.entry.br_type = BR_JUMP;
    next_wr.entry.tag = btb_model::tag_of(WinB);
    next_wr.entry.priv = 2'd2;
    next_wr.entry.asid_hash = 4'hA;
    step();
    get_at(0);
    check(resp.meta.way_valid == '0, "fill in a sweep of another row is dropped too");
    put_way(1, 7, BR_JUMP, 1'b0, WinB + 39'h60);
    get_at(0);
    check(resp.slot[0].valid && resp.slot[0].way == 2'd1 && resp.slot[0].target == WinB + 39'h60,
          "fill after the sweep lands");
  endtask

  // RANDOM TRAFFIC
  vaddr_t pool[8];

  task automatic random_traffic();
    int two_slots = 0;
    int cuts = 0;
    int sweep_left = 0;
    int sweep_row = 0;
    foreach (pool[i]) pool[i] = {$urandom(), $urandom()} & 39'h7F_FFFF_FFE0;
    // two windows of one set with different tags
    pool[7] = pool[6] ^ 39'h10_0000_0000;
    for (int n = 0; n < RandomCycles; n++) begin
      int pick = $urandom_range(0, 7);
      priv_t priv = ($urandom_range(0, 9) == 0) ? 2'($urandom()) : 2'd1;
      asid_hash_t ah = ($urandom_range(0, 9) == 0) ? 4'($urandom()) : 4'h5;
      vaddr_t pc = pool[pick] | 39'($urandom_range(0, 15) << 1);
      if (sweep_left == 0 && $urandom_range(0, 1999) == 0) begin
        sweep_left = $urandom_range(4, 64);
        sweep_row  = $urandom_range(0, SweepRows - 1);
      end
      if ($urandom_range(0, 2) != 0) begin
        next_rd = '{valid: 1'b1, pc: pc, priv: priv, asid_hash: ah};
      end
      if ($urandom_range(0, 1) == 0) begin
        vaddr_t wpc = pool[$urandom_range(0, 7)];
        next_wr.valid = 1'b1;
        next_wr.set = 10'(btb_model::set_of(wpc));
        next_wr.way = 2'($urandom());
        next_wr.entry.tag = btb_model::tag_of(wpc);
        next_wr.entry.priv = ($urandom_range(0, 9) == 0) ? 2'($urandom()) : 2'd1;
        next_wr.entry.asid_hash = ($urandom_range(0, 9) == 0) ? 4'($urandom()) : 4'h5;
        next_wr.entry.off = 4'($urandom());
        next_wr.entry.br_type = br_type_e'($urandom_range(0, 6));
        next_wr.entry.rvc = 1'($urandom());
        next_wr.entry.target = 20'($urandom());
        // a write never shares a bank with the read of its cycle
        if (next_rd.valid && next_wr.set[0] == btb_model::set_of(next_rd.pc) % 2) begin
          next_wr.valid = 1'b0;
        end
      end
      if (sweep_left > 0) begin
        next_sweep.active[GRP_BTB] = 1'b1;
        next_sweep.row = 9'((sweep_row + sweep_left) % SweepRows);
        sweep_left--;
      end
      step();
      if (resp.slot[1].valid) two_slots++;
      if (resp.cut) cuts++;
    end
    check(two_slots > 100 && cuts > 20, $sformatf(
          "random lookups reached two slots (%0d) and cuts (%0d)", two_slots, cuts));
  endtask

  // PREFETCH BUFFER CASES
  localparam vaddr_t WinP = 39'h2A_1357_9BC0;
  localparam vaddr_t WinQ = 39'h05_0000_0400;

  function automatic bkw_pf_rec_t pf_rec(vaddr_t pc, priv_t priv, asid_hash_t ah, epoch_t ep);
    bkw_pf_rec_t r = '0;
    r.valid = 1'b1;
    r.window = pc[38:5];
    r.priv = priv;
    r.asid_hash = ah;
    r.epoch = ep;
    return r;
  endfunction

  function automatic bkw_pf_branch_t pf_br(int off, br_type_e kind, logic rvc, vaddr_t target);
    return '{valid: 1'b1, off: 4'(off), br_type: kind, rvc: rvc, target: target[20:1]};
  endfunction

  // Record at WinP with offset 3 in ways 0 and 2, a far jump at 9 and a return at 12
  function automatic bkw_pf_rec_t rec_p(epoch_t ep);
    bkw_pf_rec_t r = pf_rec(WinP, 2'd1, 4'h6, ep);
    r.branch[0] = pf_br(3, BR_COND, 1'b0, WinP + 39'h100);
    r.branch[1] = pf_br(9, BR_JUMP, 1'b1, slot_pc(WinP, 4'd9) + 39'h7_FFF0);
    r.branch[2] = pf_br(3, BR_CALL, 1'b0, slot_pc(WinP, 4'd3) - 39'h8_0000);
    r.branch[3] = pf_br(12, BR_RET, 1'b1, WinP + 39'h20);
    return r;
  endfunction

  task automatic install(bkw_pf_rec_t r);
    next_rec[0] = r;
    step();
  endtask

  task automatic get_p(int start);
    get(WinP | 39'(start << 1), 2'd1, 4'h6);
  endtask

  // Record k of a run of distinct windows
  function automatic bkw_pf_rec_t rec_q(int k);
    bkw_pf_rec_t r = pf_rec(WinQ + 39'(k * 32), 2'd1, 4'h6, next_epoch);
    r.branch[1] = pf_br(k % 16, BR_JUMP, 1'b0, WinQ + 39'h1000);
    return r;
  endfunction

  task automatic get_q(int k);
    get(WinQ + 39'(k * 32), 2'd1, 4'h6);
  endtask

  task automatic directed_buffer();
    bkw_pf_rec_t r;
    full_sweep();
    next_epoch = 2'd2;

    // an install is seen from the next cycle on
    next_rec[0] = rec_p(2'd2);
    next_rd = '{valid: 1'b1, pc: WinP, priv: 2'd1, asid_hash: 4'h6};
    step();
    check(resp.valid && !resp.meta.pf && !resp.slot[0].valid, "lookup in the install cycle misses");
    get_p(0);
    check(
        resp.meta.pf && resp.slot[0].off == 4'd3 && resp.slot[0].br_type == BR_CALL &&
          resp.slot[0].way == 2'd0 && resp.slot[0].target == slot_pc(WinP, 4'd3) - 39'h8_0000 &&
          resp.slot[1].off == 4'd9 &&
          resp.slot[1].target == slot_pc(WinP, 4'd9) + 39'h7_FFF0 && resp.cut,
        "buffer slots take the higher way at offset 3, then 9, cut by 12");

    // slot formation from every start offset
    for (int start = 0; start < 16; start++) get_p(start);
    get_p(10);
    check(resp.meta.pf && resp.slot[0].off == 4'd12 && !resp.slot[1].valid && !resp.cut,
          "start 10 leaves the return alone");
    get_p(13);
    check(resp.meta.pf && !resp.slot[0].valid && !resp.cut,
          "a hit record without a branch from 13 gives no slot");

    // context and epoch
    get(WinP, 2'd3, 4'h6);
    check(!resp.meta.pf, "buffer privilege mismatch");
    get(WinP, 2'd1, 4'h7);
    check(!resp.meta.pf, "buffer ASID hash mismatch");
    get(WinP ^ 39'h1_0000_0000, 2'd1, 4'h6);
    check(!resp.meta.pf, "buffer window mismatch in the same BTB set");
    next_epoch = 2'd3;
    get_p(0);
    check(!resp.meta.pf, "record of an old epoch misses");
    install(rec_p(2'd3));
    get_p(0);
    check(resp.meta.pf, "reinstalled record of the current epoch hits");
    next_epoch = 2'd2;
    get_p(0);
    check(!resp.meta.pf, "no record of the old epoch is left after a reinstall");
    next_epoch = 2'd3;

    // select against the main BTB's ways
    put(WinP ^ 39'h1_0000_0000, 1, 5, BR_JUMP, 1'b0, WinP + 39'h40, 2'd1, 4'h6);
    get_p(0);
    check(
        resp.meta.pf && resp.meta.way_valid == 4'b0010 && resp.meta.way_hit == 4'b0000 &&
          resp.meta.way_off[1] == 4'd5 && resp.slot[0].off == 4'd3,
        "a way of another tag leaves the buffer slots, with the ways' metadata");
    put(WinP, 2, 1, BR_COND, 1'b0, WinP + 39'h40, 2'd1, 4'h6);
    get_p(4);
    check(!resp.meta.pf && resp.meta.way_hit == 4'b0100 && !resp.slot[0].valid,
          "a way hit before the start offset keeps the buffer out");
    get_p(0);
    check(!resp.meta.pf && resp.slot[0].off == 4'd1 && resp.slot[0].way == 2'd2 &&
          !resp.slot[1].valid, "a way hit gives the main BTB's slots");
    put(WinP, 2, 1, BR_NONE, 1'b0, WinP, 2'd1, 4'h6);
    get_p(0);
    check(resp.meta.pf, "the buffer serves again once the way is invalid");

    // rec_p sits at FIFO position 1, so 31 more records keep it and the 32nd replaces it
    for (int k = 0; k < 31; k++) install(rec_q(k));
    get_p(0);
    check(resp.meta.pf, "31 later records keep the record");
    get_q(0);
    check(resp.meta.pf && resp.slot[0].off == 4'd0, "a later record hits");
    install(rec_q(31));
    get_p(0);
    check(!resp.meta.pf, "the oldest record is replaced");
    get_q(31);
    check(resp.meta.pf, "the newest record hits");

    // duplicate install drops the old copy and takes a new FIFO position
    r = rec_q(5);
    r.branch[1] = pf_br(7, BR_CALL, 1'b1, WinQ + 39'h2000);
    install(r);
    get_q(5);
    check(resp.meta.pf && resp.slot[0].off == 4'd7 && resp.slot[0].br_type == BR_CALL,
          "a second install of a window replaces its record");
    for (int k = 32; k < 63; k++) install(rec_q(k));
    get_q(5);
    check(resp.meta.pf && resp.slot[0].off == 4'd7, "the reinstalled record moved to the back");
    install(rec_q(63));
    get_q(5);
    check(!resp.meta.pf, "the reinstalled record leaves in its new turn");

    // four lanes in one cycle take positions in lane order, an idle lane takes none
    for (int lane = 0; lane < NumLanes; lane++) next_rec[lane] = rec_q(100 + lane);
    next_rec[2].valid = 1'b0;
    step();
    for (int lane = 0; lane < NumLanes; lane++) begin
      get_q(100 + lane);
      check(resp.meta.pf == (lane != 2), $sformatf("lane %0d install", lane));
    end
    for (int k = 0; k < 30; k++) install(rec_q(200 + k));
    get_q(100);
    check(!resp.meta.pf, "lane 0 leaves first");
    get_q(101);
    check(resp.meta.pf, "lane 1 stays");
    install(rec_q(230));
    get_q(101);
    check(!resp.meta.pf, "lane 1 leaves next");
    get_q(103);
    check(resp.meta.pf, "lane 3 stays");
  endtask

  // One clear cause for a cycle. Cause 4 is hold_i with an install in the same cycle.
  task automatic clear_by(int cause);
    install(rec_p(next_epoch));
    get_p(0);
    check(resp.meta.pf, $sformatf("record hits before clear cause %0d", cause));
    case (cause)
      0: next_hold = 1'b1;
      1: begin
        next_sweep.active[GRP_BTB] = 1'b1;
        next_sweep.row = 9'd7;
      end
      2: begin
        next_sweep.active[GRP_L2] = 1'b1;
        next_sweep.row = 9'd7;
      end
      3: next_sweep.off[GRP_L2] = 1'b1;
      default: begin
        next_hold = 1'b1;
        next_rec[1] = rec_q(300);
      end
    endcase
    step();
    if (cause == 1) begin
      check(!resp.valid && !resp.meta.pf && !resp.slot[0].valid,
            "a held block loses its buffer slots in the first BTB sweep cycle");
    end else begin
      check(resp.meta.pf && resp.slot[0].valid, $sformatf(
            "a held block keeps its buffer slots over clear cause %0d", cause));
    end
    get_p(0);
    check(!resp.meta.pf, $sformatf("clear cause %0d empties the buffer", cause));
    get_q(300);
    check(!resp.meta.pf, $sformatf("clear cause %0d keeps no install", cause));
  endtask

  task automatic directed_clear();
    for (int cause = 0; cause < 5; cause++) clear_by(cause);
    // the pointer restarts at 0, so the first install after a clear outlasts 31 more
    install(rec_q(400));
    next_hold = 1'b1;
    step();
    for (int k = 0; k < NumRecords; k++) install(rec_q(500 + k));
    get_q(500);
    check(resp.meta.pf, "the first install after a clear takes position 0");
    install(rec_q(532));
    get_q(500);
    check(!resp.meta.pf, "the 33rd install after a clear replaces position 0");
  endtask

  // VICTIM READS
  // The S1 block read from bank b stays in place while the victim reads take b's ways
  task automatic vic(int set, int way);
    next_vic = '{valid: 1'b1, set: 10'(set), way: 2'(way)};
  endtask

  task automatic directed_victim();
    int set = btb_model::set_of(WinB);
    int other = set ^ 1;
    int checks_before = vic_checks;
    put_way(0, 2, BR_COND, 1'b0, WinB + 39'h40);
    put_way(1, 6, BR_JUMP, 1'b1, WinB - 39'h80);
    put_way(2, 9, BR_CALL, 1'b0, WinB + 39'h6_0000);
    put_way(3, 12, BR_IND, 1'b0, WinB - 39'h7_0000);
    put(WinB ^ 39'h20, 3, 4, BR_RET, 1'b1, WinB, 2'd0, 4'h1);
    get_at(0);
    check(resp.slot[0].off == 4'd2 && resp.slot[1].off == 4'd6 && resp.cut, "victim case setup");

    // every way of the held block's set while S1 holds, then the other bank
    for (int w = 0; w < NumWays; w++) begin
      vic(set, w);
      step();
      check(resp.slot[0].off == 4'd2 && resp.slot[0].target == WinB + 39'h40,
            $sformatf("S1 data stays over a victim read of way %0d", w));
    end
    vic(other, 3);
    step();
    check(vic_entry.br_type == BR_RET && vic_entry.off == 4'd4, "victim read of the other bank");

    // the cycle right after the S1 read, and with a read and write of the other bank
    get_at(0);
    vic(set, 1);
    step();
    check(vic_entry.target == (20'((WinB - 39'h80) >> 1) & 20'hFFF),
          "short way victim keeps its stored field, zero-extended");
    vic(set, 2);
    next_wr.valid = 1'b1;
    next_wr.set = 10'(other);
    next_wr.way = 2'd1;
    step();
    check(vic_entry.target == 20'((WinB + 39'h6_0000) >> 1), "long way victim beside a write");
    vic(set, 3);
    next_rd = '{valid: 1'b1, pc: WinB ^ 39'h20, priv: 2'd0, asid_hash: 4'h1};
    step();
    check(resp.slot[0].br_type == BR_RET && vic_entry.br_type == BR_IND,
          "a read of the other bank beside a victim read");
    vic(set, 0);
    step();
    check(resp.slot[0].br_type == BR_RET, "S1 data of the other bank stays");
    check(vic_checks == checks_before + 9, "every victim read was checked");
  endtask

  // RANDOM BUFFER TRAFFIC
  // Half the windows are never written to the main BTB, so their blocks take buffer slots.
  task automatic random_buffer_traffic();
    vaddr_t wins[8];
    int hold_left = 0;
    int sweep_left = 0;
    int sweep_row = 0;
    int installs = 0;
    int used_before = pf_slots_used;
    int vic_before = vic_checks;
    foreach (wins[i]) wins[i] = {$urandom(), $urandom()} & 39'h7F_FFFF_FFE0;
    wins[5] = wins[4] ^ 39'h08_0000_0000;  // same set as a written window
    for (int n = 0; n < RandomCycles; n++) begin
      priv_t priv = ($urandom_range(0, 9) == 0) ? 2'd0 : 2'd1;
      asid_hash_t ah = ($urandom_range(0, 9) == 0) ? 4'h2 : 4'h5;
      if ($urandom_range(0, 299) == 0) next_epoch = next_epoch + 1'b1;
      if (hold_left == 0 && $urandom_range(0, 399) == 0) hold_left = $urandom_range(1, 4);
      if (hold_left > 0) begin
        next_hold = 1'b1;
        hold_left--;
      end
      if (sweep_left == 0 && $urandom_range(0, 999) == 0) begin
        sweep_left = $urandom_range(2, 8);
        sweep_row  = $urandom_range(0, SweepRows - 1);
      end
      if (sweep_left > 0) begin
        next_sweep.active[GRP_BTB] = $urandom_range(0, 1);
        next_sweep.active[GRP_L2] = !next_sweep.active[GRP_BTB] && $urandom_range(0, 1);
        next_sweep.off[GRP_L2] = !next_sweep.active[GRP_BTB] && !next_sweep.active[GRP_L2];
        next_sweep.row = 9'((sweep_row + sweep_left) % SweepRows);
        sweep_left--;
      end
      if ($urandom_range(0, 3) != 0) begin
        next_rd = '{valid: 1'b1, pc: wins[$urandom_range(0, 7)] | 39'($urandom_range(0, 15) << 1),
                    priv: priv, asid_hash: ah};
      end
      if ($urandom_range(0, 2) == 0) begin
        vaddr_t wpc = wins[$urandom_range(0, 3) * 2];
        next_wr.valid = 1'b1;
        next_wr.set = 10'(btb_model::set_of(wpc));
        next_wr.way = 2'($urandom());
        next_wr.entry.tag = btb_model::tag_of(wpc);
        next_wr.entry.priv = 2'd1;
        next_wr.entry.asid_hash = 4'h5;
        next_wr.entry.off = 4'($urandom());
        next_wr.entry.br_type = br_type_e'($urandom_range(0, 6));
        next_wr.entry.rvc = 1'($urandom());
        next_wr.entry.target = 20'($urandom());
        if (next_wr.way < 2) next_wr.entry.target[19:12] = '0;
        if (next_rd.valid && next_wr.set[0] == btb_model::set_of(next_rd.pc) % 2) begin
          next_wr.valid = 1'b0;
        end
      end
      if ($urandom_range(0, 3) == 0) begin
        int first = $urandom_range(0, 7);
        priv_t rec_priv = ($urandom_range(0, 4) == 0) ? 2'd0 : 2'd1;
        epoch_t rec_epoch = ($urandom_range(0, 9) == 0) ? next_epoch - 1'b1 : next_epoch;
        for (int lane = 0; lane < NumLanes; lane++) begin
          if ($urandom_range(0, 2) == 0) continue;
          next_rec[lane] = pf_rec(wins[(first+lane)%8], rec_priv, 4'h5, rec_epoch);
          for (int b = 0; b < NumBranches; b++) begin
            if ($urandom_range(0, 3) == 0) continue;
            next_rec[lane].branch[b] = pf_br($urandom_range(0, 15),
                                              br_type_e'($urandom_range(1, 6)), 1'($urandom()),
                                              {$urandom(), $urandom()});
          end
          installs++;
        end
      end
      if ($urandom_range(0, 3) == 0 && !next_sweep.active[GRP_BTB] && !next_sweep.active[GRP_L2] &&
          !next_sweep.off[GRP_L2]) begin
        vic($urandom_range(0, 1) ? btb_model::set_of(wins[$urandom_range(0, 7)]) :
                                   $urandom_range(0, NumSets - 1), $urandom_range(0, 3));
        if ((next_rd.valid && next_vic.set[0] == btb_model::set_of(next_rd.pc) % 2) ||
            (next_wr.valid && next_vic.set[0] == next_wr.set[0])) begin
          next_vic = '0;
        end
      end
      step();
    end
    check(installs > 1000 && pf_slots_used - used_before > 1000 && vic_checks - vic_before > 1000,
          $sformatf("random buffer traffic reached installs (%0d), buffer slots (%0d), victims (%0d)",
                    installs, pf_slots_used - used_before, vic_checks - vic_before));
  endtask

  // TRAINING CASES
  localparam vaddr_t TrainPc = 39'h01_2345_6700;

  function automatic bkw_ftq_entry_t base_entry();
    bkw_ftq_entry_t e = '0;
    e.block.start_pc = TrainPc;
    e.block.end_off = 4'd15;
    e.block.priv = 2'd1;
    e.block.asid_hash = 4'h9;
    return e;
  endfunction

  // Taken slot s at offset off in way, predicted target pred, resolved target
  function automatic bkw_ftq_entry_t slot_entry(int s, int off, int way, br_type_e kind,
                                                vaddr_t pred, vaddr_t resolved);
    bkw_ftq_entry_t e = base_entry();
    e.block.taken = 1'b1;
    e.block.taken_slot = 1'(s);
    e.block.end_off = 4'(off);
    e.block.target = resolved;
    e.block.slot[s].valid = 1'b1;
    e.block.slot[s].off = 4'(off);
    e.block.slot[s].br_type = kind;
    e.block.slot[s].way = 2'(way);
    e.block.slot[s].target = pred;
    e.meta.btb.way_valid[way] = 1'b1;
    e.meta.btb.way_hit[way] = 1'b1;
    e.meta.btb.way_off[way] = 4'(off);
    e.outcome.slot[s] = '{valid: 1'b1, taken: 1'b1, target: resolved};
    return e;
  endfunction

  // Truncated by an unknown taken branch at off
  function automatic bkw_ftq_entry_t extra_entry(int off, br_type_e kind, vaddr_t resolved);
    bkw_ftq_entry_t e = base_entry();
    e.block.taken = 1'b1;
    e.block.end_off = 4'(off);
    e.block.target = resolved;
    e.outcome.truncated = 1'b1;
    e.outcome.extra = '{
        valid: 1'b1,
        off: 4'(off),
        br_type: kind,
        rvc: 1'b1,
        taken: 1'b1,
        target: resolved
    };
    return e;
  endfunction

  function automatic vaddr_t at(int off);
    return slot_pc(TrainPc, 4'(off));
  endfunction

  task automatic expect_write(int way, vaddr_t target, br_type_e kind, string what);
    int k = (way < 2) ? 12 : 20;
    logic [19:0] bits = 20'(target >> 1) & 20'((1 << k) - 1);
    #1;
    check(train_wr.valid && train_wr.way_en == 4'(1 << way) && train_wr.move == '0 &&
          train_wr.set == 10'(btb_model::set_of(TrainPc)) &&
          train_wr.entry[way].tag == btb_model::tag_of(TrainPc) &&
          train_wr.entry[way].priv == 2'd1 && train_wr.entry[way].asid_hash == 4'h9 &&
          train_wr.entry[way].br_type == kind &&
          train_wr.entry[way].off == train_entry.block.end_off &&
          train_wr.entry[way].target == bits,
          what);
    if (!train_wr.valid || train_wr.way_en != 4'(1 << way)) begin
      if (failed <= MaxReports) begin
        $display("  got valid %0b way_en %b", train_wr.valid, train_wr.way_en);
      end
    end
  endtask

  task automatic expect_none(string what);
    #1;
    check(!train_wr.valid, what);
  endtask


  function automatic bkw_btb_wr_t record(int way, vaddr_t pc, int off, br_type_e kind,
                                         vaddr_t target, priv_t priv, asid_hash_t ah);
    bkw_btb_wr_t r = '0;
    r.valid = 1'b1;
    r.set = 10'(btb_model::set_of(pc));
    r.way_en[way] = 1'b1;
    r.entry[way] = '{
        tag: btb_model::tag_of(pc),
        priv: priv,
        asid_hash: ah,
        off: 4'(off),
        br_type: kind,
        rvc: 1'b0,
        target: target[20:1]
    };
    if (way < 2) r.entry[way].target[19:12] = '0;
    return r;
  endfunction

  task automatic directed_training();
    bkw_ftq_entry_t e;
    vaddr_t near = at(6) + 39'h100;
    vaddr_t far = at(6) + 39'h1_0000;

    @(negedge clk);
    train_fwd = '0;
    @(negedge clk);

    // in-place update of a held slot
    train_entry = slot_entry(0, 6, 1, BR_COND, near, near + 39'h20);
    expect_write(1, near + 39'h20, BR_COND, "held slot with a new target is updated in place");
    train_entry = slot_entry(0, 6, 1, BR_COND, near, near);
    expect_none("held slot with the same target writes nothing");
    train_entry = slot_entry(1, 6, 3, BR_JUMP, far, far);
    expect_none("held long slot with the same target writes nothing");

    // a far target does not fit the short way that holds the slot
    train_entry = slot_entry(0, 6, 0, BR_IND, near, far);
    train_entry.meta.btb.way_valid = 4'b1111;
    expect_write(3, far, BR_IND, "long target leaves the short slot and replaces way 3");
    train_entry.meta.btb.way_hit[3] = 1'b1;
    train_entry.meta.btb.way_off[3] = 4'd6;
    expect_write(3, far, BR_IND, "long target goes to a long way that hits at the offset");

    // fill into the lowest invalid allowed way
    train_entry = extra_entry(9, BR_JUMP, at(9) + 39'h80);
    train_entry.meta.btb.way_valid = 4'b0011;
    expect_write(2, at(9) + 39'h80, BR_JUMP, "short fit fills the lowest invalid way");
    train_entry.meta.btb.way_valid = 4'b0010;
    expect_write(0, at(9) + 39'h80, BR_JUMP, "short fit may use way 0");
    train_entry = extra_entry(9, BR_JUMP, at(9) + 39'h8_0000);
    train_entry.meta.btb.way_valid = 4'b0100;
    expect_write(3, at(9) + 39'h8_0000, BR_JUMP, "long-only fill skips free short ways");

    // fit limits of the short and long ways
    train_entry = extra_entry(9, BR_JUMP, at(9) + 39'(2 * 2047));
    expect_write(0, at(9) + 39'(2 * 2047), BR_JUMP, "+2047 halfwords fits a short way");
    train_entry = extra_entry(9, BR_JUMP, at(9) + 39'(2 * 2048));
    expect_write(2, at(9) + 39'(2 * 2048), BR_JUMP, "+2048 halfwords needs a long way");
    train_entry = extra_entry(9, BR_JUMP, at(9) - 39'(2 * 2048));
    expect_write(0, at(9) - 39'(2 * 2048), BR_JUMP, "-2048 halfwords fits a short way");
    train_entry = extra_entry(9, BR_JUMP, at(9) - 39'(2 * 2049));
    expect_write(2, at(9) - 39'(2 * 2049), BR_JUMP, "-2049 halfwords needs a long way");
    train_entry = extra_entry(6, BR_IND, at(6) + 39'(2 * (2 ** 19 - 1)));
    train_entry.meta.btb.way_valid = 4'b0001;
    train_entry.meta.btb.way_hit = 4'b0001;
    train_entry.meta.btb.way_off[0] = 4'd6;
    expect_write(2, at(6) + 39'(2 * (2 ** 19 - 1)), BR_IND,
                 "+2^19-1 halfwords skips the short hit");
    train_entry = extra_entry(6, BR_IND, at(6) + 39'(2 * (2 ** 19)));
    train_entry.meta.btb.way_valid = 4'b0101;
    train_entry.meta.btb.way_hit = 4'b0100;
    train_entry.meta.btb.way_off[2] = 4'd6;
    expect_write(2, at(6) + 39'(2 * (2 ** 19)), BR_IND,
                 "a far indirect updates its long way in place");

    // unknown contents of a hitting way count as a change
    train_entry = extra_entry(9, BR_JUMP, at(9) + 39'h80);
    train_entry.meta.btb.way_valid = 4'b1111;
    train_entry.meta.btb.way_hit = 4'b0010;
    train_entry.meta.btb.way_off[1] = 4'd9;
    expect_write(1, at(9) + 39'h80, BR_JUMP, "hit at the offset outside the slots is rewritten");

    // a full set loses the way that the branch offset gives, on every fill alike
    train_entry = extra_entry(11, BR_CALL, at(11) + 39'h40);
    train_entry.meta.btb.way_valid = 4'b1111;
    expect_write(1, at(11) + 39'h40, BR_CALL, "offset 11 replaces way 1");
    repeat (2) @(negedge clk);
    expect_write(1, at(11) + 39'h40, BR_CALL, "offset 11 replaces way 1 after an accepted fill");
    train_entry = extra_entry(5, BR_CALL, at(5) + 39'h40);
    train_entry.meta.btb.way_valid = 4'b1111;
    expect_write(0, at(5) + 39'h40, BR_CALL, "offset 5 replaces way 0");
    train_entry = extra_entry(8, BR_CALL, at(8) + 39'h40);
    train_entry.meta.btb.way_valid = 4'b1111;
    expect_write(2, at(8) + 39'h40, BR_CALL, "offset 8 replaces way 2");
    train_entry = extra_entry(12, BR_CALL, at(12) + 39'h40);
    train_entry.meta.btb.way_valid = 4'b1111;
    expect_write(3, at(12) + 39'h40, BR_CALL, "offset 12 replaces way 3");
    train_entry = extra_entry(11, BR_CALL, at(11) + 39'h10_0000);
    train_entry.meta.btb.way_valid = 4'b1111;
    expect_write(3, at(11) + 39'h10_0000, BR_CALL, "long-only victim is way {1, r[0]} with r 1");
    train_entry = extra_entry(8, BR_CALL, at(8) + 39'h10_0000);
    train_entry.meta.btb.way_valid = 4'b1111;
    expect_write(2, at(8) + 39'h10_0000, BR_CALL, "long-only victim is way {1, r[0]} with r 2");
    @(negedge clk);
    repeat (2) @(negedge clk);
    expect_write(2, at(8) + 39'h10_0000, BR_CALL, "a sweep leaves the victim way");

    // forwarded records override the metadata
    train_entry  = slot_entry(0, 6, 1, BR_COND, near, near);
    train_fwd[3] = record(1, TrainPc, 6, BR_COND, near - 39'h40, 2'd1, 4'h9);
    expect_write(1, near, BR_COND, "queued record with another target makes the write a change");
    train_fwd[0] = record(1, TrainPc, 6, BR_COND, near, 2'd1, 4'h9);
    expect_none("newest queued record equal to the new entry writes nothing");
    train_fwd[0] = record(1, TrainPc ^ 39'h40_0000_0000, 6, BR_COND, near, 2'd1, 4'h9);
    train_entry.meta.btb.way_valid = 4'b0011;
    expect_write(2, near, BR_COND, "queued record with another tag evicts the slot");
    train_fwd[5] = record(2, TrainPc, 2, BR_JUMP, near, 2'd2, 4'h9);
    expect_write(3, near, BR_COND, "queued record fills way 2 for another context");
    train_fwd[0] = record(1, TrainPc, 6, BR_NONE, near, 2'd1, 4'h9);
    expect_write(1, near, BR_COND, "queued invalidation frees way 1");
    train_fwd[0] = record(1, TrainPc ^ 39'h20, 6, BR_COND, near, 2'd1, 4'h9);
    expect_write(1, near, BR_COND, "record for another set is ignored and the older one applies");
    train_entry.meta.btb.way_valid = 4'b1111;
    train_fwd[3] = record(1, TrainPc, 6, BR_COND, near, 2'd1, 4'h9);
    expect_none("older queued record equal to the new entry writes nothing");
    train_fwd = '0;

    // nothing to train
    train_entry = slot_entry(0, 6, 1, BR_COND, near, near + 39'h20);
    train_entry.outcome.trap = 1'b1;
    expect_none("trapped entry");
    train_entry = slot_entry(0, 6, 1, BR_COND, near, near + 39'h20);
    train_entry.block.taken = 1'b0;
    expect_none("not-taken block");
    train_entry = slot_entry(0, 6, 1, BR_COND, near, near + 39'h20);
    train_entry.outcome.slot[0].valid = 1'b0;
    expect_none("taken slot without an outcome");
    train_entry = extra_entry(9, BR_JUMP, at(9) + 39'h80);
    train_entry.outcome.extra.taken = 1'b0;
    train_entry.block.taken = 1'b0;
    expect_none("not-taken extra branch never allocates");

    // truncation at slot 0 after slot 1 was predicted taken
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
    train_entry = e;
    expect_write(0, at(4) + 39'h70, BR_COND, "truncated entry trains the slot at the end offset");
  endtask


  // Fills accepted in consecutive cycles, as the rule stage sees them: each block of the same
  // set has its own tag, and the record of the fill before it arrives as the newest record
  task automatic directed_back_to_back_fills();
    vaddr_t pc[4];
    int bank_of[4];
    int expect_way[4];
    bkw_btb_wr_t previous[$];
    pc[0] = TrainPc;
    pc[1] = TrainPc ^ 39'h02_0000_0000;  // same set, other tag
    pc[2] = TrainPc ^ 39'h00_0000_0020;  // other bank
    pc[3] = TrainPc ^ 39'h04_0000_0000;

    @(negedge clk);
    train_fwd = '0;
    @(negedge clk);

    // bank 0, bank 0, bank 1, bank 0 in four consecutive cycles, every set full, at offsets
    // 11, 5, 8 and 12
    bank_of = '{0, 0, 1, 0};
    expect_way = '{1, 0, 2, 3};
    for (int n = 0; n < 4; n++) begin
      int offsets[4] = '{11, 5, 8, 12};
      bkw_ftq_entry_t e = extra_entry(offsets[n], BR_CALL, at(offsets[n]) + 39'h40);
      e.block.start_pc = pc[n];
      e.block.target = slot_pc(pc[n], 4'(offsets[n])) + 39'h40;
      e.outcome.extra.target = e.block.target;
      e.meta.btb.way_valid = 4'b1111;
      train_entry = e;
      train_fwd = '0;
      for (int k = 0; k < previous.size() && k < NumFwd; k++) begin
        train_fwd[k] = previous[previous.size()-1-k];
      end
      #1;
      check(
          train_wr.valid && train_wr.way_en == 4'(1 << expect_way[n]) &&
            int'(train_wr.set[0]) == bank_of[n],
          $sformatf(
          "fill %0d in consecutive cycles uses way %0d of bank %0d, got ways %b",
          n,
          expect_way[n],
          bank_of[n],
          train_wr.way_en
          ));
      previous.push_back(train_wr);
      @(negedge clk);
    end
    train_fwd = '0;

    // an in-place update in between changes no victim
    train_entry = slot_entry(0, 6, 1, BR_COND, at(6) + 39'h100, at(6) + 39'h120);
    #1;
    check(train_wr.valid && train_wr.way_en == 4'b0010, "in-place update between fills");
    @(negedge clk);
    train_entry = extra_entry(11, BR_CALL, at(11) + 39'h40);
    train_entry.meta.btb.way_valid = 4'b1111;
    #1;
    check(train_wr.valid && train_wr.way_en == 4'b0010, "offset 11 still replaces way 1");
    @(negedge clk);
  endtask

  // TRAINING MODEL
  typedef struct {
    bit valid;
    bit from_victim;  // a full set
    bkw_btb_wr_t wr;
  } train_result_t;

  function automatic bit fits(vaddr_t br_pc, vaddr_t target, int way);
    longint signed disp = longint'(target - br_pc);
    longint signed half;
    if (disp >= (64'sd1 <<< 38)) disp -= (64'sd1 <<< 39);
    half = disp / 2;
    if (way < 2) return half >= -2048 && half <= 2047;
    return 1'b1;
  endfunction

  function automatic train_result_t train_model(bkw_ftq_entry_t e, bkw_btb_wr_t [NumFwd-1:0] fwd);
    train_result_t res = '{valid: 0, from_victim: 0, wr: '0};
    int final_slot = -1;
    bit use_extra = 0;
    br_type_e kind;
    logic rvc;
    vaddr_t target;
    vaddr_t br_pc = slot_pc(e.block.start_pc, e.block.end_off);
    int set = btb_model::set_of(e.block.start_pc);
    logic [7:0] tag = btb_model::tag_of(e.block.start_pc);
    bit valid[NumWays];
    bit hit[NumWays];
    int off[NumWays];
    bit known[NumWays];
    bkw_btb_entry_t stored[NumWays];
    int way = -1;
    bit in_place = 0;
    bkw_btb_entry_t entry;

    if (e.outcome.trap || !e.block.taken) return res;
    if (e.outcome.extra.valid && e.outcome.extra.taken &&
        e.outcome.extra.off == e.block.end_off) begin
      use_extra = 1;
      kind = e.outcome.extra.br_type;
      rvc = e.outcome.extra.rvc;
      target = e.outcome.extra.target;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (e.block.slot[s].valid && e.block.slot[s].off == e.block.end_off &&
            e.outcome.slot[s].valid && e.outcome.slot[s].taken)
          final_slot = s;
      end
      if (final_slot < 0) return res;
      kind = e.block.slot[final_slot].br_type;
      rvc = e.block.slot[final_slot].rvc;
      target = e.outcome.slot[final_slot].target;
    end

    for (int w = 0; w < NumWays; w++) begin
      int newest = -1;
      valid[w] = e.meta.btb.way_valid[w];
      hit[w]   = e.meta.btb.way_hit[w];
      off[w]   = int'(e.meta.btb.way_off[w]);
      known[w] = 0;
      for (int s = 0; s < 2; s++) begin
        if (e.block.slot[s].valid && int'(e.block.slot[s].way) == w) begin
          known[w] = 1;
          stored[w] = '{
              tag: tag,
              priv: e.block.priv,
              asid_hash: e.block.asid_hash,
              off: e.block.slot[s].off,
              br_type: e.block.slot[s].br_type,
              rvc: e.block.slot[s].rvc,
              target: e.block.slot[s].target[20:1]
          };
        end
      end
      for (int k = 0; k < NumFwd; k++) begin
        if (newest < 0 && fwd[k].valid && int'(fwd[k].set) == set && fwd[k].way_en[w])
          newest = k;
      end
      if (newest >= 0) begin
        known[w] = 1;
        stored[w] = fwd[newest].entry[w];
        valid[w] = stored[w].br_type != BR_NONE;
        hit[w] = valid[w] && stored[w].tag == tag && stored[w].priv == e.block.priv &&
                 stored[w].asid_hash == e.block.asid_hash;
        off[w] = int'(stored[w].off);
      end
      if (known[w] && w < 2) stored[w].target[19:12] = '0;
    end

    if (final_slot >= 0) begin
      int w = int'(e.block.slot[final_slot].way);
      if (hit[w] && off[w] == int'(e.block.end_off) && fits(br_pc, target, w)) way = w;
    end
    if (way < 0) begin
      for (int w = 0; w < NumWays; w++) begin
        if (hit[w] && off[w] == int'(e.block.end_off) && fits(br_pc, target, w)) way = w;
      end
    end
    in_place = way >= 0;
    if (way < 0) begin
      bit short_fit = fits(br_pc, target, 0);
      for (int w = NumWays - 1; w >= 0; w--) begin
        if (!valid[w] && (short_fit || w >= 2)) way = w;
      end
      if (way < 0) begin
        int victim = (int'(e.block.end_off) % 4) ^ (int'(e.block.end_off) / 4);
        res.from_victim = 1;
        way = short_fit ? victim : 2 + (victim % 2);
      end
    end

    entry = '{
        tag: tag,
        priv: e.block.priv,
        asid_hash: e.block.asid_hash,
        off: e.block.end_off,
        br_type: kind,
        rvc: rvc,
        target: target[20:1]
    };
    if (way < 2) entry.target[19:12] = '0;
    if (in_place && known[way] && stored[way] == entry) return res;
    res.valid = 1;
    res.wr = '0;
    res.wr.valid = 1'b1;
    res.wr.set = 10'(set);
    res.wr.way_en[way] = 1'b1;
    res.wr.replace[way] = res.from_victim;
    res.wr.entry[way] = entry;
    return res;
  endfunction

  function automatic vaddr_t random_target(vaddr_t br_pc);
    case ($urandom_range(
        0, 3
    ))
      0: return br_pc + 39'($signed(12'($urandom())) * 2);
      1: return br_pc + 39'($signed(20'($urandom())) * 2);
      2: return br_pc + 39'($signed(21'($urandom())) * 2);
      default: return {$urandom(), $urandom()} & 39'h7F_FFFF_FFFE;
    endcase
  endfunction

  task automatic random_training();
    vaddr_t windows[4];
    int fills = 0;
    int in_place = 0;
    int quiet = 0;
    foreach (windows[i]) windows[i] = {$urandom(), $urandom()} & 39'h7F_FFFF_FFE0;
    windows[3] = windows[2] ^ 39'h20;  // same row, other bank
    @(negedge clk);
    @(negedge clk);
    for (int n = 0; n < 4000; n++) begin
      bkw_ftq_entry_t e = '0;
      train_result_t exp;
      int end_slot;
      bit match;
      e.block.start_pc = windows[$urandom_range(0, 3)];
      e.block.priv = 2'($urandom_range(0, 1));
      e.block.asid_hash = 4'($urandom_range(0, 1));
      e.block.end_off = 4'($urandom());
      e.block.taken = $urandom_range(0, 5) != 0;
      end_slot = $urandom_range(0, 1);
      for (int s = 0; s < 2; s++) begin
        int off = int'(e.block.end_off);
        if (s < end_slot) off = $urandom_range(0, 15) % (off + 1) - 1;
        if (s > end_slot) off = (off == 15) ? -1 : $urandom_range(off + 1, 15);
        if (off >= 0 && $urandom_range(0, 3) != 0) begin
          vaddr_t br = slot_pc(e.block.start_pc, 4'(off));
          e.block.slot[s] = '{
              valid: 1'b1,
              off: br[4:1],
              br_type: br_type_e'($urandom_range(1, 6)),
              rvc: 1'($urandom()),
              way: 2'(2 * s + $urandom_range(0, 1)),
              target: random_target(br)
          };
          e.outcome.slot[s] = '{
              valid: $urandom_range(0, 7) != 0,
              taken: $urandom_range(0, 7) != 0,
              target: ($urandom_range(0, 1) == 0) ? e.block.slot[s].target : random_target(br)
          };
          e.meta.btb.way_valid[e.block.slot[s].way] = 1'b1;
          e.meta.btb.way_hit[e.block.slot[s].way] = 1'b1;
          e.meta.btb.way_off[e.block.slot[s].way] = br[4:1];
        end
      end
      if ($urandom_range(0, 3) == 0) begin
        vaddr_t br = slot_pc(e.block.start_pc, e.block.end_off);
        e.outcome.extra = '{
            valid: 1'b1,
            off: ($urandom_range(0, 3) != 0) ? e.block.end_off : 4'($urandom()),
            br_type: br_type_e'($urandom_range(1, 6)),
            rvc: 1'($urandom()),
            taken: $urandom_range(0, 3) != 0,
            target: random_target(br)
        };
      end
      e.outcome.trap = $urandom_range(0, 9) == 0;
      for (int w = 0; w < NumWays; w++) begin
        if ($urandom_range(0, 3) == 0) e.meta.btb.way_valid[w] = 1'($urandom());
        if (e.meta.btb.way_valid[w] && $urandom_range(0, 3) == 0) begin
          e.meta.btb.way_hit[w] = 1'($urandom());
          e.meta.btb.way_off[w] = ($urandom_range(0, 1) == 0) ? e.block.end_off : 4'($urandom());
        end
        if (!e.meta.btb.way_valid[w]) e.meta.btb.way_hit[w] = 1'b0;
      end
      for (int k = 0; k < NumFwd; k++) begin
        train_fwd[k] = '0;
        if ($urandom_range(0, 5) == 0) begin
          vaddr_t pc = windows[$urandom_range(0, 3)];
          train_fwd[k] = record(
              $urandom_range(
                  0, 3
              ),
              pc,
              ($urandom_range(
                  0, 1
              ) == 0) ? int'(e.block.end_off) : $urandom_range(
                  0, 15
              ),
              br_type_e'($urandom_range(
                  0, 6
              )),
              random_target(
                  slot_pc(pc, e.block.end_off)
              ),
              2'($urandom_range(
                  0, 1
              )),
              4'($urandom_range(
                  0, 1))
          );
        end
      end
      train_entry = e;
      #1;
      exp   = train_model(e, train_fwd);
      match = train_wr.valid == exp.valid && (!exp.valid ||
          (train_wr.set == exp.wr.set && train_wr.way_en == exp.wr.way_en &&
           train_wr.entry == exp.wr.entry && train_wr.move == '0));
      check(match, "random BTB training");
      if (exp.valid) begin
        check(train_wr.replace == exp.wr.replace,
              "random BTB training marks exactly the fills over a valid way with replace");
      end
      if (!match && failed <= MaxReports) begin
        $display("  got %p", train_wr);
        $display("  exp %p", exp.wr);
      end
      if (exp.valid && exp.from_victim) fills++;
      else if (exp.valid) in_place++;
      else quiet++;
      @(negedge clk);
    end
    check(fills > 100 && in_place > 100 && quiet > 100, $sformatf(
          "random training reached victims (%0d), other writes (%0d), no write (%0d)",
          fills,
          in_place,
          quiet
          ));
  endtask

  // MAIN
  initial begin
    rd = '0;
    wr = '0;
    sweep = '0;
    vic_rd = '0;
    rec = '0;
    epoch = '0;
    hold = 1'b0;
    train_entry = '0;
    train_fwd = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    full_sweep();
    directed_lookup();
    directed_tag_fold();
    directed_multihit();
    sweep_meets_fill();
    directed_asid_sweep();
    reset_mid_traffic();
    random_traffic();
    directed_buffer();
    directed_clear();
    directed_victim();
    random_buffer_traffic();
    check(formed_cuts > 20 && formed_clears > 20 && formed_wraps > 0, $sformatf(
          "block formation reached cut blocks (%0d), clears (%0d), cuts into the next window (%0d)",
          formed_cuts,
          formed_clears,
          formed_wraps
          ));
    directed_training();
    directed_back_to_back_fills();
    random_training();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_btb failed");
    end
    $finish;
  end

endmodule
