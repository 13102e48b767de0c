// Bimodal training rule: counter updates of the trained conditional branches of one entry.
module bkw_bim_train
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type wr_req_t = bkw_bim_wr_t
) (
    // Training reads the block, the bimodal row and the outcomes of the entry.
    // verilator lint_off UNUSEDSIGNAL
    input  entry_t                         entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input  wr_req_t [Cfg.updq_entries-1:0] fwd_i,    // index 0 is the newest record
    output wr_req_t                        wr_o
);

  localparam int unsigned NumFwd = Cfg.updq_entries;
  localparam int unsigned NumBranches = 3;  // two slots and the extra outcome
  localparam int unsigned RankW = 2;
  localparam int unsigned EntryBits = $clog2(Cfg.bim_share);
  localparam int unsigned HystBit = BimLaneW - 1;

  typedef logic [BimIdxW-1:0] row_idx_t;

  // Move one counter {prediction, hysteresis} by one step
  function automatic bkw_bim_row_t train_counter(bkw_bim_row_t row, off_t off, logic taken);
    logic [OffW-EntryBits-1:0] lane;
    logic [EntryBits-1:0] entry;
    logic [1:0] counter;
    lane = off[OffW-1:EntryBits];
    entry = off[EntryBits-1:0];
    counter = {row[lane][{1'b0, entry}], row[lane][HystBit]};
    if (taken && counter != 2'd3) begin
      counter = counter + 2'd1;
    end else if (!taken && counter != 2'd0) begin
      counter = counter - 2'd1;
    end
    row[lane][{1'b0, entry}] = counter[1];
    row[lane][HystBit] = counter[0];
    return row;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  bkw_block_t   block;
  bkw_outcome_t outcome;
  // verilator lint_on UNUSEDSIGNAL
  row_idx_t     row_idx;

  assign block   = entry_i.block;
  assign outcome = entry_i.outcome;
  assign row_idx = bim_row(block.start_pc);

  // TRAINED BRANCHES
  logic [NumBranches-1:0] trained;
  logic [NumBranches-1:0] taken;
  off_t [NumBranches-1:0] offset;
  logic [NumBranches-1:0][RankW-1:0] rank;

  always_comb begin
    // Slots with a tagged provider are trained by TAGE instead
    for (int s = 0; s < 2; s++) begin
      offset[s] = block.slot[s].off;
      taken[s] = outcome.slot[s].taken;
      trained[s] = block.slot[s].valid && (block.slot[s].br_type == BR_COND) &&
                   outcome.slot[s].valid &&
                   (!entry_i.meta.tage.read || (entry_i.meta.tage.slot[s].provider == '0));
    end
    offset[2]  = outcome.extra.off;
    taken[2]   = outcome.extra.taken;
    trained[2] = outcome.extra.valid && (outcome.extra.br_type == BR_COND);

    for (int i = 0; i < NumBranches; i++) begin
      trained[i] = trained[i] && trained_off(offset[i], block.end_off, outcome.trap);
    end

    for (int i = 0; i < NumBranches; i++) begin
      rank[i] = '0;
      for (int j = 0; j < NumBranches; j++) begin
        if (j != i && trained[j] &&
            ((offset[j] < offset[i]) || ((offset[j] == offset[i]) && (j < i)))) begin
          rank[i] = rank[i] + 1'b1;
        end
      end
    end
  end

  // ROW AFTER QUEUED RECORDS
  // The newest record of each lane is found as a one-hot vector and its data ORed together.
  bkw_bim_row_t base_row;

  always_comb begin
    base_row = entry_i.meta.bim;
    for (int l = 0; l < BimLanes; l++) begin
      logic newer;
      logic [BimLaneW-1:0] queued;
      newer  = 1'b0;
      queued = '0;
      for (int k = 0; k < NumFwd; k++) begin
        logic hit;
        hit = fwd_i[k].valid && (fwd_i[k].row == row_idx) && fwd_i[k].lane_en[l];
        if (hit && !newer) begin
          queued = queued | fwd_i[k].data[l];
        end
        newer = newer || hit;
      end
      if (newer) begin
        base_row[l] = queued;
      end
    end
  end

  // BRANCHES IN OFFSET ORDER
  // Each step picks its branch from the entry alone, before the forwarded row is known, so
  // that the row meets one update per step.
  logic [NumBranches-1:0] step_valid;
  off_t [NumBranches-1:0] step_off;
  logic [NumBranches-1:0] step_taken;

  always_comb begin
    for (int step = 0; step < NumBranches; step++) begin
      step_valid[step] = 1'b0;
      step_off[step]   = '0;
      step_taken[step] = 1'b0;
      for (int i = 0; i < NumBranches; i++) begin
        if (trained[i] && (rank[i] == RankW'(step))) begin
          step_valid[step] = 1'b1;
          step_off[step]   = step_off[step] | offset[i];
          step_taken[step] = step_taken[step] | taken[i];
        end
      end
    end
  end

  // UPDATE IN OFFSET ORDER
  bkw_bim_row_t new_row;

  always_comb begin
    new_row = base_row;
    for (int step = 0; step < NumBranches; step++) begin
      if (step_valid[step]) begin
        new_row = train_counter(new_row, step_off[step], step_taken[step]);
      end
    end
  end

  always_comb begin
    wr_o = '0;
    wr_o.row = row_idx;
    wr_o.data = new_row;
    for (int l = 0; l < BimLanes; l++) begin
      wr_o.lane_en[l] = new_row[l] != base_row[l];
    end
    wr_o.valid = wr_o.lane_en != '0;
  end

endmodule
