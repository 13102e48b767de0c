module tb_hist;
  import bkw_pkg::BKW_CFG, bkw_pkg::VaW, bkw_pkg::TageIdxW, bkw_pkg::TageTagMaxW, bkw_pkg::ScIdxW,
      bkw_pkg::IndIdxW, bkw_pkg::IndTagW, bkw_pkg::vaddr_t, bkw_pkg::ghist_ptr_t, bkw_pkg::path_t,
      bkw_pkg::imli_t, bkw_pkg::bkw_leave_t, bkw_pkg::bkw_ras_ckpt_t, bkw_pkg::bkw_spec_t,
      bkw_pkg::bkw_spec_op_t, bkw_pkg::bkw_hist_upd_t;
  import bkw_ref_rules_pkg::*;

  // SETTINGS
  localparam int unsigned Snapshots = 51;
  localparam int unsigned ModelBits = 1024;
  localparam int unsigned RingBits = 1024;
  localparam int unsigned NumLens = 16;
  localparam int unsigned PhaseCycles = 3000;
  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned MaxReports = 10;

  // History lengths and fold widths as listed in the prediction note
  localparam int TageLen[8] = '{4, 8, 17, 35, 73, 150, 310, 640};
  localparam int TageTag[8] = '{7, 7, 8, 8, 9, 9, 10, 10};
  localparam int IndLen[4] = '{8, 16, 32, 64};
  localparam int ScLen[4] = '{6, 12, 24, 48};
  localparam int TageIdxWidth = 10;
  localparam int IndIdxWidth = 6;
  localparam int IndTagWidth = 9;
  localparam int ScIdxWidth = 8;

  // MODEL
  typedef struct packed {
    logic [ModelBits-1:0] hist;  // bit a has age a
    logic [31:0] pushes;
    path_t path;
    imli_t imli;
    bkw_ras_ckpt_t ras;
  } model_t;

  function automatic int len_of(int j);
    if (j < 8) return TageLen[j];
    if (j < 12) return IndLen[j-8];
    return ScLen[j-12];
  endfunction

  function automatic logic [15:0] model_fold(logic [ModelBits-1:0] hist, int len, int width);
    logic [15:0] fold = '0;
    for (int age = 0; age < len; age++) begin
      fold[age%width] ^= hist[age];
    end
    return fold;
  endfunction

  // The return-stack fields of a base are ignored and read back as zero
  function automatic model_t model_apply(model_t m, bkw_spec_op_t op);
    model_t next = m;
    logic [1:0] bits;
    int imli;

    if (op.taken) begin
      bits = ghist_bits(op.br_pc, op.target);
      next.hist = {m.hist[ModelBits-3:0], bits[0], bits[1]};
      next.pushes = m.pushes + 1;
      next.path = {m.path[29:0], op.br_pc[2:1] ^ op.br_pc[4:3]};
    end

    imli = op.imli_clear ? 0 : int'(m.imli);
    if (op.imli_inc && imli < 255) imli++;
    next.imli = imli_t'(imli);
    next.ras  = '0;
    return next;
  endfunction

  function automatic bkw_spec_t model_spec(model_t m);
    bkw_spec_t spec = '0;
    spec.ptr  = ghist_ptr_t'((2 * m.pushes) % RingBits);
    spec.path = m.path;
    spec.imli = m.imli;
    spec.ras  = m.ras;
    for (int t = 0; t < 8; t++) begin
      spec.folds.tage_idx[t]  = TageIdxW'(model_fold(m.hist, TageLen[t], TageIdxWidth));
      spec.folds.tage_tag0[t] = TageTagMaxW'(model_fold(m.hist, TageLen[t], TageTag[t]));
      spec.folds.tage_tag1[t] = TageTagMaxW'(model_fold(m.hist, TageLen[t], TageTag[t] - 1));
    end
    for (int t = 0; t < 4; t++) begin
      spec.folds.ind_idx[t]  = IndIdxW'(model_fold(m.hist, IndLen[t], IndIdxWidth));
      spec.folds.ind_tag0[t] = IndTagW'(model_fold(m.hist, IndLen[t], IndTagWidth));
      spec.folds.ind_tag1[t] = IndTagW'(model_fold(m.hist, IndLen[t], IndTagWidth - 1));
      spec.folds.sc_idx[t]   = ScIdxW'(model_fold(m.hist, ScLen[t], ScIdxWidth));
    end
    return spec;
  endfunction

  // Leaving bits are the bits of age L-1 (with b0) and L-2 (with b1)
  function automatic bkw_leave_t model_leave(model_t m);
    bkw_leave_t leave;
    for (int j = 0; j < NumLens; j++) begin
      leave[j] = {m.hist[len_of(j)-2], m.hist[len_of(j)-1]};
    end
    return leave;
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bkw_hist_upd_t upd = '0;
  bkw_hist_upd_t repair = '0;
  bkw_hist_upd_t s1_upd = '0;
  bkw_spec_t spec;
  bkw_leave_t leave;

  always #1 clk = ~clk;

  bkw_hist #(
      .Cfg(BKW_CFG)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .repair_i(repair),
      .upd_i(upd),
      .s1_upd_i(s1_upd),
      .spec_o(spec),
      .leave_o(leave)
  );

  // SCOREBOARD
  int passed = 0;
  int failed = 0;
  int cycle = 0;

  task automatic check(string what, logic [2047:0] got, logic [2047:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxReports) begin
        $display("FAIL cycle %0d %s: got %0h expected %0h", cycle, what, got, expected);
      end
    end
  endtask

  task automatic check_model(model_t m);
    bkw_spec_t spec_expected = model_spec(m);
    if (spec !== spec_expected) begin
      if (spec.ptr !== spec_expected.ptr) check("ptr", 2048'(spec.ptr), 2048'(spec_expected.ptr));
      if (spec.path !== spec_expected.path)
        check("path", 2048'(spec.path), 2048'(spec_expected.path));
      if (spec.imli !== spec_expected.imli)
        check("imli", 2048'(spec.imli), 2048'(spec_expected.imli));
      if (spec.ras !== spec_expected.ras) check("ras", 2048'(spec.ras), 2048'(spec_expected.ras));
      if (spec.folds !== spec_expected.folds) begin
        check("folds", 2048'(spec.folds), 2048'(spec_expected.folds));
      end
    end else begin
      passed++;
    end
    check("leave", 2048'(leave), 2048'(model_leave(m)));
  endtask

  // STIMULUS
  model_t current;
  model_t snap_model[$];
  bkw_spec_t snap_spec[$];
  bkw_leave_t snap_leave[$];

  int unsigned taken_pct;
  int unsigned repair_pct;
  int unsigned idle_pct;
  int unsigned clear_pct;
  int unsigned inc_pct;
  int unsigned repairs = 0;
  int unsigned deferred_repairs = 0;
  int unsigned chained_repairs = 0;
  model_t repaired;  // state expected on spec_o while repair is driven
  int unsigned oldest_repairs = 0;
  int unsigned s1_overrides = 0;
  int unsigned saturations = 0;

  function automatic vaddr_t random_pc();
    return {$urandom(), $urandom()} & {{(VaW - 1) {1'b1}}, 1'b0};
  endfunction

  function automatic bkw_spec_op_t random_op();
    bkw_spec_op_t op;
    op.valid = 1'b1;
    op.taken = ($urandom_range(99) < taken_pct);
    op.br_pc = random_pc();
    op.target = random_pc();
    op.call = op.taken && $urandom_range(7) == 0;
    op.ret = op.taken && !op.call && $urandom_range(7) == 0;
    op.ret_addr = op.br_pc + 4;
    op.imli_clear = ($urandom_range(99) < clear_pct);
    op.imli_inc = ($urandom_range(99) < inc_pct);
    return op;
  endfunction

  function automatic bkw_ras_ckpt_t random_ras();
    return bkw_ras_ckpt_t'({$urandom(), $urandom()});
  endfunction

  // Random payload of every field, valid included
  function automatic bkw_hist_upd_t random_update();
    logic [$bits(bkw_hist_upd_t)-1:0] noise;
    for (int i = 0; i < $bits(noise); i += 32) begin
      noise = {noise, $urandom()};
    end
    return bkw_hist_upd_t'(noise);
  endfunction

  // The S1 port is idle but carries a random payload that must be ignored
  task automatic quiet_s1();
    s1_upd = random_update();
    s1_upd.valid = 1'b0;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    upd = '0;
    repair = '0;
    s1_upd = '0;
    current = '0;
    snap_model.delete();
    snap_spec.delete();
    snap_leave.delete();
    repeat (2) @(negedge clk);
    check_model(current);
    rst_n = 1'b1;
  endtask

  // One cycle: drive at the falling edge, model at the rising edge
  task automatic step_normal(bkw_spec_op_t op);
    bkw_ras_ckpt_t ras = random_ras();
    quiet_s1();
    snap_model.push_back(current);
    snap_spec.push_back(spec);
    snap_leave.push_back(leave);
    if (snap_model.size() > Snapshots) begin
      void'(snap_model.pop_front());
      void'(snap_spec.pop_front());
      void'(snap_leave.pop_front());
    end
    upd.valid = 1'b1;
    upd.base = spec;
    upd.base.ras = ras;
    upd.leave = leave;
    upd.op = op;
    current = model_apply(current, op);
  endtask

  task automatic step_repair(int unsigned depth, bkw_spec_op_t op);
    int unsigned   keep = snap_model.size() - depth;
    bkw_ras_ckpt_t ras = random_ras();
    upd.valid = 1'b1;
    upd.base = snap_spec[keep-1];
    upd.base.ras = ras;
    upd.leave = snap_leave[keep-1];
    upd.op = op;
    current = model_apply(snap_model[keep-1], op);

    // Half of the overrides come as S1 redirects, beside an update of the
    // other port from spec_o (the block that S0 fires) that the redirect replaces
    quiet_s1();
    if ($urandom_range(1) == 1) begin
      s1_upd = upd;
      upd = random_update();
      upd.base = spec;
      upd.leave = leave;
      upd.op = random_op();
      s1_overrides++;
    end

    // The repaired entry keeps its checkpoint and every younger one goes
    while (snap_model.size() > keep) begin
      void'(snap_model.pop_back());
      void'(snap_spec.pop_back());
      void'(snap_leave.pop_back());
    end
    repairs++;
    if (depth == Snapshots - 1) oldest_repairs++;
  endtask

  // Repair through repair_i. The repaired state shows on spec_o in the same
  // cycle, and a chained update builds on it as S0 does.
  task automatic step_deferred(int unsigned depth, bkw_spec_op_t op, bit chain);
    int unsigned   keep = snap_model.size() - depth;
    bkw_ras_ckpt_t ras = random_ras();
    quiet_s1();
    repair.valid = 1'b1;
    repair.base = snap_spec[keep-1];
    repair.base.ras = ras;
    repair.leave = snap_leave[keep-1];
    repair.op = op;
    current = model_apply(snap_model[keep-1], op);
    repaired = current;
    while (snap_model.size() > keep) begin
      void'(snap_model.pop_back());
      void'(snap_spec.pop_back());
      void'(snap_leave.pop_back());
    end

    upd.valid = 1'b0;
    if (chain) begin
      bkw_spec_op_t  own = random_op();
      bkw_ras_ckpt_t own_ras = random_ras();
      snap_model.push_back(current);
      snap_spec.push_back(model_spec(current));
      snap_leave.push_back(model_leave(current));
      if (snap_model.size() > Snapshots) begin
        void'(snap_model.pop_front());
        void'(snap_spec.pop_front());
        void'(snap_leave.pop_front());
      end
      upd.valid = 1'b1;
      upd.base = model_spec(current);
      upd.base.ras = own_ras;
      upd.leave = model_leave(current);
      upd.op = own;
      current = model_apply(current, own);
      chained_repairs++;
    end
    repairs++;
    deferred_repairs++;
    if (depth == Snapshots - 1) oldest_repairs++;
  endtask

  // The repair is held for one clock edge only, so spec_o shows the register
  // again at the check after it.
  always @(posedge clk) begin
    if (rst_n && repair.valid) check_model(repaired);
    repair <= '0;
  end

  // Random payload with valid low must leave the state alone
  task automatic step_idle();
    quiet_s1();
    upd = random_update();
    upd.valid = 1'b0;
  endtask

  task automatic run_phase(int unsigned cycles);
    for (int unsigned n = 0; n < cycles; n++) begin
      int unsigned  pick = $urandom_range(99);
      bkw_spec_op_t op = random_op();
      repair = '0;
      if (pick < idle_pct) begin
        step_idle();
      end else if (pick < idle_pct + repair_pct && snap_model.size() > 0) begin
        int unsigned depth;
        case ($urandom_range(
            2
        ))
          0: depth = $urandom_range(2);
          1: depth = $urandom_range(snap_model.size() - 1);
          default: depth = snap_model.size() - 1 - $urandom_range(3);
        endcase
        if (depth >= snap_model.size()) depth = 0;
        case ($urandom_range(
            2
        ))
          0: step_repair(depth, op);
          1: step_deferred(depth, op, 1'b0);
          default: step_deferred(depth, op, 1'b1);
        endcase
      end else begin
        step_normal(op);
      end
      if (current.imli == 8'hff) saturations++;
      @(negedge clk);
      cycle++;
      check_model(current);
    end
  endtask

  task automatic set_mix(int unsigned taken, int unsigned repair, int unsigned idle,
                         int unsigned clear, int unsigned inc);
    taken_pct = taken;
    repair_pct = repair;
    idle_pct = idle;
    clear_pct = clear;
    inc_pct = inc;
  endtask

  // DIRECTED CASES
  function automatic bkw_spec_op_t plain_op(logic taken, vaddr_t br_pc, vaddr_t target, logic clear,
                                            logic inc);
    bkw_spec_op_t op = '0;
    op.valid = 1'b1;
    op.taken = taken;
    op.br_pc = br_pc;
    op.target = target;
    op.imli_clear = clear;
    op.imli_inc = inc;
    return op;
  endfunction

  task automatic directed();
    bkw_spec_t  saved;
    bkw_leave_t saved_leave;

    // After reset everything reads zero
    @(negedge clk);
    check("reset state", 2048'(spec), '0);
    check("reset leave", 2048'(leave), '0);

    // br_pc 0x2 gives {b1, b0} = 01, then br_pc 0x4 gives 10
    upd = '0;
    upd.valid = 1'b1;
    upd.base = spec;
    upd.leave = leave;
    upd.op = plain_op(1'b1, 39'h2, 39'h0, 1'b0, 1'b1);
    @(negedge clk);
    check("first ptr", 2048'(spec.ptr), 2048'(10'd2));
    check("first path", 2048'(spec.path), 2048'(32'h1));
    check("first tage0 idx", 2048'(spec.folds.tage_idx[0]), 2048'(10'h2));
    check("first imli", 2048'(spec.imli), 2048'(8'd1));
    saved = spec;
    saved_leave = leave;

    upd.base = spec;
    upd.leave = leave;
    upd.op = plain_op(1'b1, 39'h4, 39'h0, 1'b0, 1'b0);
    @(negedge clk);
    check("second ptr", 2048'(spec.ptr), 2048'(10'd4));
    check("second path", 2048'(spec.path), 2048'(32'h6));
    check("second tage0 idx", 2048'(spec.folds.tage_idx[0]), 2048'(10'h9));
    check("second tage0 tag1", 2048'(spec.folds.tage_tag1[0]), 2048'(10'h9));
    check("second sc0 idx", 2048'(spec.folds.sc_idx[0]), 2048'(8'h9));
    check("second leave L4", 2048'(leave[0]), 2048'(2'b01));
    check("second leave L17", 2048'(leave[2]), 2048'(2'b00));

    // Not-taken op on the first snapshot restores it and still clears
    upd.base = saved;
    upd.leave = saved_leave;
    upd.op = plain_op(1'b0, 39'h4, 39'h0, 1'b1, 1'b0);
    @(negedge clk);
    check("restore ptr", 2048'(spec.ptr), 2048'(10'd2));
    check("restore tage0 idx", 2048'(spec.folds.tage_idx[0]), 2048'(10'h2));
    check("restore imli", 2048'(spec.imli), 2048'(8'd0));

    // Clear and increment together give one
    upd.base = spec;
    upd.leave = leave;
    upd.op = plain_op(1'b0, 39'h0, 39'h0, 1'b1, 1'b1);
    @(negedge clk);
    check("clear then inc", 2048'(spec.imli), 2048'(8'd1));

    // Saturation at 255 and hold while idle
    for (int n = 0; n < 300; n++) begin
      upd.base = spec;
      upd.leave = leave;
      upd.op = plain_op(1'b0, 39'h0, 39'h0, 1'b0, 1'b1);
      @(negedge clk);
    end
    check("imli saturates", 2048'(spec.imli), 2048'(8'd255));
    upd.valid = 1'b0;
    upd.op = plain_op(1'b1, 39'h2, 39'h0, 1'b1, 1'b0);
    repeat (3) @(negedge clk);
    check("idle holds imli", 2048'(spec.imli), 2048'(8'd255));
    check("idle holds ptr", 2048'(spec.ptr), 2048'(10'd2));
    upd = '0;
  endtask

  // S1 OVERRIDE, THEN A BACK-END REDIRECT
  // S0 updates for blocks A, B and C, S1 overrides B, the back end redirects in the next
  // cycle (no update), and the repair of that redirect lands one cycle later with S0's own
  // update chained on it. The history is long enough that every leaving bit is in use.
  task automatic advance();
    @(negedge clk);
    cycle++;
    check_model(current);
  endtask

  function automatic bkw_spec_op_t taken_op();
    return plain_op(1'b1, random_pc(), random_pc(), 1'($urandom()), 1'($urandom()));
  endfunction

  task automatic override_then_redirect(int unsigned repair_depth);
    for (int n = 0; n < 3; n++) begin
      step_normal(taken_op());
      advance();
    end
    step_repair(1, taken_op());
    advance();
    repair = '0;
    step_idle();
    advance();
    step_deferred(repair_depth, taken_op(), 1'b1);
    advance();
    repair = '0;
    for (int n = 0; n < 3; n++) begin
      step_normal(taken_op());
      advance();
    end
  endtask

  task automatic directed_override_redirect();
    reset_all();
    set_mix(100, 0, 0, 20, 50);
    for (int n = 0; n < 400; n++) begin
      step_normal(taken_op());
      advance();
    end
    // the redirect repairs the overridden block itself, then an older one, then a not-taken one
    override_then_redirect(0);
    override_then_redirect(1);
    override_then_redirect(2);
    for (int n = 0; n < 3; n++) begin
      step_normal(taken_op());
      advance();
    end
    step_repair(1, taken_op());
    advance();
    repair = '0;
    step_idle();
    advance();
    step_deferred(0, plain_op(1'b0, random_pc(), random_pc(), 1'b1, 1'b0), 1'b1);
    advance();
    repair = '0;
    upd = '0;
    s1_upd = '0;
    advance();
  endtask

  // MAIN
  initial begin
    reset_all();
    directed();
    directed_override_redirect();

    // Random phases start from a fresh reset
    reset_all();
    set_mix(70, 10, 10, 10, 50);
    run_phase(PhaseCycles);
    set_mix(60, 5, 5, 0, 95);
    run_phase(PhaseCycles);
    set_mix(60, 40, 5, 15, 40);
    run_phase(PhaseCycles);
    set_mix(10, 20, 20, 30, 30);
    run_phase(PhaseCycles);
    set_mix(80, 2, 5, 10, 50);
    run_phase(PhaseCycles);

    // Reset in the middle of traffic
    @(posedge clk);
    reset_all();
    set_mix(90, 15, 0, 5, 60);
    run_phase(PhaseCycles);

    $display(
        "repairs %0d (%0d deferred, %0d chained, %0d S1), from the oldest snapshot %0d, saturated cycles %0d",
        repairs, deferred_repairs, chained_repairs, s1_overrides, oldest_repairs, saturations);
    if (repairs == 0 || deferred_repairs == 0 || chained_repairs == 0 || s1_overrides == 0 ||
        oldest_repairs == 0 || saturations == 0) begin
      failed++;
      $display("FAIL coverage: a scenario did not occur");
    end
    if (failed != 0) $error("history manager test failed");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
