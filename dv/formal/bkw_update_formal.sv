// Formal harness of the update engine with every training rule cut to free records.
module bkw_update_formal
  import bkw_pkg::BKW_CFG, bkw_pkg::BtbSetW, bkw_pkg::BimLanes, bkw_pkg::BimIdxW,
      bkw_pkg::TageIdxW, bkw_pkg::NumGroups, bkw_pkg::bkw_cfg_t, bkw_pkg::vaddr_t,
      bkw_pkg::bkw_bim_row_t, bkw_pkg::bkw_btb_row_t, bkw_pkg::bkw_vic_rd_t,
      bkw_pkg::bkw_l2_victim_t, bkw_pkg::bkw_tage_entry_t, bkw_pkg::bkw_bank_use_t,
      bkw_pkg::bkw_rd_req_t, bkw_pkg::tage_use_alt_t, bkw_pkg::bkw_sweep_t, bkw_pkg::GRP_BTB,
      bkw_pkg::GRP_BIM, bkw_pkg::GRP_TAGE, bkw_pkg::GRP_L2;
  import bkw_ref_rules_pkg::*;
#(
    parameter int unsigned NumTage = BKW_CFG.tage_tables,
    parameter int unsigned QueueDepth = BKW_CFG.updq_entries,
    parameter int unsigned ForceWait = BKW_CFG.force_wait,
    parameter bit Invariants = 1'b1,  // induction helpers, not needed for BMC
    localparam int unsigned NumTables = NumTage + 2  // BTB, bimodal, then TAGE
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        train_valid_i,
    input logic          [NumTables-1:0]               write_valid_i,
    input vaddr_t                                      pc_i,
    input logic          [  NumTage-1:0][TageIdxW-1:0] tage_index_i,
    input bkw_rd_req_t                                 s0_blk_i,
    input bkw_rd_req_t                                 s1_blk_i,
    input bkw_bank_use_t [  NumTage-1:0]               tage_bank_i,
    input bkw_sweep_t                                  sweep_i,
    input logic                                        be_redirect_i,
    input logic                                        s0_fire_i,
    input logic          [NumTables-1:0]               track_i,
    input logic                                        replace_i,    // the BTB fill replaces valid ways
    input bkw_btb_row_t                                side_row_i,   // any row on the side port
    input bkw_btb_row_t                                s1_row_i      // any row read by S0
);

  // SIZES
  function automatic bkw_cfg_t small_cfg();
    bkw_cfg_t cfg;
    cfg = BKW_CFG;
    cfg.tage_tables = NumTage;
    cfg.updq_entries = QueueDepth;
    cfg.force_wait = ForceWait;
    return cfg;
  endfunction

  localparam bkw_cfg_t Cfg = small_cfg();
  localparam int unsigned Depth = Cfg.updq_entries;
  localparam int unsigned Slots = Depth + 1;  // the queue and the slot behind it
  localparam int unsigned Bound = Cfg.force_wait;
  localparam int unsigned EntryAge = 2;  // first cycle a record can be written, from acceptance
  localparam int unsigned RestartMargin = 2;  // as in the design
  localparam int unsigned DueAge = (Bound > RestartMargin) ? Bound - RestartMargin : 0;
  localparam int unsigned SeqW = 6;
  localparam int unsigned AgeW = 4;

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [AgeW-1:0] age_t;
  typedef logic [$clog2(Slots)-1:0] slot_t;

  localparam slot_t LastSlot = slot_t'(Slots - 1);

  // RECORD AND WRITE TYPES
  // Each record carries its sequence number per table in place of the row data. The forwarding
  // stage reads the block PC, the TAGE indices and the lane fields, so those are kept as well.
  typedef struct packed {vaddr_t start_pc;} block_t;

  typedef struct packed {logic [NumTage-1:0][TageIdxW-1:0] index;} tage_meta_t;

  typedef struct packed {tage_meta_t tage;} meta_t;

  typedef struct packed {
    block_t             block;
    meta_t              meta;
    logic               btb_valid;
    logic               btb_replace;
    seq_t               btb_seq;
    logic               bim_valid;
    seq_t               bim_seq;
    logic [NumTage-1:0] tage_valid;
    seq_t [NumTage-1:0] tage_seq;
  } record_t;

  typedef struct packed {
    logic                        valid;
    logic [BtbSetW-1:0]          set;
    logic [BKW_CFG.btb_ways-1:0] way_en;
    seq_t                        seq;
    logic [BKW_CFG.btb_ways-1:0] replace;  // the cut rule sets every way or none
  } btb_write_t;

  typedef struct packed {
    logic                valid;
    logic [BimIdxW-1:0]  row;
    logic [BimLanes-1:0] lane_en;
    bkw_bim_row_t        data;
    seq_t                seq;
  } bim_write_t;

  typedef struct packed {
    logic                  valid;
    logic [TageIdxW-1:0]   row;
    logic [3:0]            lane_en;
    bkw_tage_entry_t [1:0] data;
    seq_t                  seq;
  } tage_write_t;

  // START IN RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // DESIGN
  seq_t          [NumTables-1:0] formed_q;  // records formed per table
  seq_t          [NumTables-1:0] landed_q;  // records written or dropped per table
  record_t                       record;
  logic                          train_ready;
  logic                          stall_early;
  logic                          stall_late;
  btb_write_t                    btb_wr;
  bim_write_t                    bim_wr;
  tage_write_t   [  NumTage-1:0] tage_wr;
  tage_use_alt_t                 use_alt;
  logic          [NumGroups-1:0] group_busy;
  logic                          busy;
  bkw_vic_rd_t                   vic_rd;
  bkw_l2_victim_t                l2_vic;
  logic [BKW_CFG.btb_ways-1:0]   vic_lost;

  always_comb begin
    record.block.start_pc = pc_i;
    record.meta.tage.index = tage_index_i;
    record.btb_valid = write_valid_i[0];
    record.btb_replace = replace_i;
    record.btb_seq = formed_q[0];
    record.bim_valid = write_valid_i[1];
    record.bim_seq = formed_q[1];
    for (int t = 0; t < NumTage; t++) begin
      record.tage_valid[t] = write_valid_i[t+2];
      record.tage_seq[t]   = formed_q[t+2];
    end
  end

  bkw_update #(
      .Cfg      (Cfg),
      .entry_t  (record_t),
      .rd_req_t (bkw_rd_req_t),
      .sweep_t  (bkw_sweep_t),
      .btb_wr_t (btb_write_t),
      .bim_wr_t (bim_write_t),
      .tage_wr_t(tage_write_t)
  ) u_update (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .train_valid_i(train_valid_i),
      .train_entry_i(record),
      .train_ready_o(train_ready),
      .s0_blk_i     (s0_blk_i),
      .s1_blk_i     (s1_blk_i),
      .tage_bank_i  (tage_bank_i),
      .sweep_i      (sweep_i),
      .be_redirect_i(be_redirect_i),
      .s0_fire_i    (s0_fire_i),
      .stall_early_o(stall_early),
      .stall_late_o (stall_late),
      .btb_wr_o     (btb_wr),
      .bim_wr_o     (bim_wr),
      .tage_wr_o    (tage_wr),
      .use_alt_o    (use_alt),
      .group_busy_o (group_busy),
      .busy_o       (busy),
      .vic_rd_o     (vic_rd),
      .side_row_i   (side_row_i),
      .s1_row_i     (s1_row_i),
      .l2_vic_o     (l2_vic),
      .vic_lost_o   (vic_lost)
  );

  // FTQ OBLIGATION
  // A refused entry stays offered with the same content.
  logic    hold_q;
  record_t record_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      record_before_q <= '0;
    end else begin
      hold_q <= train_valid_i && !train_ready;
      record_before_q <= record;
    end
  end

  always_comb begin
    if (rst_ni && hold_q) begin
      assume (train_valid_i);
      assume (record == record_before_q);
    end
  end

  // TABLE VIEW
  logic [  BtbSetW-1:0] pc_set;
  logic [  BimIdxW-1:0] pc_row;
  logic [NumTables-1:0] swept;
  logic [NumTables-1:0] dropped;  // the offered entry writes nothing to the table
  logic [NumTables-1:0] formed;
  logic [NumTables-1:0] bank;
  logic [NumTables-1:0] wr_valid;
  logic [NumTables-1:0] wr_bank;
  seq_t [NumTables-1:0] wr_seq;

  assign pc_set = btb_set(pc_i);
  assign pc_row = bim_row(pc_i);

  function automatic logic pc_set_of(vaddr_t pc);
    logic [BtbSetW-1:0] set;
    set = btb_set(pc);
    return set[0];
  endfunction

  function automatic logic pc_row_of(vaddr_t pc);
    logic [BimIdxW-1:0] row;
    row = bim_row(pc);
    return row[0];
  endfunction

  always_comb begin
    swept[0] = group_closed(sweep_i, GRP_BTB);
    swept[1] = group_closed(sweep_i, GRP_BIM);
    dropped[0] = sweep_i.drop[GRP_BTB];
    dropped[1] = sweep_i.drop[GRP_BIM];
    bank[0] = pc_set[0];
    bank[1] = pc_row[0];
    wr_valid[0] = btb_wr.valid;
    wr_valid[1] = bim_wr.valid;
    wr_bank[0] = btb_wr.set[0];
    wr_bank[1] = bim_wr.row[0];
    wr_seq[0] = btb_wr.seq;
    wr_seq[1] = bim_wr.seq;
    for (int t = 0; t < NumTage; t++) begin
      swept[t+2] = group_closed(sweep_i, GRP_TAGE);
      dropped[t+2] = sweep_i.drop[GRP_TAGE];
      bank[t+2] = tage_index_i[t][0];
      wr_valid[t+2] = tage_wr[t].valid;
      wr_bank[t+2] = tage_wr[t].row[0];
      wr_seq[t+2] = tage_wr[t].seq;
    end
  end

  // S0 holds the first block after a back-end redirect. S0's fire is free, so a hold can last
  // any number of cycles.
  logic restart_q;
  logic hold_cycle;  // held and not discarded by a new redirect
  logic long_hold_q;  // the hold has lasted more than one cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
      long_hold_q <= 1'b0;
    end else begin
      restart_q <= be_redirect_i || (restart_q && !s0_fire_i);
      long_hold_q <= hold_cycle && !s0_fire_i;
    end
  end

  assign hold_cycle = restart_q && !be_redirect_i;

  always_comb begin
    if (rst_ni && Invariants) begin
      assert (restart_q == u_update.hold_q);
    end
  end

  // The older slots move up one cycle after a record enters slot 0
  logic moved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= 1'b0;
    end else begin
      moved_q <= u_update.push;
    end
  end

  for (genvar t = 0; t < NumTables; t++) begin : gen_table
    logic             accept;
    logic             tracking_q;
    seq_t             tracked_seq_q;
    logic             tracked_bank_q;
    age_t             tracked_age_q;
    logic             landing;
    logic             staged_q;  // formed in the last cycle, now in the rule stage
    logic             rule_formed;
    seq_t             rule_seq;
    logic             rule_bank;
    logic [Slots-1:0] pending;
    logic [Slots-1:0] issued;
    logic [Slots-1:0] stay_q;
    logic             issue_from_pending;
    seq_t [Slots-1:0] slot_seq;
    logic [Slots-1:0] slot_bank;
    logic [Slots-1:0] slot_valid;
    seq_t             outstanding;

    assign accept = train_valid_i && train_ready;
    assign formed[t] = accept && write_valid_i[t] && !swept[t] && !dropped[t];
    assign landing = wr_valid[t] && (wr_seq[t] == tracked_seq_q);
    assign outstanding = formed_q[t] - landed_q[t];

    // SEQUENCE COUNTERS
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        formed_q[t] <= '0;
        landed_q[t] <= '0;
        staged_q <= 1'b0;
      end else begin
        if (formed[t]) begin
          formed_q[t] <= formed_q[t] + seq_t'(1);
        end
        // A sweep drops every queued record of its table at once, the one in the rule stage too.
        if (swept[t]) begin
          landed_q[t] <= formed_q[t];
        end else if (wr_valid[t]) begin
          landed_q[t] <= landed_q[t] + seq_t'(1);
        end
        staged_q <= formed[t];
      end
    end

    // TRACKED RECORD
    // The age counts cycles from acceptance, so it is 1 in the rule stage and 2 in slot 0.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tracking_q <= 1'b0;
        tracked_seq_q <= '0;
        tracked_bank_q <= 1'b0;
        tracked_age_q <= '0;
      end else if (!tracking_q) begin
        if (formed[t] && track_i[t]) begin
          tracking_q <= 1'b1;
          tracked_seq_q <= formed_q[t];
          tracked_bank_q <= bank[t];
          tracked_age_q <= age_t'(1);
        end
      end else if (landing || swept[t]) begin
        tracking_q <= 1'b0;
      end else if (tracked_age_q != '1) begin
        tracked_age_q <= tracked_age_q + age_t'(1);
      end
    end

    // QUEUE VIEW
    if (t == 0) begin : gen_btb
      assign pending = u_update.btb_pending_q;
      assign issue_from_pending = u_update.btb_pending_q[u_update.btb_slot];
      assign rule_formed = u_update.btb_formed;
      assign rule_seq = u_update.btb_rule_wr.seq;
      assign rule_bank = u_update.btb_rule_wr.set[0];
      always_comb begin
        issued = '0;
        issued[u_update.btb_slot] = u_update.btb_issue;
        for (int i = 0; i < Slots; i++) begin
          slot_seq[i]   = u_update.btb_q[i].seq;
          slot_bank[i]  = u_update.btb_q[i].set[0];
          slot_valid[i] = u_update.btb_q[i].valid;
        end
      end
    end else if (t == 1) begin : gen_bim
      assign pending = u_update.bim_pending_q;
      assign issue_from_pending = u_update.bim_pending_q[u_update.bim_slot];
      assign rule_formed = u_update.bim_formed;
      assign rule_seq = u_update.bim_rule_wr.seq;
      assign rule_bank = u_update.bim_rule_wr.row[0];
      always_comb begin
        issued = '0;
        issued[u_update.bim_slot] = u_update.bim_issue;
        for (int i = 0; i < Slots; i++) begin
          slot_seq[i]   = u_update.bim_q[i].seq;
          slot_bank[i]  = u_update.bim_q[i].row[0];
          slot_valid[i] = u_update.bim_q[i].valid;
        end
      end
    end else begin : gen_tage
      assign pending = u_update.tage_pending_q[t-2];
      assign issue_from_pending = u_update.tage_pending_q[t-2][u_update.tage_head_slot_q[t-2]];
      assign rule_formed = u_update.tage_formed[t-2];
      assign rule_seq = u_update.tage_rule_wr[t-2].seq;
      assign rule_bank = u_update.tage_rule_wr[t-2].row[0];
      always_comb begin
        issued = '0;
        issued[u_update.tage_head_slot_q[t-2]] = u_update.tage_issue[t-2];
        for (int i = 0; i < Slots; i++) begin
          slot_seq[i]   = u_update.tage_q[i][t-2].seq;
          slot_bank[i]  = u_update.tage_q[i][t-2].row[0];
          slot_valid[i] = u_update.tage_q[i][t-2].valid;
        end
      end

      // The registered oldest write matches the pending bits.
      slot_t head_slot;
      assign head_slot = u_update.tage_head_slot_q[t-2];

      always_comb begin
        if (rst_ni && Invariants) begin
          assert (u_update.tage_head_valid_q[t-2] == (pending != '0));
          if (u_update.tage_head_valid_q[t-2]) begin
            assert (head_slot <= LastSlot);
            assert (pending[head_slot]);
            assert (u_update.tage_head_q[t-2] == u_update.tage_q[head_slot][t-2]);
            assert (u_update.tage_head_forced_q[t-2] ==
                    (u_update.age_q[head_slot] == age_t'(Bound)));
            for (int j = 0; j < Slots; j++) begin
              if (pending[j]) begin
                assert (head_slot >= slot_t'(j));
              end
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stay_q <= '0;
      end else begin
        if (swept[t]) begin
          stay_q <= '0;
        end else if (moved_q) begin
          stay_q <= (pending & ~issued) << 1;
        end else begin
          stay_q <= pending & ~issued;
        end
      end
    end

    // PROPERTIES
    always_comb begin
      if (rst_ni) begin
        // Writes of one table leave in record order, each exactly once
        assert (!wr_valid[t] || (wr_seq[t] == landed_q[t]));
        assert (!wr_valid[t] || (outstanding != '0));
        assert (!wr_valid[t] || !swept[t]);
        assert (outstanding <= seq_t'(Depth));

        // Landing bound of the tracked record
        assert (!tracking_q || (tracked_age_q <= age_t'(Bound)));
        assert (!tracking_q || (tracked_age_q != age_t'(Bound)) || landing || swept[t]);
        assert (!landing || !tracking_q || (tracked_age_q >= age_t'(EntryAge)));
        assert (!landing || !tracking_q || (wr_bank[t] == tracked_bank_q));

        // A pending bit clears only by its own write or a sweep
        assert ((stay_q & ~pending) == '0);
        assert (!moved_q || swept[t] || !pending[LastSlot] || issued[LastSlot]);
        assert (!wr_valid[t] || issue_from_pending);
      end
    end

    // REACHABILITY
    always_comb begin
      if (rst_ni) begin
        cover (tracking_q && (tracked_age_q == age_t'(EntryAge)) && landing);
        cover (tracking_q && (tracked_age_q == age_t'(Bound)) && landing);
        cover (tracking_q && swept[t]);
        cover (formed[t] && slot_valid[LastSlot]);
      end
    end

    // RESTART
    // A redirect lands the oldest early write whatever its age. In a hold cycle an early write
    // takes S0's bank only at the bound, and in any other cycle only from the due age.
    if (t < 2) begin : gen_restart
      logic found;
      logic s0_bank;
      logic collide;
      age_t head_age;

      if (t == 0) begin : gen_btb_head
        assign found = u_update.btb_found;
        assign head_age = age_t'(u_update.btb_age);
        assign s0_bank = pc_set_of(s0_blk_i.pc);
      end else begin : gen_bim_head
        assign found = u_update.bim_found;
        assign head_age = age_t'(u_update.bim_age);
        assign s0_bank = pc_row_of(s0_blk_i.pc);
      end

      assign collide = wr_valid[t] && s0_blk_i.valid && (wr_bank[t] == s0_bank);

      always_comb begin
        if (rst_ni) begin
          assert (!(be_redirect_i && found && !swept[t]) || wr_valid[t]);
          assert (!(hold_cycle && collide) || (head_age == age_t'(Bound)));
          assert (!(!restart_q && !be_redirect_i && collide) || (head_age >= age_t'(DueAge)));
          assert (!(!restart_q && found && !swept[t] && (head_age >= age_t'(DueAge))) ||
                  wr_valid[t]);
          cover (be_redirect_i && collide && (head_age < age_t'(DueAge)));
          cover (hold_cycle && found && !swept[t] && !wr_valid[t] && (head_age >= age_t'(DueAge)));
          cover (hold_cycle && collide);
          cover (long_hold_q && hold_cycle && collide);
        end
      end
    end

    // INDUCTION INVARIANTS
    // The record in the rule stage is the newest outstanding one. Pending records hold the
    // older outstanding sequence numbers in queue order, with ages that fall strictly from the
    // oldest to the newest and are at least the slot index plus two.
    always_comb begin
      if (rst_ni && Invariants) begin
        assert (rule_formed == staged_q);
        if (staged_q) begin
          assert (rule_seq == seq_t'(formed_q[t] - seq_t'(1)));
          if (tracking_q && (rule_seq == tracked_seq_q)) begin
            assert (tracked_age_q == age_t'(1));
            assert (rule_bank == tracked_bank_q);
          end
        end
        assert ($countones(pending) + 32'(staged_q) == 32'(outstanding));
        assert (!tracking_q || (seq_t'(tracked_seq_q - landed_q[t]) < outstanding));
        for (int i = 0; i < Slots; i++) begin
          if (pending[i]) begin
            assert (seq_t'(slot_seq[i] - landed_q[t]) < seq_t'(outstanding - seq_t'(staged_q)));
            assert (32'(u_update.age_q[i]) >= EntryAge + i);
            if (tracking_q && (slot_seq[i] == tracked_seq_q)) begin
              assert (32'(u_update.age_q[i]) == 32'(tracked_age_q));
              assert (slot_bank[i] == tracked_bank_q);
            end
          end
          for (int j = 0; j < Slots; j++) begin
            if (pending[i] && pending[j] && (i > j)) begin
              assert (seq_t'(slot_seq[i] - landed_q[t]) < seq_t'(slot_seq[j] - landed_q[t]));
              assert (u_update.age_q[i] > u_update.age_q[j]);
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < Slots; i++) begin
        assert (u_update.age_q[i] <= age_t'(Bound));
      end

      // A pending record in slot i is at least i + 2 cycles old, and the stall needs one in the
      // last three slots, so a queue deeper than the bound never refuses an entry.
      if (Depth > Bound) begin
        assert (train_ready);
      end else begin
        cover (train_valid_i && !train_ready);
      end
      cover (wr_valid == '1);
    end
  end

  // VICTIMS
  // The rows on the side port and from S1 are free, so only the bookkeeping is checked here.
  // The unit test compares the offered entries with a model of the table.
  logic [BKW_CFG.btb_ways-1:0] landing_replace;
  logic [BKW_CFG.btb_ways-1:0] victim_ways;
  logic                        victim_open;

  assign landing_replace = btb_wr.valid ? btb_wr.replace : '0;
  assign victim_ways = l2_vic.valid | vic_lost;
  assign victim_open = !group_closed(sweep_i, GRP_BTB) && !group_closed(sweep_i, GRP_L2);

  always_comb begin
    if (rst_ni) begin
      assert ((victim_ways & ~landing_replace) == '0);
      assert ((l2_vic.valid & vic_lost) == '0);
      if (!victim_open) begin
        assert (victim_ways == '0);
      end else begin
        assert ((landing_replace & ~victim_ways & ~u_update.landing_known) == '0);
      end
      cover (vic_lost != '0);
      cover (u_update.capture_ways[u_update.btb_slot] != '0 && btb_wr.valid &&
             l2_vic.valid != '0);
      cover (vic_rd.valid && u_update.serve_rule && u_update.serve_found);
    end
  end

  // CAPTURES
  // A row read in cycle r arrives in r + 1. Only a pending record accepted before r, and so
  // formed in its rule stage by r, may take it.
  seq_t             read_formed_q;  // BTB records accepted before the cycle of the read
  logic [Slots-1:0] capturing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_formed_q <= '0;
    end else begin
      read_formed_q <= formed_q[0];
    end
  end

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      capturing[i] = u_update.capture_ways[i] != '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < Slots; i++) begin
        if (capturing[i]) begin
          assert (u_update.btb_pending_q[i]);
          assert (seq_t'(formed_q[0] - u_update.btb_q[i].seq) >
                  seq_t'(formed_q[0] - read_formed_q));
          assert ((side_row_i.valid && side_row_i.set == u_update.btb_q[i].set) ||
                  (s1_row_i.valid && s1_row_i.set == u_update.btb_q[i].set));
        end
      end
      cover ($countones(capturing) >= 2);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{stall_early, stall_late, use_alt, group_busy, busy, vic_rd, l2_vic.entry};

endmodule
