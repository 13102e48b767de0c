// Statistical corrector tables with the S0 read, the S1 sums and the training rule.
module bkw_sc
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type rd_t = bkw_sc_rd_t,
    parameter type s1_t = bkw_sc_s1_t,
    parameter type opts_t = bkw_sc_opts_t,
    parameter type wr_t = bkw_sc_wr_t
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // The hashes use only some of the PC and IMLI bits.
    // verilator lint_off UNUSEDSIGNAL
    input  rd_t              rd_i,
    // Slot use is left to S2, so the sums of every slot are formed.
    input  s1_t              s1_i,
    // verilator lint_on UNUSEDSIGNAL
    output opts_t      [1:0] s1_o,
    input  logic             train_i,
    // Training reads the start PC, the corrector metadata, the checkpoint and the outcomes.
    // verilator lint_off UNUSEDSIGNAL
    input  entry_t           entry_i,
    // verilator lint_on UNUSEDSIGNAL
    output wr_t              wr_o,
    // Only the corrector group of the sweep is read.
    // verilator lint_off UNUSEDSIGNAL
    input  bkw_sweep_t       sweep_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic             busy_o
);

  localparam int unsigned NumSlots = 2;
  localparam int unsigned NumGlobal = Cfg.sc_tables;
  localparam int unsigned BiasTable = 0;
  localparam int unsigned SicTable = NumGlobal + 1;
  localparam int unsigned OhTable = NumGlobal + 2;
  localparam int unsigned BiasEntries = Cfg.sc_bias_entries / NumSlots;  // per lane
  localparam int unsigned RowEntries = Cfg.sc_entries / NumSlots;
  localparam int unsigned BiasLanes = 4;  // {TAGE taken, TAGE confident}
  localparam int unsigned OhChoices = 4;  // {oh_j, oh_j1}
  localparam int unsigned BiasRowW = ScBiasIdxW - 2;

  typedef logic signed [ScCtrW-1:0] ctr_t;
  typedef logic signed [ScThrCtrW-1:0] thr_ctr_t;
  typedef logic [ScRowW-1:0] row_t;
  typedef logic [ScBiasIdxW-1:0] bias_idx_t;
  typedef logic [BiasRowW-1:0] bias_row_t;

  localparam ctr_t CtrMax = ctr_t'((1 << (ScCtrW - 1)) - 1);
  localparam ctr_t CtrMin = ctr_t'(-(1 << (ScCtrW - 1)));
  localparam sc_thr_t ThrInit = sc_thr_t'(12);
  localparam sc_thr_t ThrMin = sc_thr_t'(6);
  localparam sc_thr_t ThrMax = sc_thr_t'(31);
  localparam thr_ctr_t ThrCtrTop = thr_ctr_t'((1 << (ScThrCtrW - 1)) - 2);  // one below 31
  localparam thr_ctr_t ThrCtrBottom = thr_ctr_t'(1 - (1 << (ScThrCtrW - 1)));  // one above -32
  localparam sc_sum_t SumBias = sc_sum_t'(NumScTables);  // the +1 of every contribution

  typedef struct packed {
    sc_thr_t  thr;
    thr_ctr_t ctr;
  } thr_state_t;

  localparam thr_state_t ThrStateInit = '{thr: ThrInit, ctr: '0};

  function automatic sc_sum_t widen(ctr_t ctr);
    return sc_sum_t'(ctr);
  endfunction

  function automatic ctr_t ctr_step(ctr_t ctr, logic taken);
    if (taken) begin
      return (ctr == CtrMax) ? ctr : ctr + ctr_t'(1);
    end
    return (ctr == CtrMin) ? ctr : ctr - ctr_t'(1);
  endfunction

  // A counter that would reach 31 or -32 moves the threshold instead and returns to 0
  function automatic thr_state_t thr_step(thr_state_t state, logic wrong);
    thr_state_t result;
    result = state;
    if (wrong) begin
      if (state.ctr == ThrCtrTop) begin
        result.ctr = '0;
        if (state.thr != ThrMax) begin
          result.thr = state.thr + sc_thr_t'(1);
        end
      end else begin
        result.ctr = state.ctr + thr_ctr_t'(1);
      end
    end else begin
      if (state.ctr == ThrCtrBottom) begin
        result.ctr = '0;
        if (state.thr != ThrMin) begin
          result.thr = state.thr - sc_thr_t'(1);
        end
      end else begin
        result.ctr = state.ctr - thr_ctr_t'(1);
      end
    end
    return result;
  endfunction

  // SWEEP AND READ ADDRESSES
  logic sweep_on;
  logic sweep_clear;
  bias_idx_t clear_idx;
  logic read_en;
  bias_row_t rd_bias_row;
  row_t [SicTable:1] rd_row;

  assign sweep_on = sweep_i.active[GRP_SC];
  assign sweep_clear = sweep_on && (sweep_i.row[SweepRowW-1:ScBiasIdxW] == '0);
  assign clear_idx = sweep_i.row[ScBiasIdxW-1:0];
  assign read_en = rd_i.valid && !sweep_on;
  assign rd_bias_row = sc_bias_row(rd_i.pc);

  always_comb begin
    for (int unsigned g = 0; g < NumGlobal; g++) begin
      rd_row[g+1] = sc_global_row(rd_i.pc, rd_i.fold[g]);
    end
    rd_row[SicTable] = sc_sic_row(rd_i.pc, rd_i.imli);
  end

  // TRAINED SLOTS
  logic train_en;
  vaddr_t train_pc;
  bkw_sc_slot_meta_t [NumSlots-1:0] meta;
  logic [NumSlots-1:0] trained;
  logic [NumSlots-1:0] taken;
  logic [NumSlots-1:0] sc_taken;
  logic [NumSlots-1:0] disagree;  // corrector and TAGE directions differ
  logic [NumSlots-1:0] update;  // the seven counters move

  assign train_en = train_i && !sweep_on;
  assign train_pc = entry_i.block.start_pc;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      meta[s] = entry_i.meta.sc.slot[s];
      trained[s] = meta[s].used && entry_i.outcome.slot[s].valid &&
          trained_off(entry_i.block.slot[s].off, entry_i.block.end_off, entry_i.outcome.trap);
      taken[s] = entry_i.outcome.slot[s].taken;
      sc_taken[s] = meta[s].sum >= 0;
      disagree[s] = sc_taken[s] != meta[s].lane[1];
      update[s] = trained[s] && ((sc_taken[s] != taken[s]) || !meta[s].above);
    end
  end

  // TRAINING ADDRESSES
  bias_idx_t [NumScTables-1:0][NumSlots-1:0] train_idx;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      train_idx[BiasTable][s] = {sc_bias_row(train_pc), meta[s].lane};
      for (int unsigned g = 0; g < NumGlobal; g++) begin
        train_idx[g+1][s] = bias_idx_t'(sc_global_row(train_pc, entry_i.ckpt.folds.sc_idx[g]));
      end
      train_idx[SicTable][s] = bias_idx_t'(sc_sic_row(train_pc, entry_i.ckpt.imli));
      train_idx[OhTable][s]  = bias_idx_t'(sc_oh_row(train_pc, meta[s].oh_j, meta[s].oh_j1));
    end
  end

  // TABLES
  // One array of flops per table and lane, without reset, cleared by the sweep that follows
  // every reset. Training reads them through a port of its own, so it sees the counters as
  // they stand, with an earlier entry's writes.
  ctr_t [NumSlots-1:0][BiasLanes-1:0] rd_bias;
  ctr_t [NumSlots-1:0][SicTable:1] rd_hist;  // global 1 to 4 and IMLI-SIC
  ctr_t [NumSlots-1:0][OhChoices-1:0] rd_oh;
  ctr_t [NumScTables-1:0][NumSlots-1:0] old_ctr;

`ifndef SYNTHESIS
  // POWER LOSS MODEL
  // The group's clock is stopped while it is parked, so the loss is noted when parking starts
  // and the contents turn to X at the next clock edge, ahead of the wake sweep's first write.
  logic lost_q;

  always_ff @(posedge clk_i or posedge sweep_i.off[GRP_SC]) lost_q <= sweep_i.off[GRP_SC];
`endif

  for (genvar s = 0; s < NumSlots; s++) begin : gen_lane
    ctr_t bias_q[BiasEntries];

    always_ff @(posedge clk_i) begin
`ifndef SYNTHESIS
      if (lost_q) bias_q <= '{default: 'x};
`endif
      if (sweep_clear) begin
        bias_q[clear_idx] <= '0;
      end else if (wr_o[BiasTable][s].en) begin
        bias_q[wr_o[BiasTable][s].idx] <= wr_o[BiasTable][s].ctr;
      end
    end

    for (genvar k = 0; k < BiasLanes; k++) begin : gen_bias_read
      assign rd_bias[s][k] = bias_q[{rd_bias_row, 2'(k)}];
    end
    assign old_ctr[BiasTable][s] = bias_q[train_idx[BiasTable][s]];

    for (genvar t = 1; t <= OhTable; t++) begin : gen_table
      ctr_t ctr_q[RowEntries];

      always_ff @(posedge clk_i) begin
`ifndef SYNTHESIS
        if (lost_q) ctr_q <= '{default: 'x};
`endif
        if (sweep_clear) begin
          ctr_q[clear_idx[ScRowW-1:0]] <= '0;
        end else if (wr_o[t][s].en) begin
          ctr_q[wr_o[t][s].idx[ScRowW-1:0]] <= wr_o[t][s].ctr;
        end
      end

      if (t == OhTable) begin : gen_oh_read
        for (genvar k = 0; k < OhChoices; k++) begin : gen_choice
          assign rd_oh[s][k] = ctr_q[sc_oh_row(rd_i.pc, 1'(k/2), 1'(k%2))];
        end
      end else begin : gen_hist_read
        assign rd_hist[s][t] = ctr_q[rd_row[t]];
      end
      assign old_ctr[t][s] = ctr_q[train_idx[t][s][ScRowW-1:0]];
    end
  end

  // READ REGISTER
  ctr_t [NumSlots-1:0][BiasLanes-1:0] held_bias_q;
  ctr_t [NumSlots-1:0][SicTable:1] held_hist_q;
  ctr_t [NumSlots-1:0][OhChoices-1:0] held_oh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_bias_q <= '0;
      held_hist_q <= '0;
      held_oh_q   <= '0;
    end else if (read_en) begin
      held_bias_q <= rd_bias;
      held_hist_q <= rd_hist;
      held_oh_q   <= rd_oh;
    end
  end

  // THRESHOLD
  thr_state_t thr_q;
  thr_state_t thr_d;

  // S1 SUMS
  // Every IMLI-OH choice is summed and compared ahead of the late S1 inputs, which then only
  // pick one of four.
  sc_sum_t thr_pos;
  sc_sum_t thr_neg;
  sc_sum_t [NumSlots-1:0] hist_sum;
  sc_sum_t [NumSlots-1:0][OhChoices-1:0][BiasLanes-1:0] choice_sum;
  logic [NumSlots-1:0][OhChoices-1:0][BiasLanes-1:0] choice_above;

  assign thr_pos = sc_sum_t'(thr_q.thr);
  assign thr_neg = -thr_pos;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      hist_sum[s] = '0;
      for (int unsigned t = 1; t <= SicTable; t++) begin
        hist_sum[s] = hist_sum[s] + widen(held_hist_q[s][t]);
      end
      for (int unsigned o = 0; o < OhChoices; o++) begin
        for (int unsigned k = 0; k < BiasLanes; k++) begin
          sc_sum_t ctr_sum;
          sc_sum_t total;
          ctr_sum = hist_sum[s] + widen(held_oh_q[s][o]) + widen(held_bias_q[s][k]);
          total = (ctr_sum <<< 1) + SumBias;
          choice_sum[s][o][k] = total;
          choice_above[s][o][k] = (total >= thr_pos) || (total <= thr_neg);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic [1:0] choice;
      choice = {s1_i.oh_j[s], s1_i.oh_j1[s]};
      s1_o[s] = '0;
      s1_o[s].sum = choice_sum[s][choice];
      s1_o[s].above = choice_above[s][choice];
    end
  end

  // TRAINING UPDATE
  ctr_t [NumScTables-1:0][NumSlots-1:0] new_ctr;

  always_comb begin
    for (int unsigned t = 0; t < NumScTables; t++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        new_ctr[t][s] = ctr_step(old_ctr[t][s], taken[s]);
      end
    end
  end

  // WRITES
  always_comb begin
    for (int unsigned t = 0; t < NumScTables; t++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        wr_o[t][s].en  = train_en && update[s] && (new_ctr[t][s] != old_ctr[t][s]);
        wr_o[t][s].idx = train_idx[t][s];
        wr_o[t][s].ctr = new_ctr[t][s];
      end
    end
  end

  // THRESHOLD UPDATE
  // Slot 0 steps first and slot 1 continues from its result.
  always_comb begin
    thr_d = thr_q;
    if (sweep_on) begin
      thr_d = ThrStateInit;
    end else if (train_en) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (trained[s] && disagree[s]) begin
          thr_d = thr_step(thr_d, sc_taken[s] != taken[s]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_q <= ThrStateInit;
    end else begin
      thr_q <= thr_d;
    end
  end

  // BUSY
  // A trained slot that may write or move the threshold asks for the clock, judged from the
  // entry alone to keep the table read out of the clock-enable path.
  assign busy_o = rd_i.valid || (train_en && ((trained & (disagree | update)) != '0));

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NumScTables == NumGlobal + 3 && BiasEntries == (1 << ScBiasIdxW) &&
            RowEntries == (1 << ScRowW) && BiasEntries <= (1 << SweepRowW))
    else $fatal(1, "corrector sizes differ from the package widths");
  end

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rd_i.valid, train_i, sweep_on}
  ))
  else $error("corrector read, training or sweep control unknown");

  a_known_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_en |-> !$isunknown(rd_i))
  else $error("corrector read address unknown");

  a_known_train :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_en |-> !$isunknown(
      {trained, update, disagree, train_idx}
  ))
  else $error("corrector training entry unknown");

  a_known_read_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_en |-> !$isunknown({rd_bias, rd_hist, rd_oh}))
  else $error("corrector read of an entry that no sweep has rewritten");

  a_known_train_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_en |-> !$isunknown(old_ctr))
  else $error("corrector training read of an entry that no sweep has rewritten");

  a_threshold_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   thr_q.thr >= ThrMin && thr_q.ctr >= ThrCtrBottom && thr_q.ctr <= ThrCtrTop)
  else $error("corrector threshold %0d or its counter %0d out of range", thr_q.thr, thr_q.ctr);

  a_sweep_threshold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_on |=> thr_q == ThrStateInit)
  else $error("corrector threshold not held at its initial value by a sweep");

  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot_check
    a_used_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     train_en && trained[s] |-> entry_i.meta.sc.read)
    else $error("corrector slot %0d used by a block that did not read the corrector", s);

    for (genvar t = 0; t < NumScTables; t++) begin : gen_table_check
      a_write_trained :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       wr_o[t][s].en |-> train_i && !sweep_on)
      else $error("corrector table %0d lane %0d written without training or during a sweep", t, s);

      a_write_changes :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       wr_o[t][s].en |-> wr_o[t][s].ctr != old_ctr[t][s])
      else $error("corrector table %0d lane %0d written with its old counter", t, s);

      if (t != BiasTable) begin : gen_row_idx
        a_row_idx :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         wr_o[t][s].en |-> wr_o[t][s].idx[ScBiasIdxW-1:ScRowW] == '0)
        else $error("corrector table %0d lane %0d write index past the table", t, s);
      end
    end
  end
`endif

endmodule
