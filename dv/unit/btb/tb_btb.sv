// Main BTB with its L2 candidates, row writes and side reads against a model and directed cases.
module tb_btb;
  import bkw_pkg::BKW_CFG, bkw_pkg::vaddr_t, bkw_pkg::off_t, bkw_pkg::priv_t, bkw_pkg::asid_hash_t,
      bkw_pkg::br_type_e, bkw_pkg::bkw_slot_t, bkw_pkg::bkw_spec_op_t, bkw_pkg::bkw_btb_entry_t,
      bkw_pkg::bkw_btb_wr_t, bkw_pkg::bkw_btb_row_t, bkw_pkg::bkw_vic_rd_t, bkw_pkg::bkw_l2_entry_t,
      bkw_pkg::bkw_l2_resp_t, bkw_pkg::bkw_rd_req_t, bkw_pkg::bkw_btb_resp_t, bkw_pkg::bkw_sweep_t,
      bkw_pkg::BR_NONE, bkw_pkg::BR_COND, bkw_pkg::BR_JUMP, bkw_pkg::BR_CALL, bkw_pkg::BR_RET,
      bkw_pkg::BR_IND, bkw_pkg::BR_INDCALL, bkw_pkg::GRP_BTB, bkw_pkg::GRP_L2;
  import bkw_ref_rules_pkg::*;

  localparam int RandomCycles = 20000;
  localparam int WatchdogCycles = 90000;
  localparam int MaxReports = 20;
  localparam int NumSets = BKW_CFG.btb_sets;
  localparam int NumWays = BKW_CFG.btb_ways;
  localparam int NumL2Ways = BKW_CFG.l2_ways;
  localparam int SweepRows = NumSets / 2;

  typedef bkw_btb_entry_t row_t[NumWays];

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  bkw_rd_req_t rd;
  bkw_btb_resp_t resp;
  bkw_btb_wr_t wr;
  bkw_sweep_t sweep;
  bkw_l2_resp_t l2;
  logic l2_load;
  bkw_vic_rd_t vic_rd;
  bkw_btb_row_t side_row;
  bkw_btb_row_t s1_row;
  logic busy;

  bkw_btb dut (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .rd_i      (rd),
      .resp_o    (resp),
      .wr_i      (wr),
      .sweep_i   (sweep),
      .l2_i      (l2),
      .l2_load_o (l2_load),
      .vic_rd_i  (vic_rd),
      .side_row_o(side_row),
      .s1_row_o  (s1_row),
      .busy_o    (busy)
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

    // Every enabled lane of the row, short ways keeping 12 target bits
    function void write(bkw_btb_wr_t w);
      for (int way = 0; way < NumWays; way++) begin
        bkw_btb_entry_t e = w.entry[way];
        if (!w.way_en[way]) continue;
        if (way < 2) e.target[19:12] = '0;
        mem[w.set][way] = e;
      end
    endfunction

    function row_t row(int set);
      row_t r;
      foreach (r[w]) r[w] = mem[set][w];
      return r;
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
  endclass

  btb_model model = new();

  // SLOT MODEL
  // Walks the offsets upward from the start. At each offset the highest hitting main way is
  // used, else the highest hitting L2 way when the L2 ways count.
  function automatic bkw_btb_resp_t lookup(vaddr_t pc, priv_t priv, asid_hash_t ah, row_t row,
                                           bkw_l2_resp_t l2_resp, bit use_l2);
    bkw_btb_resp_t r = '0;
    int start = int'(pc[4:1]);
    int order[$];
    bit from_l2[$];
    r.valid = 1'b1;
    r.meta.l2_read = l2_resp.valid;
    for (int w = 0; w < NumWays; w++) begin
      r.meta.way_valid[w] = row[w].br_type != BR_NONE;
      r.meta.way_hit[w] = r.meta.way_valid[w] && row[w].tag == btb_model::tag_of(pc) &&
          row[w].priv == priv && row[w].asid_hash == ah;
      r.meta.way_off[w] = row[w].off;
    end
    for (int o = start; o < 16; o++) begin
      int pick = -1;
      int l2_pick = -1;
      for (int w = 0; w < NumWays; w++) begin
        if (r.meta.way_hit[w] && int'(row[w].off) == o) pick = w;
      end
      for (int w = 0; w < NumL2Ways; w++) begin
        bkw_l2_entry_t e = l2_resp.entry[w];
        if (use_l2 && l2_resp.valid && e.br_type != BR_NONE && e.tag == btb_model::tag_of(pc) &&
            e.priv == priv && e.asid_hash == ah && int'(e.off) == o) begin
          l2_pick = w;
        end
      end
      if (pick >= 0) begin
        order.push_back(pick);
        from_l2.push_back(0);
      end else if (l2_pick >= 0) begin
        order.push_back(l2_pick);
        from_l2.push_back(1);
      end
    end
    for (int s = 0; s < 2 && s < order.size(); s++) begin
      logic [19:0] field;
      int k;
      r.slot[s].valid = 1'b1;
      if (from_l2[s]) begin
        bkw_l2_entry_t e = l2_resp.entry[order[s]];
        r.slot[s].off = e.off;
        r.slot[s].br_type = e.br_type;
        r.slot[s].rvc = e.rvc;
        r.slot[s].way = '0;
        field = e.target;
        k = e.long_form ? 20 : 12;
        r.meta.slot_l2[s] = 1'b1;
      end else begin
        bkw_btb_entry_t e = row[order[s]];
        r.slot[s].off = e.off;
        r.slot[s].br_type = e.br_type;
        r.slot[s].rvc = e.rvc;
        r.slot[s].way = 2'(order[s]);
        field = e.target;
        k = btb_model::target_bits(order[s]);
      end
      r.slot[s].target = btb_model::rebuild({pc[38:5], r.slot[s].off, 1'b0}, field, k);
    end
    r.cut = order.size() > 2;
    return r;
  endfunction

  // MIRRORS OF THE HELD STATE
  bit held_valid = 0;  // the response register
  bit held_first = 0;  // first cycle after the read
  bit l2_open = 0;  // no L2 sweep or park since the read
  bit held_l2_read = 0;  // the held block made its L2 read
  vaddr_t held_pc = '0;
  priv_t held_priv = '0;
  asid_hash_t held_ah = '0;
  int held_set = 0;
  row_t held_row;
  bit busy_prev_read = 0;
  bit side_valid = 0;
  int side_set = 0;
  row_t side_snap;

  function automatic void clear_mirrors();
    held_valid = 0;
    held_first = 0;
    l2_open = 0;
    held_l2_read = 0;
    busy_prev_read = 0;
    side_valid = 0;
    l2 = '0;
  endfunction

  function automatic bkw_btb_resp_t expect_resp();
    bkw_btb_resp_t r = '0;
    if (!held_valid || sweep.active[GRP_BTB]) return r;
    r = lookup(held_pc, held_priv, held_ah, held_row, l2, l2_open && !group_closed(sweep, GRP_L2));
    r.meta.l2_read = held_first ? l2.valid : held_l2_read;
    return r;
  endfunction

  function automatic void compare_resp(bkw_btb_resp_t exp, string what);
    bit ok = resp.valid == exp.valid && resp.cut == exp.cut &&
             resp.meta.way_valid == exp.meta.way_valid && resp.meta.way_hit == exp.meta.way_hit &&
             resp.meta.l2_read == exp.meta.l2_read && resp.meta.slot_l2 == exp.meta.slot_l2;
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

  function automatic bit row_equal(bkw_btb_row_t got, row_t exp);
    for (int w = 0; w < NumWays; w++) begin
      if (got.entry[w] != exp[w]) return 0;
    end
    return 1;
  endfunction

  int l2_slots_seen = 0;
  int l2_beaten_seen = 0;
  int l2_loads_seen = 0;
  int side_checks = 0;
  int s1_row_checks = 0;

  // Every output against the mirrors, in the cycle's current inputs
  function automatic void check_outputs(string when);
    bkw_btb_resp_t exp = expect_resp();
    bit s1_valid = held_first && !sweep.active[GRP_BTB];
    compare_resp(exp, {"BTB response ", when});
    check(l2_load == (held_first && exp.meta.slot_l2 != '0), {"l2_load_o ", when});
    check(s1_row.valid == s1_valid, {"s1_row_o valid ", when});
    if (s1_valid) begin
      check(int'(s1_row.set) == held_set && row_equal(s1_row, held_row), {"s1_row_o row ", when});
      s1_row_checks++;
    end
    check(side_row.valid == side_valid, {"side_row_o valid ", when});
    if (side_valid) begin
      check(int'(side_row.set) == side_set && row_equal(side_row, side_snap),
            $sformatf("side_row_o row of set %0d %s", side_set, when));
      side_checks++;
    end
    check(busy == (rd.valid || wr.valid || vic_rd.valid || sweep.active[GRP_BTB] ||
                   busy_prev_read || side_valid), {"busy_o ", when});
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
  // Inputs change at the falling edge, and the L2 ways of a read arrive just after the rising
  // edge that ends it, as a RAM output does. The outputs are checked before and after each
  // rising edge, and the model takes the writes of a cycle after its reads were taken.
  bkw_rd_req_t next_rd = '0;
  bkw_btb_wr_t next_wr = '0;
  bkw_sweep_t next_sweep = '0;
  bkw_vic_rd_t next_vic = '0;
  bkw_l2_resp_t next_l2 = '0;
  bit asid_second = 0;  // second cycle of a row of the ASID sweep
  vaddr_t form_base = '0;

  task automatic step();
    bit sweeping;
    bit l2_closed;
    bit read_en;
    row_t rd_snap;
    row_t vic_snap;
    bkw_btb_resp_t exp;
    @(negedge clk);
    rd = next_rd;
    wr = next_wr;
    sweep = next_sweep;
    vic_rd = next_vic;
    sweeping = sweep.active[GRP_BTB];
    l2_closed = group_closed(sweep, GRP_L2);
    read_en = rd.valid && !sweeping;
    #1;
    check_outputs("before the edge");
    exp = expect_resp();
    if (exp.meta.slot_l2 != '0) l2_slots_seen++;
    if (held_first && exp.meta.slot_l2 != '0) l2_loads_seen++;
    if (read_en) rd_snap = model.row(btb_model::set_of(rd.pc));
    if (vic_rd.valid) vic_snap = model.row(int'(vic_rd.set));
    @(posedge clk);
    if (rd.valid || sweeping) held_valid = read_en;
    if (rd.valid || l2_closed) l2_open = !l2_closed;
    if (held_first) held_l2_read = l2.valid;
    held_first = read_en;
    if (read_en) begin
      held_pc = rd.pc;
      held_priv = rd.priv;
      held_ah = rd.asid_hash;
      held_set = btb_model::set_of(rd.pc);
      held_row = rd_snap;
      l2 = next_l2;
    end else if (rd.valid) begin
      l2 = '0;
    end
    busy_prev_read = rd.valid;
    side_valid = vic_rd.valid;
    if (vic_rd.valid) begin
      side_set = int'(vic_rd.set);
      side_snap = vic_snap;
    end
    if (sweeping && sweep.asid_only) begin
      if (asid_second) model.sweep_asid(int'(sweep.row), sweep.asid_hash);
    end else if (sweeping) begin
      model.sweep(int'(sweep.row));
    end else if (wr.valid) begin
      model.write(wr);
    end
    asid_second = sweeping && sweep.asid_only && !asid_second;
    #1;
    check_outputs("after the edge");
    if (read_en) form_base = rd.pc;
    form_pc   = form_base;
    form_slot = resp.slot;
    form_cut  = resp.cut;
    form_dir  = 2'($urandom());
    #1;
    check_form("block formed from the held response");
    next_rd = '0;
    next_wr = '0;
    next_sweep = '0;
    next_vic = '0;
    next_l2 = '0;
  endtask

  function automatic bkw_btb_entry_t make_entry(vaddr_t pc, int off, br_type_e kind, logic rvc,
                                                vaddr_t target, priv_t priv, asid_hash_t ah);
    return '{
        tag: btb_model::tag_of(pc),
        priv: priv,
        asid_hash: ah,
        off: 4'(off),
        br_type: kind,
        rvc: rvc,
        target: target[20:1]
    };
  endfunction

  // A row write of one to four ways, mostly in the common context
  function automatic bkw_btb_wr_t random_row_write(vaddr_t pc, bit odd_context);
    bkw_btb_wr_t w = '0;
    w.valid = 1'b1;
    w.set = 10'(btb_model::set_of(pc));
    w.way_en = 4'($urandom_range(1, 15));
    for (int way = 0; way < NumWays; way++) begin
      w.entry[way].tag = btb_model::tag_of(pc);
      w.entry[way].priv = (odd_context && $urandom_range(0, 9) == 0) ? 2'($urandom()) : 2'd1;
      w.entry[way].asid_hash = (odd_context && $urandom_range(0, 9) == 0) ? 4'($urandom()) : 4'h5;
      w.entry[way].off = 4'($urandom());
      w.entry[way].br_type = br_type_e'($urandom_range(0, 6));
      w.entry[way].rvc = 1'($urandom());
      w.entry[way].target = 20'($urandom());
    end
    return w;
  endfunction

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
    next_wr.way_en[way] = 1'b1;
    next_wr.entry[way] = make_entry(pc, off, kind, rvc, target, priv, ah);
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
    clear_mirrors();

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
    next_wr.way_en[1] = 1'b1;
    next_wr.entry[1] = '{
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
    next_wr.way_en[1] = 1'b1;
    next_wr.entry[1] = make_entry(WinB, 7, BR_JUMP, 1'b0, WinB + 39'h60, 2'd2, 4'hA);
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
        next_wr = random_row_write(wpc, 1);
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

  // ROW WRITES
  // One write fills all four ways of a set, both RAMs of the bank at once, and a later write
  // changes only its enabled lanes.
  localparam vaddr_t WinR = 39'h0B_5A5A_3320;

  task automatic directed_row_write();
    bkw_btb_wr_t w = '0;
    w.valid = 1'b1;
    w.set = 10'(btb_model::set_of(WinR));
    w.way_en = 4'b1111;
    w.entry[0] = make_entry(WinR, 1, BR_COND, 1'b0, WinR + 39'h40, 2'd1, 4'h7);
    w.entry[1] = make_entry(WinR, 4, BR_COND, 1'b1, WinR - 39'h40, 2'd1, 4'h7);
    w.entry[2] = make_entry(WinR, 8, BR_CALL, 1'b0, WinR + 39'h4_0000, 2'd1, 4'h7);
    w.entry[3] = make_entry(WinR, 12, BR_JUMP, 1'b0, WinR - 39'h4_0000, 2'd1, 4'h7);
    next_wr = w;
    step();
    get(WinR, 2'd1, 4'h7);
    check(resp.meta.way_hit == 4'b1111 && resp.slot[0].off == 4'd1 && resp.slot[1].off == 4'd4 &&
          resp.cut && s1_row.valid, "a four-way row write fills both RAMs of the bank");
    get(WinR | 39'(5 << 1), 2'd1, 4'h7);
    check(resp.slot[0].target == slot_pc(WinR, 4'd8) + 39'h4_0000 - 39'd16 &&
          resp.slot[1].way == 2'd3, "long ways of the row write rebuild their targets");

    // ways 0 and 3 change, 1 and 2 keep their entries
    w.way_en = 4'b1001;
    w.entry[0] = make_entry(WinR, 2, BR_JUMP, 1'b0, WinR + 39'h80, 2'd1, 4'h7);
    w.entry[1] = '0;
    w.entry[2] = '0;
    w.entry[3] = make_entry(WinR, 14, BR_RET, 1'b1, WinR, 2'd1, 4'h7);
    next_wr = w;
    step();
    get(WinR, 2'd1, 4'h7);
    check(resp.meta.way_hit == 4'b1111 && resp.meta.way_off == {4'd14, 4'd8, 4'd4, 4'd2},
          "a partial row write changes only its enabled ways");

    // a valid write without an enabled way changes nothing
    w.way_en = 4'b0000;
    w.entry[1] = make_entry(WinR, 9, BR_JUMP, 1'b0, WinR, 2'd1, 4'h7);
    next_wr = w;
    step();
    get(WinR, 2'd1, 4'h7);
    check(resp.meta.way_off[1] == 4'd4, "a row write without enabled ways writes nothing");

    // the other set of the row and the other bank are untouched
    get(WinR ^ 39'h20, 2'd1, 4'h7);
    check(resp.meta.way_hit == '0, "a row write leaves the other set alone");
  endtask

  // L2 CANDIDATES
  localparam vaddr_t WinL = 39'h33_9876_5400;

  function automatic bkw_l2_entry_t l2_entry(vaddr_t pc, int off, br_type_e kind, logic rvc,
                                             vaddr_t target, logic long_form, priv_t priv,
                                             asid_hash_t ah);
    return '{
        tag: btb_model::tag_of(pc),
        priv: priv,
        asid_hash: ah,
        off: 4'(off),
        br_type: kind,
        rvc: rvc,
        long_form: long_form,
        target: long_form ? target[20:1] : {8'h00, target[12:1]}
    };
  endfunction

  bkw_l2_resp_t l2_set_up;

  task automatic get_l(int start);
    next_l2 = l2_set_up;
    get(WinL | 39'(start << 1), 2'd1, 4'hC);
  endtask

  task automatic idle();
    step();
  endtask

  task automatic directed_l2();
    vaddr_t br_pc;
    vaddr_t target;
    next_sweep.active[GRP_BTB] = 1'b1;
    next_sweep.row = 9'(btb_model::set_of(WinL) >> 1);
    step();

    // an L2 way at 3, a main way at 5 beating the L2 way at 5, and an L2 way at 9 that cuts
    put(WinL, 1, 5, BR_JUMP, 1'b0, WinL + 39'h200, 2'd1, 4'hC);
    l2_set_up = '0;
    l2_set_up.valid = 1'b1;
    l2_set_up.entry[0] = l2_entry(WinL, 5, BR_COND, 1'b0, WinL + 39'h80, 1'b0, 2'd1, 4'hC);
    l2_set_up.entry[2] = l2_entry(WinL, 3, BR_CALL, 1'b0, slot_pc(WinL, 4'd3) + 39'h9_0000, 1'b1,
                                  2'd1, 4'hC);
    l2_set_up.entry[3] = l2_entry(WinL, 9, BR_RET, 1'b1, WinL + 39'h20, 1'b0, 2'd1, 4'hC);
    get_l(0);
    check(resp.slot[0].off == 4'd3 && resp.slot[0].way == 2'd0 && resp.meta.slot_l2 == 2'b01 &&
          resp.slot[0].target == slot_pc(WinL, 4'd3) + 39'h9_0000 &&
          resp.slot[1].off == 4'd5 && resp.slot[1].way == 2'd1 &&
          resp.slot[1].br_type == BR_JUMP && resp.cut && resp.meta.l2_read &&
          resp.meta.way_hit == 4'b0010, "main way beats the L2 way at 5, L2 slots at 3 and 9");
    check(l2_load, "l2_load_o in the first S1 cycle");
    idle();
    check(!l2_load && resp.meta.slot_l2 == 2'b01, "l2_load_o only in the first cycle");
    idle();
    check(!l2_load && resp.valid && resp.meta.l2_read, "the held block keeps its L2 slots");

    // start offsets
    get_l(4);
    check(resp.slot[0].off == 4'd5 && resp.meta.slot_l2 == 2'b10 && resp.slot[1].off == 4'd9 &&
          resp.slot[1].way == 2'd0 && !resp.cut && l2_load, "start 4, L2 slot 1");
    get_l(6);
    check(resp.slot[0].off == 4'd9 && resp.meta.slot_l2 == 2'b01 && !resp.slot[1].valid,
          "start 6 leaves the L2 return");
    get_l(10);
    check(!resp.slot[0].valid && resp.meta.slot_l2 == '0 && !l2_load && resp.meta.l2_read,
          "start 10 leaves no slot and no load");

    // between two L2 ways at one offset the higher one wins
    l2_set_up.entry[1] = l2_entry(WinL, 9, BR_JUMP, 1'b0, WinL + 39'h400, 1'b1, 2'd1, 4'hC);
    get_l(6);
    check(resp.slot[0].br_type == BR_RET, "L2 way 3 beats L2 way 1 at one offset");
    l2_set_up.entry[3].br_type = BR_NONE;
    get_l(6);
    check(resp.slot[0].br_type == BR_JUMP && resp.slot[0].target == WinL + 39'h400,
          "an invalid L2 way is no candidate");

    // context and tag of the L2 ways
    get(WinL, 2'd3, 4'hC);
    check(resp.meta.slot_l2 == '0, "no L2 slot without an L2 read");
    next_l2 = l2_set_up;
    get(WinL, 2'd3, 4'hC);
    check(!resp.slot[0].valid && resp.meta.l2_read, "L2 privilege mismatch");
    next_l2 = l2_set_up;
    get(WinL, 2'd1, 4'hD);
    check(!resp.slot[0].valid, "L2 ASID hash mismatch");
    next_l2 = l2_set_up;
    get(WinL ^ 39'h2_0000_0000, 2'd1, 4'hC);
    check(!resp.slot[0].valid && resp.meta.way_valid == 4'b0010, "L2 tag mismatch");

    // a main way of another context does not shadow the L2 way at its offset
    put(WinL, 2, 3, BR_IND, 1'b0, WinL, 2'd2, 4'hC);
    get_l(0);
    check(resp.slot[0].off == 4'd3 && resp.meta.slot_l2[0] && resp.meta.way_valid == 4'b0110,
          "a main way of another context shadows no L2 way");
    put(WinL, 2, 3, BR_IND, 1'b0, WinL, 2'd1, 4'hC);
    get_l(0);
    check(resp.slot[0].off == 4'd3 && resp.slot[0].way == 2'd2 && resp.meta.slot_l2 == '0 &&
          !l2_load, "a hitting main way takes the offset from the L2");

    // an L2 sweep voids the L2 slots from its first cycle on, the main slots stay
    put(WinL, 2, 3, BR_NONE, 1'b0, WinL, 2'd1, 4'hC);
    get_l(0);
    check(resp.meta.slot_l2 == 2'b01, "L2 sweep case setup");
    next_sweep.active[GRP_L2] = 1'b1;
    step();
    check(resp.valid && resp.meta.slot_l2 == '0 && resp.slot[0].off == 4'd5 &&
          resp.slot[0].way == 2'd1 && !resp.slot[1].valid && !resp.cut,
          "L2 sweep leaves the held block its main slot");
    idle();
    check(resp.valid && resp.meta.slot_l2 == '0 && resp.meta.l2_read,
          "L2 slots stay void after the L2 sweep");
    get_l(0);
    check(resp.meta.slot_l2 == 2'b01, "the next read takes L2 slots again");

    // a park voids the L2 slots from its first cycle on, and the read flag stays
    idle();
    next_sweep.off[GRP_L2] = 1'b1;
    step();
    check(resp.valid && resp.meta.slot_l2 == '0 && resp.slot[0].off == 4'd5 && resp.meta.l2_read,
          "L2 park leaves the held block its main slot and its read flag");
    l2.valid = 1'b0;
    next_sweep.off[GRP_L2] = 1'b1;
    step();
    check(resp.valid && resp.meta.slot_l2 == '0 && resp.meta.l2_read,
          "the read flag stays after the L2 drops its response");
    get_l(0);
    check(resp.meta.slot_l2 == 2'b01, "a read after the park takes L2 slots again");
    next_sweep.active[GRP_BTB] = 1'b1;
    next_sweep.row = 9'd3;
    step();
    check(!resp.valid && !resp.slot[0].valid && resp.meta.slot_l2 == '0 && !resp.meta.l2_read,
          "BTB sweep voids the L2 slots");
    idle();
    check(!resp.valid && resp.meta.slot_l2 == '0, "L2 slots stay void after the BTB sweep");

    // an L2 read in the cycle of an L2 sweep gives no slot, and a read in a BTB sweep nothing
    next_sweep.active[GRP_L2] = 1'b1;
    get_l(0);
    check(resp.valid && resp.meta.slot_l2 == '0 && !l2_load, "read in an L2 sweep cycle");
    next_sweep.active[GRP_BTB] = 1'b1;
    next_sweep.row = 9'd3;
    get_l(0);
    check(!resp.valid && !s1_row.valid, "read in a BTB sweep cycle");

    // L2 slots alone, with short and long target edges
    l2_set_up = '0;
    l2_set_up.valid = 1'b1;
    br_pc = slot_pc(WinL, 4'd15);
    target = br_pc - 39'(2 * 2048);
    l2_set_up.entry[0] = l2_entry(WinL, 15, BR_COND, 1'b0, target, 1'b0, 2'd1, 4'hC);
    br_pc = slot_pc(WinL, 4'd7);
    l2_set_up.entry[1] = l2_entry(WinL, 7, BR_COND, 1'b0, br_pc + 39'(2 * 2047), 1'b0, 2'd1,
                                  4'hC);
    l2_set_up.entry[2] = l2_entry(WinL, 11, BR_JUMP, 1'b1, slot_pc(WinL, 4'd11) - 39'(2 ** 20),
                                  1'b1, 2'd1, 4'hC);
    l2_set_up.entry[3] = l2_entry(WinL, 13, BR_CALL, 1'b0,
                                  slot_pc(WinL, 4'd13) + 39'(2 * (2 ** 19 - 1)), 1'b1, 2'd1, 4'hC);
    put(WinL, 1, 5, BR_NONE, 1'b0, WinL, 2'd1, 4'hC);
    get_l(0);
    check(resp.meta.way_hit == '0 && resp.meta.slot_l2 == 2'b11 && resp.slot[0].off == 4'd7 &&
          resp.slot[0].target == slot_pc(WinL, 4'd7) + 39'(2 * 2047) &&
          resp.slot[1].target == slot_pc(WinL, 4'd11) - 39'(2 ** 20) && resp.cut,
          "two L2 slots with a main set that misses");
    get_l(12);
    check(resp.slot[0].target == slot_pc(WinL, 4'd13) + 39'(2 * (2 ** 19 - 1)) &&
          resp.slot[1].target == slot_pc(WinL, 4'd15) - 39'(2 * 2048) && !resp.cut,
          "long and short L2 target edges");
    form_with(2'b00, WinL | 39'(12 << 1));
    check(form_taken && form_end_off == 4'd13, "an L2 call slot forms a taken block");
  endtask

  // SIDE READS
  // Whole rows of either bank, while the S1 block's data of the same bank stays in place
  task automatic vic(int set);
    next_vic = '{valid: 1'b1, set: 10'(set)};
  endtask

  task automatic directed_victim();
    int set = btb_model::set_of(WinB);
    int other = set ^ 1;
    int checks_before = side_checks;
    put_way(0, 2, BR_COND, 1'b0, WinB + 39'h40);
    put_way(1, 6, BR_JUMP, 1'b1, WinB - 39'h80);
    put_way(2, 9, BR_CALL, 1'b0, WinB + 39'h6_0000);
    put_way(3, 12, BR_IND, 1'b0, WinB - 39'h7_0000);
    put(WinB ^ 39'h20, 3, 4, BR_RET, 1'b1, WinB, 2'd0, 4'h1);
    get_at(0);
    check(resp.slot[0].off == 4'd2 && resp.slot[1].off == 4'd6 && resp.cut, "victim case setup");

    // the held block's set while S1 holds, then the other bank
    vic(set);
    step();
    check(side_row.valid && side_row.entry[1].target == (20'((WinB - 39'h80) >> 1) & 20'hFFF) &&
          side_row.entry[2].target == 20'((WinB + 39'h6_0000) >> 1),
          "side row keeps the stored fields, short ones zero-extended");
    check(resp.slot[0].off == 4'd2 && resp.slot[0].target == WinB + 39'h40,
          "S1 data stays over a side read of its set");
    vic(set);
    step();
    vic(other);
    step();
    check(side_row.entry[3].br_type == BR_RET && side_row.entry[3].off == 4'd4,
          "side read of the other bank");
    idle();
    check(!side_row.valid, "side row valid only in the cycle after the read");

    // the cycle right after the S1 read, beside a write and a read of the other bank
    get_at(0);
    vic(set);
    next_wr.valid = 1'b1;
    next_wr.set = 10'(other);
    next_wr.way_en = 4'b0010;
    next_wr.entry[1] = make_entry(WinB ^ 39'h20, 8, BR_JUMP, 1'b0, WinB, 2'd0, 4'h1);
    step();
    check(resp.slot[0].off == 4'd2 && s1_row.valid == 1'b0, "side read beside a write");
    vic(set);
    next_rd = '{valid: 1'b1, pc: WinB ^ 39'h20, priv: 2'd0, asid_hash: 4'h1};
    step();
    check(resp.slot[0].br_type == BR_RET && resp.slot[1].off == 4'd8 && side_row.valid,
          "a read of the other bank beside a side read");
    vic(set);
    step();
    check(resp.slot[0].br_type == BR_RET, "S1 data of the other bank stays");
    check(side_checks > checks_before + 8, "every side read was checked");
  endtask

  // RANDOM TRAFFIC WITH THE L2
  // Reads, multi-way row writes, side reads and sweeps of both groups, with L2 ways that hit
  // the block mostly at offsets of its main ways.
  function automatic bkw_l2_resp_t random_l2(vaddr_t pc, priv_t priv, asid_hash_t ah);
    bkw_l2_resp_t r = '0;
    row_t row = model.row(btb_model::set_of(pc));
    r.valid = $urandom_range(0, 3) != 0;
    for (int w = 0; w < NumL2Ways; w++) begin
      if ($urandom_range(0, 3) == 0) continue;
      r.entry[w].tag = ($urandom_range(0, 7) == 0) ? 8'($urandom()) : btb_model::tag_of(pc);
      r.entry[w].priv = ($urandom_range(0, 9) == 0) ? 2'($urandom()) : priv;
      r.entry[w].asid_hash = ($urandom_range(0, 9) == 0) ? 4'($urandom()) : ah;
      r.entry[w].off = $urandom_range(0, 1) ? row[$urandom_range(0, 3)].off : 4'($urandom());
      r.entry[w].br_type = br_type_e'($urandom_range(0, 6));
      r.entry[w].rvc = 1'($urandom());
      r.entry[w].long_form = 1'($urandom());
      r.entry[w].target = 20'($urandom());
    end
    return r;
  endfunction

  task automatic random_l2_traffic();
    vaddr_t wins[8];
    int sweep_left = 0;
    int sweep_row = 0;
    int sweep_kind = 0;
    int l2_before = l2_slots_seen;
    int loads_before = l2_loads_seen;
    int side_before = side_checks;
    int rows_before = s1_row_checks;
    foreach (wins[i]) wins[i] = {$urandom(), $urandom()} & 39'h7F_FFFF_FFE0;
    wins[5] = wins[4] ^ 39'h08_0000_0000;  // same set as another window
    for (int n = 0; n < RandomCycles; n++) begin
      priv_t priv = ($urandom_range(0, 9) == 0) ? 2'd0 : 2'd1;
      asid_hash_t ah = ($urandom_range(0, 9) == 0) ? 4'h2 : 4'h5;
      bit closed;
      if (sweep_left == 0 && $urandom_range(0, 799) == 0) begin
        sweep_left = $urandom_range(2, 8);
        sweep_row  = $urandom_range(0, SweepRows - 1);
        sweep_kind = $urandom_range(0, 2);
      end
      if (sweep_left > 0) begin
        next_sweep.active[GRP_BTB] = sweep_kind != 1;
        next_sweep.active[GRP_L2] = sweep_kind != 0;
        next_sweep.row = 9'((sweep_row + sweep_left) % SweepRows);
        sweep_left--;
      end
      closed = next_sweep.active[GRP_BTB] || next_sweep.active[GRP_L2];
      if ($urandom_range(0, 3) != 0) begin
        vaddr_t pc = wins[$urandom_range(0, 7)] | 39'($urandom_range(0, 15) << 1);
        next_rd = '{valid: 1'b1, pc: pc, priv: priv, asid_hash: ah};
        next_l2 = random_l2(pc, priv, ah);
      end
      if ($urandom_range(0, 2) == 0) begin
        next_wr = random_row_write(wins[$urandom_range(0, 7)], 0);
        if (next_rd.valid && next_wr.set[0] == btb_model::set_of(next_rd.pc) % 2) next_wr = '0;
      end
      if ($urandom_range(0, 3) == 0 && !closed) begin
        vic($urandom_range(0, 1) ? btb_model::set_of(wins[$urandom_range(0, 7)]) :
                                   $urandom_range(0, NumSets - 1));
        if ((next_rd.valid && next_vic.set[0] == btb_model::set_of(next_rd.pc) % 2) ||
            (next_wr.valid && next_vic.set[0] == next_wr.set[0])) begin
          next_vic = '0;
        end
      end
      step();
    end
    check(l2_slots_seen - l2_before > 1000 && l2_loads_seen - loads_before > 500 &&
          side_checks - side_before > 1000 && s1_row_checks - rows_before > 1000,
          $sformatf({"random L2 traffic reached L2 slots (%0d), loads (%0d), side rows (%0d), ",
                     "S1 rows (%0d)"}, l2_slots_seen - l2_before, l2_loads_seen - loads_before,
                    side_checks - side_before, s1_row_checks - rows_before));
  endtask

  // MAIN
  initial begin
    rd = '0;
    wr = '0;
    sweep = '0;
    vic_rd = '0;
    l2 = '0;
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
    directed_row_write();
    directed_l2();
    directed_victim();
    random_l2_traffic();
    check(formed_cuts > 20 && formed_clears > 20 && formed_wraps > 0, $sformatf(
          "block formation reached cut blocks (%0d), clears (%0d), cuts into the next window (%0d)",
          formed_cuts,
          formed_clears,
          formed_wraps
          ));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_btb failed");
    end
    $finish;
  end

endmodule
