// Prefetch buffer of the main BTB, looked up in S0 with its slots registered for S1.
module bkw_pf_buf
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           lookup_i,     // S0 makes its early read
    input  window_t                        window_i,
    input  off_t                           start_off_i,
    input  priv_t                          priv_i,
    input  asid_hash_t                     asid_hash_i,
    input  epoch_t                         epoch_i,
    input  bkw_pf_rec_t [Cfg.l2_banks-1:0] rec_i,
    input  logic                           clear_i,
    output logic                           hit_o,        // registered with the lookup
    output bkw_slot_t   [             1:0] slot_o,
    output logic                           cut_o,
    output logic                           busy_o
);

  localparam int unsigned NumRecords = Cfg.pf_records;
  localparam int unsigned NumLanes = Cfg.l2_banks;
  localparam int unsigned NumBranches = Cfg.l2_ways;
  localparam int unsigned IdxW = $clog2(NumRecords);
  localparam int unsigned RankW = $clog2(NumBranches);

  typedef logic [IdxW-1:0] idx_t;

  typedef struct packed {
    window_t                          window;
    priv_t                            priv;
    asid_hash_t                       asid_hash;
    epoch_t                           epoch;
    bkw_pf_branch_t [NumBranches-1:0] branch;
  } record_t;

  // RECORDS
  logic    [NumRecords-1:0]               valid_q;
  record_t [NumRecords-1:0]               rec_q;
  idx_t                                   ptr_q;  // next FIFO position

  // INSTALL
  // The lanes of one cycle read consecutive windows, so they never match each other.
  idx_t    [  NumLanes-1:0]               lane_idx;
  idx_t                                   ptr_next;
  logic    [NumRecords-1:0]               stale;
  logic    [NumRecords-1:0]               fill;
  logic    [NumRecords-1:0][NumLanes-1:0] fill_lane;
  logic                                   install;

  always_comb begin
    ptr_next = ptr_q;
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_idx[lane] = ptr_next;
      if (rec_i[lane].valid) ptr_next = ptr_next + 1'b1;
    end
  end

  always_comb begin
    install = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      install = install || rec_i[lane].valid;
    end
    for (int r = 0; r < NumRecords; r++) begin
      stale[r] = 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        fill_lane[r][lane] = rec_i[lane].valid && (lane_idx[lane] == idx_t'(r));
        if (rec_i[lane].valid && valid_q[r] && (rec_q[r].window == rec_i[lane].window) &&
            (rec_q[r].priv == rec_i[lane].priv) &&
            (rec_q[r].asid_hash == rec_i[lane].asid_hash)) begin
          stale[r] = 1'b1;
        end
      end
      fill[r] = fill_lane[r] != '0;
    end
  end

  // A clear in the cycle of an install wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ptr_q   <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      ptr_q   <= '0;
    end else if (install) begin
      valid_q <= (valid_q & ~stale) | fill;
      ptr_q   <= ptr_next;
    end
  end

  for (genvar r = 0; r < NumRecords; r++) begin : gen_record
    record_t fill_data;

    always_comb begin
      fill_data = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (fill_lane[r][lane]) begin
          fill_data = '{
              window: rec_i[lane].window,
              priv: rec_i[lane].priv,
              asid_hash: rec_i[lane].asid_hash,
              epoch: rec_i[lane].epoch,
              branch: rec_i[lane].branch
          };
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (fill[r]) rec_q[r] <= fill_data;
    end
  end

  assign busy_o = install || (clear_i && ((valid_q != '0) || (ptr_q != '0)));

  // LOOKUP
  logic [NumRecords-1:0] hit;
  bkw_pf_branch_t [NumBranches-1:0] branch;

  always_comb begin
    branch = '0;
    for (int r = 0; r < NumRecords; r++) begin
      hit[r] = valid_q[r] && (rec_q[r].window == window_i) && (rec_q[r].priv == priv_i) &&
               (rec_q[r].asid_hash == asid_hash_i) && (rec_q[r].epoch == epoch_i);
      branch = branch | ({$bits(branch) {hit[r]}} & rec_q[r].branch);
    end
  end

  // SLOT FORMATION
  logic [NumBranches-1:0] candidate;
  logic [NumBranches-1:0] kept;
  logic [NumBranches-1:0][RankW-1:0] rank;
  logic [NumBranches-1:0] slot0_sel;
  logic [NumBranches-1:0] slot1_sel;
  logic cut;

  always_comb begin
    for (int b = 0; b < NumBranches; b++) begin
      candidate[b] = branch[b].valid && (branch[b].off >= start_off_i);
    end
  end

  // Duplicate offsets go to the higher way
  always_comb begin
    for (int b = 0; b < NumBranches; b++) begin
      kept[b] = candidate[b];
      for (int c = b + 1; c < NumBranches; c++) begin
        if (candidate[c] && (branch[c].off == branch[b].off)) kept[b] = 1'b0;
      end
    end
  end

  always_comb begin
    cut = 1'b0;
    for (int b = 0; b < NumBranches; b++) begin
      rank[b] = '0;
      for (int c = 0; c < NumBranches; c++) begin
        if (c != b && kept[c] && (branch[c].off < branch[b].off)) begin
          rank[b] = rank[b] + 1'b1;
        end
      end
      slot0_sel[b] = kept[b] && (rank[b] == RankW'(0));
      slot1_sel[b] = kept[b] && (rank[b] == RankW'(1));
      if (kept[b] && (rank[b] == RankW'(2))) cut = 1'b1;
    end
  end

  // TARGET REBUILD
  vaddr_t [NumBranches-1:0] target;

  for (genvar b = 0; b < NumBranches; b++) begin : gen_rebuild
    assign target[b] = rebuild_target(window_i, branch[b].off, branch[b].target, 1'b1);
  end

  bkw_slot_t [1:0] slot;

  always_comb begin
    slot = '0;
    for (int b = 0; b < NumBranches; b++) begin
      if (slot0_sel[b]) begin
        slot[0].valid   = 1'b1;
        slot[0].off     = branch[b].off;
        slot[0].br_type = branch[b].br_type;
        slot[0].rvc     = branch[b].rvc;
        slot[0].target  = target[b];
      end
      if (slot1_sel[b]) begin
        slot[1].valid   = 1'b1;
        slot[1].off     = branch[b].off;
        slot[1].br_type = branch[b].br_type;
        slot[1].rvc     = branch[b].rvc;
        slot[1].target  = target[b];
      end
    end
  end

  // S1 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o  <= 1'b0;
      slot_o <= '0;
      cut_o  <= 1'b0;
    end else if (lookup_i) begin
      hit_o  <= hit != '0;
      slot_o <= slot;
      cut_o  <= cut;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.btb_short_bits == BtbShortW && Cfg.btb_long_bits == BtbLongW)
    else $fatal(1, "prefetch buffer target widths must match the package's");
    assert (NumRecords == (1 << IdxW))
    else $fatal(1, "prefetch buffer depth must be a power of two");
  end

  logic twin_records;

  always_comb begin
    twin_records = 1'b0;
    for (int r = 0; r < NumRecords; r++) begin
      for (int s = r + 1; s < NumRecords; s++) begin
        if (valid_q[r] && valid_q[s] && (rec_q[r].window == rec_q[s].window) &&
            (rec_q[r].priv == rec_q[s].priv) && (rec_q[r].asid_hash == rec_q[s].asid_hash)) begin
          twin_records = 1'b1;
        end
      end
    end
  end

  a_one_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_i |-> $onehot0(hit))
  else $error("prefetch buffer lookup hits more than one record");

  a_clear_keeps_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |=> (valid_q == '0) && (ptr_q == '0))
  else $error("prefetch buffer kept a record over a clear");

  a_no_twins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !twin_records)
  else $error("two valid prefetch records share window and context");

  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot[1].valid |-> slot[0].valid && (slot[0].off < slot[1].off))
  else $error("prefetch slots out of order");

  a_cut_needs_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut |-> slot[1].valid)
  else $error("prefetch cut without two slots");

  // Epoch rule
  // Each record is tagged with the number of maintenance acceptances seen at its install, so a
  // hit on a record from before the latest acceptance is caught even when the 2-bit epoch has
  // wrapped. An epoch step counts as an acceptance when it follows a cleared cycle, as it does
  // after every transfer cycle. Testbenches that move the epoch on their own are not checked.
  int unsigned generation;
  int unsigned generation_q;
  epoch_t      epoch_seen_q;
  logic        clear_seen_q;
  int unsigned rec_generation_q[NumRecords];

  assign generation = generation_q + int'(clear_seen_q && (epoch_i != epoch_seen_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q <= 0;
      epoch_seen_q <= '0;
      clear_seen_q <= 1'b0;
    end else begin
      generation_q <= generation;
      epoch_seen_q <= epoch_i;
      clear_seen_q <= clear_i;
    end
  end

  for (genvar r = 0; r < NumRecords; r++) begin : gen_hit_assert
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_generation_q[r] <= 0;
      end else if (fill[r]) begin
        rec_generation_q[r] <= generation;
      end
    end

    a_hit_current :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_i && hit[r] |-> (rec_generation_q[r] == generation))
    else $error("prefetch buffer hit on a record from before the latest epoch step");
  end
`endif

endmodule
