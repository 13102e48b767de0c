// Bimodal table and bimodal training rule against row models and hand-computed rows.
module tb_bimodal;
  import bkw_pkg::BKW_CFG, bkw_pkg::BimLanes, bkw_pkg::BimRows, bkw_pkg::TageProvW,
      bkw_pkg::vaddr_t, bkw_pkg::br_type_e, bkw_pkg::bkw_bim_row_t, bkw_pkg::bkw_ftq_entry_t,
      bkw_pkg::bkw_bim_wr_t, bkw_pkg::bkw_rd_req_t, bkw_pkg::bkw_sweep_t, bkw_pkg::BR_COND,
      bkw_pkg::BR_JUMP, bkw_pkg::BR_CALL, bkw_pkg::GRP_BIM;
  import bkw_ref_rules_pkg::*;

  localparam int RandomCycles = 20000;
  localparam int RandomEntries = 5000;
  localparam int WatchdogCycles = 60000;
  localparam int MaxReports = 20;
  localparam int NumRows = BimRows;
  localparam int NumFwd = BKW_CFG.updq_entries;
  localparam int SweepRows = 512;
  localparam bkw_bim_row_t InitRow = {BimLanes{5'b10000}};

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  bkw_rd_req_t rd;
  bkw_bim_row_t row;
  bkw_bim_wr_t wr;
  bkw_sweep_t sweep;
  logic busy;

  bkw_bimodal dut (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .rd_i   (rd),
      .row_o  (row),
      .wr_i   (wr),
      .sweep_i(sweep),
      .busy_o (busy)
  );

  bkw_ftq_entry_t train_entry;
  bkw_bim_wr_t [NumFwd-1:0] train_fwd;
  bkw_bim_wr_t train_wr;

  bkw_bim_train train (
      .entry_i(train_entry),
      .fwd_i  (train_fwd),
      .wr_o   (train_wr)
  );

  always #5 clk = ~clk;

  `include "bkw_unit_cycle_check.svh"

  function automatic int row_of(vaddr_t pc);
    return int'(pc[13:5] ^ pc[22:14]);
  endfunction

  // TABLE MODEL
  class table_model;
    bkw_bim_row_t mem[NumRows];

    function new();
      foreach (mem[i]) mem[i] = InitRow;
    endfunction

    function void write(bkw_bim_wr_t w);
      for (int l = 0; l < BimLanes; l++) begin
        if (w.lane_en[l]) mem[w.row][l] = w.data[l];
      end
    endfunction

    // rows past the bank depth do not exist
    function void sweep(int r);
      if (r < NumRows / 2) begin
        mem[2*r]   = InitRow;
        mem[2*r+1] = InitRow;
      end
    endfunction
  endclass

  table_model model = new();

  // TRAINING MODEL
  // Walks the offsets upward and steps each trained conditional branch found there.
  function automatic bkw_bim_wr_t train_model(bkw_ftq_entry_t e, bkw_bim_wr_t [NumFwd-1:0] fwd);
    bkw_bim_wr_t w = '0;
    bkw_bim_row_t base = e.meta.bim;
    bkw_bim_row_t cur;
    int r = row_of(e.block.start_pc);
    int last = e.outcome.trap ? int'(e.block.end_off) - 1 : int'(e.block.end_off);
    for (int l = 0; l < BimLanes; l++) begin
      for (int k = NumFwd - 1; k >= 0; k--) begin
        if (fwd[k].valid && int'(fwd[k].row) == r && fwd[k].lane_en[l]) base[l] = fwd[k].data[l];
      end
    end
    cur = base;
    for (int o = 0; o <= last; o++) begin
      for (int s = 0; s < 3; s++) begin
        bit hit;
        bit taken;
        if (s < 2) begin
          hit = e.block.slot[s].valid && e.block.slot[s].br_type == BR_COND &&
                e.outcome.slot[s].valid && int'(e.block.slot[s].off) == o &&
                (!e.meta.tage.read || e.meta.tage.slot[s].provider == 0);
          taken = e.outcome.slot[s].taken;
        end else begin
          hit = e.outcome.extra.valid && e.outcome.extra.br_type == BR_COND &&
                int'(e.outcome.extra.off) == o;
          taken = e.outcome.extra.taken;
        end
        if (hit) begin
          int lane = o / 4;
          int bit_idx = o % 4;
          int ctr = 2 * int'(cur[lane][bit_idx]) + int'(cur[lane][4]);
          ctr = taken ? ((ctr == 3) ? 3 : ctr + 1) : ((ctr == 0) ? 0 : ctr - 1);
          cur[lane][bit_idx] = ctr[1];
          cur[lane][4] = ctr[0];
        end
      end
    end
    w.row  = 9'(r);
    w.data = cur;
    for (int l = 0; l < BimLanes; l++) w.lane_en[l] = cur[l] != base[l];
    w.valid = w.lane_en != '0;
    return w;
  endfunction

  // CYCLE DRIVER
  bkw_bim_row_t held_exp = InitRow;
  bkw_rd_req_t next_rd = '0;
  bkw_bim_wr_t next_wr = '0;
  bkw_sweep_t next_sweep = '0;
  bit busy_prev_read = 0;

  task automatic step();
    bkw_bim_row_t exp;
    bit sweeping;
    @(negedge clk);
    rd = next_rd;
    wr = next_wr;
    sweep = next_sweep;
    sweeping = sweep.active[GRP_BIM];
    #1;
    check(busy == (rd.valid || wr.valid || sweeping || busy_prev_read), "busy_o");
    if (rd.valid) exp = model.mem[row_of(rd.pc)];
    @(posedge clk);
    #1;
    busy_prev_read = rd.valid;
    if (sweeping) model.sweep(int'(sweep.row));
    else if (wr.valid) model.write(wr);
    if (rd.valid || sweeping) held_exp = (rd.valid && !sweeping) ? exp : InitRow;
    check(row == held_exp, "bimodal row");
    if (row != held_exp && failed <= MaxReports) begin
      $display("  got %h exp %h", row, held_exp);
    end
    next_rd = '0;
    next_wr = '0;
    next_sweep = '0;
  endtask

  task automatic full_sweep();
    for (int r = 0; r < SweepRows; r++) begin
      next_sweep.active[GRP_BIM] = 1'b1;
      next_sweep.row = 9'(r);
      step();
    end
  endtask

  // DIRECTED TABLE CASES
  localparam vaddr_t PcA = 39'h00_0A5A_5A40;

  task automatic directed_table();
    bkw_bim_wr_t w;

    w = '{
        valid: 1'b1,
        row: 9'(row_of(PcA)),
        lane_en: 4'b0101,
        data: {5'h1F, 5'h03, 5'h0C, 5'h11}
    };
    next_wr = w;
    step();
    next_rd = '{valid: 1'b1, pc: PcA, priv: '0, asid_hash: '0};
    step();
    check(row == {5'h10, 5'h03, 5'h10, 5'h11}, "only enabled lanes are written");

    // a write to the row just read leaves the held row alone
    w.lane_en = 4'b1111;
    next_wr   = w;
    step();
    check(row == {5'h10, 5'h03, 5'h10, 5'h11}, "held row survives a write");

    // the other bank can be written while this one is read
    next_rd = '{valid: 1'b1, pc: PcA, priv: '0, asid_hash: '0};
    next_wr = '{valid: 1'b1, row: 9'(row_of(PcA) ^ 1), lane_en: 4'b1000, data: '0};
    step();
    check(row == {5'h1F, 5'h03, 5'h0C, 5'h11}, "read beside a write to the other bank");

    // a sweep voids the held row and only rows below 256 exist
    next_sweep = '{active: 6'(1 << GRP_BIM), default: '0, row: 9'(row_of(PcA) >> 1)};
    step();
    check(row == InitRow, "sweep shows the initial row");
    next_rd = '{valid: 1'b1, pc: PcA, priv: '0, asid_hash: '0};
    step();
    check(row == InitRow, "swept row reads initial");
    next_sweep = '{active: 6'(1 << GRP_BIM), default: '0, row: 9'(256 + (row_of(PcA) >> 1))};
    next_wr = '{valid: 1'b1, row: 9'(row_of(PcA)), lane_en: 4'b1111, data: '0};
    step();
    next_rd = '{valid: 1'b1, pc: PcA, priv: '0, asid_hash: '0};
    step();
    check(row == InitRow, "a write during a sweep is dropped");
  endtask

  // RESET IN MID-TRAFFIC
  // Reset lands with a read and a write in flight. The held row shows the initial lanes from
  // the reset on, a read in the first sweep cycle is dropped, and after the sweep the row
  // written before the reset reads initial.
  task automatic reset_mid_traffic();
    next_wr = '{valid: 1'b1, row: 9'(row_of(PcA)), lane_en: 4'b1111, data: 20'hFFFFF};
    step();
    next_rd = '{valid: 1'b1, pc: PcA, priv: '0, asid_hash: '0};
    step();
    check(row == 20'hFFFFF, "read before the reset sees the write");
    @(negedge clk);
    rd = '{valid: 1'b1, pc: PcA, priv: '0, asid_hash: '0};
    wr = '{valid: 1'b1, row: 9'(row_of(PcA) ^ 1), lane_en: 4'b1111, data: '0};
    #2;
    rst_ni = 1'b0;
    #1;
    check(row == InitRow, "reset shows the initial row at once");
    repeat (2) begin
      @(negedge clk);
      #1;
      check(row == InitRow, "initial row held in reset");
    end
    rd = '0;
    wr = '0;
    rst_ni = 1'b1;
    held_exp = InitRow;
    busy_prev_read = 0;

    // The write offered during reset is not modelled, and the sweep clears its row either way.
    next_rd = '{valid: 1'b1, pc: PcA, priv: '0, asid_hash: '0};
    next_sweep = '{active: 6'(1 << GRP_BIM), default: '0, row: 9'd0};
    step();
    check(row == InitRow, "read in the first sweep cycle gives the initial row");
    for (int r = 1; r < SweepRows; r++) begin
      next_sweep = '{active: 6'(1 << GRP_BIM), default: '0, row: 9'(r)};
      step();
    end
    next_rd = '{valid: 1'b1, pc: PcA, priv: '0, asid_hash: '0};
    step();
    check(row == InitRow, "first read after the post-reset sweep reads initial");
    next_rd = '{valid: 1'b1, pc: PcA ^ 39'h20, priv: '0, asid_hash: '0};
    step();
    check(row == InitRow, "the other bank reads initial too");
  endtask

  // RANDOM TABLE TRAFFIC
  vaddr_t pool[8];

  task automatic random_table();
    int sweep_left = 0;
    int sweep_row = 0;
    foreach (pool[i]) pool[i] = {$urandom(), $urandom()} & 39'h7F_FFFF_FFFE;
    for (int n = 0; n < RandomCycles; n++) begin
      if (sweep_left == 0 && $urandom_range(0, 1999) == 0) begin
        sweep_left = $urandom_range(4, 64);
        sweep_row  = $urandom_range(0, SweepRows - 1);
      end
      if ($urandom_range(0, 2) != 0) begin
        next_rd = '{valid: 1'b1, pc: pool[$urandom_range(0, 7)], priv: '0, asid_hash: '0};
      end
      if ($urandom_range(0, 1) == 0) begin
        next_wr.valid = 1'b1;
        next_wr.row = 9'(row_of(pool[$urandom_range(0, 7)]));
        next_wr.lane_en = 4'($urandom());
        next_wr.data = 20'($urandom());
        if (next_rd.valid && next_wr.row[0] == 1'(row_of(next_rd.pc))) next_wr.valid = 1'b0;
      end
      if (sweep_left > 0) begin
        next_sweep.active[GRP_BIM] = 1'b1;
        next_sweep.row = 9'((sweep_row + sweep_left) % SweepRows);
        sweep_left--;
      end
      step();
    end
  endtask

  // TRAINING CASES
  localparam vaddr_t TrainPc = 39'h00_7654_3200;

  function automatic bkw_ftq_entry_t cond_entry();
    bkw_ftq_entry_t e = '0;
    e.block.start_pc = TrainPc;
    e.block.end_off = 4'd15;
    e.meta.bim = InitRow;
    return e;
  endfunction

  function automatic void add_slot(ref bkw_ftq_entry_t e, input int s, int off, br_type_e kind,
                                   bit taken);
    e.block.slot[s] = '{
        valid: 1'b1,
        off: 4'(off),
        br_type: kind,
        rvc: 1'b0,
        way: 2'(s),
        target: '0
    };
    e.outcome.slot[s] = '{valid: 1'b1, taken: taken, target: '0};
  endfunction

  function automatic void add_extra(ref bkw_ftq_entry_t e, input int off, br_type_e kind,
                                    bit taken);
    e.outcome.extra = '{
        valid: 1'b1,
        off: 4'(off),
        br_type: kind,
        rvc: 1'b0,
        taken: taken,
        target: '0
    };
  endfunction

  task automatic expect_train(bit valid, logic [3:0] lanes, bkw_bim_row_t data, string what);
    bit ok;
    #1;
    ok = train_wr.valid == valid && train_wr.row == 9'(row_of(TrainPc)) &&
        train_wr.lane_en == lanes;
    for (int l = 0; l < BimLanes; l++) begin
      if (lanes[l] && train_wr.data[l] != data[l]) ok = 0;
    end
    check(ok, what);
    if (!ok && failed <= MaxReports) begin
      $display("  got valid %0b lanes %b data %h", train_wr.valid, train_wr.lane_en, train_wr.data);
    end
  endtask

  task automatic directed_training();
    bkw_ftq_entry_t e;
    train_fwd = '0;

    // two branches of one lane see each other's hysteresis update
    e = cond_entry();
    add_slot(e, 0, 4, BR_COND, 1);
    add_slot(e, 1, 6, BR_COND, 1);
    train_entry = e;
    expect_train(1, 4'b0010, {5'h10, 5'h10, 5'b10001, 5'h10}, "shared hysteresis in offset order");

    e = cond_entry();
    add_slot(e, 0, 4, BR_COND, 0);
    add_slot(e, 1, 6, BR_COND, 1);
    train_entry = e;
    expect_train(0, 4'b0000, '0, "not taken then taken in one lane restores the lane");

    // extra branch between the slots
    e = cond_entry();
    e.meta.bim[0] = 5'b01111;
    add_slot(e, 0, 1, BR_COND, 0);
    add_slot(e, 1, 3, BR_COND, 0);
    add_extra(e, 2, BR_COND, 0);
    train_entry = e;
    expect_train(1, 4'b0001, {5'h10, 5'h10, 5'h10, 5'b10101}, "slot, extra, slot in one lane");

    // slots in different lanes, one unchanged
    e = cond_entry();
    e.meta.bim[3] = 5'b11000;
    add_slot(e, 0, 2, BR_COND, 0);
    add_slot(e, 1, 15, BR_COND, 1);
    train_entry = e;
    expect_train(1, 4'b0001, {5'h10, 5'h10, 5'h10, 5'b00000}, "saturated lane is not written");

    // only conditional branches train
    e = cond_entry();
    add_slot(e, 0, 2, BR_JUMP, 1);
    add_extra(e, 9, BR_CALL, 1);
    train_entry = e;
    expect_train(0, 4'b0000, '0, "jumps and calls leave the table");

    // end offset and trap limits
    e = cond_entry();
    e.block.end_off = 4'd8;
    add_slot(e, 0, 8, BR_COND, 1);
    add_slot(e, 1, 9, BR_COND, 1);
    train_entry = e;
    expect_train(1, 4'b0100, {5'h10, 5'b00001, 5'h10, 5'h10},
                 "branch after the end offset is skipped");
    e.outcome.trap = 1'b1;
    train_entry = e;
    expect_train(0, 4'b0000, '0, "trap offset itself is not trained");
    e.block.slot[0].off = 4'd7;
    train_entry = e;
    expect_train(1, 4'b0010, {5'h10, 5'h10, 5'b01000, 5'h10}, "branch before the trap is trained");

    // a tagged provider takes the slot away from the bimodal table
    e = cond_entry();
    add_slot(e, 0, 4, BR_COND, 1);
    add_slot(e, 1, 9, BR_COND, 1);
    add_extra(e, 13, BR_COND, 1);
    e.meta.tage.read = 1'b1;
    e.meta.tage.slot[0].provider = 4'd3;
    train_entry = e;
    expect_train(1, 4'b1100, {5'b00010, 5'b00010, 5'h10, 5'h10},
                 "slot with a tagged provider is left to TAGE");
    e.meta.tage.slot[1].provider = 4'd8;
    train_entry = e;
    expect_train(1, 4'b1000, {5'b00010, 5'h10, 5'h10, 5'h10}, "extra branch always trains");
    e.meta.tage.read = 1'b0;
    train_entry = e;
    expect_train(1, 4'b1110, {5'b00010, 5'b00010, 5'b00001, 5'h10},
                 "provider is ignored when the tagged tables were not read");

    // slot without an outcome
    e = cond_entry();
    add_slot(e, 0, 5, BR_COND, 1);
    e.outcome.slot[0].valid = 1'b0;
    train_entry = e;
    expect_train(0, 4'b0000, '0, "slot without an outcome is skipped");

    // forwarded records replace the lanes read at prediction
    e = cond_entry();
    add_slot(e, 0, 0, BR_COND, 1);
    train_entry  = e;
    train_fwd[2] = '{valid: 1'b1, row: 9'(row_of(TrainPc)), lane_en: 4'b0001, data: {4{5'h1F}}};
    train_fwd[0] = '{valid: 1'b1, row: 9'(row_of(TrainPc)), lane_en: 4'b0010, data: {4{5'h00}}};
    expect_train(0, 4'b0000, '0, "older record saturates the lane, nothing changes");
    train_fwd[1] = '{valid: 1'b1, row: 9'(row_of(TrainPc)), lane_en: 4'b0001, data: {4{5'h00}}};
    expect_train(1, 4'b0001, {5'h10, 5'h10, 5'h10, 5'b10000}, "newer record for the lane wins");
    train_fwd[0] = '{
        valid: 1'b1,
        row: 9'(row_of(TrainPc) ^ 2),
        lane_en: 4'b0001,
        data: {4{5'h1F}}
    };
    expect_train(1, 4'b0001, {5'h10, 5'h10, 5'h10, 5'b10000}, "record of another row is ignored");
    train_fwd = '0;
  endtask


  // Forwarded records as the forwarding stage hands them over: the previous record, the
  // newest queued lanes merged into one record, and the oldest record of the window
  task automatic directed_staged_forwarding();
    bkw_ftq_entry_t e;
    logic [8:0] row = 9'(row_of(TrainPc));
    train_fwd = '0;

    // two branches of one forwarded lane
    e = cond_entry();
    add_slot(e, 0, 4, BR_COND, 1);
    add_slot(e, 1, 6, BR_COND, 1);
    train_entry  = e;
    train_fwd[0] = '{valid: 1'b1, row: row, lane_en: 4'b0010, data: {4{5'b00001}}};
    train_fwd[1] = '{valid: 1'b1, row: row, lane_en: 4'b1010, data: {4{5'h1F}}};
    train_fwd[2] = '{valid: 1'b1, row: row, lane_en: 4'b0010, data: {4{5'h00}}};
    expect_train(1, 4'b0010, {5'h10, 5'h10, 5'b00101, 5'h10},
                 "two branches of one lane start from the previous record");

    // the merged record gives the lane when the previous record wrote another one
    train_fwd[0].lane_en = 4'b0001;
    train_fwd[1].data[1] = 5'b00001;
    expect_train(1, 4'b0010, {5'h10, 5'h10, 5'b00101, 5'h10},
                 "two branches of one lane start from the merged record");

    // the oldest record applies only where no newer one wrote the lane
    train_fwd[1].lane_en = 4'b1000;
    train_fwd[2].data[1] = 5'b10100;
    expect_train(1, 4'b0010, {5'h10, 5'h10, 5'b10101, 5'h10},
                 "two branches of one lane start from the oldest record");

    // not taken then taken in one forwarded lane leaves it as forwarded
    e = cond_entry();
    add_slot(e, 0, 4, BR_COND, 0);
    add_slot(e, 1, 6, BR_COND, 1);
    train_entry = e;
    expect_train(0, 4'b0000, '0, "a forwarded lane that returns to its value is not written");
    train_fwd = '0;
  endtask

  // RANDOM TRAINING
  function automatic bkw_ftq_entry_t random_entry();
    bkw_ftq_entry_t e = '0;
    e.block.start_pc = TrainPc ^ (39'($urandom_range(0, 3)) << 5);
    e.block.end_off = 4'($urandom());
    e.meta.bim = 20'($urandom());
    for (int s = 0; s < 2; s++) begin
      if ($urandom_range(0, 3) != 0) begin
        e.block.slot[s].valid = 1'b1;
        e.block.slot[s].off = 4'($urandom());
        e.block.slot[s].br_type = ($urandom_range(0, 4) != 0) ? BR_COND :
            br_type_e'($urandom_range(2, 6));
        e.outcome.slot[s] = '{
            valid: $urandom_range(0, 5) != 0,
            taken: 1'($urandom()),
            target: '0
        };
      end
    end
    if ($urandom_range(0, 2) == 0) begin
      e.outcome.extra = '{
          valid: 1'b1,
          off: 4'($urandom()),
          br_type: br_type_e'($urandom_range(1, 6)),
          rvc: 1'b0,
          taken: 1'($urandom()),
          target: '0
      };
    end
    e.outcome.trap   = $urandom_range(0, 4) == 0;
    e.meta.tage.read = 1'($urandom());
    for (int s = 0; s < 2; s++) begin
      e.meta.tage.slot[s].provider = ($urandom_range(0, 1) == 0) ? '0 :
          TageProvW'($urandom_range(1, 8));
    end
    return e;
  endfunction

  task automatic random_training();
    bkw_bim_wr_t exp;
    bit ok;
    for (int n = 0; n < RandomEntries; n++) begin
      train_entry = random_entry();
      for (int k = 0; k < NumFwd; k++) begin
        train_fwd[k] = '0;
        if ($urandom_range(0, 2) == 0) begin
          train_fwd[k].valid = 1'b1;
          train_fwd[k].row = 9'(row_of(TrainPc ^ (39'($urandom_range(0, 3)) << 5)));
          train_fwd[k].lane_en = 4'($urandom());
          train_fwd[k].data = 20'($urandom());
        end
      end
      #1;
      exp = train_model(train_entry, train_fwd);
      ok = train_wr.valid == exp.valid && train_wr.row == exp.row &&
           train_wr.lane_en == exp.lane_en;
      for (int l = 0; l < BimLanes; l++) begin
        if (exp.lane_en[l] && train_wr.data[l] != exp.data[l]) ok = 0;
      end
      check(ok, "random bimodal training");
    end
  endtask

  // MAIN
  initial begin
    rd = '0;
    wr = '0;
    sweep = '0;
    train_entry = '0;
    train_fwd = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    full_sweep();
    directed_table();
    reset_mid_traffic();
    random_table();
    directed_training();
    directed_staged_forwarding();
    random_training();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_bimodal failed");
    end
    $finish;
  end

endmodule
