// Training stage, training queue and bank steering of the table writes.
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
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                train_valid_i,
    input  entry_t                              train_entry_i,
    output logic                                train_ready_o,
    input  rd_req_t                             s0_blk_i,
    input  rd_req_t                             s1_blk_i,
    input  bkw_bank_use_t [Cfg.tage_tables-1:0] tage_bank_i,
    input  sweep_t                              sweep_i,
    output logic                                stall_early_o,
    output logic                                stall_late_o,
    output btb_wr_t                             btb_wr_o,
    output bim_wr_t                             bim_wr_o,
    output tage_wr_t      [Cfg.tage_tables-1:0] tage_wr_o,
    output tage_use_alt_t                       use_alt_o,
    output logic          [      NumGroups-1:0] group_busy_o,
    output logic                                busy_o
);

  localparam int unsigned NumTage = Cfg.tage_tables;
  localparam int unsigned Depth = Cfg.updq_entries;
  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned ForceWait = Cfg.force_wait;
  localparam int unsigned AgeW = $clog2(ForceWait + 1);

  typedef logic [IdxW-1:0] slot_t;
  typedef logic [AgeW-1:0] age_t;

  localparam slot_t LastSlot = slot_t'(Depth - 1);

  // Highest set bit, with a found flag on top
  function automatic logic [IdxW:0] oldest_pending(logic [Depth-1:0] pending);
    logic [IdxW:0] result;
    result = '0;
    for (int k = 0; k < Depth; k++) begin
      if (pending[k]) begin
        result = {1'b1, slot_t'(k)};
      end
    end
    return result;
  endfunction

  // QUEUE STATE
  // The queue is kept in age order, newest record in slot 0, and shifts by one slot for every
  // new record. The record in the last slot falls out then, which train_ready_o allows only
  // when it has no pending write.
  btb_wr_t  [  Depth-1:0]              btb_q;
  bim_wr_t  [  Depth-1:0]              bim_q;
  logic     [  Depth-1:0]              btb_pending_q;
  logic     [  Depth-1:0]              bim_pending_q;
  tage_wr_t [  Depth-1:0][NumTage-1:0] tage_q;
  logic     [NumTage-1:0][  Depth-1:0] tage_pending_q;  // per table, per queue slot
  age_t     [  Depth-1:0]              age_q;

  // SWEEPS
  logic                                btb_swept;
  logic                                bim_swept;
  logic                                tage_swept;

  assign btb_swept  = sweep_i.active[GRP_BTB];
  assign bim_swept  = sweep_i.active[GRP_BIM];
  assign tage_swept = sweep_i.active[GRP_TAGE];

  // TRAINING RULES
  btb_wr_t btb_rule_wr;
  bim_wr_t bim_rule_wr;
  logic    accept;
  logic    push;

  bkw_btb_train #(
      .Cfg     (Cfg),
      .entry_t (entry_t),
      .wr_req_t(btb_wr_t)
  ) u_btb_train (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (btb_swept),
      .entry_i (train_entry_i),
      .fwd_i   (btb_q),
      .accept_i(push),
      .wr_o    (btb_rule_wr)
  );

  bkw_bim_train #(
      .Cfg     (Cfg),
      .entry_t (entry_t),
      .wr_req_t(bim_wr_t)
  ) u_bim_train (
      .entry_i(train_entry_i),
      .fwd_i  (bim_q),
      .wr_o   (bim_rule_wr)
  );

  tage_wr_t [NumTage-1:0] tage_rule_wr;

  bkw_tage_train #(
      .Cfg     (Cfg),
      .entry_t (entry_t),
      .wr_req_t(tage_wr_t)
  ) u_tage_train (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (tage_swept),
      .entry_i  (train_entry_i),
      .fwd_i    (tage_q),
      .accept_i (push),
      .wr_o     (tage_rule_wr),
      .use_alt_o(use_alt_o)
  );

  // RECORD FORMATION
  logic               btb_keep;
  logic               bim_keep;
  logic [NumTage-1:0] tage_keep;
  logic [NumTage-1:0] tage_last_pending;

  always_comb begin
    for (int t = 0; t < NumTage; t++) begin
      tage_keep[t] = tage_rule_wr[t].valid && !tage_swept;
      tage_last_pending[t] = tage_pending_q[t][LastSlot];
    end
  end

  // A sweep clears every pending bit of its table at the next edge, so the
  // last record is masked here to keep training open through the sweep.
  assign train_ready_o = !((btb_pending_q[LastSlot] && !btb_swept) ||
                           (bim_pending_q[LastSlot] && !bim_swept) ||
                           ((tage_last_pending != '0) && !tage_swept));

  assign accept = train_valid_i && train_ready_o;
  assign btb_keep = btb_rule_wr.valid && !btb_swept;
  assign bim_keep = bim_rule_wr.valid && !bim_swept;
  assign push = accept && (btb_keep || bim_keep || (tage_keep != '0));

  // OLDEST PENDING WRITES
  logic  btb_found;
  logic  bim_found;
  slot_t btb_slot;
  slot_t bim_slot;

  assign {btb_found, btb_slot} = oldest_pending(btb_pending_q);
  assign {bim_found, bim_slot} = oldest_pending(bim_pending_q);

  // EARLY BANK STEERING
  logic [BtbSetW-1:0] s0_set;
  logic [BimIdxW-1:0] s0_row;
  logic s0_btb_bank;
  logic s0_bim_bank;
  logic btb_collide;
  logic bim_collide;
  logic btb_forced;
  logic bim_forced;
  logic btb_issue;
  logic bim_issue;

  assign s0_set = btb_set(s0_blk_i.pc);
  assign s0_row = bim_row(s0_blk_i.pc);
  assign s0_btb_bank = s0_set[0];
  assign s0_bim_bank = s0_row[0];

  assign btb_collide = s0_blk_i.valid && (s0_btb_bank == btb_q[btb_slot].set[0]);
  assign bim_collide = s0_blk_i.valid && (s0_bim_bank == bim_q[bim_slot].row[0]);

  assign btb_forced = (age_q[btb_slot] == age_t'(ForceWait));
  assign bim_forced = (age_q[bim_slot] == age_t'(ForceWait));

  assign btb_issue = btb_found && !btb_swept && (btb_forced || !btb_collide);
  assign bim_issue = bim_found && !bim_swept && (bim_forced || !bim_collide);

  always_comb begin
    btb_wr_o = btb_q[btb_slot];
    btb_wr_o.valid = btb_issue;
    bim_wr_o = bim_q[bim_slot];
    bim_wr_o.valid = bim_issue;
  end

  assign stall_early_o = (btb_issue && btb_forced && btb_collide) ||
                         (bim_issue && bim_forced && bim_collide);

  // LATE BANK STEERING
  // The oldest pending write of each table is kept in registers, with its slot and whether it
  // is forced, so that the late-arriving S1 bank meets only the final issue gate. The search
  // for the next oldest write runs on registered state and is used one cycle later. The slot
  // moves up by one with every new record, like the queue.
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
      logic [Depth-1:0] others;
      others = tage_pending_q[t];
      others[tage_head_slot_q[t]] = 1'b0;
      {tage_next_found[t], tage_next_slot[t]} = oldest_pending(others);

      tage_head_valid_d[t] = tage_head_valid_q[t];
      tage_head_slot_d[t] = tage_head_slot_q[t] + slot_t'(push);
      tage_head_d[t] = tage_head_q[t];
      tage_head_forced_d[t] = tage_head_forced_q[t] ||
                              (age_q[tage_head_slot_q[t]] == age_t'(ForceWait - 1));
      if (tage_issue[t] || !tage_head_valid_q[t]) begin
        if (tage_issue[t] && tage_next_found[t]) begin
          tage_head_valid_d[t]  = 1'b1;
          tage_head_slot_d[t]   = tage_next_slot[t] + slot_t'(push);
          tage_head_d[t]        = tage_q[tage_next_slot[t]][t];
          tage_head_forced_d[t] = age_q[tage_next_slot[t]] >= age_t'(ForceWait - 1);
        end else begin
          tage_head_valid_d[t]  = push && tage_keep[t];
          tage_head_slot_d[t]   = '0;
          tage_head_d[t]        = tage_rule_wr[t];
          tage_head_forced_d[t] = (ForceWait == 1);
        end
      end
      if (tage_swept) begin
        tage_head_valid_d[t] = 1'b0;
      end
    end
  end

  // BUSY
  always_comb begin
    group_busy_o           = '0;
    group_busy_o[GRP_BTB]  = btb_issue;
    group_busy_o[GRP_BIM]  = bim_issue;
    group_busy_o[GRP_TAGE] = tage_issue != '0;
  end

  assign busy_o = group_busy_o != '0;

  // The late banks come per table from the TAGE unit, so s1_blk_i is only sunk
  logic unused_inputs;
  assign unused_inputs = ^{s0_blk_i, s0_set, s0_row, s1_blk_i, sweep_i};

  // QUEUE UPDATE
  btb_wr_t  [  Depth-1:0]              btb_next;
  bim_wr_t  [  Depth-1:0]              bim_next;
  tage_wr_t [  Depth-1:0][NumTage-1:0] tage_next;
  logic     [  Depth-1:0]              btb_pending_next;
  logic     [  Depth-1:0]              bim_pending_next;
  logic     [NumTage-1:0][  Depth-1:0] tage_pending_next;
  age_t     [  Depth-1:0]              age_next;

  always_comb begin
    btb_next = btb_q;
    bim_next = bim_q;
    tage_next = tage_q;
    btb_pending_next = btb_pending_q;
    bim_pending_next = bim_pending_q;
    tage_pending_next = tage_pending_q;

    for (int i = 0; i < Depth; i++) begin
      age_next[i] = age_q[i];
      if (age_q[i] != age_t'(ForceWait)) begin
        age_next[i] = age_q[i] + age_t'(1);
      end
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
      for (int i = 0; i < Depth; i++) begin
        btb_next[i].valid = 1'b0;
      end
    end
    if (bim_swept) begin
      bim_pending_next = '0;
      for (int i = 0; i < Depth; i++) begin
        bim_next[i].valid = 1'b0;
      end
    end
    if (tage_swept) begin
      tage_pending_next = '0;
      for (int i = 0; i < Depth; i++) begin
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

      if (push) begin
        for (int i = 1; i < Depth; i++) begin
          btb_q[i] <= btb_next[i-1];
          bim_q[i] <= bim_next[i-1];
          tage_q[i] <= tage_next[i-1];
          btb_pending_q[i] <= btb_pending_next[i-1];
          bim_pending_q[i] <= bim_pending_next[i-1];
          for (int t = 0; t < NumTage; t++) begin
            tage_pending_q[t][i] <= tage_pending_next[t][i-1];
          end
          age_q[i] <= age_next[i-1];
        end

        btb_q[0] <= btb_rule_wr;
        btb_q[0].valid <= btb_keep;
        bim_q[0] <= bim_rule_wr;
        bim_q[0].valid <= bim_keep;
        btb_pending_q[0] <= btb_keep;
        bim_pending_q[0] <= bim_keep;
        for (int t = 0; t < NumTage; t++) begin
          tage_q[0][t] <= tage_rule_wr[t];
          tage_q[0][t].valid <= tage_keep[t];
          tage_pending_q[t][0] <= tage_keep[t];
        end
        age_q[0] <= age_t'(1);
      end else begin
        btb_q <= btb_next;
        bim_q <= bim_next;
        tage_q <= tage_next;
        btb_pending_q <= btb_pending_next;
        bim_pending_q <= bim_pending_next;
        tage_pending_q <= tage_pending_next;
        age_q <= age_next;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Depth < 2) begin : gen_depth_check
    $error("bkw_update needs a queue of at least two records");
  end
  if (ForceWait < 1) begin : gen_wait_check
    $error("bkw_update needs a force wait of at least one cycle");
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

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push |->
                   !btb_pending_q[LastSlot] && !bim_pending_q[LastSlot] && tage_last_pending == '0);

  a_forced_lands_btb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   btb_found && btb_forced |-> btb_issue || btb_swept);

  a_forced_lands_bim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bim_found && bim_forced |-> bim_issue || bim_swept);

  a_late_stall_forced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stall_late_o |-> (tage_issue & tage_head_forced_q) != '0);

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
                     tage_issue[t] |-> (tage_pending_q[t] >> tage_head_slot_q[t]) == Depth'(1));

    for (genvar i = 0; i < Depth; i++) begin : gen_slot
      a_bound_tage :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       tage_pending_q[t][i] && age_q[i] == age_t'(ForceWait) |->
                       (tage_issue[t] && tage_head_slot_q[t] == slot_t'(i)) || tage_swept);

      a_pending_valid_tage :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(tage_pending_q[t][i] && !tage_q[i][t].valid));
    end
  end

  // Per-table order
  a_order_btb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   btb_issue |-> (btb_pending_q >> btb_slot) == Depth'(1));

  a_order_bim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bim_issue |-> (bim_pending_q >> bim_slot) == Depth'(1));

  for (genvar i = 0; i < Depth; i++) begin : gen_slot_checks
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
