// Recent-region filter and pending region groups of the L2 BTB.
module bkw_l2btb_region
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type group_t = bkw_l2_rd_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,          // buffer cleared, drop every region
    input  logic               cancel_i,         // trigger taken, drop pending groups
    input  logic    [1:0]      region_valid_i,
    input  window_t [1:0]      region_first_i,
    input  logic    [1:0][1:0] region_groups_i,
    input  group_t             context_i,        // context, epoch and chain flag of both regions
    input  logic               pop_i,            // head group read in this cycle
    output group_t             head_o,
    output logic    [1:0]      filtered_o,
    output logic               busy_o
);

  localparam int unsigned NumPending = Cfg.l2_pending_groups;
  localparam int unsigned NumFilter = Cfg.pf_filter_entries;
  localparam int unsigned GroupIdxW = $clog2(NumPending);
  localparam int unsigned FilterIdxW = $clog2(NumFilter);
  localparam int unsigned CountW = GroupIdxW + 1;
  localparam int unsigned GroupWindows = Cfg.l2_banks;

  typedef logic [GroupIdxW-1:0] group_idx_t;
  typedef logic [FilterIdxW-1:0] filter_idx_t;
  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    window_t    first;
    priv_t      priv;
    asid_hash_t asid_hash;
  } key_t;

  // FILTER LOOKUP
  logic        [NumFilter-1:0] filter_valid_q;
  key_t        [NumFilter-1:0] filter_key_q;
  filter_idx_t                 filter_ptr_q;
  key_t        [          1:0] region_key;
  logic                        hit_first;
  logic                        hit_second;  // after region 0 is written
  logic        [          1:0] region_open;
  logic        [          1:0] region_skip;

  for (genvar r = 0; r < 2; r++) begin : gen_key
    assign region_key[r] = '{
            first: region_first_i[r],
            priv: context_i.priv,
            asid_hash: context_i.asid_hash
        };
  end

  always_comb begin
    hit_first = 1'b0;
    for (int i = 0; i < NumFilter; i++) begin
      if (filter_valid_q[i] && (filter_key_q[i] == region_key[0])) begin
        hit_first = 1'b1;
      end
    end
  end

  // ROOM CHECK
  group_t     [NumPending-1:0] group_q;
  group_idx_t                  head_q;
  count_t                      count_q;
  count_t                      kept;
  count_t                      room;
  count_t     [           1:0] region_need;
  count_t                      used0;

  assign kept = cancel_i ? '0 : count_q - count_t'(pop_i);
  assign room = count_t'(NumPending) - kept;
  assign region_need[0] = count_t'(region_groups_i[0]);
  assign region_need[1] = count_t'(region_groups_i[1]);
  assign region_open[0] = !clear_i && region_valid_i[0] && !hit_first && (region_need[0] <= room);
  assign used0 = region_open[0] ? region_need[0] : '0;

  // Region 1 looks past the entry that region 0 replaces, and sees region 0 itself.
  always_comb begin
    hit_second = region_open[0] && (region_key[0] == region_key[1]);
    for (int i = 0; i < NumFilter; i++) begin
      if (filter_valid_q[i] && (filter_key_q[i] == region_key[1]) &&
          !(region_open[0] && (filter_ptr_q == FilterIdxW'(i)))) begin
        hit_second = 1'b1;
      end
    end
  end

  assign region_open[1] = !clear_i && region_valid_i[1] && !hit_second &&
      ((used0 + region_need[1]) <= room);

  assign region_skip[0] = !clear_i && region_valid_i[0] && hit_first;
  assign region_skip[1] = !clear_i && region_valid_i[1] && hit_second;
  assign filtered_o = 2'(region_skip[0]) + 2'(region_skip[1]);

  // FILTER UPDATE
  filter_idx_t filter_ptr_next;

  assign filter_ptr_next = filter_ptr_q + FilterIdxW'(region_open[0]) + FilterIdxW'(region_open[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_valid_q <= '0;
      filter_ptr_q   <= '0;
    end else if (clear_i) begin
      filter_valid_q <= '0;
      filter_ptr_q   <= '0;
    end else begin
      if (region_open[0]) begin
        filter_valid_q[filter_ptr_q] <= 1'b1;
      end
      if (region_open[1]) begin
        filter_valid_q[filter_ptr_q+FilterIdxW'(region_open[0])] <= 1'b1;
      end
      filter_ptr_q <= filter_ptr_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_key_q <= '0;
    end else if (!clear_i) begin
      if (region_open[0]) begin
        filter_key_q[filter_ptr_q] <= region_key[0];
      end
      if (region_open[1]) begin
        filter_key_q[filter_ptr_q+FilterIdxW'(region_open[0])] <= region_key[1];
      end
    end
  end

  // GROUP QUEUE
  // Region 0's groups go to the tail first, then region 1's. After a cancel the tail restarts at
  // the entry behind the group read in this cycle.
  group_idx_t head_next;
  group_idx_t tail;
  count_t     count_next;
  count_t     pushed;

  assign head_next = head_q + GroupIdxW'(pop_i);
  assign tail = cancel_i ? head_next : head_q + GroupIdxW'(count_q);
  assign pushed = used0 + (region_open[1] ? region_need[1] : '0);
  assign count_next = clear_i ? '0 : kept + pushed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= clear_i ? '0 : head_next;
      count_q <= count_next;
    end
  end

  // Second group of a region, ahead of the room check
  window_t [1:0] region_next;

  for (genvar r = 0; r < 2; r++) begin : gen_next
    assign region_next[r] = region_first_i[r] + WindowW'(GroupWindows);
  end

  for (genvar i = 0; i < NumPending; i++) begin : gen_group
    group_idx_t slot;
    logic       take0;
    logic       take1;
    logic       later;  // not the first group of its region
    window_t    first;

    assign slot  = GroupIdxW'(i) - tail;
    assign take0 = count_t'(slot) < used0;
    assign take1 = region_open[1] && !take0 && (count_t'(slot) < pushed);
    assign later = take0 ? (slot != '0) : (count_t'(slot) != used0);

    always_comb begin
      unique case ({
        take0, later
      })
        2'b10:   first = region_first_i[0];
        2'b11:   first = region_next[0];
        2'b01:   first = region_next[1];
        default: first = region_first_i[1];
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_q[i] <= '0;
      end else if (!clear_i && (take0 || take1)) begin
        group_q[i]           <= context_i;
        group_q[i].valid     <= 1'b1;
        group_q[i].win_valid <= '0;
        group_q[i].first     <= first;
      end
    end
  end

  always_comb begin
    head_o = group_q[head_q];
    head_o.valid = count_q != '0;
    head_o.win_valid = '0;
  end

  assign busy_o = (count_q != '0) || (filter_valid_q != '0);

  // Context fields other than the ones stored are not used
  logic unused_context;

  assign unused_context = ^{context_i.valid, context_i.win_valid};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NumPending == (1 << GroupIdxW) && NumFilter == (1 << FilterIdxW))
    else $fatal(1, "L2 group queue and filter depths must be powers of two");
    assert (Cfg.pf_target_windows <= 2 * GroupWindows && Cfg.pf_return_windows <= 2 * GroupWindows &&
            Cfg.pf_chain_windows <= 2 * GroupWindows)
    else $fatal(1, "L2 regions must have one or two groups");
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_next <= count_t'(NumPending))
  else $error("L2 pending group queue overflows");

  a_pop_needs_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> (count_q != '0))
  else $error("L2 group read from an empty queue");

  a_open_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) region_valid_i[1] |-> region_valid_i[0])
  else $error("L2 chained region 1 without region 0");
`endif

endmodule
