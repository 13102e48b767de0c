// L2 BTB with victim queue, prefetch trigger and region reads for the prefetch buffer.
module bkw_l2btb
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type trig_t = bkw_l2_trig_t,
    parameter type victim_t = bkw_l2_victim_t,
    parameter type rec_t = bkw_pf_rec_t
) (
    input logic clk_i,
    input logic rst_ni,
    input trig_t trig_i,  // registered in the FTQ in the redirect cycle
    input victim_t victim_i,  // victim offered by the update engine
    input epoch_t epoch_i,  // current maintenance epoch
    input logic hold_i,  // maintenance transfer cycle up to done
    input bkw_sweep_t sweep_i,  // active/off/asid_only/asid_hash/row, group GRP_L2
    input logic pwr_off_i,  // to every L2 macro
    output rec_t [Cfg.l2_banks-1:0] rec_o,  // records installed at the end of this cycle
    output bkw_l2_wr_t wr_o,  // victim write landing at the end of this cycle
    output bkw_l2_rd_t rd_o,  // region group read this cycle
    output logic [1:0] filtered_o,  // regions skipped by the filter this cycle
    output logic vic_drop_o,  // victim dropped at the full queue
    output logic busy_o  // any read, write, sweep or pending work (clock enable)
);

  localparam int unsigned NumBanks = Cfg.l2_banks;
  localparam int unsigned NumWays = Cfg.l2_ways;
  localparam int unsigned NumLanes = NumBanks;  // one window of a group per bank
  localparam int unsigned SetW = $clog2(Cfg.l2_sets);
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned WayW = $clog2(NumWays);
  localparam int unsigned BankRows = Cfg.l2_sets / NumBanks;
  localparam int unsigned RowW = $clog2(BankRows);
  localparam int unsigned EntryW = $bits(bkw_l2_entry_t);
  localparam int unsigned VicDepth = Cfg.l2_victim_entries;
  localparam int unsigned VicIdxW = $clog2(VicDepth);
  localparam int unsigned VicCountW = VicIdxW + 1;
  localparam int unsigned TargetGroups = Cfg.pf_target_windows / NumLanes;
  localparam int unsigned ReturnGroups = Cfg.pf_return_windows / NumLanes;
  localparam int unsigned ChainGroups = Cfg.pf_chain_windows / NumLanes;
  localparam int unsigned NumCand = NumLanes * NumWays;

  typedef logic [SetW-1:0] set_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [VicIdxW-1:0] vic_idx_t;
  typedef logic [VicCountW-1:0] vic_count_t;

  function automatic set_t window_set(window_t window);
    return set_t'(btb_set(window_pc(window)));
  endfunction

  // GROUP STATE
  logic l2_closed;
  logic buf_clear;
  logic sweep_on;
  logic sweep_all;
  logic sweep_asid;
  logic sweep_second_q;
  row_t sweep_row;

  assign l2_closed  = group_closed(sweep_i, GRP_L2);
  assign buf_clear  = hold_i || sweep_i.active[GRP_BTB] || l2_closed;
  assign sweep_on   = sweep_i.active[GRP_L2];
  assign sweep_all  = sweep_on && !sweep_i.asid_only && (sweep_i.row < SweepRowW'(BankRows));
  assign sweep_asid = sweep_on && sweep_i.asid_only && (sweep_i.row < SweepRowW'(BankRows));
  assign sweep_row  = sweep_i.row[RowW-1:0];

  // TRIGGER INTAKE
  // The region source is chosen before the clear, which only gates the opening, because hold and
  // sweep arrive late.
  logic                  trig_match;
  logic                  trig_take;
  logic                  chain_open;
  logic       [1:0]      chain_valid;
  window_t    [1:0]      chain_first;
  logic       [1:0]      chain_valid_q;
  window_t    [1:0]      chain_first_q;
  bkw_l2_rd_t            chain_context_q;
  logic       [1:0]      region_valid;
  window_t    [1:0]      region_first;
  logic       [1:0][1:0] region_groups;
  bkw_l2_rd_t            region_context;
  bkw_l2_rd_t            cmp_q;

  assign trig_match = trig_i.valid && (trig_i.epoch == epoch_i);
  assign trig_take  = trig_match && !buf_clear;

  always_comb begin
    region_context = '0;
    if (trig_match) begin
      region_valid = {trig_i.call, 1'b1};
      region_first = {trig_i.ret_addr[VaW-1:WinLsb], trig_i.target[VaW-1:WinLsb]};
      region_groups = {2'(ReturnGroups), 2'(TargetGroups)};
      region_context.priv = trig_i.priv;
      region_context.asid_hash = trig_i.asid_hash;
      region_context.epoch = trig_i.epoch;
    end else begin
      region_valid   = chain_valid_q;
      region_first   = chain_first_q;
      region_groups  = {2'(ChainGroups), 2'(ChainGroups)};
      region_context = chain_context_q;
    end
  end

  // CHAIN REGISTER
  // Chained regions open in the cycle after their compare, because the filter lookup does not fit
  // behind the target rebuild. A trigger taken or a clear in either cycle drops them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_valid_q   <= '0;
      chain_first_q   <= '0;
      chain_context_q <= '0;
    end else begin
      chain_valid_q <= (chain_open && !trig_take && !buf_clear) ? chain_valid : '0;
      if (chain_open) begin
        chain_first_q             <= chain_first;
        chain_context_q           <= '0;
        chain_context_q.priv      <= cmp_q.priv;
        chain_context_q.asid_hash <= cmp_q.asid_hash;
        chain_context_q.epoch     <= cmp_q.epoch;
        chain_context_q.chained   <= 1'b1;
      end
    end
  end

  // PENDING GROUPS
  bkw_l2_rd_t head;
  logic       group_read;
  logic       region_busy;

  bkw_l2btb_region #(
      .Cfg    (Cfg),
      .group_t(bkw_l2_rd_t)
  ) u_region (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (buf_clear),
      .cancel_i       (trig_take),
      .region_valid_i (region_valid),
      .region_first_i (region_first),
      .region_groups_i(region_groups),
      .context_i      (region_context),
      .pop_i          (group_read),
      .head_o         (head),
      .filtered_o     (filtered_o),
      .busy_o         (region_busy)
  );

  // VICTIM WAIT
  // A region read waits after two refused victim steps in a row, so that a queued victim is
  // written within a bound. The count is a register to keep the wait off the read path.
  localparam int unsigned RefusedW = 2;
  localparam int unsigned RefusedLimit = 2;

  logic [RefusedW-1:0] rmw_refused_q;
  logic                region_wait;

  assign region_wait = (rmw_refused_q == RefusedW'(RefusedLimit));

  // GROUP READ
  window_t [NumLanes-1:0] lane_window;
  set_t    [NumLanes-1:0] lane_set;
  bank_t   [NumLanes-1:0] lane_bank;
  logic    [NumLanes-1:0] lane_free;
  logic    [NumLanes-1:0] lane_read;
  logic    [NumBanks-1:0] bank_claim;
  logic    [NumBanks-1:0] bank_region;
  row_t    [NumBanks-1:0] bank_region_row;

  assign group_read = head.valid && !buf_clear && !region_wait;

  for (genvar k = 0; k < NumLanes; k++) begin : gen_lane
    assign lane_window[k] = head.first + WindowW'(k);
    assign lane_set[k] = window_set(lane_window[k]);
    assign lane_bank[k] = lane_set[k][BankW-1:0];
  end

  // A lane whose bank an earlier lane takes is skipped
  always_comb begin
    for (int k = 0; k < NumLanes; k++) begin
      lane_free[k] = 1'b1;
      for (int j = 0; j < k; j++) begin
        if (lane_bank[j] == lane_bank[k]) begin
          lane_free[k] = 1'b0;
        end
      end
    end
  end

  assign lane_read = group_read ? lane_free : '0;

  always_comb begin
    bank_claim = '0;
    bank_region_row = '0;
    for (int k = 0; k < NumLanes; k++) begin
      if (head.valid && !region_wait && lane_free[k]) begin
        bank_claim[lane_bank[k]] = 1'b1;
        bank_region_row[lane_bank[k]] = lane_set[k][SetW-1:BankW];
      end
    end
  end

  assign bank_region = buf_clear ? '0 : bank_claim;

  always_comb begin
    rd_o = head;
    rd_o.valid = group_read;
    rd_o.win_valid = lane_read;
  end

  // VICTIM QUEUE
  victim_t    [VicDepth-1:0] vic_q;
  vic_idx_t                  vic_head_q;
  vic_count_t                vic_count_q;
  logic                      vic_in;
  logic                      vic_push;
  logic                      vic_pop;
  victim_t                   vic_head;
  bank_t                     vic_bank;
  row_t                      vic_row;
  logic                      vic_bank_free;

  assign vic_in = victim_i.valid && !l2_closed;
  assign vic_drop_o = vic_in && (vic_count_q == vic_count_t'(VicDepth));
  assign vic_push = vic_in && !vic_drop_o;
  assign vic_head = vic_q[vic_head_q];
  assign vic_bank = vic_head.set[BankW-1:0];
  assign vic_row = vic_head.set[SetW-1:BankW];
  assign vic_bank_free = !l2_closed && (buf_clear || !bank_claim[vic_bank]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vic_head_q  <= '0;
      vic_count_q <= '0;
    end else if (l2_closed) begin
      vic_head_q  <= '0;
      vic_count_q <= '0;
    end else begin
      vic_head_q  <= vic_head_q + VicIdxW'(vic_pop);
      vic_count_q <= vic_count_q + vic_count_t'(vic_push) - vic_count_t'(vic_pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vic_q <= '0;
    end else if (vic_push) begin
      vic_q[vic_head_q+VicIdxW'(vic_count_q)] <= victim_i;
    end
  end

  // READ-MODIFY-WRITE
  // The head victim stays queued until its write lands, so the queue depth counts it.
  typedef enum logic [1:0] {
    RMW_IDLE,
    RMW_COMPARE,
    RMW_WRITE
  } rmw_state_e;

  rmw_state_e                                rmw_state_q;
  logic                                      rmw_step;  // read or write due
  logic                                      rmw_refused;
  logic                                      rmw_read;
  logic                                      rmw_write;
  way_t                                      rmw_way_q;
  way_t                                      rmw_way;
  bkw_l2_entry_t [NumBanks-1:0][NumWays-1:0] bank_entry;

  assign rmw_step = ((rmw_state_q == RMW_IDLE) && (vic_count_q != '0)) ||
      (rmw_state_q == RMW_WRITE);
  assign rmw_refused = rmw_step && !l2_closed && !vic_bank_free;

  assign rmw_read = (rmw_state_q == RMW_IDLE) && (vic_count_q != '0) && vic_bank_free;
  assign rmw_write = (rmw_state_q == RMW_WRITE) && vic_bank_free;
  assign vic_pop = rmw_write;

  // Refused steps in a row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_refused_q <= '0;
    end else if (l2_closed || !rmw_refused) begin
      rmw_refused_q <= '0;
    end else if (!region_wait) begin
      rmw_refused_q <= rmw_refused_q + 1'b1;
    end
  end

  // Way choice: same branch, else lowest invalid, else by offset
  always_comb begin
    bkw_l2_entry_t [NumWays-1:0] set_entry;

    set_entry = bank_entry[vic_bank];
    rmw_way   = l2_victim_way(vic_head.entry.off);
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (set_entry[w].br_type == BR_NONE) begin
        rmw_way = way_t'(w);
      end
    end
    for (int w = NumWays - 1; w >= 0; w--) begin
      if ((set_entry[w].br_type != BR_NONE) && (set_entry[w].tag == vic_head.entry.tag) &&
          (set_entry[w].priv == vic_head.entry.priv) &&
          (set_entry[w].asid_hash == vic_head.entry.asid_hash) &&
          (set_entry[w].off == vic_head.entry.off)) begin
        rmw_way = way_t'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_state_q <= RMW_IDLE;
      rmw_way_q   <= '0;
    end else if (l2_closed) begin
      rmw_state_q <= RMW_IDLE;
    end else begin
      unique case (rmw_state_q)
        RMW_IDLE:  if (rmw_read) rmw_state_q <= RMW_COMPARE;
        RMW_COMPARE: begin
          rmw_state_q <= RMW_WRITE;
          rmw_way_q   <= rmw_way;
        end
        RMW_WRITE: if (rmw_write) rmw_state_q <= RMW_IDLE;
        default:   rmw_state_q <= RMW_IDLE;
      endcase
    end
  end

  always_comb begin
    wr_o = '0;
    wr_o.valid = rmw_write;
    wr_o.set = vic_head.set;
    wr_o.way = rmw_way_q;
    wr_o.entry = vic_head.entry;
  end

  // BANKS
  logic [NumBanks-1:0] ram_ce;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_second_q <= 1'b0;
    end else begin
      sweep_second_q <= sweep_on && sweep_i.asid_only && !sweep_second_q;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic                           vic_read;
    logic                           vic_write;
    logic                           ram_write;
    row_t                           ram_addr;
    logic [NumWays-1:0]             lane_en;
    logic [NumWays-1:0]             asid_match;
    logic [NumWays-1:0][EntryW-1:0] wdata;
    logic [NumWays-1:0][EntryW-1:0] rdata;
    logic [NumWays-1:0][EntryW-1:0] unused_side_rdata;

    assign vic_read  = rmw_read && (vic_bank == bank_t'(b));
    assign vic_write = rmw_write && (vic_bank == bank_t'(b));

    // ASID sweep match on the row read in the cycle before
    for (genvar w = 0; w < NumWays; w++) begin : gen_match
      assign asid_match[w] = (bank_entry[b][w].br_type != BR_NONE) &&
          (bank_entry[b][w].asid_hash == sweep_i.asid_hash);
      assign bank_entry[b][w] = rdata[w];
    end

    assign ram_write = sweep_all || (sweep_asid && sweep_second_q && (asid_match != '0)) ||
        vic_write;
    assign ram_ce[b] = ram_write || (sweep_asid && !sweep_second_q) || bank_region[b] || vic_read;
    assign ram_addr = sweep_on ? sweep_row : (bank_region[b] ? bank_region_row[b] : vic_row);
    assign wdata = sweep_on ? '0 : {NumWays{vic_head.entry}};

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
        .side_i      (1'b0),
        .addr_i      (ram_addr),
        .lane_en_i   (lane_en),
        .wdata_i     (wdata),
        .rdata_o     (rdata),
        .side_rdata_o(unused_side_rdata),
        .pwr_off_i   (pwr_off_i)
    );
  end

  // COMPARE REGISTER
  logic                              cmp_valid_q;
  logic                              cmp_no_chain_q;  // a newer trigger was taken at the read
  bank_t [NumLanes-1:0]              cmp_bank_q;
  logic  [NumLanes-1:0][BtbTagW-1:0] cmp_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q    <= 1'b0;
      cmp_no_chain_q <= 1'b0;
      cmp_q          <= '0;
      cmp_bank_q     <= '0;
      cmp_tag_q      <= '0;
    end else begin
      cmp_valid_q <= group_read;
      if (group_read) begin
        cmp_q          <= rd_o;
        cmp_no_chain_q <= trig_take;
        cmp_bank_q     <= lane_bank;
        for (int k = 0; k < NumLanes; k++) begin
          cmp_tag_q[k] <= btb_tag(window_pc(lane_window[k]));
        end
      end
    end
  end

  // RECORD COMPARE
  logic                                      install_ok;
  window_t       [NumLanes-1:0]              cmp_window;
  bkw_l2_entry_t [NumLanes-1:0][NumWays-1:0] cmp_entry;
  logic          [NumLanes-1:0][NumWays-1:0] way_hit;
  vaddr_t        [NumLanes-1:0][NumWays-1:0] way_target;

  assign install_ok = cmp_valid_q && (cmp_q.epoch == epoch_i) && !hold_i && !l2_closed;

  for (genvar k = 0; k < NumLanes; k++) begin : gen_record
    assign cmp_window[k] = cmp_q.first + WindowW'(k);
    assign cmp_entry[k]  = bank_entry[cmp_bank_q[k]];

    for (genvar w = 0; w < NumWays; w++) begin : gen_way
      assign way_hit[k][w] = cmp_q.win_valid[k] && (cmp_entry[k][w].br_type != BR_NONE) &&
          (cmp_entry[k][w].tag == cmp_tag_q[k]) && (cmp_entry[k][w].priv == cmp_q.priv) &&
          (cmp_entry[k][w].asid_hash == cmp_q.asid_hash);
    end

    always_comb begin
      rec_o[k] = '0;
      rec_o[k].valid = install_ok && (way_hit[k] != '0);
      rec_o[k].window = cmp_window[k];
      rec_o[k].priv = cmp_q.priv;
      rec_o[k].asid_hash = cmp_q.asid_hash;
      rec_o[k].epoch = cmp_q.epoch;
      for (int w = 0; w < NumWays; w++) begin
        if (way_hit[k][w]) begin
          rec_o[k].branch[w].valid = 1'b1;
          rec_o[k].branch[w].off = cmp_entry[k][w].off;
          rec_o[k].branch[w].br_type = cmp_entry[k][w].br_type;
          rec_o[k].branch[w].rvc = cmp_entry[k][w].rvc;
          rec_o[k].branch[w].target = way_target[k][w][BtbLongW:HalfW];
        end
      end
    end
  end

  // TARGET REBUILD
  for (genvar k = 0; k < NumLanes; k++) begin : gen_rebuild_lane
    for (genvar w = 0; w < NumWays; w++) begin : gen_rebuild_way
      assign way_target[k][w] = rebuild_target(
          cmp_window[k], cmp_entry[k][w].off, cmp_entry[k][w].target, cmp_entry[k][w].long_form
      );
    end
  end

  // CHAINED REGIONS
  // First two jumps or calls in window order, then way order
  logic [NumCand-1:0] chain_cand;
  logic [NumCand-1:0] chain_pick0;
  logic [NumCand-1:0] chain_pick1;

  assign chain_open = install_ok && !cmp_q.chained && !cmp_no_chain_q;

  for (genvar k = 0; k < NumLanes; k++) begin : gen_cand_lane
    for (genvar w = 0; w < NumWays; w++) begin : gen_cand_way
      assign chain_cand[k*NumWays+w] = way_hit[k][w] &&
          ((cmp_entry[k][w].br_type == BR_JUMP) || (cmp_entry[k][w].br_type == BR_CALL));
    end
  end

  always_comb begin
    logic [1:0] seen;
    seen = '0;
    chain_pick0 = '0;
    chain_pick1 = '0;
    for (int i = 0; i < NumCand; i++) begin
      if (chain_cand[i] && (seen == 2'd1)) begin
        chain_pick1[i] = 1'b1;
      end
      if (chain_cand[i] && (seen == 2'd0)) begin
        chain_pick0[i] = 1'b1;
      end
      if (chain_cand[i] && (seen != 2'd2)) begin
        seen = seen + 1'b1;
      end
    end
  end

  assign chain_valid = {chain_pick1 != '0, chain_pick0 != '0};

  // The chained region starts at the target's window
  // verilator lint_off UNUSEDSIGNAL
  vaddr_t [1:0] chain_target;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    chain_target = '0;
    for (int i = 0; i < NumCand; i++) begin
      if (chain_pick0[i]) begin
        chain_target[0] = way_target[i/NumWays][i%NumWays];
      end
      if (chain_pick1[i]) begin
        chain_target[1] = way_target[i/NumWays][i%NumWays];
      end
    end
  end

  assign chain_first[0] = chain_target[0][VaW-1:WinLsb];
  assign chain_first[1] = chain_target[1][VaW-1:WinLsb];

  // A parked L2 ignores triggers and victims, so they must not open its clock
  assign busy_o = ((trig_i.valid || victim_i.valid) && !l2_closed) || (vic_count_q != '0) ||
      (rmw_state_q != RMW_IDLE) || region_busy || cmp_valid_q || (chain_valid_q != '0) ||
      sweep_on || sweep_second_q;

  // The sweep row is wider than the L2 bank, and valid bits travel with their queues
  logic unused_fields;

  assign unused_fields = ^{sweep_i.drop, sweep_i.row[SweepRowW-1:RowW], cmp_q.valid, vic_head.valid};

  // ASSERTIONS
`ifndef SYNTHESIS
  set_t rmw_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_set_q <= '0;
    end else if (rmw_read) begin
      rmw_set_q <= vic_head.set;
    end
  end

  initial begin
    assert (Cfg.btb_short_bits == BtbShortW && Cfg.btb_long_bits == BtbLongW)
    else $fatal(1, "L2 target widths must match the package's");
    assert (NumWays == 4 && BankRows <= (1 << SweepRowW) && Cfg.pf_chains == 2)
    else $fatal(1, "L2 expects four ways, rows within the sweep range and two chains");
    assert (VicDepth == (1 << VicIdxW))
    else $fatal(1, "L2 victim queue depth must be a power of two");
  end

  a_vic_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vic_count_q <= vic_count_t'(VicDepth))
  else $error("L2 victim queue overflows");

  a_vic_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vic_pop |-> (vic_count_q != '0))
  else $error("L2 victim queue underflows");

  a_no_enable_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pwr_off_i |-> (ram_ce == '0))
  else $error("L2 macro enabled while powered off");

  a_rmw_same_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rmw_write |-> (vic_head.set == rmw_set_q))
  else $error("L2 victim write lands on another set than it read");

  a_vic_after_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rmw_read || rmw_write) |-> !bank_region[vic_bank])
  else $error("L2 victim access takes a bank of a region read");

  for (genvar k = 0; k < NumLanes; k++) begin : gen_rec_assert
    a_rec_epoch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_o[k].valid |-> (rec_o[k].epoch == epoch_i))
    else $error("L2 record installed with a stale epoch");

    for (genvar j = 0; j < k; j++) begin : gen_pair
      a_rec_windows_differ :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        rec_o[j].valid && rec_o[k].valid |-> (rec_o[j].window != rec_o[k].window))
      else $error("L2 records of one cycle share a window");
    end
  end

  for (genvar k = 0; k < NumLanes; k++) begin : gen_target_assert
    for (genvar w = 0; w < NumWays; w++) begin : gen_way
      a_target_rebuild :
      assert property (@(posedge clk_i) disable iff (!rst_ni) way_hit[k][w] |->
        (way_target[k][w] == field_target(
          {cmp_window[k], cmp_entry[k][w].off, 1'b0},
          cmp_entry[k][w].target,
          cmp_entry[k][w].long_form
      )))
      else $error("L2 target rebuild differs from field_target");
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_assert
    logic [NumLanes-1:0] users;

    for (genvar k = 0; k < NumLanes; k++) begin : gen_user
      assign users[k] = rd_o.win_valid[k] && (lane_bank[k] == bank_t'(b));
    end

    a_rd_bank_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(users))
    else $error("L2 region read puts two lanes on one bank");
  end

  // Clears
  a_clear_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_clear |=> !head.valid && (chain_valid_q == '0) && !cmp_valid_q)
  else $error("L2 region work survives a clear");

  // Epoch rule
  // A generation counts the epoch steps that follow a held cycle, which every acceptance makes,
  // so a record from before the latest acceptance is caught even after the 2-bit epoch wraps.
  int unsigned generation;
  int unsigned generation_q;
  epoch_t      epoch_seen_q;
  logic        hold_seen_q;
  int unsigned trig_generation_q;
  int unsigned cmp_generation_q;

  assign generation = generation_q + int'(hold_seen_q && (epoch_i != epoch_seen_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q <= 0;
      epoch_seen_q <= '0;
      hold_seen_q  <= 1'b0;
      trig_generation_q   <= 0;
      cmp_generation_q    <= 0;
    end else begin
      generation_q <= generation;
      epoch_seen_q <= epoch_i;
      hold_seen_q  <= hold_i;
      if (trig_take) begin
        trig_generation_q <= generation;
      end
      if (group_read) begin
        cmp_generation_q <= trig_generation_q;
      end
    end
  end

  a_rec_generation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    install_ok && (way_hit != '0) |-> (cmp_generation_q == generation))
  else $error("L2 record installed from a trigger taken before the latest epoch step");

  // Victim order and bound
  // A reference queue with its own pointers holds every accepted victim with its age and the
  // cycle limit of its write. The clock runs while the queue holds a victim, so ages count cycles.
  localparam int unsigned VicStep = 7;

  victim_t     ref_vic_q   [VicDepth];
  int unsigned ref_age_q   [VicDepth];
  int unsigned ref_limit_q [VicDepth];
  vic_idx_t    ref_head_q;
  int unsigned ref_count_q;
  vic_idx_t    ref_tail;
  logic        ref_late;

  assign ref_tail = ref_head_q + VicIdxW'(ref_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q  <= '0;
      ref_count_q <= 0;
    end else if (l2_closed) begin
      ref_head_q  <= '0;
      ref_count_q <= 0;
    end else begin
      for (int i = 0; i < VicDepth; i++) begin
        ref_age_q[i] <= ref_age_q[i] + 1;
      end
      if (vic_in && (ref_count_q < VicDepth)) begin
        ref_vic_q[ref_tail] <= victim_i;
        ref_age_q[ref_tail] <= 1;
        ref_limit_q[ref_tail] <= (ref_count_q == 0) ? VicStep : VicStep * ref_count_q + VicStep - 1;
      end
      ref_head_q  <= ref_head_q + VicIdxW'(wr_o.valid);
      ref_count_q <= ref_count_q + int'(vic_in && (ref_count_q < VicDepth)) - int'(wr_o.valid);
    end
  end

  always_comb begin
    ref_late = 1'b0;
    for (int i = 0; i < VicDepth; i++) begin
      vic_idx_t slot;
      slot = ref_head_q + VicIdxW'(i);
      if ((i < ref_count_q) && (ref_age_q[slot] >= ref_limit_q[slot]) && !(i == 0 && wr_o.valid)) begin
        ref_late = 1'b1;
      end
    end
  end

  a_vic_count_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(vic_count_q) == ref_count_q)
  else $error("L2 victim queue holds %0d victims, the reference %0d", vic_count_q, ref_count_q);

  a_vic_drop_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vic_drop_o == (victim_i.valid && !l2_closed && (ref_count_q == VicDepth)))
  else $error("L2 victim dropped below a full queue, or accepted at a full one");

  a_vic_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_o.valid |-> (ref_count_q != 0) && (wr_o.set == L2SetW'(ref_vic_q[ref_head_q].set)) &&
      (wr_o.entry == ref_vic_q[ref_head_q].entry))
  else $error("L2 victim write is not the oldest accepted victim");

  a_vic_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ref_late)
  else $error("L2 victim not written within its bound");
`endif

endmodule
