// Indirect target predictor: base, tagged and region tables with their reads and training.
module bkw_ind
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type rd_t = bkw_ind_req_t,
    parameter type resp_t = bkw_ind_resp_t,
    parameter type wr_t = bkw_ind_wr_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // The hashes use only some of the PC, fold and path bits.
    // verilator lint_off UNUSEDSIGNAL
    input  rd_t        rd_i,
    // verilator lint_on UNUSEDSIGNAL
    output resp_t      base_o,
    output resp_t      s1_o,
    input  logic       train_i,
    // Training reads the block, the checkpoint and the outcomes of the entry.
    // verilator lint_off UNUSEDSIGNAL
    input  entry_t     entry_i,
    // Only the indirect group of the sweep is read.
    input  bkw_sweep_t sweep_i,
    // verilator lint_on UNUSEDSIGNAL
    output wr_t        wr_o,
    output logic       busy_o
);

  localparam int unsigned NumTables = Cfg.ind_tables;
  localparam int unsigned NumEntries = Cfg.ind_entries;
  localparam int unsigned NumRegions = Cfg.ind_region_entries;
  localparam int unsigned RegionLsb = IndTgtW + 1;  // target bit 21

  typedef logic [IndIdxW-1:0] idx_t;
  typedef logic [IndTagW-1:0] tag_t;
  typedef logic [IndTgtW-1:0] low_t;
  typedef logic [IndRegionW-1:0] ptr_t;
  typedef logic [IndRegionValW-1:0] region_t;
  typedef logic [IndCtrW-1:0] ctr_t;
  typedef logic [IndProvW-1:0] prov_t;

  localparam ctr_t CtrMax = '1;
  localparam ctr_t CtrAlloc = ctr_t'(1);

  // SWEEP
  logic sweep_on;
  logic closed;
  logic sweep_clear;  // one of the first 64 rows
  logic sweep_first;
  idx_t clear_idx;

  assign sweep_on = sweep_i.active[GRP_IND];
  assign closed = group_closed(sweep_i, GRP_IND);
  assign sweep_clear = sweep_on && (sweep_i.row[SweepRowW-1:IndIdxW] == '0);
  assign sweep_first = sweep_on && (sweep_i.row == '0);
  assign clear_idx = sweep_i.row[IndIdxW-1:0];

  // TABLES
  // Flops without reset, cleared by the sweep that follows every reset. Each tagged table is
  // an array of its own, read by S0 and by training through ports of their own.
  bkw_ind_base_t                  base_q       [NumEntries];
  region_t                        region_q     [NumRegions];
  ptr_t                           region_ptr_q;
  idx_t           [NumTables-1:0] rd_idx;
  idx_t           [NumTables-1:0] train_idx;
  bkw_ind_entry_t [NumTables-1:0] rd_entry;
  bkw_ind_entry_t [NumTables-1:0] old_entry;

  always_ff @(posedge clk_i) begin
    if (sweep_clear) begin
      base_q[clear_idx] <= '0;
    end else if (wr_o.base_en) begin
      base_q[wr_o.base_idx] <= wr_o.base;
    end
  end

  for (genvar t = 0; t < NumTables; t++) begin : gen_table
    bkw_ind_entry_t entry_q[NumEntries];

    always_ff @(posedge clk_i) begin
      if (sweep_clear) begin
        entry_q[clear_idx] <= '0;
      end else if (wr_o.tagged_en[t]) begin
        entry_q[wr_o.tagged_idx[t]] <= wr_o.tagged_entry[t];
      end
    end

    assign rd_entry[t]  = entry_q[rd_idx[t]];
    assign old_entry[t] = entry_q[train_idx[t]];
  end

  always_ff @(posedge clk_i) begin
    if (sweep_first) begin
      for (int unsigned r = 0; r < NumRegions; r++) begin
        region_q[r] <= '0;
      end
    end else if (wr_o.region_en) begin
      region_q[wr_o.region_idx] <= wr_o.region;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_ptr_q <= '0;
    end else if (sweep_first) begin
      region_ptr_q <= '0;
    end else if (wr_o.region_en) begin
      region_ptr_q <= region_ptr_q + ptr_t'(1);
    end
  end

  // S0 READ
  logic read_en;

  assign read_en = rd_i.valid && !closed;

  // BASE READ
  idx_t          base_rd_idx;
  bkw_ind_base_t base_rd;
  logic          base_rd_hit;
  vaddr_t        base_rd_target;
  logic          base_hit_q;
  vaddr_t        base_target_q;

  assign base_rd_idx = ind_base_index(rd_i.pc, rd_i.priv, rd_i.asid_hash);
  assign base_rd = base_q[base_rd_idx];
  assign base_rd_hit = base_rd.valid && (base_rd.priv == rd_i.priv);
  assign base_rd_target = {region_q[base_rd.region], base_rd.target, 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_hit_q    <= 1'b0;
      base_target_q <= '0;
    end else if (read_en) begin
      base_hit_q    <= base_rd_hit;
      base_target_q <= base_rd_target;
    end
  end

  always_comb begin
    base_o = '0;
    base_o.hit = base_hit_q;
    base_o.target = base_target_q;
  end

  // TAGGED READ
  tag_t   [NumTables-1:0] rd_tag;
  logic   [NumTables-1:0] rd_hit;
  vaddr_t [NumTables-1:0] rd_target;

  always_comb begin
    for (int unsigned t = 0; t < NumTables; t++) begin
      rd_idx[t] = ind_tagged_index(rd_i.pc, t, rd_i.folds, rd_i.path, rd_i.priv, rd_i.asid_hash);
      rd_tag[t] = ind_tagged_tag(rd_i.pc, t, rd_i.folds, rd_i.priv, rd_i.asid_hash);
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTables; t++) begin
      rd_hit[t] = rd_entry[t].valid && (rd_entry[t].tag == rd_tag[t]);
      rd_target[t] = {region_q[rd_entry[t].region], rd_entry[t].target, 1'b0};
    end
  end

  // S1 TARGET
  // The longest tagged hit, or else the base, is picked in the read cycle, so S1 takes the
  // indirect target straight from a register.
  logic   rd_any_hit;
  prov_t  rd_provider;
  vaddr_t rd_final_target;
  logic   s1_hit_q;
  prov_t  s1_provider_q;
  vaddr_t s1_target_q;

  always_comb begin
    rd_any_hit = base_rd_hit;
    rd_provider = '0;
    rd_final_target = base_rd_target;
    for (int unsigned t = 0; t < NumTables; t++) begin
      if (rd_hit[t]) begin
        rd_any_hit = 1'b1;
        rd_provider = prov_t'(t + 1);
        rd_final_target = rd_target[t];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_hit_q      <= 1'b0;
      s1_provider_q <= '0;
      s1_target_q   <= '0;
    end else if (read_en) begin
      s1_hit_q      <= rd_any_hit;
      s1_provider_q <= rd_provider;
      s1_target_q   <= rd_final_target;
    end
  end

  always_comb begin
    s1_o = '0;
    s1_o.hit = s1_hit_q;
    s1_o.provider = s1_provider_q;
    s1_o.target = s1_target_q;
  end

  // FINAL TAKEN BRANCH
  // verilator lint_off UNUSEDSIGNAL
  bkw_block_t        block;
  bkw_final_branch_t final_branch;
  // verilator lint_on UNUSEDSIGNAL
  logic              train_en;

  assign block = entry_i.block;
  assign final_branch = find_final_branch(block, entry_i.outcome);
  assign train_en = train_i && !closed && final_branch.found && is_indirect(final_branch.br_type);

  // TRAINING LOOKUP
  // The tables are read as they stand in the rule stage. A stored target is compared in two
  // parts, the low bits directly and the region through the match vector of T's region.
  region_t                        train_region;
  low_t                           train_low;
  logic          [NumRegions-1:0] region_match;
  logic                           region_hit;
  ptr_t                           region_hit_idx;
  idx_t                           train_base_idx;
  bkw_ind_base_t                  old_base;
  logic                           base_hit;
  logic                           base_right;
  tag_t          [ NumTables-1:0] train_tag;
  logic          [ NumTables-1:0] hit;
  logic          [ NumTables-1:0] right;

  assign train_region = final_branch.target[VaW-1:RegionLsb];
  assign train_low = final_branch.target[IndTgtW:1];

  always_comb begin
    region_hit_idx = '0;
    for (int r = NumRegions - 1; r >= 0; r--) begin
      region_match[r] = region_q[r] == train_region;
      if (region_match[r]) begin
        region_hit_idx = ptr_t'(r);
      end
    end
    region_hit = region_match != '0;
  end

  assign train_base_idx = ind_base_index(block.start_pc, block.priv, block.asid_hash);
  assign old_base = base_q[train_base_idx];
  assign base_hit = old_base.valid && (old_base.priv == block.priv);
  assign base_right = base_hit && (old_base.target == train_low) && region_match[old_base.region];

  always_comb begin
    for (int unsigned t = 0; t < NumTables; t++) begin
      train_idx[t] = ind_tagged_index(block.start_pc, t, entry_i.ckpt.folds, entry_i.ckpt.path,
                                      block.priv, block.asid_hash);
      train_tag[t] =
          ind_tagged_tag(block.start_pc, t, entry_i.ckpt.folds, block.priv, block.asid_hash);
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTables; t++) begin
      hit[t]   = old_entry[t].valid && (old_entry[t].tag == train_tag[t]);
      right[t] = hit[t] && (old_entry[t].target == train_low) && region_match[old_entry[t].region];
    end
  end

  // PROVIDER AND ALTERNATE
  // Each hit from the shortest history up becomes the provider, and the one before it, or
  // the base, its alternate.
  prov_t provider;
  logic  final_right;
  logic  alt_right;

  always_comb begin
    provider = '0;
    final_right = base_right;
    alt_right = 1'b0;
    for (int unsigned t = 0; t < NumTables; t++) begin
      if (hit[t]) begin
        provider = prov_t'(t + 1);
        alt_right = final_right;
        final_right = right[t];
      end
    end
  end

  // ALLOCATION
  logic [NumTables-1:0] above;
  logic [NumTables-1:0] free;
  logic [NumTables-1:0] alloc;  // one-hot, the first free table above the provider
  logic                 allocate;

  always_comb begin
    logic found;
    found = 1'b0;
    for (int unsigned t = 0; t < NumTables; t++) begin
      above[t] = (t + 1) > 32'(provider);
      free[t]  = above[t] && !old_entry[t].useful;
      alloc[t] = free[t] && !found;
      found    = found || free[t];
    end
    allocate = !final_right && found;
  end

  // REGION OF T
  // A region miss means that the base is wrong, so rule 4 stores T and the region is
  // written whenever it misses.
  ptr_t store_ptr;

  assign store_ptr = region_hit ? region_hit_idx : region_ptr_q;

  // RULES
  bkw_ind_base_t new_base;
  bkw_ind_entry_t [NumTables-1:0] new_entry;

  always_comb begin
    new_base = old_base;
    if (!base_right) begin
      new_base.valid  = 1'b1;
      new_base.priv   = block.priv;
      new_base.target = train_low;
      new_base.region = store_ptr;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTables; t++) begin
      new_entry[t] = old_entry[t];
      if (32'(provider) == t + 1) begin
        if (right[t]) begin
          if (old_entry[t].ctr != CtrMax) begin
            new_entry[t].ctr = old_entry[t].ctr + ctr_t'(1);
          end
          if (!alt_right) begin
            new_entry[t].useful = 1'b1;
          end
        end else if (old_entry[t].ctr != '0) begin
          new_entry[t].ctr = old_entry[t].ctr - ctr_t'(1);
        end else begin
          new_entry[t].target = train_low;
          new_entry[t].region = store_ptr;
        end
      end else if (above[t] && !final_right) begin
        if (alloc[t]) begin
          new_entry[t].valid = 1'b1;
          new_entry[t].tag = train_tag[t];
          new_entry[t].target = train_low;
          new_entry[t].region = store_ptr;
          new_entry[t].ctr = CtrAlloc;
          new_entry[t].useful = 1'b0;
        end else if (!allocate) begin
          new_entry[t].useful = 1'b0;
        end
      end
    end
  end

  // WRITES
  always_comb begin
    wr_o = '0;
    wr_o.base_en = train_en && (new_base != old_base);
    wr_o.base_idx = train_base_idx;
    wr_o.base = new_base;
    for (int unsigned t = 0; t < NumTables; t++) begin
      wr_o.tagged_en[t] = train_en && (new_entry[t] != old_entry[t]);
      wr_o.tagged_idx[t] = train_idx[t];
      wr_o.tagged_entry[t] = new_entry[t];
    end
    wr_o.region_en = train_en && !region_hit;
    wr_o.region_idx = region_ptr_q;
    wr_o.region = train_region;
  end

  // BUSY
  // Training asks for the clock from the entry alone, to keep the table read out of the
  // clock-enable path.
  assign busy_o = read_en || train_en || sweep_on;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NumEntries == (1 << IndIdxW) && NumRegions == (1 << IndRegionW) &&
            NumEntries <= (1 << SweepRowW) && RegionLsb + IndRegionValW == VaW)
    else $fatal(1, "indirect sizes differ from the package widths");
  end

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rd_i.valid, train_i, sweep_on, closed}
  ))
  else $error("indirect read, training or sweep control unknown");

  a_known_train :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_en |-> !$isunknown(
      {wr_o.base_en, wr_o.tagged_en, wr_o.region_en}
  ))
  else $error("indirect training writes unknown");

  a_even_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_en |-> !final_branch.target[0])
  else $error("indirect training target is odd");

  a_write_trained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (wr_o.base_en || wr_o.tagged_en != '0 || wr_o.region_en) |-> train_i && !closed)
  else $error("indirect table written without training or while the group is closed");

  a_region_miss_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_o.region_en |-> !base_right)
  else $error("indirect region missed under a right base entry");

  a_alloc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alloc))
  else $error("indirect allocation in more than one table");

  a_s1_provider :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_o.provider != '0 |-> s1_o.hit)
  else $error("indirect provider without a hit");

  a_sweep_pointer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_first |=> region_ptr_q == '0)
  else $error("indirect region pointer not cleared by the sweep");
`endif

endmodule
