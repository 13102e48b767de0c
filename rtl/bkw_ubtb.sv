// Fully associative micro-BTB of blocks with direction counters for the S0 stage.
module bkw_ubtb
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type rd_req_t = bkw_rd_req_t,
    parameter type resp_t = bkw_ubtb_resp_t,
    parameter type train_t = bkw_ubtb_train_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  rd_req_t    lookup_i,
    output resp_t      resp_o,
    input  train_t     train_i,
    input  bkw_sweep_t sweep_i
);

  localparam int unsigned Entries = Cfg.ubtb_entries;

  typedef logic [UbtbCtrW-1:0] ctr_t;

  localparam ctr_t CtrAlloc = ctr_t'(2);
  localparam ctr_t CtrMax = '1;

  typedef struct packed {
    logic [VaW-1:HalfW] pc;
    priv_t              priv;
    asid_hash_t         asid_hash;
  } key_t;

  typedef struct packed {
    logic     taken_slot;
    off_t     end_off;
    br_type_e br_type;
    logic     rvc;
    vaddr_t   target;
    logic     imli_clear;
    logic     imli_inc;
  } info_t;

  // Taken moves the counter to at least the allocation value, not taken one step down
  function automatic ctr_t ctr_next(ctr_t ctr, logic taken);
    if (taken) begin
      return (ctr < CtrAlloc) ? CtrAlloc : ((ctr == CtrMax) ? ctr : ctr + 1'b1);
    end
    return (ctr == '0) ? ctr : ctr - 1'b1;
  endfunction

  // STATE
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] used_q;
  key_t [Entries-1:0] key_q;
  info_t [Entries-1:0] info_q;
  ctr_t [Entries-1:0] ctr_q;

  // LOOKUP
  // The counter's upper bit is the taken prediction, so a hit costs one gate more than the
  // match. The payload is selected by the match alone, because at most one entry matches.
  key_t lookup_key;
  logic [Entries-1:0] lookup_match;
  logic [Entries-1:0] lookup_taken;
  info_t lookup_info;
  logic lookup_hit;
  logic lookup_any;

  assign lookup_key = '{
          pc: lookup_i.pc[VaW-1:HalfW],
          priv: lookup_i.priv,
          asid_hash: lookup_i.asid_hash
      };

  always_comb begin
    lookup_info = '0;
    for (int i = 0; i < Entries; i++) begin
      lookup_match[i] = valid_q[i] && (key_q[i] == lookup_key);
      lookup_taken[i] = lookup_match[i] && ctr_q[i][UbtbCtrW-1];
      lookup_info |= info_q[i] & {$bits(info_t) {lookup_match[i]}};
    end
  end

  assign lookup_any = lookup_i.valid && (lookup_match != '0);
  assign lookup_hit = lookup_i.valid && (lookup_taken != '0);

  // A matching entry that predicts not taken clears the IMLI count when its stored block ends
  // in a backward conditional branch or passes one, which S1 would then find not taken.
  always_comb begin
    resp_o = '0;
    resp_o.hit = lookup_hit;
    resp_o.taken_slot = lookup_info.taken_slot;
    resp_o.end_off = lookup_info.end_off;
    resp_o.br_type = lookup_info.br_type;
    resp_o.rvc = lookup_info.rvc;
    resp_o.target = lookup_info.target;
    resp_o.imli_clear = lookup_any &&
        (lookup_info.imli_clear || (!lookup_hit && lookup_info.imli_inc));
    resp_o.imli_inc = lookup_hit && lookup_info.imli_inc;
  end

  // SWEEP FLUSH
  // Every cycle of a sweep of the BTB group clears every entry, or for a flush by ASID the
  // entries with a matching hash. Blocks predicted before the sweep must not refill them, so
  // the registered training of such an entry is dropped too.
  logic flush_all;
  logic flush_asid;
  logic [Entries-1:0] flush_match;

  assign flush_all  = sweep_i.active[GRP_BTB] && !sweep_i.asid_only;
  assign flush_asid = sweep_i.active[GRP_BTB] && sweep_i.asid_only;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      flush_match[i] = flush_asid && (key_q[i].asid_hash == sweep_i.asid_hash);
    end
  end

  // TRAINING REGISTER
  // Training is registered before its lookup to keep the S2 prediction off the
  // write enables, so S0 sees a write two cycles after the S2 block.
  logic   train_valid_q;
  // The valid field of the payload copy is replaced by train_valid_q.
  // verilator lint_off UNUSEDSIGNAL
  train_t train_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_valid_q <= 1'b0;
    end else begin
      train_valid_q <= train_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (train_i.valid) begin
      train_q <= train_i;
    end
  end

  // TRAINING LOOKUP
  key_t train_key;
  info_t train_info;
  logic [Entries-1:0] train_match;
  ctr_t stored_ctr;
  logic train_hit;
  logic train_dropped;
  logic train_en;

  assign train_key = '{
          pc: train_q.pc[VaW-1:HalfW],
          priv: train_q.priv,
          asid_hash: train_q.asid_hash
      };
  assign train_info = '{
          taken_slot: train_q.taken_slot,
          end_off: train_q.end_off,
          br_type: train_q.br_type,
          rvc: train_q.rvc,
          target: train_q.target,
          imli_clear: train_q.imli_clear,
          imli_inc: train_q.imli_inc
      };

  always_comb begin
    stored_ctr = '0;
    for (int i = 0; i < Entries; i++) begin
      train_match[i] = valid_q[i] && (key_q[i] == train_key);
      stored_ctr |= ctr_q[i] & {UbtbCtrW{train_match[i]}};
    end
  end

  assign train_hit = train_match != '0;
  assign train_dropped = flush_all || (flush_asid && (train_q.asid_hash == sweep_i.asid_hash));
  assign train_en = train_valid_q && !train_dropped;

  // ALLOCATION
  // Lowest invalid entry, else the lowest whose used bit is clear. An invalid entry never has
  // its used bit set, and the used bits are never all set, so a taken block always finds one.
  logic [Entries-1:0] free;
  logic [Entries-1:0] unused;
  logic [Entries-1:0] first_free;
  logic [Entries-1:0] first_unused;
  logic [Entries-1:0] alloc;

  assign free = ~valid_q;
  assign unused = ~used_q;
  assign first_free = free & (~free + 1'b1);
  assign first_unused = unused & (~unused + 1'b1);
  assign alloc = (free != '0) ? first_free : first_unused;

  // UPDATE ENABLES
  // A taken block rewrites its entry or fills one, and a not-taken block only moves the
  // counter of a matching entry. Either way the entry trained is marked used.
  logic [Entries-1:0] write_en;
  logic [Entries-1:0] touch;
  ctr_t new_ctr;

  always_comb begin
    write_en = '0;
    touch = '0;
    if (train_en && train_q.taken) begin
      write_en = train_hit ? train_match : alloc;
      touch = write_en;
    end else if (train_en) begin
      touch = train_match;
    end
  end

  assign new_ctr = train_hit ? ctr_next(stored_ctr, train_q.taken) : CtrAlloc;

  // USED BITS
  // The used bits are reset before the clear of a flush by ASID in the same cycle, and the
  // clear spares an entry that a training of another hash fills in that cycle.
  logic [Entries-1:0] used_set;
  logic [Entries-1:0] used_next;
  logic [Entries-1:0] clear_en;

  assign used_set  = used_q | touch;
  assign used_next = (used_set == '1) ? touch : used_set;
  assign clear_en  = flush_match & ~write_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      used_q  <= '0;
    end else if (flush_all) begin
      valid_q <= '0;
      used_q  <= '0;
    end else begin
      valid_q <= (valid_q | write_en) & ~clear_en;
      used_q  <= used_next & ~clear_en;
    end
  end

  // Payload and counter flops have no reset because the valid bits guard every read of them.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      if (write_en[i]) begin
        key_q[i]  <= train_key;
        info_q[i] <= train_info;
      end
      if (touch[i]) begin
        ctr_q[i] <= new_ctr;
      end
    end
  end

  // Parking, training and row fields are for the tables
  logic unused_sweep;

  assign unused_sweep = ^{sweep_i.off, sweep_i.drop, sweep_i.row};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lookup_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_i.valid |-> $onehot0(lookup_match))
  else $error("several micro-BTB entries match one lookup");

  a_train_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_valid_q |-> $onehot0(train_match))
  else $error("several micro-BTB entries match one training block");

  a_write_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(touch) && ((write_en & ~touch) == '0))
  else $error("micro-BTB trains more than one entry");

  a_fill_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    train_en && train_q.taken && !train_hit |-> $onehot(alloc))
  else $error("micro-BTB fill found no entry");

  a_used_not_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q != '1)
  else $error("every micro-BTB used bit is set");

  a_used_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used_q & ~valid_q) == '0)
  else $error("an invalid micro-BTB entry has its used bit set");

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {lookup_i.valid, train_valid_q, sweep_i.active[GRP_BTB], valid_q, used_q}
  ))
  else $error("micro-BTB control unknown");
`endif

endmodule
