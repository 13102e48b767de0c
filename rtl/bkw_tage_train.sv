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
    output tage_use_alt_t use_alt_o,
    output tage_use_alt_t use_alt_next_o  // after this entry's steps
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

  function automatic tag_t [NumTables-1:0] all_tag_masks();
    tag_t [NumTables-1:0] masks;
    for (int unsigned t = 0; t < NumTables; t++) begin
      masks[t] = tag_mask(t);
    end
    return masks;
  endfunction

  localparam tag_t [NumTables-1:0] TagMasks = all_tag_masks();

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
      off = block.slot[s].off;
      trained[s] = meta.read && block.slot[s].valid && (block.slot[s].br_type == BR_COND) &&
                   outcome.slot[s].valid && trained_off(off, block.end_off, outcome.trap);
      taken[s] = outcome.slot[s].taken;
      base_dir[s] = entry_i.meta.bim[off[OffW-1:EntryBits]][{1'b0, off[EntryBits-1:0]}];
    end
  end

  // FORWARDED ENTRIES
  // Low and high columns are forwarded separately, each from the newest record that wrote it.
  // The newest match is found as a one-hot vector and its data ORed together, to keep the
  // records out of a priority chain. Each record's tag is compared before the choice, so that
  // a replaced entry is known as early as the forwarded value.
  logic [NumFwd-1:0][NumTables-1:0] row_match;
  logic [NumTables-1:0][NumSlots-1:0] low_fwd;
  logic [NumTables-1:0][NumSlots-1:0] high_fwd;
  logic [NumTables-1:0][NumSlots-1:0] low_other;  // forwarded low tag bits differ
  logic [NumTables-1:0][NumSlots-1:0] high_other;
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
        low_other[t][s] = 1'b0;
        high_other[t][s] = 1'b0;
        for (int unsigned k = 0; k < NumFwd; k++) begin
          logic low_hit;
          logic high_hit;
          tag_t tag;
          low_hit = row_match[k][t] && fwd_i[k][t].lane_en[2*s];
          high_hit = row_match[k][t] && fwd_i[k][t].lane_en[2*s+1];
          tag = fwd_i[k][t].data[s].tag;
          if (low_hit && !newer_low) begin
            low_val[t][s]   = low_val[t][s] | fwd_i[k][t].data[s];
            low_other[t][s] = (tag & LowMask) != (meta.tag[t] & LowMask);
          end
          if (high_hit && !newer_high) begin
            high_val[t][s] = high_val[t][s] | fwd_i[k][t].data[s];
            high_other[t][s] = (tag & tag_mask(t) & ~LowMask) !=
                (meta.tag[t] & tag_mask(t) & ~LowMask);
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
        gone[t][s] = (low_fwd[t][s] && low_other[t][s]) || (high_fwd[t][s] && high_other[t][s]);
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

  // PROVIDER AND ALTERNATE LANES
  // The same view as above for one table, which the metadata names early. Each record's lane
  // of that table is picked first and the newest record after, so that the late record flags
  // meet fewer levels on their way to the use-alternate counter.
  typedef struct packed {
    ctr_t ctr;
    logic useful;
    logic gone;
  } lane_view_t;

  function automatic lane_view_t lane_view(table_t number, int unsigned s, ctr_t read_ctr);
    lane_view_t view;
    logic newer_low;
    logic newer_high;
    view.ctr = read_ctr;
    view.useful = meta.slot[s].useful[number];
    view.gone = 1'b0;
    newer_low = 1'b0;
    newer_high = 1'b0;
    for (int unsigned k = 0; k < NumFwd; k++) begin
      wr_req_t record;
      logic match;
      tag_t tag;
      record = fwd_i[k][number];
      match = record.valid && (record.row == meta.index[number]);
      tag = record.data[s].tag;
      if (match && record.lane_en[2*s] && !newer_low) begin
        view.ctr = record.data[s].ctr;
        view.useful = record.data[s].useful;
        view.gone = view.gone || ((tag & LowMask) != (meta.tag[number] & LowMask));
      end
      if (match && record.lane_en[2*s+1] && !newer_high) begin
        view.gone = view.gone || ((tag & TagMasks[number] & ~LowMask) !=
                                  (meta.tag[number] & TagMasks[number] & ~LowMask));
      end
      newer_low  = newer_low || (match && record.lane_en[2*s]);
      newer_high = newer_high || (match && record.lane_en[2*s+1]);
    end
    return view;
  endfunction

  // SLOT DECISIONS
  // Everything here depends on the entry and the forwarded values alone.
  table_t [NumSlots-1:0] provider_table;
  table_t [NumSlots-1:0] above;  // table just above the provider
  logic [NumSlots-1:0] provider_live;
  ctr_t [NumSlots-1:0] provider_ctr;
  logic [NumSlots-1:0] provider_useful;
  ctr_t [NumSlots-1:0] trained_ctr;
  logic [NumSlots-1:0] trained_useful;
  logic [NumSlots-1:0] alt_step;  // step 2 moves the use-alternate counter
  logic [NumSlots-1:0] alt_up;
  logic [NumSlots-1:0] gain;  // step 3 sets the useful bit of a provider that was not weak
  logic [NumSlots-1:0] attempt;
  logic [NumSlots-1:0] seen_first;
  logic [NumSlots-1:0] seen_second;
  logic [NumSlots-1:0][NumTables-1:0] first;
  logic [NumSlots-1:0][NumTables-1:0] second;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      table_t alt_table;
      lane_view_t provider_view;
      // verilator lint_off UNUSEDSIGNAL
      lane_view_t alt_view;  // its useful bit is not needed
      // verilator lint_on UNUSEDSIGNAL
      logic provider_dir;
      logic alt_dir;
      logic differ;
      logic provider_weak;
      logic saved_weak;  // provider counter as the entry saved it
      logic weak_right;  // a weak provider gave the outcome, so the alternate was chosen
      logic [NumTables-1:0] candidate;

      provider_table[s] = table_t'(meta.slot[s].provider - 1'b1);
      alt_table = table_t'(meta.slot[s].alt - 1'b1);
      above[s] = table_t'(meta.slot[s].provider);
      provider_view = lane_view(provider_table[s], s, meta.slot[s].provider_ctr);
      alt_view = lane_view(alt_table, s, meta.slot[s].alt_ctr);
      provider_live[s] = trained[s] && (meta.slot[s].provider != '0) && !provider_view.gone;
      provider_ctr[s] = provider_view.ctr;
      provider_useful[s] = provider_view.useful;
      provider_dir = !provider_ctr[s][TageCtrW-1];
      // An alternate that a queued record replaced still gives its direction as read.
      if (meta.slot[s].alt == '0) begin
        alt_dir = base_dir[s];
      end else if (alt_view.gone) begin
        alt_dir = !meta.slot[s].alt_ctr[TageCtrW-1];
      end else begin
        alt_dir = !alt_view.ctr[TageCtrW-1];
      end
      differ = provider_live[s] && (provider_dir != alt_dir);
      provider_weak = (provider_ctr[s] == '1) || (provider_ctr[s] == '0);

      // Step 1, provider counter. One that agrees with its alternate moves only while weak.
      trained_ctr[s] = provider_ctr[s];
      if (provider_dir != alt_dir || provider_weak) begin
        if (taken[s] && provider_ctr[s] != ctr_t'(3)) begin
          trained_ctr[s] = provider_ctr[s] + 1'b1;
        end else if (!taken[s] && provider_ctr[s] != ctr_t'(-4)) begin
          trained_ctr[s] = provider_ctr[s] - 1'b1;
        end
      end

      // Step 2, use-alternate counter
      alt_step[s] = differ && !provider_useful[s] && provider_weak;
      alt_up[s] = alt_dir == taken[s];

      // Step 3, provider useful bit
      trained_useful[s] = differ ? (provider_dir == taken[s]) : provider_useful[s];
      gain[s] = differ && trained_useful[s] && !provider_useful[s] && !provider_weak;

      // Step 4, allocation candidates. The weak provider is judged on its saved counter, to keep
      // the attempt flags off the forwarding logic.
      saved_weak = (meta.slot[s].provider_ctr == '1) || (meta.slot[s].provider_ctr == '0);
      weak_right = (meta.slot[s].provider != '0) && saved_weak &&
                   (!meta.slot[s].provider_ctr[TageCtrW-1] == taken[s]);
      attempt[s] = trained[s] && (meta.slot[s].tage_taken != taken[s]) &&
                   (meta.slot[s].provider != prov_t'(NumTables)) && !weak_right;
      for (int unsigned t = 0; t < NumTables; t++) begin
        candidate[t] = (t >= 32'(meta.slot[s].provider)) && !cur_useful[t][s];
      end
      seen_first[s]  = 1'b0;
      seen_second[s] = 1'b0;
      for (int unsigned t = 0; t < NumTables; t++) begin
        first[s][t] = candidate[t] && !seen_first[s];
        second[s][t] = candidate[t] && seen_first[s] && !seen_second[s];
        seen_second[s] = seen_second[s] || (candidate[t] && seen_first[s]);
        seen_first[s] = seen_first[s] || candidate[t];
      end
    end
  end

  // STATE AS EACH SLOT SEES IT
  // Slot 1 sees the state after slot 0. Its choice, throttle and aging turn are taken from
  // flags of the registered state, so the write enables do not wait for the counter arithmetic.
  train_state_t                state;  // state before this entry
  train_state_t                state_next;
  logic         [NumSlots-1:0] choice;
  logic         [NumSlots-1:0] allow;
  logic         [NumSlots-1:0] alloc;  // the attempt allocates
  logic         [NumSlots-1:0] aging;
  logic                        credit_zero;  // credit left after slot 0
  logic                        first_failed;  // slot 0's attempt found no candidate

  always_comb begin
    logic credit_zero_gain;  // credit after slot 0's step 3
    logic credit_one_gain;

    choice[0] = state.lfsr[15] ^ state.lfsr[13] ^ state.lfsr[12] ^ state.lfsr[10];
    choice[1] = attempt[0] ? (state.lfsr[14] ^ state.lfsr[12] ^ state.lfsr[11] ^
                              state.lfsr[9]) : choice[0];

    credit_zero_gain = (state.credit == '0) && !gain[0];
    credit_one_gain  = ((state.credit == CreditW'(1)) && !gain[0]) ||
                       ((state.credit == '0) && gain[0]);
    allow[0] = !credit_zero_gain || (state.attempts == '1);
    alloc[0] = attempt[0] && seen_first[0] && allow[0];
    credit_zero = credit_zero_gain || (credit_one_gain && alloc[0]);
    allow[1] = !credit_zero || gain[1] ||
               (attempt[0] ? (state.attempts == AttemptW'(6)) : (state.attempts == '1));
    alloc[1] = attempt[1] && seen_first[1] && allow[1];

    first_failed = attempt[0] && !seen_first[0];
    aging[0] = first_failed && (state.fails == '1);
    aging[1] = attempt[1] && !seen_first[1] &&
               (first_failed ? (state.fails == FailW'(2)) : (state.fails == '1));
  end

  // TRAINING STATE STEPS
  function automatic train_state_t slot_step(train_state_t given, logic slot);
    train_state_t result;
    result = given;
    if (gain[slot] && result.credit != '1) begin
      result.credit = result.credit + 1'b1;
    end
    if (attempt[slot]) begin
      result.lfsr = {result.lfsr[LfsrW-2:0], choice[slot]};
      result.attempts = result.attempts + 1'b1;
      if (alloc[slot] && result.credit != '0) begin
        result.credit = result.credit - 1'b1;
      end
      if (!seen_first[slot]) begin
        result.fails = result.fails + 1'b1;
      end
    end
    return result;
  endfunction

  // USE-ALTERNATE COUNTER
  // S2 reads the counter after this entry in the same cycle. Every outcome of the two slots'
  // steps is formed from the registered value, and the steps only pick one.
  typedef enum logic [1:0] {
    ALT_STAY = 2'd0,
    ALT_UP   = 2'd1,
    ALT_DOWN = 2'd2
  } alt_move_e;

  function automatic logic [UseAltW-1:0] alt_moved(logic [UseAltW-1:0] value, alt_move_e move);
    logic [UseAltW-1:0] result;
    result = value;
    if (move == ALT_UP && value != UseAltW'(7)) begin
      result = value + 1'b1;
    end else if (move == ALT_DOWN && value != UseAltW'(-8)) begin
      result = value - 1'b1;
    end
    return result;
  endfunction

  alt_move_e [NumSlots-1:0] alt_move;
  logic [UseAltW-1:0] use_alt_next;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      alt_move[s] = !alt_step[s] ? ALT_STAY : (alt_up[s] ? ALT_UP : ALT_DOWN);
    end

    use_alt_next = state.use_alt;
    for (int unsigned first_move = 0; first_move < 3; first_move++) begin
      for (int unsigned second_move = 0; second_move < 3; second_move++) begin
        if (alt_move[0] == alt_move_e'(first_move) && alt_move[1] == alt_move_e'(second_move)) begin
          use_alt_next = alt_moved(alt_moved(state.use_alt, alt_move_e'(first_move)),
                                   alt_move_e'(second_move));
        end
      end
    end
  end

  always_comb begin
    state_next = slot_step(slot_step(state, 1'b0), 1'b1);
    state_next.use_alt = use_alt_next;
  end

  // NEW LANES
  bkw_tage_entry_t [NumTables-1:0][NumSlots-1:0] new_entry;
  logic [NumTables-1:0][NumSlots-1:0] low_en;
  logic [NumTables-1:0][NumSlots-1:0] high_en;

  always_comb begin
    low_en  = '0;
    high_en = '0;
    for (int unsigned t = 0; t < NumTables; t++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        new_entry[t][s].ctr = cur_ctr[t][s];
        new_entry[t][s].useful = cur_useful[t][s];
        new_entry[t][s].tag = cur_tag[t][s];
      end
    end

    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic [NumTables-1:0] chosen;

      if (provider_live[s]) begin
        new_entry[provider_table[s]][s].ctr = trained_ctr[s];
        new_entry[provider_table[s]][s].useful = trained_useful[s];
        low_en[provider_table[s]][s] = (trained_ctr[s] != provider_ctr[s]) ||
                                       (trained_useful[s] != provider_useful[s]);
      end

      chosen = (choice[s] && seen_second[s]) ? second[s] : first[s];
      if (alloc[s]) begin
        for (int unsigned t = 0; t < NumTables; t++) begin
          if (chosen[t]) begin
            new_entry[t][s] = fill[t][s];
            low_en[t][s] = fill_low[t][s];
            high_en[t][s] = fill_high[t][s];
          end
        end
      end

      // Step 5, aging on every fourth failure. The aged lane takes counter 0 and low tag bits
      // 0 unless a queued record gives them, because the metadata keeps neither for a table
      // that missed.
      if (aging[s]) begin
        new_entry[above[s]][s].useful = 1'b0;
        if (!low_fwd[above[s]][s]) begin
          new_entry[above[s]][s].ctr = '0;
          new_entry[above[s]][s].tag = cur_tag[above[s]][s] & ~LowMask;
        end
        low_en[above[s]][s] = 1'b1;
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
  // The state after an entry is kept beside the state before it, and a flag of the accept
  // picks one in the next cycle, so that the late accept loads a single flop.
  train_state_t held_q;
  train_state_t stepped_q;
  logic         accepted_q;

  assign state = accepted_q ? stepped_q : held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= StateInit;
      stepped_q  <= StateInit;
      accepted_q <= 1'b0;
    end else if (clear_i) begin
      held_q     <= StateInit;
      stepped_q  <= StateInit;
      accepted_q <= 1'b0;
    end else begin
      held_q     <= state;
      stepped_q  <= state_next;
      accepted_q <= accept_i;
    end
  end

  assign use_alt_o = tage_use_alt_t'(state.use_alt);
  assign use_alt_next_o = tage_use_alt_t'(use_alt_next);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lfsr_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state.lfsr != '0)
  else $error("TAGE allocation LFSR reached the all-zero lock-up state");

  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state))
  else $error("TAGE training state unknown");

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({clear_i, accept_i}))
  else $error("TAGE training control unknown");

  // The flags of slot 1 agree with the state that slot 0 leaves
  // verilator lint_off UNUSEDSIGNAL
  train_state_t state_mid;  // the use-alternate counter is not checked here
  // verilator lint_on UNUSEDSIGNAL

  assign state_mid = slot_step(state, 1'b0);

  // The early-picked lanes agree with the full view
  for (genvar s = 0; s < NumSlots; s++) begin : gen_view_check
    a_provider_view :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     meta.slot[s].provider != '0 |->
                     provider_ctr[s] == cur_ctr[provider_table[s]][s] &&
                     provider_useful[s] == cur_useful[provider_table[s]][s] &&
                     provider_live[s] == (trained[s] && !gone[provider_table[s]][s]))
    else $error("provider lane of slot %0d differs from the table view", s);
  end

  a_slot1_choice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   choice[1] == (state_mid.lfsr[15] ^ state_mid.lfsr[13] ^ state_mid.lfsr[12] ^
                                 state_mid.lfsr[10]))
  else $error("slot 1 allocation choice differs from the stepped LFSR");

  a_slot1_allow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   allow[1] == (state_mid.credit != '0 || gain[1] || state_mid.attempts == '1))
  else $error("slot 1 throttle differs from the stepped credit");

  a_slot1_aging :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aging[1] == (attempt[1] && !seen_first[1] && state_mid.fails == '1))
  else $error("slot 1 aging turn differs from the stepped failure count");

  // The counter moves only for a weak provider, whose counter then changes too
  logic [NumTables-1:0] write_valid;

  always_comb begin
    for (int unsigned t = 0; t < NumTables; t++) begin
      write_valid[t] = wr_o[t].valid;
    end
  end

  a_use_alt_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_next.use_alt != state.use_alt |-> write_valid != '0)
  else $error("use-alternate counter moved for an entry without a tagged write");

  for (genvar t = 0; t < NumTables; t++) begin : gen_write_check
    a_trained_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_o[t].valid |-> meta.read)
    else $error("TAGE table %0d written for an entry that read no tagged table", t + 1);
  end
`endif

endmodule
