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
    // Training reads the block, the BTB metadata and the outcomes of the entry.
    // verilator lint_off UNUSEDSIGNAL
    input  entry_t                         entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input  wr_req_t [Cfg.updq_entries-1:0] fwd_i,     // index 0 is the newest record
    output wr_req_t                        wr_o
);

  localparam int unsigned NumWays = Cfg.btb_ways;
  localparam int unsigned NumFwd = Cfg.updq_entries;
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
  logic         [BtbTagW-1:0] tag;

  logic                       buffered;  // slots from the prefetch buffer, held in no way
  logic                       swept;  // a sweep voided the block's BTB read

  assign block = entry_i.block;
  assign outcome = entry_i.outcome;
  assign buffered = entry_i.meta.btb.pf;
  assign swept = entry_i.meta.btb.swept;
  assign set = btb_set(block.start_pc);
  assign tag = btb_tag(block.start_pc);

  // FINAL TAKEN BRANCH
  // verilator lint_off UNUSEDSIGNAL
  bkw_final_branch_t final_branch;
  // verilator lint_on UNUSEDSIGNAL
  logic              branch_valid;
  vaddr_t            branch_pc;

  assign final_branch = find_final_branch(block, outcome);
  assign branch_valid = final_branch.found && !swept;
  assign branch_pc = slot_pc(block.start_pc, block.end_off);

  // DISPLACEMENT FIT
  // Every candidate target is checked in parallel, and the final branch picks one result,
  // to keep the branch choice out of the subtraction.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic short_fit(vaddr_t target, vaddr_t pc);
    vaddr_t distance;  // only the sign-extension bits are checked
    distance = target - pc;
    return (&distance[VaW-1:ShortSign]) || !(|distance[VaW-1:ShortSign]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [1:0] slot_fits;
  logic       extra_fits;
  logic       fits_short;
  logic       fits_long;  // a far indirect target keeps its low bits in a long way

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_fits[s] = short_fit(outcome.slot[s].target, branch_pc);
    end
    extra_fits = short_fit(outcome.extra.target, branch_pc);
    fits_short = extra_fits;
    if (!final_branch.extra && (final_branch.slot_hit != 2'b00)) begin
      fits_short = slot_fits[final_branch.slot];
    end
  end

  assign fits_long = 1'b1;

  // WAY STATE AFTER QUEUED RECORDS
  logic [NumWays-1:0] way_valid;
  logic [NumWays-1:0] way_hit;
  logic [NumWays-1:0][OffW-1:0] way_off;
  logic [NumWays-1:0] way_known;
  bkw_btb_entry_t [NumWays-1:0] way_entry;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      logic newer;
      bkw_btb_entry_t queued;
      logic queued_valid;
      logic queued_hit;
      way_valid[w] = entry_i.meta.btb.way_valid[w];
      way_hit[w]   = entry_i.meta.btb.way_hit[w];
      way_off[w]   = entry_i.meta.btb.way_off[w];
      way_known[w] = 1'b0;
      way_entry[w] = '0;

      // Predicted slots give the stored fields
      for (int s = 0; s < 2; s++) begin
        if (block.slot[s].valid && !buffered && (block.slot[s].way == way_t'(w))) begin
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

      // Newest queued record wins. It is found as a one-hot vector and its fields ORed
      // together, so that the records form no chain of multiplexers.
      newer = 1'b0;
      queued = '0;
      queued_valid = 1'b0;
      queued_hit = 1'b0;
      for (int k = 0; k < NumFwd; k++) begin
        logic match;
        logic valid;
        match = fwd_i[k].valid && (fwd_i[k].set == set) && (fwd_i[k].way == way_t'(w));
        valid = fwd_i[k].entry.br_type != BR_NONE;
        if (match && !newer) begin
          queued = queued | fwd_i[k].entry;
          queued_valid = valid;
          queued_hit = valid && (fwd_i[k].entry.tag == tag) &&
                       (fwd_i[k].entry.priv == block.priv) &&
                       (fwd_i[k].entry.asid_hash == block.asid_hash);
        end
        newer = newer || match;
      end
      if (newer) begin
        way_known[w] = 1'b1;
        way_entry[w] = keep_bits(queued, way_t'(w));
        way_valid[w] = queued_valid;
        way_hit[w]   = queued_hit;
        way_off[w]   = queued.off;
      end
    end
  end

  // WAY CHOICE
  logic [NumWays-1:0] way_fits;
  logic [NumWays-1:0] same_branch;
  logic [NumWays-1:0] allowed;
  logic [NumWays-1:0] free;
  way_t victim;  // way of a full set, from the branch offset
  logic slot_held;
  logic in_place;
  way_t target_way;

  assign victim = block.end_off[1:0] ^ block.end_off[3:2];

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      way_fits[w] = (w < ShortWays) ? fits_short : fits_long;
      same_branch[w] = way_hit[w] && (way_off[w] == block.end_off) && way_fits[w];
      allowed[w] = fits_short || (w >= ShortWays);
      free[w] = allowed[w] && !way_valid[w];
    end

    slot_held = !final_branch.extra && !buffered && same_branch[final_branch.way];
    in_place = same_branch != '0;
    target_way = '0;

    if (slot_held) begin
      target_way = final_branch.way;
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
      target_way = fits_short ? victim : {1'b1, victim[BtbWayW-2:0]};
    end
  end

  // WRITE
  // The entry is compared with every way in parallel, and the chosen way picks its result.
  bkw_btb_entry_t               branch_entry;
  bkw_btb_entry_t               new_entry;
  logic           [NumWays-1:0] way_changed;
  logic                         changed;

  always_comb begin
    branch_entry.tag = tag;
    branch_entry.priv = block.priv;
    branch_entry.asid_hash = block.asid_hash;
    branch_entry.off = block.end_off;
    branch_entry.br_type = final_branch.br_type;
    branch_entry.rvc = final_branch.rvc;
    branch_entry.target = final_branch.target[LongW:HalfW];
    for (int w = 0; w < NumWays; w++) begin
      way_changed[w] = !way_known[w] || (way_entry[w] != keep_bits(branch_entry, way_t'(w)));
    end
    new_entry = keep_bits(branch_entry, target_way);
    changed = way_changed[target_way];

    wr_o = '0;
    wr_o.valid = branch_valid && (!in_place || changed);
    wr_o.set = set;
    wr_o.way = target_way;
    wr_o.entry = new_entry;
    wr_o.replace = branch_valid && !in_place && (free == '0);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NumWays == 4)
    else $fatal(1, "BTB training expects two short and two long ways");
  end

  a_slot_final_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(final_branch.slot_hit))
  else $error("two slots at the end offset");

  a_replace_valid_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_o.valid && wr_o.replace) |-> way_valid[wr_o.way])
  else $error("replace marked on a free way");

  a_long_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_o.valid && !fits_short && !in_place) |-> (32'(wr_o.way) >= ShortWays))
  else $error("long target filled into a short way");
`endif

endmodule
