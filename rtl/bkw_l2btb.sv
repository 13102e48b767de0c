// L2 BTB read beside the main BTB, with its activity window and victim queue.
module bkw_l2btb
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type victim_t = bkw_l2_victim_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  bkw_rd_req_t             rd_i,        // early read of the block that S0 fires
    input  logic                    s0_fire_i,
    input  logic                    trig_i,      // registered in the FTQ in the redirect cycle
    input  logic                    load_i,      // S1's block took an L2 slot
    input  logic                    hold_i,      // maintenance transfer cycle up to done
    input  bkw_sweep_t              sweep_i,
    input  logic                    pwr_off_i,   // to every L2 macro
    input  victim_t                 victim_i,    // victims of a landing BTB write, by way
    output bkw_l2_resp_t            resp_o,      // ways read in the last cycle
    output bkw_l2_rd_t              rd_o,
    output bkw_l2_wr_t              wr_o,        // victim write landing at the end of this cycle
    output logic [Cfg.btb_ways-1:0] vic_drop_o,
    output logic                    busy_o       // clock enable
);

  localparam int unsigned NumBanks = Cfg.l2_banks;
  localparam int unsigned NumWays = Cfg.l2_ways;
  localparam int unsigned NumVictims = Cfg.btb_ways;
  localparam int unsigned SetW = $clog2(Cfg.l2_sets);
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned WayW = $clog2(NumWays);
  localparam int unsigned BankRows = Cfg.l2_sets / NumBanks;
  localparam int unsigned RowW = $clog2(BankRows);
  localparam int unsigned EntryW = $bits(bkw_l2_entry_t);
  localparam int unsigned CountW = $clog2(Cfg.l2_window + 1);
  localparam int unsigned RefusedW = $clog2(Cfg.l2_refused + 1);
  localparam int unsigned VicDepth = Cfg.l2_victim_entries;
  localparam int unsigned VicIdxW = $clog2(VicDepth);
  localparam int unsigned VicCountW = VicIdxW + 1;

  typedef logic [SetW-1:0] set_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [VicIdxW-1:0] vic_idx_t;
  typedef logic [VicCountW-1:0] vic_count_t;

  typedef struct packed {
    logic [BtbSetW-1:0] set;  // main-BTB set
    bkw_l2_entry_t      entry;
  } queued_t;

  // GROUP STATE
  logic closed;
  logic sweep_on;
  logic sweep_all;
  logic sweep_asid;
  logic sweep_second_q;
  row_t sweep_row;

  assign closed     = group_closed(sweep_i, GRP_L2);
  assign sweep_on   = sweep_i.active[GRP_L2];
  assign sweep_all  = sweep_on && !sweep_i.asid_only && (sweep_i.row < SweepRowW'(BankRows));
  assign sweep_asid = sweep_on && sweep_i.asid_only && (sweep_i.row < SweepRowW'(BankRows));
  assign sweep_row  = sweep_i.row[RowW-1:0];

  // ACTIVITY WINDOW
  count_t count_q;
  logic   window_open;

  assign window_open = (count_q != '0) || trig_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (hold_i || closed) begin
      count_q <= '0;
    end else if (trig_i || load_i) begin
      count_q <= count_t'(Cfg.l2_window);
    end else if (s0_fire_i && (count_q != '0)) begin
      count_q <= count_q - count_t'(1);
    end
  end

  // VICTIM QUEUE STATE
  queued_t    [VicDepth-1:0] vic_q;
  vic_idx_t                  vic_head_q;
  vic_count_t                vic_count_q;
  queued_t                   head;
  set_t                      head_set;
  bank_t                     head_bank;

  assign head      = vic_q[vic_head_q];
  assign head_set  = set_t'(l2_set(head.set, head.entry.tag));
  assign head_bank = head_set[BankW-1:0];

  // REFUSED STEPS
  // The force comes from registers only, to keep it off the read enable. A refused step stays
  // due in the next cycle, so a full count always meets a due step.
  logic [RefusedW-1:0] refused_q;
  logic                step_forced;

  assign step_forced = (refused_q == RefusedW'(Cfg.l2_refused));

  // S0 READ
  set_t read_set;
  bank_t read_bank;
  logic read_wanted;
  logic read_yield;
  logic read_made;

  assign read_set    = set_t'(l2_set(btb_set(rd_i.pc), btb_tag(rd_i.pc)));
  assign read_bank   = read_set[BankW-1:0];
  assign read_wanted = rd_i.valid && window_open && !closed && !hold_i;
  assign read_yield  = read_wanted && step_forced && (read_bank == head_bank);
  assign read_made   = read_wanted && !read_yield;

  always_comb begin
    rd_o       = '0;
    rd_o.valid = read_made;
    rd_o.yield = read_yield;
    rd_o.set   = L2SetW'(read_set);
  end

  // RESPONSE
  // The valid bit follows every early read, so it always describes the block that S0 fired
  // last. The bank keeps its data until its next main-port read, also under the hold, and a
  // closed cycle voids it because a parked macro loses its output.
  logic                                      resp_valid_q;
  bank_t                                     resp_bank_q;
  bkw_l2_entry_t [NumBanks-1:0][NumWays-1:0] bank_rdata;
  bkw_l2_entry_t [NumBanks-1:0][NumWays-1:0] bank_side;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
      resp_bank_q  <= '0;
    end else begin
      if (rd_i.valid || closed) begin
        resp_valid_q <= read_made;
      end
      if (read_made) begin
        resp_bank_q <= read_bank;
      end
    end
  end

  always_comb begin
    resp_o       = '0;
    resp_o.valid = resp_valid_q;
    resp_o.entry = bank_rdata[resp_bank_q];
  end

  // VICTIM INTAKE
  // Victims are taken in way order, each into the next free slot. The room is that at the start
  // of the cycle, so a write in the same cycle frees none.
  logic       [NumVictims-1:0] vic_take;
  vic_idx_t   [NumVictims-1:0] vic_slot;
  vic_count_t                  vic_taken;
  vic_count_t                  vic_room;
  logic                        vic_pop;

  assign vic_room = vic_count_t'(VicDepth) - vic_count_q;

  always_comb begin
    vic_taken  = '0;
    vic_take   = '0;
    vic_drop_o = '0;
    for (int w = 0; w < NumVictims; w++) begin
      vic_slot[w] = vic_head_q + VicIdxW'(vic_count_q) + VicIdxW'(vic_taken);
      if (victim_i.valid[w] && !closed) begin
        if (vic_taken < vic_room) begin
          vic_take[w] = 1'b1;
          vic_taken   = vic_taken + vic_count_t'(1);
        end else begin
          vic_drop_o[w] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vic_head_q  <= '0;
      vic_count_q <= '0;
    end else if (closed) begin
      vic_head_q  <= '0;
      vic_count_q <= '0;
    end else begin
      vic_head_q  <= vic_head_q + VicIdxW'(vic_pop);
      vic_count_q <= vic_count_q + vic_taken - vic_count_t'(vic_pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vic_q <= '0;
    end else begin
      for (int w = 0; w < NumVictims; w++) begin
        if (vic_take[w]) begin
          vic_q[vic_slot[w]].set   <= victim_i.set;
          vic_q[vic_slot[w]].entry <= victim_i.entry[w];
        end
      end
    end
  end

  // READ-MODIFY-WRITE
  // The head victim stays queued until its write lands, so the queue count includes it.
  typedef enum logic [1:0] {
    RMW_IDLE,
    RMW_COMPARE,
    RMW_WRITE
  } rmw_state_e;

  rmw_state_e rmw_state_q;
  way_t       rmw_way_q;
  way_t       rmw_way;
  logic       step_due;
  logic       step_refused;
  logic       step_made;
  logic       rmw_read;
  logic       rmw_write;

  assign step_due = ((rmw_state_q == RMW_IDLE) && (vic_count_q != '0)) ||
      (rmw_state_q == RMW_WRITE);
  assign step_refused = step_due && read_made && (read_bank == head_bank);
  assign step_made = step_due && !closed && !step_refused;
  assign rmw_read = step_made && (rmw_state_q == RMW_IDLE);
  assign rmw_write = step_made && (rmw_state_q == RMW_WRITE);
  assign vic_pop = rmw_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else if (step_refused) begin
      refused_q <= refused_q + RefusedW'(1);
    end else begin
      refused_q <= '0;
    end
  end

  // Same branch, else lowest invalid way, else by offset
  always_comb begin
    bkw_l2_entry_t [NumWays-1:0] row_entry;

    row_entry = bank_side[head_bank];
    rmw_way = way_t'(l2_victim_way(head.entry.off));
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (row_entry[w].br_type == BR_NONE) begin
        rmw_way = way_t'(w);
      end
    end
    for (int w = NumWays - 1; w >= 0; w--) begin
      if ((row_entry[w].br_type != BR_NONE) && (row_entry[w].tag == head.entry.tag) &&
          (row_entry[w].priv == head.entry.priv) &&
          (row_entry[w].asid_hash == head.entry.asid_hash) &&
          (row_entry[w].off == head.entry.off)) begin
        rmw_way = way_t'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_state_q <= RMW_IDLE;
      rmw_way_q   <= '0;
    end else if (closed) begin
      rmw_state_q <= RMW_IDLE;
    end else begin
      unique case (rmw_state_q)
        RMW_IDLE: if (rmw_read) rmw_state_q <= RMW_COMPARE;
        RMW_COMPARE: begin
          rmw_state_q <= RMW_WRITE;
          rmw_way_q   <= rmw_way;
        end
        RMW_WRITE: if (rmw_write) rmw_state_q <= RMW_IDLE;
        default: rmw_state_q <= RMW_IDLE;
      endcase
    end
  end

  always_comb begin
    wr_o       = '0;
    wr_o.valid = rmw_write;
    wr_o.set   = L2SetW'(head_set);
    wr_o.way   = L2WayW'(rmw_way_q);
    wr_o.entry = head.entry;
  end

  // BANKS
  // Victim and ASID sweep reads use the side port, so the main port keeps S0's last read.
  logic [NumBanks-1:0] ram_ce;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_second_q <= 1'b0;
    end else begin
      sweep_second_q <= sweep_on && sweep_i.asid_only && !sweep_second_q;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic                           read_here;
    logic                           step_here;
    logic                           sweep_read;
    logic                           ram_write;
    logic                           ram_side;
    row_t                           ram_addr;
    logic [NumWays-1:0]             lane_en;
    logic [NumWays-1:0]             asid_match;
    logic [NumWays-1:0][EntryW-1:0] wdata;

    assign read_here = read_made && (read_bank == bank_t'(b));
    assign step_here = step_made && (head_bank == bank_t'(b));

    // ASID sweep match on the row read in the cycle before
    for (genvar w = 0; w < NumWays; w++) begin : gen_match
      assign asid_match[w] = (bank_side[b][w].br_type != BR_NONE) &&
          (bank_side[b][w].asid_hash == sweep_i.asid_hash);
    end

    assign sweep_read = sweep_asid && !sweep_second_q;
    assign ram_write = sweep_all || (sweep_asid && sweep_second_q && (asid_match != '0)) ||
        (rmw_write && step_here);
    assign ram_side = sweep_read || (rmw_read && step_here);
    assign ram_ce[b] = ram_write || ram_side || read_here;
    assign ram_addr = sweep_on ? sweep_row :
        (read_here ? read_set[SetW-1:BankW] : head_set[SetW-1:BankW]);
    assign wdata = sweep_on ? '0 : {NumWays{head.entry}};

    always_comb begin
      lane_en = '0;
      lane_en[rmw_way_q] = 1'b1;
      if (sweep_all) begin
        lane_en = '1;
      end else if (sweep_asid) begin
        lane_en = asid_match;
      end
    end

    bkw_sram_1rw #(
        .Depth(BankRows),
        .Lanes(NumWays),
        .LaneW(EntryW)
    ) u_sram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .ce_i        (ram_ce[b]),
        .we_i        (ram_write),
        .side_i      (ram_side),
        .addr_i      (ram_addr),
        .lane_en_i   (lane_en),
        .wdata_i     (wdata),
        .rdata_o     (bank_rdata[b]),
        .side_rdata_o(bank_side[b]),
        .pwr_off_i   (pwr_off_i)
    );
  end

  // A queued victim or a valid response keeps the clock running until they drain or clear.
  // A parked L2 ignores triggers, loads and victims, so they must not open its clock.
  assign busy_o = ((trig_i || load_i || (victim_i.valid != '0)) && !closed) ||
      (count_q != '0) || resp_valid_q || (vic_count_q != '0) || sweep_on || sweep_second_q;

  // The L2 compares no context, and the sweep row is wider than a bank
  logic unused_fields;

  assign unused_fields = ^{rd_i.priv, rd_i.asid_hash, sweep_i.drop, sweep_i.row[SweepRowW-1:RowW]};

  // ASSERTIONS
`ifndef SYNTHESIS
  set_t rmw_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_set_q <= '0;
    end else if (rmw_read) begin
      rmw_set_q <= head_set;
    end
  end

  initial begin
    assert (Cfg.btb_short_bits == BtbShortW && Cfg.btb_long_bits == BtbLongW)
    else $fatal(1, "L2 target widths must match the package's");
    assert (NumWays == 4 && NumBanks == 4 && BankRows <= (1 << SweepRowW))
    else $fatal(1, "L2 expects four ways, four banks and rows within the sweep range");
    assert (NumVictims == $bits(victim_i.valid) && SetW == L2SetW && Cfg.l2_refused > 0)
    else $fatal(1, "L2 victim width, set width or refused limit differs from the package's");
    assert (VicDepth == (1 << VicIdxW))
    else $fatal(1, "L2 victim queue depth must be a power of two");
  end

  // Queue and power
  a_vic_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vic_count_q <= vic_count_t'(VicDepth))
  else $error("L2 victim queue overflows");

  a_vic_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vic_pop |-> (vic_count_q != '0))
  else $error("L2 victim queue underflows");

  a_no_enable_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pwr_off_i |-> (ram_ce == '0))
  else $error("L2 macro enabled while powered off");

  // Reads and steps
  a_read_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_made |-> rd_i.valid && window_open && !closed && !hold_i)
  else $error("L2 read while closed, held or outside the window");

  a_read_step_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_made && step_made |-> (read_bank != head_bank))
  else $error("L2 read and victim step on one bank");

  a_yield_forced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_yield |-> step_made && (read_bank == head_bank))
  else $error("L2 read yields without a forced step on its bank");

  a_refused_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (refused_q <= RefusedW'(Cfg.l2_refused)) && ((refused_q == '0) || step_due || closed))
  else $error("L2 refused count out of range or without a due step");

  a_rmw_same_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rmw_write |-> (head_set == rmw_set_q))
  else $error("L2 victim write lands on another set than it read");

  // Activity count
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Cfg.l2_window))
  else $error("L2 activity count above its window");

  a_count_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i || closed |=> (count_q == '0))
  else $error("L2 activity count survives a hold or a closed cycle");

  a_count_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !hold_i && !closed && (trig_i || load_i) |=> (count_q == count_t'(Cfg.l2_window)))
  else $error("L2 activity count not loaded by a trigger or a slot load");

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !hold_i && !closed && !trig_i && !load_i |=>
      (count_q == $past(count_q) - count_t'($past(s0_fire_i) && ($past(count_q) != '0))))
  else $error("L2 activity count does not count fired blocks down");

  // Victim order and bound
  // A reference queue with its own pointers holds every accepted victim with its age and the
  // cycle limit of its write. The clock runs while the queue holds a victim, so ages count cycles.
  localparam int unsigned VicStep = 7;

  queued_t     ref_vic_q   [VicDepth];
  int unsigned ref_age_q   [VicDepth];
  int unsigned ref_limit_q [VicDepth];
  vic_idx_t    ref_head_q;
  int unsigned ref_count_q;
  logic        [NumVictims-1:0] ref_drop;
  logic        ref_late;

  always_comb begin
    int unsigned taken;
    taken = 0;
    ref_drop = '0;
    for (int w = 0; w < NumVictims; w++) begin
      if (victim_i.valid[w] && !closed) begin
        if (ref_count_q + taken < VicDepth) begin
          taken++;
        end else begin
          ref_drop[w] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q  <= '0;
      ref_count_q <= 0;
    end else if (closed) begin
      ref_head_q  <= '0;
      ref_count_q <= 0;
    end else begin
      int unsigned ahead;
      ahead = ref_count_q;
      for (int i = 0; i < VicDepth; i++) begin
        ref_age_q[i] <= ref_age_q[i] + 1;
      end
      for (int w = 0; w < NumVictims; w++) begin
        if (victim_i.valid[w] && !ref_drop[w]) begin
          vic_idx_t slot;
          slot = ref_head_q + VicIdxW'(ahead);
          ref_vic_q[slot].set <= victim_i.set;
          ref_vic_q[slot].entry <= victim_i.entry[w];
          ref_age_q[slot] <= 1;
          ref_limit_q[slot] <= VicStep * (ahead - ref_count_q) +
              ((ref_count_q == 0) ? VicStep : VicStep * ref_count_q + VicStep - 1);
          ahead++;
        end
      end
      ref_head_q  <= ref_head_q + VicIdxW'(wr_o.valid);
      ref_count_q <= ahead - int'(wr_o.valid);
    end
  end

  always_comb begin
    ref_late = 1'b0;
    for (int i = 0; i < VicDepth; i++) begin
      vic_idx_t slot;
      slot = ref_head_q + VicIdxW'(i);
      if (!closed && (i < ref_count_q) && (ref_age_q[slot] >= ref_limit_q[slot]) &&
          !(i == 0 && wr_o.valid)) begin
        ref_late = 1'b1;
      end
    end
  end

  a_vic_count_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(vic_count_q) == ref_count_q)
  else $error("L2 victim queue holds %0d victims, the reference %0d", vic_count_q, ref_count_q);

  a_vic_drop_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vic_drop_o == ref_drop)
  else $error("L2 victim dropped below a full queue, or accepted at a full one");

  a_vic_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_o.valid |-> (ref_count_q != 0) &&
      (wr_o.set == l2_set(ref_vic_q[ref_head_q].set, ref_vic_q[ref_head_q].entry.tag)) &&
      (wr_o.entry == ref_vic_q[ref_head_q].entry))
  else $error("L2 victim write is not the oldest accepted victim");

  a_vic_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ref_late)
  else $error("L2 victim not written within its bound");
`endif

endmodule
