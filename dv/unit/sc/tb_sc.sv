// Statistical corrector against a table, threshold and training model.
module tb_sc;
  import bkw_pkg::ScSumW, bkw_pkg::vaddr_t, bkw_pkg::imli_t, bkw_pkg::sc_sum_t,
      bkw_pkg::bkw_sc_slot_meta_t, bkw_pkg::bkw_ftq_entry_t, bkw_pkg::bkw_sc_wr_t,
      bkw_pkg::bkw_sc_rd_t, bkw_pkg::bkw_sc_s1_t, bkw_pkg::bkw_sc_opts_t, bkw_pkg::bkw_sweep_t,
      bkw_pkg::BR_COND, bkw_pkg::GRP_TAGE, bkw_pkg::GRP_SC;
  import bkw_ref_rules_pkg::*;

  localparam int NumTables = 7;  // bias, global 1 to 4, IMLI-SIC, IMLI-OH
  localparam int NumGlobal = 4;
  localparam int SicTable = 5;
  localparam int OhTable = 6;
  localparam int BiasSize = 256;
  localparam int RowSize = 128;
  localparam int SweepRows = 512;
  localparam int ThrInit = 12;
  localparam int RandomCycles = 30000;
  localparam int WatchdogCycles = 60000;
  localparam int MaxReports = 20;
  localparam int NumContexts = 6;

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  bkw_sc_rd_t rd;
  bkw_sc_s1_t s1;
  bkw_sc_opts_t [1:0] opts;
  logic train;
  bkw_ftq_entry_t entry;
  bkw_sc_wr_t wr;
  bkw_sweep_t sweep;
  logic busy;

  bkw_sc dut (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .rd_i   (rd),
      .s1_i   (s1),
      .s1_o   (opts),
      .train_i(train),
      .entry_i(entry),
      .wr_o   (wr),
      .sweep_i(sweep),
      .busy_o (busy)
  );

  always #5 clk = ~clk;

  // DUT TABLES
  // The arrays of flops are copied out, so that the model can compare them every cycle.
  logic [4:0] dut_bias[2][BiasSize];
  logic [4:0] dut_hist[1:OhTable][2][RowSize];

  for (genvar s = 0; s < 2; s++) begin : gen_peek
    for (genvar i = 0; i < BiasSize; i++) begin : gen_bias
      assign dut_bias[s][i] = dut.gen_lane[s].bias_q[i];
    end
    for (genvar t = 1; t <= OhTable; t++) begin : gen_table
      for (genvar i = 0; i < RowSize; i++) begin : gen_entry
        assign dut_hist[t][s][i] = dut.gen_lane[s].gen_table[t].ctr_q[i];
      end
    end
  end

  `include "bkw_unit_cycle_check.svh"

  // INDEXES
  function automatic int pc_bits(vaddr_t pc, int lsb, int width);
    return int'((longint'(pc) >> lsb) & ((longint'(1) << width) - 1));
  endfunction

  function automatic int bias_index(vaddr_t pc, int lane);
    return ((pc_bits(pc, 5, 6) ^ pc_bits(pc, 11, 6)) << 2) | lane;
  endfunction

  function automatic int global_index(vaddr_t pc, int fold);
    return (pc_bits(pc, 5, 8) ^ fold) >> 1;
  endfunction

  function automatic int sic_index(vaddr_t pc, int imli);
    return (pc_bits(pc, 5, 7) ^ (pc_bits(pc, 1, 4) << 3) ^ imli) & 127;
  endfunction

  function automatic int oh_index(vaddr_t pc, int oh_j, int oh_j1);
    return ((pc_bits(pc, 5, 5) ^ (pc_bits(pc, 1, 4) << 1)) << 2) | (oh_j << 1) | oh_j1;
  endfunction

  function automatic int to_int(logic [4:0] raw);
    return (raw >= 16) ? int'(raw) - 32 : int'(raw);
  endfunction

  function automatic int thr_ctr_int(logic [5:0] raw);
    return (raw >= 32) ? int'(raw) - 64 : int'(raw);
  endfunction

  function automatic int sum_int(logic [ScSumW-1:0] raw);
    return (raw[9]) ? int'(raw) - 1024 : int'(raw);
  endfunction

  // MODEL STATE
  // Entry i of a global or IMLI table exists for i below 128 only.
  int tbl[NumTables][2][BiasSize];
  int thr = ThrInit;
  int thr_ctr = 0;
  bit tables_known = 0;  // cleared by reset, set by the end of a full sweep

  // Last read, held until the next one
  bit held_known = 0;
  int held_bias[2][4];
  int held_hist[2][1:SicTable];
  int held_oh[2][4];

  function automatic void model_sweep_row(int row);
    if (row < BiasSize) begin
      for (int s = 0; s < 2; s++) begin
        tbl[0][s][row] = 0;
        for (int t = 1; t < NumTables; t++) tbl[t][s][row%RowSize] = 0;
      end
    end
  endfunction

  function automatic void model_read(bkw_sc_rd_t r);
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 4; k++) begin
        held_bias[s][k] = tbl[0][s][bias_index(r.pc, k)];
        held_oh[s][k]   = tbl[OhTable][s][oh_index(r.pc, k/2, k%2)];
      end
      for (int g = 0; g < NumGlobal; g++) begin
        held_hist[s][g+1] = tbl[g+1][s][global_index(r.pc, int'(r.fold[g]))];
      end
      held_hist[s][SicTable] = tbl[SicTable][s][sic_index(r.pc, int'(r.imli))];
    end
    held_known = 1;
  endfunction

  // S1 SUMS
  function automatic int expect_sum(int s, int oh_choice, int lane);
    int total = 2 * held_oh[s][oh_choice] + 1 + 2 * held_bias[s][lane] + 1;
    for (int t = 1; t <= SicTable; t++) total += 2 * held_hist[s][t] + 1;
    return total;
  endfunction

  // TRAINING MODEL
  typedef struct {
    bit en[NumTables][2];
    int idx[NumTables][2];
    int ctr[NumTables][2];
    int thr;
    int thr_ctr;
    int steps;  // threshold steps of the entry
    bit moved[2];  // step 2 applied to the slot
    int held_at_limit;  // threshold counter wrapped with the threshold at 6 or 31
  } train_result_t;

  function automatic bit slot_trained(bkw_ftq_entry_t e, int s);
    int off = int'(e.block.slot[s].off);
    int last = int'(e.block.end_off);
    bit in_block = e.outcome.trap ? (off < last) : (off <= last);
    return e.meta.sc.slot[s].used && e.outcome.slot[s].valid && in_block;
  endfunction

  function automatic train_result_t expect_train(bkw_ftq_entry_t e, bit active);
    train_result_t res;
    vaddr_t pc = e.block.start_pc;
    res.thr = thr;
    res.thr_ctr = thr_ctr;
    res.steps = 0;
    res.moved = '{0, 0};
    res.held_at_limit = 0;
    foreach (res.en[t, s]) begin
      res.en[t][s]  = 0;
      res.idx[t][s] = 0;
      res.ctr[t][s] = 0;
    end
    if (!active) return res;
    for (int s = 0; s < 2; s++) begin
      bkw_sc_slot_meta_t m = e.meta.sc.slot[s];
      bit outcome = e.outcome.slot[s].taken;
      bit sc_dir = sum_int(m.sum) >= 0;
      bit tage_dir = m.lane[1];
      if (!slot_trained(e, s)) continue;

      // step 1, threshold
      if (sc_dir != tage_dir) begin
        res.steps++;
        res.thr_ctr += (sc_dir != outcome) ? 1 : -1;
        if (res.thr_ctr == 31) begin
          res.thr_ctr = 0;
          if (res.thr < 31) res.thr++;
          else res.held_at_limit++;
        end else if (res.thr_ctr == -32) begin
          res.thr_ctr = 0;
          if (res.thr > 6) res.thr--;
          else res.held_at_limit++;
        end
      end

      // step 2, the seven counters
      if (sc_dir != outcome || !m.above) begin
        res.moved[s]  = 1;
        res.idx[0][s] = bias_index(pc, int'(m.lane));
        for (int g = 0; g < NumGlobal; g++) begin
          res.idx[g+1][s] = global_index(pc, int'(e.ckpt.folds.sc_idx[g]));
        end
        res.idx[SicTable][s] = sic_index(pc, int'(e.ckpt.imli));
        res.idx[OhTable][s]  = oh_index(pc, int'(m.oh_j), int'(m.oh_j1));
        for (int t = 0; t < NumTables; t++) begin
          int old = tbl[t][s][res.idx[t][s]];
          int stepped = outcome ? ((old < 15) ? old + 1 : old) : ((old > -16) ? old - 1 : old);
          res.en[t][s]  = stepped != old;
          res.ctr[t][s] = stepped;
        end
      end
    end
    return res;
  endfunction

  // COVERAGE
  int cov_sat_high = 0;
  int cov_sat_low = 0;
  int cov_thr_grow = 0;
  int cov_thr_shrink = 0;
  int cov_grow_at_max = 0;
  int cov_shrink_at_min = 0;
  int cov_two_steps = 0;
  int cov_both_lanes = 0;
  int cov_back_to_back = 0;
  int cov_read_beside_write = 0;
  int cov_train_in_sweep = 0;
  int cov_read_in_sweep = 0;
  int cov_above[2] = '{0, 0};
  int cov_late_choice[4] = '{0, 0, 0, 0};
  bit prev_written[NumTables][2][BiasSize];

  function automatic void cover_train(bkw_ftq_entry_t e, train_result_t res);
    bit lane_written[2] = '{0, 0};
    for (int s = 0; s < 2; s++) begin
      bit outcome = e.outcome.slot[s].taken;
      for (int t = 0; t < NumTables; t++) begin
        if (res.en[t][s]) begin
          lane_written[s] = 1;
          if (prev_written[t][s][res.idx[t][s]]) cov_back_to_back++;
        end else if (res.moved[s]) begin
          if (outcome && res.ctr[t][s] == 15) cov_sat_high++;
          if (!outcome && res.ctr[t][s] == -16) cov_sat_low++;
        end
      end
    end
    if (lane_written[0] && lane_written[1]) cov_both_lanes++;
    if (res.steps == 2) cov_two_steps++;
    if (res.thr > thr) cov_thr_grow++;
    if (res.thr < thr) cov_thr_shrink++;
    if (res.held_at_limit > 0 && res.thr == 31) cov_grow_at_max++;
    if (res.held_at_limit > 0 && res.thr == 6) cov_shrink_at_min++;
  endfunction

  // CYCLE DRIVER
  bkw_sc_rd_t next_rd = '0;
  bkw_sc_s1_t next_s1 = '0;
  logic next_train = 1'b0;
  bkw_ftq_entry_t next_entry = '0;
  bkw_sweep_t next_sweep = '0;

  task automatic compare_state();
    int dut_thr = int'(dut.thr_q.thr);
    int dut_ctr = thr_ctr_int(dut.thr_q.ctr);
    check(dut_thr == thr && dut_ctr == thr_ctr, $sformatf(
          "threshold %0d counter %0d, expected %0d and %0d", dut_thr, dut_ctr, thr, thr_ctr));
    if (tables_known) begin
      bit ok = 1;
      for (int s = 0; s < 2; s++) begin
        for (int i = 0; i < BiasSize; i++) begin
          if (to_int(dut_bias[s][i]) != tbl[0][s][i]) ok = 0;
        end
        for (int t = 1; t < NumTables; t++) begin
          for (int i = 0; i < RowSize; i++) begin
            if (to_int(dut_hist[t][s][i]) != tbl[t][s][i]) ok = 0;
          end
        end
      end
      check(ok, "table contents");
    end
  endtask

  task automatic step();
    train_result_t res;
    bit sweeping;
    bit read_now;
    bit wr_ok;
    @(negedge clk);
    rd = next_rd;
    s1 = next_s1;
    train = next_train;
    entry = next_entry;
    sweep = next_sweep;
    sweeping = sweep.active[GRP_SC];
    read_now = rd.valid && !sweeping;
    #1;

    // S1 sums of the held read, with the threshold of this cycle
    if (held_known) begin
      for (int s = 0; s < 2; s++) begin
        int choice = 2 * int'(s1.oh_j[s]) + int'(s1.oh_j1[s]);
        sc_sum_t [3:0] got_sums = opts[s].sum;
        bit ok = 1;
        for (int k = 0; k < 4; k++) begin
          int sum = expect_sum(s, choice, k);
          bit above = ((sum < 0) ? -sum : sum) >= thr;
          if (sum_int(got_sums[k]) != sum || opts[s].above[k] != above) ok = 0;
          cov_above[above]++;
        end
        cov_late_choice[choice]++;
        check(ok, $sformatf("slot %0d sums", s));
        if (!ok && failed <= MaxReports) begin
          $display("  got %p, threshold %0d", opts[s], thr);
        end
      end
    end

    // training writes of this cycle
    res   = expect_train(entry, train && !sweeping && tables_known);
    wr_ok = 1;
    for (int t = 0; t < NumTables; t++) begin
      for (int s = 0; s < 2; s++) begin
        int mask = (t == 0) ? BiasSize - 1 : RowSize - 1;
        int got_idx = int'(wr[t][s].idx) & mask;
        int got_ctr = to_int(wr[t][s].ctr);
        if (wr[t][s].en != res.en[t][s]) wr_ok = 0;
        if (res.en[t][s] && (got_idx != res.idx[t][s] || got_ctr != res.ctr[t][s])) wr_ok = 0;
      end
    end
    if (tables_known) check(wr_ok, "training writes");
    if (!tables_known && (sweeping || !train)) begin
      bit none = 1;
      foreach (res.en[t, s]) if (wr[t][s].en) none = 0;
      check(none, "no write without training or during a sweep");
    end

    // clock request: every read, write or threshold change asks, an idle cycle does not
    begin
      bit any_write = 0;
      foreach (res.en[t, s]) any_write |= res.en[t][s];
      if (rd.valid || any_write || res.thr != thr || res.thr_ctr != thr_ctr) begin
        check(busy, "busy with a read, a write or a threshold change");
      end
      if (!rd.valid && !train) check(!busy, "idle without a read or training");
    end

    if (train && sweeping) cov_train_in_sweep++;
    if (rd.valid && sweeping) cov_read_in_sweep++;
    if (read_now && train) begin
      int oh_row = oh_index(rd.pc, 0, 0) / 4;
      int sic_row = sic_index(rd.pc, int'(rd.imli));
      for (int s = 0; s < 2; s++) begin
        if (res.en[OhTable][s] && res.idx[OhTable][s] / 4 == oh_row) cov_read_beside_write++;
        if (res.en[SicTable][s] && res.idx[SicTable][s] == sic_row) cov_read_beside_write++;
      end
    end
    if (train && !sweeping && tables_known) cover_train(entry, res);

    @(posedge clk);
    #1;
    // a read sees the table as it was before this cycle's writes
    if (read_now) model_read(rd);
    foreach (prev_written[t, s, i]) prev_written[t][s][i] = 0;
    if (sweeping) begin
      model_sweep_row(int'(sweep.row));
      thr = ThrInit;
      thr_ctr = 0;
    end else if (train) begin
      foreach (res.en[t, s]) begin
        if (res.en[t][s]) begin
          tbl[t][s][res.idx[t][s]] = res.ctr[t][s];
          prev_written[t][s][res.idx[t][s]] = 1;
        end
      end
      thr = res.thr;
      thr_ctr = res.thr_ctr;
    end
    compare_state();

    next_rd = '0;
    next_s1 = '0;
    next_train = 1'b0;
    next_entry = '0;
    next_sweep = '0;
  endtask

  // CONTEXTS
  // Blocks share bias rows, IMLI-OH rows and global rows so that entries meet on one counter.
  typedef struct {
    vaddr_t pc;
    int fold[NumGlobal];
    int imli;
    bit bias_dir[2];  // usual outcome
  } context_t;

  context_t ctx[NumContexts];

  function automatic void make_contexts();
    for (int c = 0; c < NumContexts; c++) begin
      ctx[c].pc = vaddr_t'({$urandom(), $urandom()}) & 39'h7F_FFFF_FFFE;
      for (int g = 0; g < NumGlobal; g++) ctx[c].fold[g] = $urandom_range(0, 255);
      ctx[c].imli = $urandom_range(0, 255);
      ctx[c].bias_dir[0] = 1'($urandom());
      ctx[c].bias_dir[1] = 1'($urandom());
    end
    // same bias row and IMLI-OH rows, another window
    ctx[1].pc = ctx[0].pc ^ 39'h0001_0400;
    ctx[1].fold = ctx[0].fold;
    // same global rows, another IMLI-SIC row
    ctx[2].pc = ctx[0].pc;
    ctx[2].imli = ctx[0].imli ^ 8'h15;
    ctx[2].fold = ctx[0].fold;
    ctx[2].fold[1] = ctx[0].fold[1] ^ 1;
  endfunction

  function automatic bkw_sc_rd_t read_of(int c);
    bkw_sc_rd_t r = '0;
    r.valid = 1'b1;
    r.pc = ctx[c].pc;
    r.imli = imli_t'(ctx[c].imli);
    for (int g = 0; g < NumGlobal; g++) r.fold[g] = 8'(ctx[c].fold[g]);
    return r;
  endfunction

  // Sums of the tables are odd. A sum of 0 still comes now and then, because the direction
  // rule (taken at 0 and above) covers it.
  function automatic int random_sum();
    if ($urandom_range(0, 15) == 0) return 0;
    return 2 * $urandom_range(0, 217) - 217;
  endfunction

  // One entry of context c. Outcome noise makes the counters move both ways.
  function automatic bkw_ftq_entry_t entry_of(int c, int noise_pct);
    bkw_ftq_entry_t e = '0;
    e.block.start_pc = ctx[c].pc;
    e.block.end_off = 4'($urandom_range(4, 15));
    e.outcome.trap = $urandom_range(0, 9) == 0;
    e.ckpt.imli = imli_t'(ctx[c].imli);
    for (int g = 0; g < NumGlobal; g++) e.ckpt.folds.sc_idx[g] = 8'(ctx[c].fold[g]);
    e.meta.tage.read = 1'b1;
    e.meta.sc.read   = 1'b1;
    for (int s = 0; s < 2; s++) begin
      e.block.slot[s].valid = 1'b1;
      e.block.slot[s].br_type = BR_COND;
      e.block.slot[s].off = 4'($urandom_range(8 * s, 8 * s + 7));
      e.outcome.slot[s].valid = $urandom_range(0, 9) != 0;
      e.outcome.slot[s].taken = ($urandom_range(0, 99) < noise_pct) ? !ctx[c].bias_dir[s] :
          ctx[c].bias_dir[s];
      e.meta.sc.slot[s].used = $urandom_range(0, 7) != 0;
      e.meta.sc.slot[s].lane = 2'($urandom());
      e.meta.sc.slot[s].sum = sc_sum_t'(random_sum());
      e.meta.sc.slot[s].above = 1'($urandom());
      e.meta.sc.slot[s].oh_j = 1'($urandom());
      e.meta.sc.slot[s].oh_j1 = 1'($urandom());
    end
    return e;
  endfunction

  // A fully trained slot that steps the threshold: the corrector disagrees with TAGE and is
  // wrong (grow) or right (shrink). The counters move too, because |sum| is below threshold.
  function automatic bkw_ftq_entry_t threshold_entry(int c, bit grow);
    bkw_ftq_entry_t e = entry_of(c, 0);
    e.outcome.trap  = 1'b0;
    e.block.end_off = 4'd15;
    for (int s = 0; s < 2; s++) begin
      bit sc_dir = 1'($urandom());
      e.outcome.slot[s].valid = 1'b1;
      e.meta.sc.slot[s].used = 1'b1;
      e.meta.sc.slot[s].sum =
          sc_sum_t'(sc_dir ? $urandom_range(0, 20) * 2 + 1 : -($urandom_range(0, 20) * 2 + 1));
      e.meta.sc.slot[s].lane = {!sc_dir, 1'($urandom())};
      e.meta.sc.slot[s].above = 1'b0;
      e.outcome.slot[s].taken = grow ? !sc_dir : sc_dir;
    end
    return e;
  endfunction

  task automatic reset_and_sweep();
    rst_ni = 1'b0;
    held_known = 0;
    tables_known = 0;
    thr = ThrInit;
    thr_ctr = 0;
    repeat (2) @(negedge clk);
    check(int'(dut.thr_q.thr) == ThrInit && dut.thr_q.ctr == '0, "threshold in reset");
    rd = '0;
    train = 1'b0;
    sweep = '0;
    rst_ni = 1'b1;
    full_sweep(1);
    tables_known = 1;
    compare_state();
  endtask

  // A full sweep. With traffic, reads are dropped and training writes nothing.
  task automatic full_sweep(bit traffic);
    for (int r = 0; r < SweepRows; r++) begin
      next_sweep.active[GRP_SC] = 1'b1;
      next_sweep.row = 9'(r);
      if (traffic) begin
        int c = $urandom_range(0, NumContexts - 1);
        if ($urandom_range(0, 1) == 0) next_rd = read_of(c);
        next_train = $urandom_range(0, 1);
        next_entry = threshold_entry(c, 1'($urandom()));
        next_s1.oh_j = 2'($urandom());
        next_s1.oh_j1 = 2'($urandom());
      end
      step();
    end
  endtask

  // DIRECTED CASES
  task automatic directed_basic();
    bkw_ftq_entry_t e;

    // one trained slot, then a read of its counters
    e = threshold_entry(0, 1'b0);
    e.meta.sc.slot[1].used = 1'b0;
    next_train = 1'b1;
    next_entry = e;
    step();
    next_rd = read_of(0);
    step();
    for (int k = 0; k < 4; k++) begin
      next_s1.oh_j  = 2'(k);
      next_s1.oh_j1 = 2'(k >> 1);
      step();
    end

    // back-to-back entries on the same counters, the second sees the first's writes
    for (int n = 0; n < 4; n++) begin
      next_train = 1'b1;
      next_entry = e;
      step();
    end

    // a read in the cycle of a write returns the old counters, the next read the new ones
    next_train = 1'b1;
    next_entry = e;
    next_rd = read_of(0);
    step();
    next_rd = read_of(0);
    step();

    // the entry of another window on the shared bias and IMLI-OH rows
    e.block.start_pc = ctx[1].pc;
    next_train = 1'b1;
    next_entry = e;
    step();

    // slots outside the block, without an outcome or unused are not trained
    e = threshold_entry(2, 1'b1);
    e.block.end_off = 4'd7;
    e.block.slot[0].off = 4'd7;
    e.block.slot[1].off = 4'd8;
    next_train = 1'b1;
    next_entry = e;
    step();
    e.outcome.trap = 1'b1;
    next_train = 1'b1;
    next_entry = e;
    step();
    e.outcome.trap = 1'b0;
    e.outcome.slot[0].valid = 1'b0;
    next_train = 1'b1;
    next_entry = e;
    step();
    e.outcome.slot[0].valid = 1'b1;
    e.meta.sc.slot[0].used = 1'b0;
    next_train = 1'b1;
    next_entry = e;
    step();

    // a confident right corrector that agrees with TAGE trains nothing
    e = threshold_entry(3, 1'b0);
    for (int s = 0; s < 2; s++) begin
      e.meta.sc.slot[s].sum   = sc_sum_t'(101);
      e.meta.sc.slot[s].lane  = 2'b10;
      e.meta.sc.slot[s].above = 1'b1;
      e.outcome.slot[s].taken = 1'b1;
    end
    next_train = 1'b1;
    next_entry = e;
    step();
  endtask

  // Saturation at both ends: the same entry trains one way until every counter stops.
  task automatic directed_saturation();
    bkw_ftq_entry_t e = threshold_entry(4, 1'b0);
    for (int dir = 0; dir < 2; dir++) begin
      for (int s = 0; s < 2; s++) begin
        e.outcome.slot[s].taken = 1'(dir);
        e.meta.sc.slot[s].above = 1'b0;
      end
      for (int n = 0; n < 36; n++) begin
        next_train = 1'b1;
        next_entry = e;
        if (n % 5 == 0) next_rd = read_of(4);
        step();
      end
    end
  endtask

  // Threshold up to 31 and down to 6, past both limits
  task automatic directed_threshold();
    int guard = 0;
    while (!(thr == 31 && cov_grow_at_max >= 2) && guard < 2000) begin
      next_train = 1'b1;
      next_entry = threshold_entry($urandom_range(0, NumContexts - 1), 1'b1);
      if (guard % 3 == 0) next_rd = read_of($urandom_range(0, NumContexts - 1));
      next_s1.oh_j  = 2'($urandom());
      next_s1.oh_j1 = 2'($urandom());
      step();
      guard++;
    end
    check(thr == 31, "threshold reached 31");
    guard = 0;
    while (!(thr == 6 && cov_shrink_at_min >= 2) && guard < 3000) begin
      next_train = 1'b1;
      next_entry = threshold_entry($urandom_range(0, NumContexts - 1), 1'b0);
      if (guard % 3 == 0) next_rd = read_of($urandom_range(0, NumContexts - 1));
      next_s1.oh_j  = 2'($urandom());
      next_s1.oh_j1 = 2'($urandom());
      step();
      guard++;
    end
    check(thr == 6, "threshold reached 6");
  endtask

  // A sweep from a threshold away from 12, with reads and training during it. The read held
  // from before the sweep stays.
  task automatic directed_sweep();
    for (int n = 0; n < 40; n++) begin
      next_train = 1'b1;
      next_entry = threshold_entry(n % NumContexts, 1'b1);
      step();
    end
    next_rd = read_of(0);
    step();
    full_sweep(1);
    for (int c = 0; c < NumContexts; c++) begin
      next_rd = read_of(c);
      step();
    end
  endtask

  // Reset with a read and training in flight, then the post-reset sweep
  task automatic reset_mid_traffic();
    for (int n = 0; n < 40; n++) begin
      next_train = 1'b1;
      next_entry = threshold_entry(n % NumContexts, 1'b1);
      next_rd = read_of(n % NumContexts);
      step();
    end
    @(negedge clk);
    rd = read_of(1);
    train = 1'b1;
    entry = threshold_entry(1, 1'b1);
    #2;
    rst_ni = 1'b0;
    #1;
    check(int'(dut.thr_q.thr) == ThrInit && dut.thr_q.ctr == '0,
          "reset shows the initial threshold at once");
    reset_and_sweep();
    for (int c = 0; c < NumContexts; c++) begin
      next_rd = read_of(c);
      step();
    end
  endtask

  // RANDOM TRAFFIC
  task automatic random_traffic();
    int sweep_left = 0;
    int sweep_row = 0;
    for (int n = 0; n < RandomCycles; n++) begin
      int c = $urandom_range(0, NumContexts - 1);
      if (sweep_left == 0 && $urandom_range(0, 2999) == 0) begin
        sweep_left = $urandom_range(2, 40);
        sweep_row  = $urandom_range(0, SweepRows - 1);
      end
      if ($urandom_range(0, 2) != 0) next_rd = read_of($urandom_range(0, NumContexts - 1));
      next_s1.used  = 2'($urandom());
      next_s1.oh_j  = 2'($urandom());
      next_s1.oh_j1 = 2'($urandom());
      if ($urandom_range(0, 1) == 0) begin
        next_train = 1'b1;
        next_entry = ($urandom_range(0, 3) == 0) ? threshold_entry(c, 1'($urandom())) :
            entry_of(c, 15);
      end
      if (sweep_left > 0) begin
        next_sweep.active[GRP_SC] = 1'b1;
        next_sweep.row = 9'((sweep_row + sweep_left) % SweepRows);
        sweep_left--;
      end
      if ($urandom_range(0, 9) == 0) next_sweep.active[GRP_TAGE] = 1'b1;
      step();
    end
  endtask

  // MAIN
  initial begin
    rd = '0;
    s1 = '0;
    train = 1'b0;
    entry = '0;
    sweep = '0;
    foreach (prev_written[t, s, i]) prev_written[t][s][i] = 0;
    foreach (tbl[t, s, i]) tbl[t][s][i] = 0;
    make_contexts();
    repeat (3) @(negedge clk);

    reset_and_sweep();
    directed_basic();
    directed_saturation();
    directed_threshold();
    directed_sweep();
    reset_mid_traffic();
    random_traffic();

    check(cov_sat_high > 0 && cov_sat_low > 0, "counters saturated at 15 and -16");
    check(cov_thr_grow > 0 && cov_thr_shrink > 0, "threshold grew and shrank");
    check(cov_grow_at_max > 0 && cov_shrink_at_min > 0, "threshold held at 31 and at 6");
    check(cov_two_steps > 0, "both slots of one entry stepped the threshold");
    check(cov_both_lanes > 0, "both lanes written by one entry");
    check(cov_back_to_back > 0, "back-to-back writes of one counter");
    check(cov_read_beside_write > 0, "read in the cycle of a write to its rows");
    check(cov_train_in_sweep > 0 && cov_read_in_sweep > 0, "training and reads during a sweep");
    check(cov_above[0] > 0 && cov_above[1] > 0, "sums below and above the threshold");
    check(
        cov_late_choice[0] > 0 && cov_late_choice[1] > 0 && cov_late_choice[2] > 0 &&
          cov_late_choice[3] > 0,
        "every IMLI-OH choice selected");
    $display("coverage: saturated %0d/%0d, threshold grow %0d shrink %0d at limits %0d/%0d",
             cov_sat_high, cov_sat_low, cov_thr_grow, cov_thr_shrink, cov_grow_at_max,
             cov_shrink_at_min);
    $display("coverage: two steps %0d, both lanes %0d, back to back %0d, read beside write %0d",
             cov_two_steps, cov_both_lanes, cov_back_to_back, cov_read_beside_write);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_sc failed");
    end
    $finish;
  end

endmodule
