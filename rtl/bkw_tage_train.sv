// TAGE training rule for the trained conditional branches of one entry.
module bkw_tage_train
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type wr_req_t = bkw_tage_wr_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    // Training reads the block, the TAGE and bimodal metadata and the outcomes of the entry.
    // verilator lint_off UNUSEDSIGNAL
    input entry_t entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input wr_req_t [Cfg.updq_entries-1:0][Cfg.tage_tables-1:0] fwd_i,  // [0] is the newest
    input logic accept_i,
    output wr_req_t [Cfg.tage_tables-1:0] wr_o,
    output tage_use_alt_t use_alt_o
);

  localparam int unsigned NumTables = Cfg.tage_tables;
  localparam int unsigned NumFwd = Cfg.updq_entries;
  localparam int unsigned NumSlots = 2;
  localparam int unsigned LowTagW = 4;
  localparam int unsigned LfsrW = 16;
  localparam int unsigned CreditW = 6;
  localparam int unsigned AttemptW = 3;
  localparam int unsigned FailW = 2;
  localparam int unsigned UseAltW = $bits(tage_use_alt_t);
  localparam int unsigned EntryBits = $clog2(Cfg.bim_share);
  localparam logic [CreditW-1:0] CreditInit = CreditW'(32);
  localparam logic [LfsrW-1:0] LfsrSeed = LfsrW'(1);

  typedef logic [TageTagMaxW-1:0] tag_t;
  typedef logic [TageCtrW-1:0] ctr_t;
  typedef logic [TageProvW-1:0] prov_t;
  typedef logic [$clog2(NumTables)-1:0] table_t;

  typedef struct packed {
    logic [UseAltW-1:0]  use_alt;
    logic [LfsrW-1:0]    lfsr;
    logic [FailW-1:0]    fails;
    logic [CreditW-1:0]  credit;
    logic [AttemptW-1:0] attempts;
  } train_state_t;

  localparam train_state_t StateInit = '{
      use_alt: '0,
      lfsr: LfsrSeed,
      fails: '0,
      credit: CreditInit,
      attempts: '0
  };

  function automatic int unsigned tag_width(int unsigned t);
    return int'(Cfg.tage_tag_bits[t]);
  endfunction

  function automatic tag_t tag_mask(int unsigned t);
    return tag_t'((1 << tag_width(t)) - 1);
  endfunction

  localparam tag_t LowMask = tag_t'((1 << LowTagW) - 1);

  // BLOCK CONTEXT
  // verilator lint_off UNUSEDSIGNAL
  bkw_block_t                    block;
  bkw_outcome_t                  outcome;
  // verilator lint_on UNUSEDSIGNAL
  bkw_tage_meta_t                meta;
  logic           [NumSlots-1:0] trained;
  logic           [NumSlots-1:0] taken;
  logic           [NumSlots-1:0] base_dir;

  assign block   = entry_i.block;
  assign outcome = entry_i.outcome;
  assign meta    = entry_i.meta.tage;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      off_t off;
      logic in_block;
      off = block.slot[s].off;
      in_block = outcome.trap ? (off < block.end_off) : (off <= block.end_off);
      trained[s] = meta.read && block.slot[s].valid && (block.slot[s].br_type == BR_COND) &&
                   outcome.slot[s].valid && in_block;
      taken[s] = outcome.slot[s].taken;
      base_dir[s] = entry_i.meta.bim[off[OffW-1:EntryBits]][{1'b0, off[EntryBits-1:0]}];
    end
  end

  // FORWARDED ENTRIES
  // Low and high columns are forwarded separately, each from the newest record that wrote it.
  // The newest match is found as a one-hot vector and its data ORed together, to keep the
  // sixteen records out of a priority chain.
  logic [NumFwd-1:0][NumTables-1:0] row_match;
  logic [NumTables-1:0][NumSlots-1:0] low_fwd;
  logic [NumTables-1:0][NumSlots-1:0] high_fwd;
  bkw_tage_entry_t [NumTables-1:0][NumSlots-1:0] low_val;
  bkw_tage_entry_t [NumTables-1:0][NumSlots-1:0] high_val;

  always_comb begin
    for (int unsigned k = 0; k < NumFwd; k++) begin
      for (int unsigned t = 0; t < NumTables; t++) begin
        row_match[k][t] = fwd_i[k][t].valid && (fwd_i[k][t].row == meta.index[t]);
      end
    end

    for (int unsigned t = 0; t < NumTables; t++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        logic newer_low;
        logic newer_high;
        newer_low = 1'b0;
        newer_high = 1'b0;
        low_val[t][s] = '0;
        high_val[t][s] = '0;
        for (int unsigned k = 0; k < NumFwd; k++) begin
          logic low_hit;
          logic high_hit;
          low_hit  = row_match[k][t] && fwd_i[k][t].lane_en[2*s];
          high_hit = row_match[k][t] && fwd_i[k][t].lane_en[2*s+1];
          if (low_hit && !newer_low) begin
            low_val[t][s] = low_val[t][s] | fwd_i[k][t].data[s];
          end
          if (high_hit && !newer_high) begin
            high_val[t][s] = high_val[t][s] | fwd_i[k][t].data[s];
          end
          newer_low  = newer_low || low_hit;
          newer_high = newer_high || high_hit;
        end
        low_fwd[t][s]  = newer_low;
        high_fwd[t][s] = newer_high;
      end
    end
  end

  // ENTRIES AS TRAINING SEES THEM
  // Counters are known for the provider and alternate only, and for forwarded lanes.
  ctr_t [NumTables-1:0][NumSlots-1:0] cur_ctr;
  logic [NumTables-1:0][NumSlots-1:0] cur_useful;
  tag_t [NumTables-1:0][NumSlots-1:0] cur_tag;
  logic [NumTables-1:0][NumSlots-1:0] gone;

  always_comb begin
    for (int unsigned t = 0; t < NumTables; t++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        cur_ctr[t][s] = '0;
        if (meta.slot[s].provider == prov_t'(t + 1)) begin
          cur_ctr[t][s] = meta.slot[s].provider_ctr;
        end else if (meta.slot[s].alt == prov_t'(t + 1)) begin
          cur_ctr[t][s] = meta.slot[s].alt_ctr;
        end
        cur_useful[t][s] = meta.slot[s].useful[t];
        cur_tag[t][s] = meta.tag[t] & tag_mask(t);
        if (low_fwd[t][s]) begin
          cur_ctr[t][s] = low_val[t][s].ctr;
          cur_useful[t][s] = low_val[t][s].useful;
          cur_tag[t][s] = (cur_tag[t][s] & ~LowMask) | (low_val[t][s].tag & LowMask);
        end
        if (high_fwd[t][s]) begin
          cur_tag[t][s] = (cur_tag[t][s] & LowMask) | (high_val[t][s].tag & tag_mask(t) & ~LowMask);
        end
        gone[t][s] = cur_tag[t][s] != (meta.tag[t] & tag_mask(t));
      end
    end
  end

  // NEW ENTRIES
  // Every table gets its fill and column compares in parallel, and allocation only picks one.
  bkw_tage_entry_t [NumTables-1:0][NumSlots-1:0] fill;
  logic [NumTables-1:0][NumSlots-1:0] fill_low;
  logic [NumTables-1:0][NumSlots-1:0] fill_high;

  always_comb begin
    for (int unsigned t = 0; t < NumTables; t++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        fill[t][s].ctr = taken[s] ? ctr_t'(0) : ctr_t'(-1);
        fill[t][s].useful = 1'b0;
        fill[t][s].tag = meta.tag[t] & tag_mask(t);
        fill_low[t][s] = !low_fwd[t][s] || (low_val[t][s].ctr != fill[t][s].ctr) ||
                         low_val[t][s].useful ||
                         ((low_val[t][s].tag & LowMask) != (fill[t][s].tag & LowMask));
        fill_high[t][s] = !high_fwd[t][s] ||
            ((high_val[t][s].tag & tag_mask(t) & ~LowMask) != (fill[t][s].tag & ~LowMask));
      end
    end
  end

  // TRAINING STEPS IN SLOT ORDER
  train_state_t state_q;
  train_state_t state_next;
  bkw_tage_entry_t [NumTables-1:0][NumSlots-1:0] new_entry;
  logic [NumTables-1:0][NumSlots-1:0] low_en;
  logic [NumTables-1:0][NumSlots-1:0] high_en;

  always_comb begin
    state_next = state_q;
    low_en = '0;
    high_en = '0;
    for (int unsigned t = 0; t < NumTables; t++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        new_entry[t][s].ctr = cur_ctr[t][s];
        new_entry[t][s].useful = cur_useful[t][s];
        new_entry[t][s].tag = cur_tag[t][s];
      end
    end

    for (int unsigned s = 0; s < NumSlots; s++) begin
      table_t provider_table;
      table_t alt_table;
      table_t above;  // table just above the provider
      logic provider_live;
      ctr_t provider_ctr;
      logic provider_useful;
      logic provider_dir;
      logic alt_dir;
      ctr_t trained_ctr;
      logic trained_useful;
      logic attempt;
      logic choice;
      logic allow;
      logic [NumTables-1:0] candidate;
      logic [NumTables-1:0] first;
      logic [NumTables-1:0] second;
      logic [NumTables-1:0] chosen;
      logic seen_first;
      logic seen_second;

      provider_table = table_t'(meta.slot[s].provider - 1'b1);
      alt_table = table_t'(meta.slot[s].alt - 1'b1);
      above = table_t'(meta.slot[s].provider);
      provider_live = trained[s] && (meta.slot[s].provider != '0) && !gone[provider_table][s];
      provider_ctr = cur_ctr[provider_table][s];
      provider_useful = cur_useful[provider_table][s];
      provider_dir = !provider_ctr[TageCtrW-1];
      // An alternate that a queued record replaced still gives its direction as read.
      if (meta.slot[s].alt == '0) begin
        alt_dir = base_dir[s];
      end else if (gone[alt_table][s]) begin
        alt_dir = !meta.slot[s].alt_ctr[TageCtrW-1];
      end else begin
        alt_dir = !cur_ctr[alt_table][s][TageCtrW-1];
      end

      // Step 1, provider counter
      trained_ctr = provider_ctr;
      if (taken[s] && provider_ctr != ctr_t'(3)) begin
        trained_ctr = provider_ctr + 1'b1;
      end else if (!taken[s] && provider_ctr != ctr_t'(-4)) begin
        trained_ctr = provider_ctr - 1'b1;
      end

      // Step 2, use-alternate counter
      if (provider_live && (provider_dir != alt_dir) && !provider_useful &&
          ((provider_ctr == '1) || (provider_ctr == '0))) begin
        if (alt_dir == taken[s]) begin
          if (state_next.use_alt != UseAltW'(7)) state_next.use_alt = state_next.use_alt + 1'b1;
        end else begin
          if (state_next.use_alt != UseAltW'(-8)) state_next.use_alt = state_next.use_alt - 1'b1;
        end
      end

      // Step 3, provider useful bit
      trained_useful = provider_useful;
      if (provider_live && (provider_dir != alt_dir)) begin
        trained_useful = provider_dir == taken[s];
        if (trained_useful && !provider_useful && state_next.credit != '1) begin
          state_next.credit = state_next.credit + 1'b1;
        end
      end

      if (provider_live) begin
        new_entry[provider_table][s].ctr = trained_ctr;
        new_entry[provider_table][s].useful = trained_useful;
        low_en[provider_table][s] = (trained_ctr != provider_ctr) ||
                                (trained_useful != provider_useful);
      end

      // Step 4, allocation
      attempt = trained[s] && (meta.slot[s].tage_taken != taken[s]) &&
                (meta.slot[s].provider != prov_t'(NumTables));
      choice = state_next.lfsr[15] ^ state_next.lfsr[13] ^ state_next.lfsr[12] ^
               state_next.lfsr[10];
      allow = (state_next.credit != '0) || (state_next.attempts == '1);

      for (int unsigned t = 0; t < NumTables; t++) begin
        candidate[t] = (t >= 32'(meta.slot[s].provider)) && !cur_useful[t][s];
      end
      seen_first  = 1'b0;
      seen_second = 1'b0;
      for (int unsigned t = 0; t < NumTables; t++) begin
        first[t] = candidate[t] && !seen_first;
        second[t] = candidate[t] && seen_first && !seen_second;
        seen_second = seen_second || (candidate[t] && seen_first);
        seen_first = seen_first || candidate[t];
      end
      chosen = (choice && seen_second) ? second : first;

      if (attempt) begin
        state_next.lfsr = {state_next.lfsr[LfsrW-2:0], choice};
        state_next.attempts = state_next.attempts + 1'b1;

        if (seen_first && allow) begin
          for (int unsigned t = 0; t < NumTables; t++) begin
            if (chosen[t]) begin
              new_entry[t][s] = fill[t][s];
              low_en[t][s] = fill_low[t][s];
              high_en[t][s] = fill_high[t][s];
            end
          end
          if (state_next.credit != '0) begin
            state_next.credit = state_next.credit - 1'b1;
          end
        end

        // Step 5, aging on every fourth failure
        if (!seen_first) begin
          // The aged lane takes counter 0 and low tag bits 0 unless a queued record gives them,
          // because the metadata keeps neither for a table that missed.
          if (state_next.fails == '1) begin
            new_entry[above][s].useful = 1'b0;
            if (!low_fwd[above][s]) begin
              new_entry[above][s].ctr = '0;
              new_entry[above][s].tag = cur_tag[above][s] & ~LowMask;
            end
            low_en[above][s] = 1'b1;
          end
          state_next.fails = state_next.fails + 1'b1;
        end
      end
    end
  end

  // WRITES
  always_comb begin
    for (int unsigned t = 0; t < NumTables; t++) begin
      wr_o[t] = '0;
      wr_o[t].row = meta.index[t];
      for (int unsigned s = 0; s < NumSlots; s++) begin
        wr_o[t].lane_en[2*s] = low_en[t][s];
        wr_o[t].lane_en[2*s+1] = high_en[t][s];
        wr_o[t].data[s] = new_entry[t][s];
      end
      wr_o[t].valid = wr_o[t].lane_en != '0;
    end
  end

  // TRAINING STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateInit;
    end else if (clear_i) begin
      state_q <= StateInit;
    end else if (accept_i) begin
      state_q <= state_next;
    end
  end

  assign use_alt_o = tage_use_alt_t'(state_q.use_alt);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lfsr_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q.lfsr != '0)
  else $error("TAGE allocation LFSR reached the all-zero lock-up state");

  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state_q))
  else $error("TAGE training state unknown");

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({clear_i, accept_i}))
  else $error("TAGE training control unknown");

  for (genvar t = 0; t < NumTables; t++) begin : gen_write_check
    a_trained_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_o[t].valid |-> meta.read)
    else $error("TAGE table %0d written for an entry that read no tagged table", t + 1);
  end
`endif

endmodule
