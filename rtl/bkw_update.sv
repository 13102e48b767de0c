// Training stages, training queue and bank steering of the table writes.
module bkw_update
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type rd_req_t = bkw_rd_req_t,
    parameter type sweep_t = bkw_sweep_t,
    parameter type btb_wr_t = bkw_btb_wr_t,
    parameter type bim_wr_t = bkw_bim_wr_t,
    parameter type tage_wr_t = bkw_tage_wr_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    output bkw_vic_rd_t                          vic_rd_o,       // BTB row read on the side port
    input  bkw_btb_row_t                         side_row_i,     // side read of the last cycle
    input  bkw_btb_row_t                         s1_row_i,       // S0's read of the last cycle
    output bkw_l2_victim_t                       l2_vic_o,       // victims of the landing BTB write
    output logic           [ Cfg.btb_ways-1:0]   vic_lost_o,     // replaced ways without a victim
    input  logic                                 train_valid_i,
    input  entry_t                               train_entry_i,
    output logic                                 train_ready_o,
    input  rd_req_t                              s0_blk_i,
    input  rd_req_t                              s1_blk_i,
    input  bkw_bank_use_t  [Cfg.tage_tables-1:0] tage_bank_i,
    input  sweep_t                               sweep_i,
    input  logic                                 be_redirect_i,
    input  logic                                 s0_fire_i,
    output logic                                 stall_early_o,
    output logic                                 stall_late_o,
    output btb_wr_t                              btb_wr_o,
    output bim_wr_t                              bim_wr_o,
    output tage_wr_t       [Cfg.tage_tables-1:0] tage_wr_o,
    output tage_use_alt_t                        use_alt_o,
    output entry_t                               rule_entry_o,
    output logic                                 rule_valid_o,
    output logic                                 sc_train_o,
    output logic                                 ind_train_o,
    output logic           [      NumGroups-1:0] group_busy_o,
    output logic                                 busy_o
);

  localparam int unsigned NumTage = Cfg.tage_tables;
  localparam int unsigned Ways = Cfg.btb_ways;
  localparam int unsigned Depth = Cfg.updq_entries;
  localparam int unsigned Slots = Depth + 1;  // the newest slot and the queue behind it
  localparam int unsigned IdxW = $clog2(Slots);
  localparam int unsigned ForceWait = Cfg.force_wait;
  localparam int unsigned AgeW = $clog2(ForceWait + 1);

  typedef logic [AgeW-1:0] age_t;

  localparam int unsigned RestartMargin = 2;  // spare cycles of an early write for restarts
  localparam age_t DueAge = age_t'(ForceWait - RestartMargin);  // early writes forced from here

  localparam int unsigned BtbFwd = Cfg.btb_ways + 2;
  localparam int unsigned BimFwd = 3;
  localparam int unsigned TageFwd = 4;
  localparam age_t EntryAge = age_t'(2);  // age in slot 0, counted from acceptance

  typedef logic [IdxW-1:0] slot_t;

  localparam slot_t LastSlot = slot_t'(Slots - 1);

  // The rules see a short list of forwarded records in place of the queue
  function automatic bkw_cfg_t rule_cfg(int unsigned records);
    bkw_cfg_t cfg;
    cfg = Cfg;
    cfg.updq_entries = records;
    return cfg;
  endfunction

  localparam bkw_cfg_t BtbRuleCfg = rule_cfg(BtbFwd);
  localparam bkw_cfg_t BimRuleCfg = rule_cfg(BimFwd);
  localparam bkw_cfg_t TageRuleCfg = rule_cfg(TageFwd);

  // Highest set bit, with a found flag on top
  function automatic logic [IdxW:0] oldest_pending(logic [Slots-1:0] pending);
    logic [IdxW:0] result;
    result = '0;
    for (int k = 0; k < Slots; k++) begin
      if (pending[k]) begin
        result = {1'b1, slot_t'(k)};
      end
    end
    return result;
  endfunction

  // QUEUE STATE
  // The queue is kept in age order. Slot 0 takes the rule stage's output in every cycle and
  // holds a record when pushed_q is set. The other slots move up by one behind such a record,
  // in the next cycle, so that the late record decision drives slot 0 alone. The queue thus
  // holds the 16 newest records with one more slot behind them, whose record falls out when
  // the slots move, which train_ready_o allows only when it has no pending write.
  btb_wr_t  [  Slots-1:0]              btb_q;
  bim_wr_t  [  Slots-1:0]              bim_q;
  logic     [  Slots-1:0]              btb_pending_q;
  logic     [  Slots-1:0]              bim_pending_q;
  tage_wr_t [  Slots-1:0][NumTage-1:0] tage_q;
  logic     [NumTage-1:0][  Slots-1:0] tage_pending_q;  // per table, per queue slot
  age_t     [  Slots-1:0]              age_q;

  // SWEEPS
  logic                                btb_swept;
  logic                                bim_swept;
  logic                                tage_swept;

  assign btb_swept  = group_closed(sweep_i, GRP_BTB);
  assign bim_swept  = group_closed(sweep_i, GRP_BIM);
  assign tage_swept = group_closed(sweep_i, GRP_TAGE);

  // FORWARDING STAGE
  // An accepted entry spends its first cycle here and its second in the rule stage, which
  // forms its record. A table swept in the cycle of acceptance takes nothing from the entry.
  logic                                accept;
  logic                                push;
  logic                                pushed_q;  // slot 0 holds a record
  logic                                rule_valid_q;
  entry_t                              rule_entry_q;
  logic                                btb_drop_q;
  logic                                bim_drop_q;
  logic                                tage_drop_q;
  logic                                sc_drop_q;
  logic                                ind_drop_q;

  btb_wr_t  [ BtbFwd-1:0]              btb_fwd;
  bim_wr_t  [ BimFwd-1:0]              bim_fwd;
  tage_wr_t [TageFwd-1:0][NumTage-1:0] tage_fwd;

  bkw_train_fwd #(
      .Cfg      (Cfg),
      .entry_t  (entry_t),
      .btb_wr_t (btb_wr_t),
      .bim_wr_t (bim_wr_t),
      .tage_wr_t(tage_wr_t)
  ) u_train_fwd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (accept),
      .entry_i     (train_entry_i),
      .rule_entry_i(rule_entry_q),
      .btb_q_i     (btb_q),
      .bim_q_i     (bim_q),
      .tage_q_i    (tage_q),
      .shifted_i   (pushed_q),
      .push_i      (push),
      .btb_fwd_o   (btb_fwd),
      .bim_fwd_o   (bim_fwd),
      .tage_fwd_o  (tage_fwd)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_valid_q <= 1'b0;
      btb_drop_q   <= 1'b0;
      bim_drop_q   <= 1'b0;
      tage_drop_q  <= 1'b0;
      sc_drop_q    <= 1'b0;
      ind_drop_q   <= 1'b0;
      pushed_q     <= 1'b0;
    end else begin
      rule_valid_q <= accept;
      btb_drop_q   <= btb_swept || sweep_i.drop[GRP_BTB];
      bim_drop_q   <= bim_swept || sweep_i.drop[GRP_BIM];
      tage_drop_q  <= tage_swept || sweep_i.drop[GRP_TAGE];
      sc_drop_q    <= group_closed(sweep_i, GRP_SC) || sweep_i.drop[GRP_SC];
      ind_drop_q   <= group_closed(sweep_i, GRP_IND) || sweep_i.drop[GRP_IND];
      pushed_q     <= push;
    end
  end

  // The entry loads in every cycle, and the rule stage reads it only after a handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_entry_q <= '0;
    end else begin
      rule_entry_q <= train_entry_i;
    end
  end

  // TRAINING RULES
  btb_wr_t                     btb_rule_wr;
  bkw_btb_vic_fwd_t            btb_rule_vic;  // victims known from older records
  bim_wr_t                     bim_rule_wr;
  tage_wr_t      [NumTage-1:0] tage_rule_wr;
  tage_use_alt_t               use_alt_q;
  tage_use_alt_t               use_alt_next;
  logic                        tage_taken;

  bkw_btb_train #(
      .Cfg     (BtbRuleCfg),
      .entry_t (entry_t),
      .wr_req_t(btb_wr_t)
  ) u_btb_train (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .entry_i(rule_entry_q),
      .fwd_i  (btb_fwd),
      .wr_o   (btb_rule_wr),
      .vic_o  (btb_rule_vic)
  );

  bkw_bim_train #(
      .Cfg     (BimRuleCfg),
      .entry_t (entry_t),
      .wr_req_t(bim_wr_t)
  ) u_bim_train (
      .entry_i(rule_entry_q),
      .fwd_i  (bim_fwd),
      .wr_o   (bim_rule_wr)
  );

  bkw_tage_train #(
      .Cfg     (TageRuleCfg),
      .entry_t (entry_t),
      .wr_req_t(tage_wr_t)
  ) u_tage_train (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (tage_swept),
      .entry_i       (rule_entry_q),
      .fwd_i         (tage_fwd),
      .accept_i      (tage_taken),
      .wr_o          (tage_rule_wr),
      .use_alt_o     (use_alt_q),
      .use_alt_next_o(use_alt_next)
  );

  // S2 sees the counter with the rule stage's entry already applied, as if training took
  // one cycle. Only an entry that writes a tagged table moves the counter, so this needs
  // no wait for the record decision.
  assign use_alt_o = (rule_valid_q && !tage_drop_q) ? use_alt_next : use_alt_q;

  // CORRECTOR TRAINING
  // The corrector and the IMLI outcome history are flops, so the rule stage writes them
  // directly and they need no record.
  assign rule_entry_o = rule_entry_q;
  assign rule_valid_o = rule_valid_q;
  assign sc_train_o = rule_valid_q && !sc_drop_q && !group_closed(sweep_i, GRP_SC);
  assign ind_train_o = rule_valid_q && !ind_drop_q && !group_closed(sweep_i, GRP_IND);

  // RECORD FORMATION
  // A record is formed by the tables that were not swept at acceptance. A sweep in the rule
  // stage's own cycle still lets the record enter the queue, with that table's part cleared.
  logic               btb_formed;
  logic               bim_formed;
  logic [NumTage-1:0] tage_formed;
  logic               btb_keep;
  logic               bim_keep;
  logic [NumTage-1:0] tage_keep;
  logic [NumTage-1:0] tage_last_pending;

  always_comb begin
    for (int t = 0; t < NumTage; t++) begin
      tage_formed[t] = rule_valid_q && tage_rule_wr[t].valid && !tage_drop_q;
      tage_keep[t] = tage_formed[t] && !tage_swept;
      tage_last_pending[t] = tage_pending_q[t][LastSlot:LastSlot-2] != '0;
    end
  end

  assign btb_formed = rule_valid_q && btb_rule_wr.valid && !btb_drop_q;
  assign bim_formed = rule_valid_q && bim_rule_wr.valid && !bim_drop_q;
  assign btb_keep = btb_formed && !btb_swept;
  assign bim_keep = bim_formed && !bim_swept;
  assign push = btb_formed || bim_formed || (tage_formed != '0);
  assign tage_taken = rule_valid_q && !tage_drop_q;

  // The record accepted now enters slot 0 a cycle later and moves on after one more cycle,
  // when it evicts one of the three oldest slots. A sweep clears every pending bit of its
  // table at the next edge, so the slots are masked here to keep training open through it.
  logic btb_tail_pending;
  logic bim_tail_pending;

  assign btb_tail_pending = btb_pending_q[LastSlot:LastSlot-2] != '0;
  assign bim_tail_pending = bim_pending_q[LastSlot:LastSlot-2] != '0;
  assign train_ready_o = !((btb_tail_pending && !btb_swept) || (bim_tail_pending && !bim_swept) ||
                           ((tage_last_pending != '0) && !tage_swept));

  assign accept = train_valid_i && train_ready_o;

  // OLDEST PENDING WRITES
  logic  btb_found;
  logic  bim_found;
  slot_t btb_slot;
  slot_t bim_slot;

  assign {btb_found, btb_slot} = oldest_pending(btb_pending_q);
  assign {bim_found, bim_slot} = oldest_pending(bim_pending_q);

  btb_wr_t btb_oldest;
  bim_wr_t bim_oldest;
  age_t    btb_age;
  age_t    bim_age;

  // Reads by slot number are decoded muxes over the 17 slots, so a number past the queue reads
  // zeros. An indexed read there would give x, which synthesis resolves freely and the netlist
  // then cannot be proved against the RTL.
  always_comb begin
    btb_oldest = '0;
    bim_oldest = '0;
    btb_age    = '0;
    bim_age    = '0;
    for (int k = 0; k < Slots; k++) begin
      if (btb_slot == slot_t'(k)) begin
        btb_oldest = btb_q[k];
        btb_age    = age_q[k];
      end
      if (bim_slot == slot_t'(k)) begin
        bim_oldest = bim_q[k];
        bim_age    = age_q[k];
      end
    end
  end

  // EARLY BANK STEERING
  // An early write is forced RestartMargin cycles before its bound. While S0 holds the first
  // block after a back-end redirect it takes S0's bank only at the bound, so the restarted block
  // issues at once unless a write has waited the full bound.
  logic hold_q;  // S0 holds the first block after a back-end redirect

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= be_redirect_i || (hold_q && !s0_fire_i);
    end
  end

  logic [BtbSetW-1:0] s0_set;
  logic [BimIdxW-1:0] s0_row;
  logic s0_btb_bank;
  logic s0_bim_bank;
  logic btb_collide;
  logic bim_collide;
  logic btb_due;
  logic bim_due;
  logic btb_issue;
  logic bim_issue;

  assign s0_set = btb_set(s0_blk_i.pc);
  assign s0_row = bim_row(s0_blk_i.pc);
  assign s0_btb_bank = s0_set[0];
  assign s0_bim_bank = s0_row[0];

  assign btb_collide = s0_blk_i.valid && (s0_btb_bank == btb_oldest.set[0]);
  assign bim_collide = s0_blk_i.valid && (s0_bim_bank == bim_oldest.row[0]);

  assign btb_due = hold_q ? (btb_age == age_t'(ForceWait)) : (btb_age >= DueAge);
  assign bim_due = hold_q ? (bim_age == age_t'(ForceWait)) : (bim_age >= DueAge);

  // The redirect discards S0's block of its own cycle, so the oldest write is forced then. It
  // arrives late from the resolve ports through the FTQ, so it selects only the final terms.
  logic btb_ready;
  logic bim_ready;
  logic btb_press;  // oldest write ready in S0's bank
  logic bim_press;

  assign btb_ready = btb_found && !btb_swept;
  assign bim_ready = bim_found && !bim_swept;
  assign btb_press = btb_ready && btb_collide;
  assign bim_press = bim_ready && bim_collide;

  assign btb_issue = btb_ready && (btb_due || !btb_collide || be_redirect_i);
  assign bim_issue = bim_ready && (bim_due || !bim_collide || be_redirect_i);

  always_comb begin
    btb_wr_o = btb_oldest;
    btb_wr_o.valid = btb_issue;
    bim_wr_o = bim_oldest;
    bim_wr_o.valid = bim_issue;
  end

  assign stall_early_o = (btb_press && btb_due) || (bim_press && bim_due) ||
                         (be_redirect_i && (btb_press || bim_press));

  // VICTIMS
  // A queued record keeps the victims of its replaced ways known so far, from older records at
  // the rule stage or captured from a later read of its set. Every pending record of the set
  // read captures, and fills never wait for a victim.
  typedef logic [Ways-1:0] way_mask_t;

  way_mask_t      [Slots-1:0]           vic_known_q;
  bkw_btb_entry_t [Slots-1:0][Ways-1:0] vic_entry_q;

  logic                 victim_open;  // BTB and L2 groups both open
  logic     [Slots-1:0] vic_need;
  logic                 serve_found;
  slot_t                serve_slot;
  logic [BtbSetW-1:0]   serve_queue_set;
  logic                 serve_rule;  // the rule stage's record takes the side read
  logic [BtbSetW-1:0]   serve_set;
  logic                 vic_read;

  assign victim_open = !btb_swept && !group_closed(sweep_i, GRP_L2);

  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      vic_need[k] = btb_pending_q[k] && ((btb_q[k].replace & ~vic_known_q[k]) != '0);
    end
  end

  assign {serve_found, serve_slot} = oldest_pending(vic_need);
  always_comb begin
    serve_queue_set = '0;
    for (int k = 0; k < Slots; k++) begin
      if (serve_slot == slot_t'(k)) begin
        serve_queue_set = btb_q[k].set;
      end
    end
  end
  assign serve_rule = btb_keep && ((btb_rule_wr.replace & ~btb_rule_vic.known) != '0);
  assign serve_set = serve_rule ? btb_rule_wr.set : serve_queue_set;

  // Side read
  // The rule stage goes first, as its read also serves every queued record of its set. A write
  // that takes the bank also covers the served record's own landing.
  assign vic_read = victim_open && (serve_rule || serve_found) &&
                    !(s0_blk_i.valid && s0_btb_bank == serve_set[0]) &&
                    !(btb_issue && btb_oldest.set[0] == serve_set[0]);

  always_comb begin
    vic_rd_o = '0;
    vic_rd_o.valid = vic_read;
    vic_rd_o.set = serve_set;
  end

  // Capture
  // Both rows arrive straight from the macros and meet the set of every queue slot. A queued
  // record was formed in the cycle of the read or earlier, so every pending one may capture.
  logic      [Slots-1:0] side_hit;
  logic      [Slots-1:0] s1_hit;
  way_mask_t [Slots-1:0] capture_ways;

  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      side_hit[k] = side_row_i.valid && side_row_i.set == btb_q[k].set;
      s1_hit[k] = s1_row_i.valid && s1_row_i.set == btb_q[k].set;
      capture_ways[k] = '0;
      if (btb_pending_q[k] && (side_hit[k] || s1_hit[k])) begin
        capture_ways[k] = btb_q[k].replace & ~vic_known_q[k];
      end
    end
  end

  // Offer to the L2
  // A capture in the landing cycle counts, so the landing slot's row is bypassed.
  way_mask_t                 landing_known;
  way_mask_t                 landing_held;  // victims known before the landing cycle
  bkw_btb_entry_t [Ways-1:0] landing_held_row;
  logic                      landing_side;
  bkw_btb_entry_t [Ways-1:0] landing_row;
  logic                      offer_open;

  always_comb begin
    landing_known    = '0;
    landing_held     = '0;
    landing_held_row = '0;
    landing_side     = 1'b0;
    for (int k = 0; k < Slots; k++) begin
      if (btb_slot == slot_t'(k)) begin
        landing_known    = vic_known_q[k] | capture_ways[k];
        landing_held     = vic_known_q[k];
        landing_held_row = vic_entry_q[k];
        landing_side     = side_hit[k];
      end
    end
  end

  assign offer_open = btb_issue && victim_open;
  assign landing_row = landing_side ? side_row_i.entry : s1_row_i.entry;

  always_comb begin
    logic [BtbWayW-1:0] way;
    bkw_btb_entry_t landing_entry;
    l2_vic_o = '0;
    l2_vic_o.set = btb_oldest.set;
    vic_lost_o = '0;
    for (int w = 0; w < Ways; w++) begin
      way = BtbWayW'(w);
      landing_entry = landing_held[w] ? landing_held_row[w] : landing_row[w];
      l2_vic_o.entry[w].tag = landing_entry.tag;
      l2_vic_o.entry[w].priv = landing_entry.priv;
      l2_vic_o.entry[w].asid_hash = landing_entry.asid_hash;
      l2_vic_o.entry[w].off = landing_entry.off;
      l2_vic_o.entry[w].br_type = landing_entry.br_type;
      l2_vic_o.entry[w].rvc = landing_entry.rvc;
      l2_vic_o.entry[w].long_form = way[BtbWayW-1];
      l2_vic_o.entry[w].target = landing_entry.target;
      if (!way[BtbWayW-1]) begin
        l2_vic_o.entry[w].target = BtbLongW'(landing_entry.target[BtbShortW-1:0]);
      end
      l2_vic_o.valid[w] = offer_open && btb_oldest.replace[w] && landing_known[w] &&
                          (landing_entry.br_type != BR_NONE);
      vic_lost_o[w] = offer_open && btb_oldest.replace[w] && !landing_known[w];
    end
  end

  // LATE BANK STEERING
  // The oldest pending write of each table is kept in registers, with its slot and whether it
  // is forced, so that the late-arriving S1 bank meets only the final issue gate. The search
  // for the next oldest write runs on registered state and is used one cycle later. The slot
  // moves up by one whenever the queue does.
  logic     [NumTage-1:0] tage_head_valid_q;
  slot_t    [NumTage-1:0] tage_head_slot_q;
  tage_wr_t [NumTage-1:0] tage_head_q;
  logic     [NumTage-1:0] tage_head_forced_q;

  logic     [NumTage-1:0] tage_collide;
  logic     [NumTage-1:0] tage_issue;

  always_comb begin
    for (int t = 0; t < NumTage; t++) begin
      tage_collide[t] = tage_bank_i[t].valid && (tage_bank_i[t].bank == tage_head_q[t].row[0]);
      tage_issue[t] = tage_head_valid_q[t] && !tage_swept &&
                      (tage_head_forced_q[t] || !tage_collide[t]);
      tage_wr_o[t] = tage_head_q[t];
      tage_wr_o[t].valid = tage_issue[t];
    end
  end

  assign stall_late_o = (tage_issue & tage_head_forced_q & tage_collide) != '0;

  // NEXT OLDEST TAGE WRITE
  logic     [NumTage-1:0] tage_next_found;
  slot_t    [NumTage-1:0] tage_next_slot;
  logic     [NumTage-1:0] tage_head_valid_d;
  slot_t    [NumTage-1:0] tage_head_slot_d;
  tage_wr_t [NumTage-1:0] tage_head_d;
  logic     [NumTage-1:0] tage_head_forced_d;

  always_comb begin
    for (int t = 0; t < NumTage; t++) begin
      logic [Slots-1:0] others;
      slot_t kept_slot;  // head slot if the queue stays
      slot_t moved_slot;
      tage_wr_t next_record;
      age_t head_age;
      age_t next_age;
      others = tage_pending_q[t];
      others[tage_head_slot_q[t]] = 1'b0;
      {tage_next_found[t], tage_next_slot[t]} = oldest_pending(others);
      head_age = '0;
      next_record = '0;
      next_age = '0;
      for (int k = 0; k < Slots; k++) begin
        if (tage_head_slot_q[t] == slot_t'(k)) begin
          head_age = age_q[k];
        end
        if (tage_next_slot[t] == slot_t'(k)) begin
          next_record = tage_q[k][t];
          next_age = age_q[k];
        end
      end

      kept_slot = tage_head_slot_q[t];
      tage_head_valid_d[t] = tage_head_valid_q[t];
      tage_head_d[t] = tage_head_q[t];
      tage_head_forced_d[t] = tage_head_forced_q[t] || (head_age == age_t'(ForceWait - 1));
      if (tage_issue[t] || !tage_head_valid_q[t]) begin
        if (tage_issue[t] && tage_next_found[t]) begin
          kept_slot = tage_next_slot[t];
          tage_head_valid_d[t] = 1'b1;
          tage_head_d[t] = next_record;
          tage_head_forced_d[t] = next_age >= age_t'(ForceWait - 1);
        end else begin
          kept_slot = '0;
          tage_head_valid_d[t] = tage_keep[t];
          tage_head_d[t] = tage_rule_wr[t];
          tage_head_forced_d[t] = (ForceWait == 2);
        end
      end
      moved_slot = (tage_head_valid_q[t] && !(tage_issue[t] && !tage_next_found[t])) ?
                   kept_slot + 1'b1 : '0;
      tage_head_slot_d[t] = pushed_q ? moved_slot : kept_slot;
      if (tage_swept) begin
        tage_head_valid_d[t] = 1'b0;
      end
    end
  end

  // BUSY
  always_comb begin
    group_busy_o           = '0;
    group_busy_o[GRP_BTB]  = btb_issue || vic_read;
    group_busy_o[GRP_BIM]  = bim_issue;
    group_busy_o[GRP_TAGE] = tage_issue != '0;
    group_busy_o[GRP_L2]   = l2_vic_o.valid != '0;
  end

  assign busy_o = group_busy_o != '0;

  // The late banks come per table from the TAGE unit, so s1_blk_i is only sunk
  logic unused_inputs;
  assign unused_inputs = ^{s0_blk_i, s0_set, s0_row, s1_blk_i, sweep_i};

  // QUEUE UPDATE
  btb_wr_t  [  Slots-1:0]              btb_next;
  bim_wr_t  [  Slots-1:0]              bim_next;
  tage_wr_t [  Slots-1:0][NumTage-1:0] tage_next;
  logic     [  Slots-1:0]              btb_pending_next;
  way_mask_t [  Slots-1:0]             vic_known_next;
  logic     [  Slots-1:0]              bim_pending_next;
  logic     [NumTage-1:0][  Slots-1:0] tage_pending_next;
  age_t     [  Slots-1:0]              age_next;

  always_comb begin
    btb_next = btb_q;
    bim_next = bim_q;
    tage_next = tage_q;
    btb_pending_next = btb_pending_q;
    vic_known_next = vic_known_q;
    bim_pending_next = bim_pending_q;
    tage_pending_next = tage_pending_q;

    for (int i = 0; i < Slots; i++) begin
      age_next[i] = age_q[i];
      if (age_q[i] != age_t'(ForceWait)) begin
        age_next[i] = age_q[i] + age_t'(1);
      end
    end

    for (int i = 0; i < Slots; i++) begin
      vic_known_next[i] = vic_known_q[i] | capture_ways[i];
    end
    if (btb_issue) begin
      btb_pending_next[btb_slot] = 1'b0;
    end
    if (bim_issue) begin
      bim_pending_next[bim_slot] = 1'b0;
    end
    for (int t = 0; t < NumTage; t++) begin
      if (tage_issue[t]) begin
        tage_pending_next[t][tage_head_slot_q[t]] = 1'b0;
      end
    end

    if (btb_swept) begin
      btb_pending_next = '0;
      vic_known_next = '0;
      for (int i = 0; i < Slots; i++) begin
        btb_next[i].valid = 1'b0;
      end
    end
    if (bim_swept) begin
      bim_pending_next = '0;
      for (int i = 0; i < Slots; i++) begin
        bim_next[i].valid = 1'b0;
      end
    end
    if (tage_swept) begin
      tage_pending_next = '0;
      for (int i = 0; i < Slots; i++) begin
        for (int t = 0; t < NumTage; t++) begin
          tage_next[i][t].valid = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btb_q <= '0;
      bim_q <= '0;
      btb_pending_q <= '0;
      vic_known_q <= '0;
      bim_pending_q <= '0;
      tage_q <= '0;
      tage_pending_q <= '0;
      tage_head_valid_q <= '0;
      tage_head_slot_q <= '0;
      tage_head_q <= '0;
      tage_head_forced_q <= '0;
      age_q <= '0;
    end else begin
      tage_head_valid_q <= tage_head_valid_d;
      tage_head_slot_q <= tage_head_slot_d;
      tage_head_q <= tage_head_d;
      tage_head_forced_q <= tage_head_forced_d;

      if (pushed_q) begin
        for (int i = 1; i < Slots; i++) begin
          btb_q[i] <= btb_next[i-1];
          bim_q[i] <= bim_next[i-1];
          tage_q[i] <= tage_next[i-1];
          btb_pending_q[i] <= btb_pending_next[i-1];
          vic_known_q[i] <= vic_known_next[i-1];
          bim_pending_q[i] <= bim_pending_next[i-1];
          for (int t = 0; t < NumTage; t++) begin
            tage_pending_q[t][i] <= tage_pending_next[t][i-1];
          end
          age_q[i] <= age_next[i-1];
        end
      end else begin
        btb_q[Slots-1:1] <= btb_next[Slots-1:1];
        bim_q[Slots-1:1] <= bim_next[Slots-1:1];
        tage_q[Slots-1:1] <= tage_next[Slots-1:1];
        btb_pending_q[Slots-1:1] <= btb_pending_next[Slots-1:1];
        vic_known_q[Slots-1:1] <= vic_known_next[Slots-1:1];
        bim_pending_q[Slots-1:1] <= bim_pending_next[Slots-1:1];
        for (int t = 0; t < NumTage; t++) begin
          tage_pending_q[t][Slots-1:1] <= tage_pending_next[t][Slots-1:1];
        end
        age_q[Slots-1:1] <= age_next[Slots-1:1];
      end

      // A record in slot 0 always moves on, so the slot takes the rule stage's output
      btb_q[0] <= btb_rule_wr;
      btb_q[0].valid <= btb_keep;
      bim_q[0] <= bim_rule_wr;
      bim_q[0].valid <= bim_keep;
      btb_pending_q[0] <= btb_keep;
      vic_known_q[0] <= btb_keep ? btb_rule_vic.known & btb_rule_wr.replace : '0;
      bim_pending_q[0] <= bim_keep;
      for (int t = 0; t < NumTage; t++) begin
        tage_q[0][t] <= tage_rule_wr[t];
        tage_q[0][t].valid <= tage_keep[t];
        tage_pending_q[t][0] <= tage_keep[t];
      end
      age_q[0] <= EntryAge;
    end
  end

  // Victim data is read only where its known bit is set, so it needs no reset
  bkw_btb_entry_t [Slots-1:0][Ways-1:0] vic_entry_next;

  always_comb begin
    vic_entry_next = vic_entry_q;
    for (int i = 0; i < Slots; i++) begin
      for (int w = 0; w < Ways; w++) begin
        if (capture_ways[i][w]) begin
          vic_entry_next[i][w] = side_hit[i] ? side_row_i.entry[w] : s1_row_i.entry[w];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pushed_q) begin
      vic_entry_q[Slots-1:1] <= vic_entry_next[Slots-2:0];
    end else begin
      vic_entry_q[Slots-1:1] <= vic_entry_next[Slots-1:1];
    end
    vic_entry_q[0] <= btb_rule_vic.entry;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Depth < 2) begin : gen_depth_check
    $error("bkw_update needs a queue of at least two records");
  end
  if (ForceWait < 2) begin : gen_wait_check
    $error("bkw_update needs a force wait of at least two cycles, the age of a new record");
  end

  a_train_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   train_valid_i && !train_ready_o |=> train_valid_i);

  entry_t entry_prev;  // entry of the previous cycle

  always_ff @(posedge clk_i) begin
    entry_prev <= train_entry_i;
  end

  a_train_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   train_valid_i && !train_ready_o |=> train_entry_i == entry_prev);

  // The slot that falls out holds no pending write
  logic [NumTage-1:0] tage_evicted;
  logic [NumTage-1:0] tage_newest_pending;

  always_comb begin
    for (int t = 0; t < NumTage; t++) begin
      tage_evicted[t] = tage_pending_next[t][LastSlot];
      tage_newest_pending[t] = tage_pending_q[t][0];
    end
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pushed_q |->
                   !btb_pending_next[LastSlot] && !bim_pending_next[LastSlot] &&
                   tage_evicted == '0);

  // A record enters slot 0 in the cycle after acceptance, aged two, so it is forced by the
  // bound counted from acceptance
  a_record_follows_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> $past(accept));

  a_new_record_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pushed_q |-> age_q[0] == EntryAge);

  // Slot 0 holds no write unless it holds a record
  a_slot0_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !pushed_q |->
                   !btb_q[0].valid && !bim_q[0].valid && tage_newest_pending == '0 &&
                   !btb_pending_q[0] && !bim_pending_q[0]);

  logic btb_forced;
  logic bim_forced;

  assign btb_forced = be_redirect_i || btb_due;
  assign bim_forced = be_redirect_i || bim_due;

  a_forced_lands_btb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   btb_found && btb_forced |-> btb_issue || btb_swept);

  a_forced_lands_bim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bim_found && bim_forced |-> bim_issue || bim_swept);

  a_late_stall_forced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stall_late_o |-> (tage_issue & tage_head_forced_q) != '0);

  // Only a write at its bound takes the bank of the block that S0 holds after a redirect
  a_restart_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hold_q && !be_redirect_i && stall_early_o |->
                   (btb_found && btb_age == age_t'(ForceWait)) ||
                   (bim_found && bim_age == age_t'(ForceWait)));

  a_restart_btb_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hold_q && !be_redirect_i && btb_wr_o.valid && s0_blk_i.valid &&
                   s0_btb_bank == btb_wr_o.set[0] |-> btb_age == age_t'(ForceWait));

  a_restart_bim_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hold_q && !be_redirect_i && bim_wr_o.valid && s0_blk_i.valid &&
                   s0_bim_bank == bim_wr_o.row[0] |-> bim_age == age_t'(ForceWait));

  // The oldest write of each early table lands in a redirect cycle
  a_redirect_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   be_redirect_i |-> (btb_issue || !btb_ready) && (bim_issue || !bim_ready));

  a_btb_bank_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   btb_wr_o.valid && s0_blk_i.valid && s0_btb_bank == btb_wr_o.set[0]
                   |-> btb_forced && stall_early_o);

  a_bim_bank_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bim_wr_o.valid && s0_blk_i.valid && s0_bim_bank == bim_wr_o.row[0]
                   |-> bim_forced && stall_early_o);

  for (genvar t = 0; t < NumTage; t++) begin : gen_tage_checks
    // The registered oldest write matches a search of the queue
    logic  found;
    slot_t slot;

    assign {found, slot} = oldest_pending(tage_pending_q[t]);

    a_head_found :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tage_head_valid_q[t] == found);

    a_head_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     found |-> tage_head_slot_q[t] == slot && tage_head_q[t] == tage_q[slot][t] &&
                     tage_head_forced_q[t] == (age_q[slot] == age_t'(ForceWait)));

    a_forced_lands_tage :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     tage_head_valid_q[t] && tage_head_forced_q[t] |-> tage_issue[t] || tage_swept);

    a_tage_bank_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     tage_wr_o[t].valid && tage_bank_i[t].valid &&
                     tage_bank_i[t].bank == tage_wr_o[t].row[0]
                     |-> tage_head_forced_q[t] && stall_late_o);

    // Nothing older than the issued write is pending
    a_order_tage :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     tage_issue[t] |-> (tage_pending_q[t] >> tage_head_slot_q[t]) == Slots'(1));

    for (genvar i = 0; i < Slots; i++) begin : gen_slot
      a_bound_tage :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       tage_pending_q[t][i] && age_q[i] == age_t'(ForceWait) |->
                       (tage_issue[t] && tage_head_slot_q[t] == slot_t'(i)) || tage_swept);

      a_pending_valid_tage :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(tage_pending_q[t][i] && !tage_q[i][t].valid));
    end
  end

  // An entry whose BTB read a sweep voided forms no BTB record, and so has no victim
  a_swept_no_btb_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rule_valid_q && rule_entry_q.meta.btb.swept |-> !btb_rule_wr.valid);

  // VICTIM CHECKS
  a_victim_with_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (l2_vic_o.valid | vic_lost_o) != '0 |->
                   btb_wr_o.valid && ((l2_vic_o.valid | vic_lost_o) & ~btb_wr_o.replace) == '0);

  a_victim_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (l2_vic_o.valid & vic_lost_o) == '0);

  a_victim_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !victim_open |-> l2_vic_o.valid == '0 && vic_lost_o == '0);

  // Every replaced way of a landing write is offered, invalid or lost
  a_victim_accounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   offer_open |-> (btb_oldest.replace & ~(l2_vic_o.valid | vic_lost_o) &
                                   ~landing_known) == '0);

  a_victim_read_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   vic_rd_o.valid |-> victim_open &&
                   (serve_rule ? vic_rd_o.set == btb_rule_wr.set :
                    serve_found && vic_rd_o.set == serve_queue_set));

  a_victim_read_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   vic_rd_o.valid |->
                   !(s0_blk_i.valid && s0_btb_bank == vic_rd_o.set[0]) &&
                   !(btb_wr_o.valid && btb_wr_o.set[0] == vic_rd_o.set[0]));

  for (genvar i = 0; i < Slots; i++) begin : gen_victim_slot
    a_known_replaced :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     btb_pending_q[i] |-> (vic_known_q[i] & ~btb_q[i].replace) == '0);

    // A capture in cycle r + 1 takes a read of cycle r of the record's own set. A record aged
    // EntryAge or more had its rule stage in r or earlier, and its write has not landed yet.
    a_capture_formed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     capture_ways[i] != '0 |->
                     btb_pending_q[i] && age_q[i] >= EntryAge &&
                     ((side_row_i.valid && side_row_i.set == btb_q[i].set) ||
                      (s1_row_i.valid && s1_row_i.set == btb_q[i].set)));

    a_capture_unknown :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (capture_ways[i] & ~(btb_q[i].replace & ~vic_known_q[i])) == '0);
  end

  // Per-table order
  a_order_btb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   btb_issue |-> (btb_pending_q >> btb_slot) == Slots'(1));

  a_order_bim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bim_issue |-> (bim_pending_q >> bim_slot) == Slots'(1));

  for (genvar i = 0; i < Slots; i++) begin : gen_slot_checks
    // Landing bound for every pending write
    a_bound_btb :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     btb_pending_q[i] && age_q[i] == age_t'(ForceWait) |->
                     (btb_issue && btb_slot == slot_t'(i)) || btb_swept);

    a_bound_bim :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     bim_pending_q[i] && age_q[i] == age_t'(ForceWait) |->
                     (bim_issue && bim_slot == slot_t'(i)) || bim_swept);

    a_pending_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(btb_pending_q[i] && !btb_q[i].valid) &&
                     !(bim_pending_q[i] && !bim_q[i].valid));
  end
`endif

endmodule
