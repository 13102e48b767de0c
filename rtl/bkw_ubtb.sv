// Fully associative micro-BTB of taken blocks for the S0 stage.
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
  localparam int unsigned IdxW = $clog2(Entries);

  typedef logic [IdxW-1:0] idx_t;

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

  // STATE
  logic [Entries-1:0] valid_q;
  key_t [Entries-1:0] key_q;
  info_t [Entries-1:0] info_q;
  idx_t victim_q;

  // LOOKUP
  key_t lookup_key;
  logic [Entries-1:0] lookup_match;
  info_t lookup_info;

  assign lookup_key = '{
          pc: lookup_i.pc[VaW-1:HalfW],
          priv: lookup_i.priv,
          asid_hash: lookup_i.asid_hash
      };

  always_comb begin
    lookup_info = '0;
    for (int i = 0; i < Entries; i++) begin
      lookup_match[i] = valid_q[i] && (key_q[i] == lookup_key);
      lookup_info |= info_q[i] & {$bits(info_t) {lookup_match[i]}};
    end
  end

  always_comb begin
    resp_o = '0;
    resp_o.hit = lookup_i.valid && (lookup_match != '0);
    resp_o.taken_slot = lookup_info.taken_slot;
    resp_o.end_off = lookup_info.end_off;
    resp_o.br_type = lookup_info.br_type;
    resp_o.rvc = lookup_info.rvc;
    resp_o.target = lookup_info.target;
    resp_o.imli_clear = lookup_info.imli_clear;
    resp_o.imli_inc = lookup_info.imli_inc;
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
  info_t stored_info;
  logic [Entries-1:0] train_match;
  logic train_hit;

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
    stored_info = '0;
    for (int i = 0; i < Entries; i++) begin
      train_match[i] = valid_q[i] && (key_q[i] == train_key);
      stored_info |= info_q[i] & {$bits(info_t) {train_match[i]}};
    end
  end

  assign train_hit = train_match != '0;

  // ALLOCATION
  logic [Entries-1:0] free;
  logic [Entries-1:0] first_free;
  logic [Entries-1:0] victim;
  logic [Entries-1:0] write_en;
  logic [Entries-1:0] clear_en;
  logic fill;
  logic use_victim;

  assign free = ~valid_q;
  assign first_free = free & (~free + 1'b1);

  always_comb begin
    victim = '0;
    victim[victim_q] = 1'b1;
  end

  logic train_dropped;

  assign train_dropped = flush_all || (flush_asid && (train_q.asid_hash == sweep_i.asid_hash));
  assign fill = train_valid_q && train_q.taken && !train_hit;
  assign use_victim = fill && (free == '0);

  always_comb begin
    write_en = '0;
    clear_en = '0;
    if (train_valid_q && train_q.taken) begin
      if (train_hit) begin
        write_en = (stored_info != train_info) ? train_match : '0;
      end else begin
        write_en = (free != '0) ? first_free : victim;
      end
    end else if (train_valid_q) begin
      clear_en = train_match;
    end
  end

  // UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else if (flush_all) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else if (train_dropped) begin
      valid_q <= valid_q & ~flush_match & ~clear_en;
    end else begin
      valid_q <= ((valid_q & ~flush_match) | write_en) & ~clear_en;
      if (use_victim) begin
        victim_q <= victim_q + 1'b1;
      end
    end
  end

  // Payload flops have no reset because the valid bits guard every read of them.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      if (write_en[i] && !train_dropped) begin
        key_q[i]  <= train_key;
        info_q[i] <= train_info;
      end
    end
  end

  // Parking, training and row fields are for the tables
  logic unused_sweep;

  assign unused_sweep = ^{sweep_i.off, sweep_i.drop, sweep_i.row};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Entries == (1 << IdxW))
    else $fatal(1, "micro-BTB size must be a power of two for the victim pointer");
  end

  a_lookup_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_i.valid |-> $onehot0(lookup_match))
  else $error("several micro-BTB entries match one lookup");

  a_train_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_valid_q |-> $onehot0(train_match))
  else $error("several micro-BTB entries match one training block");

  a_write_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_en))
  else $error("micro-BTB writes more than one entry");
`endif

endmodule
