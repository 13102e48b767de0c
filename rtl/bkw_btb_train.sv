// BTB training rule: in-place update, fill and replacement for one committed entry.
module bkw_btb_train
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type wr_req_t = bkw_btb_wr_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    // Training reads the block, the BTB metadata and the outcomes of the entry.
    // verilator lint_off UNUSEDSIGNAL
    input  entry_t                         entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input  wr_req_t [Cfg.updq_entries-1:0] fwd_i,     // index 0 is the newest record
    input  logic                           accept_i,
    output wr_req_t                        wr_o
);

  localparam int unsigned NumWays = Cfg.btb_ways;
  localparam int unsigned NumFwd = Cfg.updq_entries;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned ShortW = Cfg.btb_short_bits;
  localparam int unsigned LongW = Cfg.btb_long_bits;
  localparam int unsigned ShortWays = NumWays / 2;
  localparam int unsigned ShortSign = ShortW + HalfW - 1;  // sign bit of a short displacement

  typedef logic [BtbWayW-1:0] way_t;
  typedef logic [BtbSetW-1:0] set_t;

  // Clear the target bits that a way does not keep
  function automatic bkw_btb_entry_t keep_bits(bkw_btb_entry_t entry, way_t way);
    bkw_btb_entry_t result;
    result = entry;
    if (32'(way) < ShortWays) begin
      result.target = LongW'(entry.target[ShortW-1:0]);
    end
    return result;
  endfunction

  // BLOCK CONTEXT
  // verilator lint_off UNUSEDSIGNAL
  bkw_block_t                 block;
  bkw_outcome_t               outcome;
  // verilator lint_on UNUSEDSIGNAL
  set_t                       set;
  logic                       bank;
  logic         [BtbTagW-1:0] tag;

  assign block = entry_i.block;
  assign outcome = entry_i.outcome;
  assign set = btb_set(block.start_pc);
  assign bank = set[0];
  assign tag = btb_tag(block.start_pc);

  // FINAL TAKEN BRANCH
  // The slot is found by the end offset rather than by taken_slot, because a truncation at
  // slot 0 moves the end of the block but may leave taken_slot as predicted.
  logic           extra_final;
  logic     [1:0] slot_final;
  logic           branch_valid;
  logic           branch_is_slot;
  way_t           branch_way;
  br_type_e       branch_type;
  logic           branch_rvc;
  vaddr_t         branch_target;
  vaddr_t         branch_pc;

  always_comb begin
    extra_final = outcome.extra.valid && outcome.extra.taken &&
                  (outcome.extra.off == block.end_off);
    for (int s = 0; s < 2; s++) begin
      slot_final[s] = block.slot[s].valid && (block.slot[s].off == block.end_off) &&
                      outcome.slot[s].valid && outcome.slot[s].taken;
    end

    branch_valid = !outcome.trap && block.taken && (extra_final || (slot_final != 2'b00));
    branch_is_slot = !extra_final;
    branch_way = '0;
    branch_type = outcome.extra.br_type;
    branch_rvc = outcome.extra.rvc;
    branch_target = outcome.extra.target;
    if (!extra_final) begin
      for (int s = 0; s < 2; s++) begin
        if (slot_final[s]) begin
          branch_way = block.slot[s].way;
          branch_type = block.slot[s].br_type;
          branch_rvc = block.slot[s].rvc;
          branch_target = outcome.slot[s].target;
        end
      end
    end
  end

  assign branch_pc = slot_pc(block.start_pc, block.end_off);

  // DISPLACEMENT FIT
  // verilator lint_off UNUSEDSIGNAL
  vaddr_t distance;  // only the sign-extension bits are checked
  // verilator lint_on UNUSEDSIGNAL
  logic   fits_short;
  logic   fits_long;  // a far indirect target keeps its low bits in a long way

  assign distance   = branch_target - branch_pc;
  assign fits_short = (&distance[VaW-1:ShortSign]) || !(|distance[VaW-1:ShortSign]);
  assign fits_long  = 1'b1;

  // WAY STATE AFTER QUEUED RECORDS
  logic [NumWays-1:0] way_valid;
  logic [NumWays-1:0] way_hit;
  logic [NumWays-1:0][OffW-1:0] way_off;
  logic [NumWays-1:0] way_known;
  bkw_btb_entry_t [NumWays-1:0] way_entry;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      way_valid[w] = entry_i.meta.btb.way_valid[w];
      way_hit[w]   = entry_i.meta.btb.way_hit[w];
      way_off[w]   = entry_i.meta.btb.way_off[w];
      way_known[w] = 1'b0;
      way_entry[w] = '0;

      // Predicted slots give the stored fields
      for (int s = 0; s < 2; s++) begin
        if (block.slot[s].valid && (block.slot[s].way == way_t'(w))) begin
          way_known[w] = 1'b1;
          way_entry[w].tag = tag;
          way_entry[w].priv = block.priv;
          way_entry[w].asid_hash = block.asid_hash;
          way_entry[w].off = block.slot[s].off;
          way_entry[w].br_type = block.slot[s].br_type;
          way_entry[w].rvc = block.slot[s].rvc;
          way_entry[w].target = block.slot[s].target[LongW:HalfW];
          way_entry[w] = keep_bits(way_entry[w], way_t'(w));
        end
      end

      // Newest queued record wins
      for (int k = NumFwd - 1; k >= 0; k--) begin
        if (fwd_i[k].valid && (fwd_i[k].set == set) && (fwd_i[k].way == way_t'(w))) begin
          way_known[w] = 1'b1;
          way_entry[w] = keep_bits(fwd_i[k].entry, way_t'(w));
          way_valid[w] = fwd_i[k].entry.br_type != BR_NONE;
          way_hit[w] = way_valid[w] && (fwd_i[k].entry.tag == tag) &&
                       (fwd_i[k].entry.priv == block.priv) &&
                       (fwd_i[k].entry.asid_hash == block.asid_hash);
          way_off[w] = fwd_i[k].entry.off;
        end
      end
    end
  end

  // WAY CHOICE
  logic [NumWays-1:0] way_fits;
  logic [NumWays-1:0] same_branch;
  logic [NumWays-1:0] allowed;
  logic [NumWays-1:0] free;
  logic [NumBanks-1:0][BtbWayW-1:0] counter_q;
  way_t counter;
  logic slot_held;
  logic in_place;
  logic use_counter;
  way_t target_way;

  assign counter = counter_q[bank];

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      way_fits[w] = (w < ShortWays) ? fits_short : fits_long;
      same_branch[w] = way_hit[w] && (way_off[w] == block.end_off) && way_fits[w];
      allowed[w] = fits_short || (w >= ShortWays);
      free[w] = allowed[w] && !way_valid[w];
    end

    slot_held = branch_is_slot && same_branch[branch_way];
    in_place = same_branch != '0;
    use_counter = 1'b0;
    target_way = '0;

    if (slot_held) begin
      target_way = branch_way;
    end else if (same_branch != '0) begin
      for (int w = 0; w < NumWays; w++) begin
        if (same_branch[w]) begin
          target_way = way_t'(w);
        end
      end
    end else if (free != '0) begin
      for (int w = NumWays - 1; w >= 0; w--) begin
        if (free[w]) begin
          target_way = way_t'(w);
        end
      end
    end else begin
      use_counter = 1'b1;
      target_way  = fits_short ? counter : {1'b1, counter[BtbWayW-2:0]};
    end
  end

  // WRITE
  bkw_btb_entry_t new_entry;
  logic changed;

  always_comb begin
    new_entry.tag = tag;
    new_entry.priv = block.priv;
    new_entry.asid_hash = block.asid_hash;
    new_entry.off = block.end_off;
    new_entry.br_type = branch_type;
    new_entry.rvc = branch_rvc;
    new_entry.target = branch_target[LongW:HalfW];
    new_entry = keep_bits(new_entry, target_way);
    changed = !way_known[target_way] || (way_entry[target_way] != new_entry);

    wr_o = '0;
    wr_o.valid = branch_valid && (!in_place || changed);
    wr_o.set = set;
    wr_o.way = target_way;
    wr_o.entry = new_entry;
  end

  // REPLACEMENT COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else if (clear_i) begin
      counter_q <= '0;
    end else if (accept_i && branch_valid && use_counter) begin
      counter_q[bank] <= counter + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NumWays == 4)
    else $fatal(1, "BTB training expects two short and two long ways");
  end

  a_slot_final_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot_final))
  else $error("two slots at the end offset");

  a_long_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_o.valid && !fits_short && !in_place) |-> (32'(wr_o.way) >= ShortWays))
  else $error("long target filled into a short way");
`endif

endmodule
