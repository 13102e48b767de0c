// Forwarding stage of training, which finds the newest queued write of every row an entry trains.
module bkw_train_fwd
  import bkw_pkg::*;
#(
    parameter  bkw_cfg_t    Cfg       = BKW_CFG,
    parameter  type         entry_t   = bkw_ftq_entry_t,
    parameter  type         btb_wr_t  = bkw_btb_wr_t,
    parameter  type         bim_wr_t  = bkw_bim_wr_t,
    parameter  type         tage_wr_t = bkw_tage_wr_t,
    localparam int unsigned Slots     = Cfg.updq_entries + 1,
    localparam int unsigned NumTage   = Cfg.tage_tables,
    localparam int unsigned BtbFwd    = Cfg.btb_ways + 2,      // previous record, one per way, tail
    localparam int unsigned BimFwd    = 3,                     // previous record, main, tail
    localparam int unsigned TageFwd   = 4                      // previous record, low, high, tail
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                load_i,        // the offered entry moves on
    // Only the table indices of the two entries are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  entry_t                              entry_i,       // offered entry
    input  entry_t                              rule_entry_i,  // entry in the rule stage
    // verilator lint_on UNUSEDSIGNAL
    input  btb_wr_t  [  Slots-1:0]              btb_q_i,       // index 0 is the newest slot
    input  bim_wr_t  [  Slots-1:0]              bim_q_i,
    input  tage_wr_t [  Slots-1:0][NumTage-1:0] tage_q_i,
    input  logic                                shifted_i,     // slot 0 holds a record
    input  logic                                push_i,        // slot 0 takes a record
    output btb_wr_t  [ BtbFwd-1:0]              btb_fwd_o,     // index 0 is the newest record
    output bim_wr_t  [ BimFwd-1:0]              bim_fwd_o,
    output tage_wr_t [TageFwd-1:0][NumTage-1:0] tage_fwd_o
);

  localparam int unsigned NumWays = Cfg.btb_ways;
  localparam int unsigned Last = Slots - 1;
  localparam int unsigned NumCols = 4;  // TAGE write columns, low and high per slot lane

  typedef logic [BtbSetW-1:0] set_t;
  typedef logic [BimIdxW-1:0] row_idx_t;
  typedef logic [TageIdxW-1:0] tage_idx_t;

  // The queue seen here lacks the record that the rule stage forms in the same cycle. That
  // record is compared by its index only. The entry sees the 16 newest records, so with a
  // record in slot 0 the record before the last slot is the oldest it may see, and otherwise
  // the last one. This tail is kept apart, because the record being formed pushes it out.
  // The rule stage settles both a cycle later from the queue's first and last slots.
  localparam int unsigned Tail = Last - 1;  // tail with a record in slot 0

  // INDICES
  set_t                    set;
  set_t                    rule_set;
  row_idx_t                row;
  row_idx_t                rule_row;
  tage_idx_t [NumTage-1:0] index;
  tage_idx_t [NumTage-1:0] rule_index;

  assign set        = btb_set(entry_i.block.start_pc);
  assign rule_set   = btb_set(rule_entry_i.block.start_pc);
  assign row        = bim_row(entry_i.block.start_pc);
  assign rule_row   = bim_row(rule_entry_i.block.start_pc);
  assign index      = entry_i.meta.tage.index;
  assign rule_index = rule_entry_i.meta.tage.index;

  // BTB NEWEST PER WAY
  // Record w keeps the whole row write of the newest record that writes way w, with only
  // lane w enabled. The other lanes then load constant enables, and synthesis drops their
  // entries.
  logic    [  Slots-1:0] btb_set_hit;
  btb_wr_t [NumWays-1:0] btb_main;

  always_comb begin
    for (int unsigned k = 0; k < Slots; k++) begin
      btb_set_hit[k] = btb_q_i[k].valid && (btb_q_i[k].set == set);
    end

    for (int unsigned w = 0; w < NumWays; w++) begin
      logic newer;
      newer = 1'b0;
      btb_main[w] = '0;
      for (int unsigned k = 0; k < Last; k++) begin
        logic hit;
        hit = btb_set_hit[k] && btb_q_i[k].way_en[w] && !(k == Tail && shifted_i);
        if (hit && !newer) begin
          btb_main[w] = btb_main[w] | btb_q_i[k];
        end
        newer = newer || hit;
      end
      btb_main[w].valid     = newer;
      btb_main[w].way_en    = '0;
      btb_main[w].way_en[w] = newer;
    end
  end

  // BIMODAL NEWEST PER LANE
  logic    [Slots-1:0] bim_row_hit;
  bim_wr_t             bim_main;

  always_comb begin
    for (int unsigned k = 0; k < Slots; k++) begin
      bim_row_hit[k] = bim_q_i[k].valid && (bim_q_i[k].row == row);
    end

    bim_main = '0;
    for (int unsigned l = 0; l < BimLanes; l++) begin
      logic newer;
      newer = 1'b0;
      for (int unsigned k = 0; k < Last; k++) begin
        logic hit;
        hit = bim_row_hit[k] && bim_q_i[k].lane_en[l] && !(k == Tail && shifted_i);
        if (hit && !newer) begin
          bim_main.data[l] = bim_main.data[l] | bim_q_i[k].data[l];
        end
        newer = newer || hit;
      end
      bim_main.lane_en[l] = newer;
    end
    bim_main.valid = bim_main.lane_en != '0;
  end

  // TAGE NEWEST PER COLUMN
  // The low and high columns of a lane may come from different records, so they go to the
  // rule stage as two records.
  logic     [  Slots-1:0][NumTage-1:0] tage_row_hit;
  tage_wr_t [NumTage-1:0]              tage_low;
  tage_wr_t [NumTage-1:0]              tage_high;

  always_comb begin
    for (int unsigned k = 0; k < Slots; k++) begin
      for (int unsigned t = 0; t < NumTage; t++) begin
        tage_row_hit[k][t] = tage_q_i[k][t].valid && (tage_q_i[k][t].row == index[t]);
      end
    end

    for (int unsigned t = 0; t < NumTage; t++) begin
      tage_low[t]  = '0;
      tage_high[t] = '0;
      for (int unsigned c = 0; c < NumCols; c++) begin
        logic newer;
        newer = 1'b0;
        for (int unsigned k = 0; k < Last; k++) begin
          logic hit;
          hit = tage_row_hit[k][t] && tage_q_i[k][t].lane_en[c] && !(k == Tail && shifted_i);
          if (hit && !newer) begin
            if (c % 2 == 0) begin
              tage_low[t].data[c/2] = tage_low[t].data[c/2] | tage_q_i[k][t].data[c/2];
            end else begin
              tage_high[t].data[c/2] = tage_high[t].data[c/2] | tage_q_i[k][t].data[c/2];
            end
          end
          newer = newer || hit;
        end
        if (c % 2 == 0) begin
          tage_low[t].lane_en[c] = newer;
        end else begin
          tage_high[t].lane_en[c] = newer;
        end
      end
      tage_low[t].valid  = tage_low[t].lane_en != '0;
      tage_high[t].valid = tage_high[t].lane_en != '0;
    end
  end

  // STAGE REGISTER
  btb_wr_t  [NumWays-1:0] btb_main_q;
  logic                   btb_prev_q;  // same set as the record formed in the load cycle
  logic                   btb_tail_q;  // same set as the oldest slot in the load cycle
  bim_wr_t                bim_main_q;
  logic                   bim_prev_q;
  logic                   bim_tail_q;
  tage_wr_t [NumTage-1:0] tage_low_q;
  tage_wr_t [NumTage-1:0] tage_high_q;
  logic     [NumTage-1:0] tage_prev_q;
  logic     [NumTage-1:0] tage_tail_q;

  // The match flags are cleared without a load, so that a stale flag never forwards.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btb_prev_q  <= 1'b0;
      btb_tail_q  <= 1'b0;
      bim_prev_q  <= 1'b0;
      bim_tail_q  <= 1'b0;
      tage_prev_q <= '0;
      tage_tail_q <= '0;
    end else begin
      btb_prev_q <= load_i && (set == rule_set);
      btb_tail_q <= load_i && (shifted_i ? btb_set_hit[Tail] : btb_set_hit[Last]);
      bim_prev_q <= load_i && (row == rule_row);
      bim_tail_q <= load_i && (shifted_i ? bim_row_hit[Tail] : bim_row_hit[Last]);
      for (int unsigned t = 0; t < NumTage; t++) begin
        tage_prev_q[t] <= load_i && (index[t] == rule_index[t]);
        tage_tail_q[t] <= load_i && (shifted_i ? tage_row_hit[Tail][t] : tage_row_hit[Last][t]);
      end
    end
  end

  // The records load in every cycle, because the rule stage reads them only for an entry
  // that was loaded. Each table keeps its own copy of the push, which fans out to every
  // forwarded lane.
  logic btb_shifted_q;
  logic bim_shifted_q;
  logic tage_shifted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btb_main_q     <= '0;
      bim_main_q     <= '0;
      tage_low_q     <= '0;
      tage_high_q    <= '0;
      btb_shifted_q  <= 1'b0;
      bim_shifted_q  <= 1'b0;
      tage_shifted_q <= 1'b0;
    end else begin
      btb_main_q     <= btb_main;
      bim_main_q     <= bim_main;
      tage_low_q     <= tage_low;
      tage_high_q    <= tage_high;
      btb_shifted_q  <= push_i;
      bim_shifted_q  <= push_i;
      tage_shifted_q <= push_i;
    end
  end

  // RULE STAGE RECORDS
  // The record formed in the load cycle sits in slot 0 when shifted_i is set, and the tail has
  // just fallen out. Otherwise the tail has moved to the last slot or was there already. Every
  // record takes the rule entry's own index, which its match flag guarantees.
  always_comb begin
    btb_fwd_o[0] = btb_q_i[0];
    btb_fwd_o[0].valid = btb_q_i[0].valid && btb_prev_q && btb_shifted_q;
    for (int unsigned w = 0; w < NumWays; w++) begin
      btb_fwd_o[w+1] = btb_main_q[w];
    end
    btb_fwd_o[BtbFwd-1] = btb_q_i[Last];
    btb_fwd_o[BtbFwd-1].valid = btb_q_i[Last].valid && btb_tail_q && !btb_shifted_q;
    for (int unsigned i = 0; i < BtbFwd; i++) begin
      btb_fwd_o[i].set = rule_set;
    end

    bim_fwd_o[0] = bim_q_i[0];
    bim_fwd_o[0].valid = bim_q_i[0].valid && bim_prev_q && bim_shifted_q;
    bim_fwd_o[1] = bim_main_q;
    bim_fwd_o[2] = bim_q_i[Last];
    bim_fwd_o[2].valid = bim_q_i[Last].valid && bim_tail_q && !bim_shifted_q;
    for (int unsigned i = 0; i < BimFwd; i++) begin
      bim_fwd_o[i].row = rule_row;
    end

    for (int unsigned t = 0; t < NumTage; t++) begin
      tage_fwd_o[0][t] = tage_q_i[0][t];
      tage_fwd_o[0][t].valid = tage_q_i[0][t].valid && tage_prev_q[t] && tage_shifted_q;
      tage_fwd_o[1][t] = tage_low_q[t];
      tage_fwd_o[2][t] = tage_high_q[t];
      tage_fwd_o[3][t] = tage_q_i[Last][t];
      tage_fwd_o[3][t].valid = tage_q_i[Last][t].valid && tage_tail_q[t] && !tage_shifted_q;
      for (int unsigned i = 0; i < TageFwd; i++) begin
        tage_fwd_o[i][t].row = rule_index[t];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Slots < 3) begin : gen_depth_check
    $error("bkw_train_fwd needs a queue of at least two records");
  end

  a_known_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({load_i, shifted_i, push_i}))
  else $error("forwarding stage control unknown");

  a_shifted_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   btb_shifted_q == shifted_i && bim_shifted_q == shifted_i &&
                   tage_shifted_q == shifted_i);

  // The match flags stand in for the full index compare
  a_btb_prev_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   btb_fwd_o[0].valid |-> btb_q_i[0].set == rule_set);

  a_btb_tail_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   btb_fwd_o[BtbFwd-1].valid |-> btb_q_i[Last].set == rule_set);

  a_bim_prev_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bim_fwd_o[0].valid |-> bim_q_i[0].row == rule_row);

  a_bim_tail_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bim_fwd_o[BimFwd-1].valid |-> bim_q_i[Last].row == rule_row);

  for (genvar t = 0; t < NumTage; t++) begin : gen_tage_check
    a_tage_prev_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     tage_fwd_o[0][t].valid |-> tage_q_i[0][t].row == rule_index[t]);

    a_tage_tail_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     tage_fwd_o[TageFwd-1][t].valid |-> tage_q_i[Last][t].row == rule_index[t]);
  end
`endif

endmodule
