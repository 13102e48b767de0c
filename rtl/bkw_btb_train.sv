// BTB training rule: in-place update, fill, replacement and L2 slot moves for one committed entry.
module bkw_btb_train
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type wr_req_t = bkw_btb_wr_t,
    parameter type vic_t = bkw_btb_vic_fwd_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Training reads the block, the BTB metadata and the outcomes of the entry.
    // verilator lint_off UNUSEDSIGNAL
    input  entry_t                         entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input  wr_req_t [Cfg.updq_entries-1:0] fwd_i,     // index 0 is the newest record
    output wr_req_t                        wr_o,
    output vic_t                           vic_o      // replaced ways that a record still holds
);

  localparam int unsigned NumWays = Cfg.btb_ways;
  localparam int unsigned NumFwd = Cfg.updq_entries;
  localparam int unsigned ShortW = Cfg.btb_short_bits;
  localparam int unsigned LongW = Cfg.btb_long_bits;
  localparam int unsigned ShortWays = NumWays / 2;
  localparam int unsigned ShortSign = ShortW + HalfW - 1;  // sign bit of a short displacement
  localparam int unsigned NumPlace = 3;  // final branch, then L2 slots 0 and 1

  typedef logic [BtbWayW-1:0] way_t;
  typedef logic [BtbSetW-1:0] set_t;
  typedef logic [NumWays-1:0] ways_t;

  // Clear the target bits that a way does not keep
  function automatic bkw_btb_entry_t keep_bits(bkw_btb_entry_t entry, way_t way);
    bkw_btb_entry_t result;
    result = entry;
    if (32'(way) < ShortWays) begin
      result.target = LongW'(entry.target[ShortW-1:0]);
    end
    return result;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic short_fit(vaddr_t target, vaddr_t pc);
    vaddr_t distance;  // only the sign-extension bits are checked
    distance = target - pc;
    return (&distance[VaW-1:ShortSign]) || !(|distance[VaW-1:ShortSign]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic ways_t one_hot(way_t way);
    ways_t result;
    result = '0;
    result[way] = 1'b1;
    return result;
  endfunction

  // Replacement way of a full set, from the branch offset
  function automatic way_t replace_way(off_t off, logic fits);
    way_t way;
    way = off[1:0] ^ off[3:2];
    return fits ? way : {1'b1, way[BtbWayW-2:0]};
  endfunction

  // BLOCK CONTEXT
  // verilator lint_off UNUSEDSIGNAL
  bkw_block_t                 block;
  bkw_outcome_t               outcome;
  // verilator lint_on UNUSEDSIGNAL
  set_t                       set;
  logic         [BtbTagW-1:0] tag;
  logic         [        1:0] slot_l2;  // slots read from the L2, held in no way
  logic                       swept;  // a sweep voided the block's BTB read

  assign block = entry_i.block;
  assign outcome = entry_i.outcome;
  assign slot_l2 = entry_i.meta.btb.slot_l2;
  assign swept = entry_i.meta.btb.swept;
  assign set = btb_set(block.start_pc);
  assign tag = btb_tag(block.start_pc);

  // FINAL TAKEN BRANCH
  // verilator lint_off UNUSEDSIGNAL
  bkw_final_branch_t final_branch;
  // verilator lint_on UNUSEDSIGNAL
  logic              branch_valid;
  logic              branch_l2;  // the final branch is an L2 slot
  vaddr_t            branch_pc;

  assign final_branch = find_final_branch(block, outcome);
  assign branch_valid = final_branch.found && !swept;
  assign branch_l2 = !final_branch.extra && slot_l2[final_branch.slot];
  assign branch_pc = slot_pc(block.start_pc, block.end_off);

  // MOVED L2 SLOTS
  logic [1:0] moved;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      moved[s] = block.slot[s].valid && slot_l2[s] && outcome.slot[s].valid && !swept &&
                 trained_off(block.slot[s].off, block.end_off, outcome.trap) &&
                 !(branch_valid && !final_branch.extra && final_branch.slot_hit[s]);
    end
  end

  // DISPLACEMENT FIT
  // Every candidate target is checked in parallel, and the final branch picks one result,
  // to keep the branch choice out of the subtraction.
  logic [1:0] slot_fits;
  logic       extra_fits;
  logic       fits_short;
  logic [1:0] move_fits;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_fits[s] = short_fit(outcome.slot[s].target, branch_pc);
      move_fits[s] = short_fit(block.slot[s].target, slot_pc(block.start_pc, block.slot[s].off));
    end
    extra_fits = short_fit(outcome.extra.target, branch_pc);
    fits_short = extra_fits;
    if (!final_branch.extra && (final_branch.slot_hit != 2'b00)) begin
      fits_short = slot_fits[final_branch.slot];
    end
  end

  // WAY STATE AFTER QUEUED RECORDS
  ways_t                         way_valid;
  ways_t                         way_hit;
  logic  [NumWays-1:0][OffW-1:0] way_off;
  ways_t                         way_known;
  ways_t                         way_queued;  // the newest forwarded record writes the way
  bkw_btb_entry_t [NumWays-1:0]  way_entry;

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

      // Main slots give the stored fields
      for (int s = 0; s < 2; s++) begin
        if (block.slot[s].valid && !slot_l2[s] && (block.slot[s].way == way_t'(w))) begin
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
        match = fwd_i[k].valid && (fwd_i[k].set == set) && fwd_i[k].way_en[w];
        valid = fwd_i[k].entry[w].br_type != BR_NONE;
        if (match && !newer) begin
          queued = queued | fwd_i[k].entry[w];
          queued_valid = valid;
          queued_hit = valid && (fwd_i[k].entry[w].tag == tag) &&
                       (fwd_i[k].entry[w].priv == block.priv) &&
                       (fwd_i[k].entry[w].asid_hash == block.asid_hash);
        end
        newer = newer || match;
      end
      way_queued[w] = newer;
      if (newer) begin
        way_known[w] = 1'b1;
        way_entry[w] = keep_bits(queued, way_t'(w));
        way_valid[w] = queued_valid;
        way_hit[w]   = queued_hit;
        way_off[w]   = queued.off;
      end
    end
  end

  // NEW ENTRIES
  // Placement 0 is the final branch, placements 1 and 2 are L2 slots 0 and 1
  bkw_btb_entry_t [NumPlace-1:0] place_entry;
  off_t           [NumPlace-1:0] place_off;
  logic           [NumPlace-1:0] place_fits;
  logic           [NumPlace-1:0] place_valid;

  always_comb begin
    place_entry[0].tag = tag;
    place_entry[0].priv = block.priv;
    place_entry[0].asid_hash = block.asid_hash;
    place_entry[0].off = block.end_off;
    place_entry[0].br_type = final_branch.br_type;
    place_entry[0].rvc = final_branch.rvc;
    place_entry[0].target = final_branch.target[LongW:HalfW];
    place_off[0] = block.end_off;
    place_fits[0] = fits_short;
    place_valid[0] = branch_valid;

    for (int s = 0; s < 2; s++) begin
      place_entry[s+1].tag = tag;
      place_entry[s+1].priv = block.priv;
      place_entry[s+1].asid_hash = block.asid_hash;
      place_entry[s+1].off = block.slot[s].off;
      place_entry[s+1].br_type = block.slot[s].br_type;
      place_entry[s+1].rvc = block.slot[s].rvc;
      place_entry[s+1].target = block.slot[s].target[LongW:HalfW];
      place_off[s+1] = block.slot[s].off;
      place_fits[s+1] = move_fits[s];
      place_valid[s+1] = moved[s];
    end
  end

  // CANDIDATE WAYS
  // Every candidate mask is formed from the way state alone, ahead of the ways that earlier
  // placements take.
  ways_t [NumPlace-1:0] same_branch;  // hits at the offset, and the target fits
  ways_t [NumPlace-1:0] free;  // invalid and allowed
  way_t  [NumPlace-1:0] victim;
  ways_t [NumPlace-1:0] way_changed;

  always_comb begin
    for (int p = 0; p < NumPlace; p++) begin
      for (int w = 0; w < NumWays; w++) begin
        logic fits;
        fits = place_fits[p] || (w >= ShortWays);
        same_branch[p][w] = way_hit[w] && (way_off[w] == place_off[p]) && fits;
        free[p][w] = fits && !way_valid[w];
        way_changed[p][w] = !way_known[w] ||
                            (way_entry[w] != keep_bits(place_entry[p], way_t'(w)));
      end
      victim[p] = replace_way(place_off[p], place_fits[p]);
    end
  end

  // FINAL BRANCH WAY
  logic slot_held;
  way_t first_way;
  logic first_in_place;
  logic first_replace;

  always_comb begin
    slot_held = !final_branch.extra && !branch_l2 && same_branch[0][final_branch.way];
    first_in_place = same_branch[0] != '0;
    first_replace = 1'b0;
    first_way = '0;

    if (slot_held) begin
      first_way = final_branch.way;
    end else if (same_branch[0] != '0) begin
      for (int w = 0; w < NumWays; w++) begin
        if (same_branch[0][w]) begin
          first_way = way_t'(w);
        end
      end
    end else if (free[0] != '0) begin
      for (int w = NumWays - 1; w >= 0; w--) begin
        if (free[0][w]) begin
          first_way = way_t'(w);
        end
      end
    end else begin
      first_way = victim[0];
      first_replace = 1'b1;
    end
  end

  // MOVE WAYS
  // A move takes a hitting way, else the lowest free way, else its own replacement way, among
  // the ways that earlier placements left. A dropped placement still holds its way, so that a
  // later move never replaces a branch that the record found already in place.
  typedef struct packed {
    logic take;
    way_t way;
    logic in_place;
    logic replace;
  } choice_t;

  function automatic choice_t choose(ways_t hits, ways_t frees, way_t own, ways_t used);
    choice_t result;
    ways_t   open_hits;
    ways_t   open_frees;
    open_hits = hits & ~used;
    open_frees = frees & ~used;
    result = '0;
    if (open_hits != '0) begin
      result.take = 1'b1;
      result.in_place = 1'b1;
      for (int w = 0; w < NumWays; w++) begin
        if (open_hits[w]) result.way = way_t'(w);
      end
    end else if (open_frees != '0) begin
      result.take = 1'b1;
      for (int w = NumWays - 1; w >= 0; w--) begin
        if (open_frees[w]) result.way = way_t'(w);
      end
    end else if (!used[own]) begin
      result.take = 1'b1;
      result.way = own;
      result.replace = 1'b1;
    end
    return result;
  endfunction

  // The first move is formed for every way the final branch could take, and the final
  // branch's way then selects one, to keep the two choices from adding up in time.
  choice_t [NumWays:0] second_by_first;
  choice_t             second;
  choice_t             third;
  ways_t               first_used;
  ways_t               second_used;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      second_by_first[w] = choose(same_branch[1], free[1], victim[1], one_hot(way_t'(w)));
    end
    second_by_first[NumWays] = choose(same_branch[1], free[1], victim[1], '0);

    first_used = place_valid[0] ? one_hot(first_way) : '0;
    second = place_valid[0] ? second_by_first[first_way] : second_by_first[NumWays];
    second.take = second.take && place_valid[1];

    second_used = first_used | (second.take ? one_hot(second.way) : '0);
    third = choose(same_branch[2], free[2], victim[2], second_used);
    third.take = third.take && place_valid[2];
  end

  // WRITE
  way_t  [NumPlace-1:0] place_way;
  logic  [NumPlace-1:0] place_take;  // the placement has a way
  logic  [NumPlace-1:0] place_kept;  // and writes it
  logic  [NumPlace-1:0] place_replace;
  logic  [NumPlace-1:0] place_move;

  always_comb begin
    place_way = {third.way, second.way, first_way};
    place_take = {third.take, second.take, place_valid[0]};
    place_kept[0] = place_valid[0] && (!first_in_place || way_changed[0][first_way]);
    place_kept[1] = second.take && (!second.in_place || way_changed[1][second.way]);
    place_kept[2] = third.take && (!third.in_place || way_changed[2][third.way]);
    place_replace = {third.replace, second.replace, first_replace};
    place_move = {2'b11, branch_l2};

    wr_o = '0;
    wr_o.set = set;
    for (int p = 0; p < NumPlace; p++) begin
      if (place_kept[p]) begin
        wr_o.way_en[place_way[p]] = 1'b1;
        wr_o.replace[place_way[p]] = place_replace[p] && way_valid[place_way[p]];
        wr_o.move[place_way[p]] = place_move[p];
        wr_o.entry[place_way[p]] = keep_bits(place_entry[p], place_way[p]);
      end
    end
    wr_o.valid = wr_o.way_en != '0;
  end

  // VICTIMS FROM QUEUED RECORDS
  always_comb begin
    vic_o = '0;
    for (int w = 0; w < NumWays; w++) begin
      vic_o.known[w] = wr_o.replace[w] && way_queued[w];
      vic_o.entry[w] = vic_o.known[w] ? way_entry[w] : '0;
    end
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

  for (genvar p = 0; p < NumPlace; p++) begin : gen_place_check
    for (genvar q = p + 1; q < NumPlace; q++) begin : gen_pair
      a_distinct_ways :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (place_take[p] && place_take[q]) |-> (place_way[p] != place_way[q]))
      else $error("placements %0d and %0d share way %0d", p, q, place_way[p]);
    end

    a_long_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (place_kept[p] && !place_fits[p]) |-> (32'(place_way[p]) >= ShortWays))
    else $error("long target of placement %0d in short way %0d", p, place_way[p]);
  end

  for (genvar w = 0; w < NumWays; w++) begin : gen_way_check
    a_replace_valid_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_o.replace[w] |-> (wr_o.way_en[w] && way_valid[w]))
    else $error("replace marked on free way %0d", w);

    a_move_l2_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_o.move[w] |-> wr_o.way_en[w] &&
        ((block.slot[0].valid && slot_l2[0] && (wr_o.entry[w].off == block.slot[0].off)) ||
         (block.slot[1].valid && slot_l2[1] && (wr_o.entry[w].off == block.slot[1].off))))
    else $error("move marked on way %0d without an L2 slot", w);
  end

  a_valid_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_o.valid == (wr_o.way_en != '0));
`endif

endmodule
