// Speculative global, path and folded histories with the IMLI counter.
module bkw_hist
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  bkw_hist_upd_t repair_i,  // back-end repair, applied before upd_i
    input  bkw_hist_upd_t upd_i,     // S2, S0 or the vector writes alone
    input  bkw_hist_upd_t s1_upd_i,  // S1 redirect, late in the cycle, replaces upd_i
    output bkw_spec_t     spec_o,
    output path_t         path_reg_o,  // path and IMLI count of spec_q, without the repair
    output imli_t         imli_reg_o,
    output bkw_leave_t    leave_o
);

  // SIZES
  localparam int unsigned RingPairs = Cfg.ghist_bits / 2;
  localparam int unsigned PairIdxW = GhistPtrW - 1;
  localparam int unsigned IndBase = Cfg.tage_tables;
  localparam int unsigned ScBase = Cfg.tage_tables + Cfg.ind_tables;
  localparam int unsigned NumLens = ScBase + Cfg.sc_tables;
  localparam imli_t ImliMax = '1;

  typedef logic [PairIdxW-1:0] pair_idx_t;

  function automatic int unsigned hist_len(int unsigned j);
    if (j < IndBase) begin
      return int'(Cfg.tage_hist_len[j]);
    end else if (j < ScBase) begin
      return int'(Cfg.ind_hist_len[j-IndBase]);
    end
    return int'(Cfg.sc_hist_len[j-ScBase]);
  endfunction

  function automatic int unsigned tage_tag_width(int unsigned t);
    return int'(Cfg.tage_tag_bits[t]);
  endfunction

  // STATE
  logic [RingPairs-1:0][1:0] ring_q;  // pair k holds {ring[2k+1], ring[2k]}
  bkw_spec_t spec_q;
  bkw_spec_t spec_d;
  bkw_spec_t current;  // spec_q with a pending back-end repair applied

  // UPDATE STEPS
  // Step 0 applies the back-end repair registered in the redirect cycle, and
  // step 1 the update of this cycle on top of it. S0 takes its base from
  // spec_o, so both steps chain within one cycle. Step 2 is the S1 redirect,
  // which is formed beside step 1 from its own base. Its valid arrives late
  // and only picks the result at spec_d and at the ring write.
  bkw_hist_upd_t [2:0] step_upd;
  bkw_spec_t [2:0] step_spec;
  logic [2:0] step_push;
  logic [2:0] step_write;
  logic [2:0][1:0] step_bits;
  pair_idx_t [2:0] step_pair;

  assign step_upd[0] = repair_i;
  assign step_upd[1] = upd_i;
  assign step_upd[2] = s1_upd_i;

  for (genvar u = 0; u < 3; u++) begin : gen_step
    bkw_spec_t base;
    bkw_spec_t next;
    imli_t imli_cleared;
    imli_vec_t vec_next;
    bkw_folds_t folds_next;

    // The vector is taken from the ports, because the step arrays form a false loop through
    // the pipeline's base for Verilator. The return stack keeps its own fields, which the top
    // level puts into the state it shows the pipeline, so this copy of them stays zero.
    logic unused_base_vec;

    assign unused_base_vec = ^{base.imli_vec, base.ras};

    if (u == 0) begin : gen_repair_vec
      assign vec_next = imli_vec_apply(repair_i.base.imli_vec, repair_i.op);
    end else if (u == 1) begin : gen_update_vec
      assign vec_next = imli_vec_apply(upd_i.base.imli_vec, upd_i.op);
    end else begin : gen_s1_vec
      assign vec_next = imli_vec_apply(s1_upd_i.base.imli_vec, s1_upd_i.op);
    end

    assign base = step_upd[u].base;
    assign step_push[u] = step_upd[u].op.taken;
    assign step_bits[u] = ghist_bits(step_upd[u].op.br_pc, step_upd[u].op.target);
    assign step_pair[u] = base.ptr[GhistPtrW-1:1];
    assign imli_cleared = step_upd[u].op.imli_clear ? '0 : base.imli;

    always_comb begin
      next.ptr = step_push[u] ? base.ptr + ghist_ptr_t'(2) : base.ptr;
      next.path = step_push[u] ? path_next(base.path, step_upd[u].op.br_pc) : base.path;
      next.folds = folds_next;
      next.ras = '0;
      next.imli_vec = vec_next;
      if (step_upd[u].op.imli_inc && imli_cleared != ImliMax) begin
        next.imli = imli_cleared + imli_t'(1);
      end else begin
        next.imli = imli_cleared;
      end
    end

    assign step_spec[u] = next;

    // FOLDS
    // Each fold is pushed at its own width and zero-extended, which keeps the
    // unused high bits of every field at zero whatever the base holds.
    for (genvar t = 0; t < Cfg.tage_tables; t++) begin : gen_tage_fold
      localparam int unsigned Len = hist_len(t);
      localparam int unsigned TagW = tage_tag_width(t);

      logic [TagW-1:0] tag0;
      logic [TagW-2:0] tag1;

      bkw_hist_fold #(
          .Width(TageIdxW),
          .Len  (Len)
      ) u_idx (
          .push_i (step_push[u]),
          .fold_i (base.folds.tage_idx[t]),
          .bits_i (step_bits[u]),
          .leave_i(step_upd[u].leave[t]),
          .fold_o (folds_next.tage_idx[t])
      );

      bkw_hist_fold #(
          .Width(TagW),
          .Len  (Len)
      ) u_tag0 (
          .push_i (step_push[u]),
          .fold_i (base.folds.tage_tag0[t][TagW-1:0]),
          .bits_i (step_bits[u]),
          .leave_i(step_upd[u].leave[t]),
          .fold_o (tag0)
      );

      bkw_hist_fold #(
          .Width(TagW - 1),
          .Len  (Len)
      ) u_tag1 (
          .push_i (step_push[u]),
          .fold_i (base.folds.tage_tag1[t][TagW-2:0]),
          .bits_i (step_bits[u]),
          .leave_i(step_upd[u].leave[t]),
          .fold_o (tag1)
      );

      assign folds_next.tage_tag0[t] = TageTagMaxW'(tag0);
      assign folds_next.tage_tag1[t] = TageTagMaxW'(tag1);
    end

    for (genvar t = 0; t < Cfg.ind_tables; t++) begin : gen_ind_fold
      localparam int unsigned Len = hist_len(IndBase + t);

      logic [IndTagW-2:0] tag1;

      bkw_hist_fold #(
          .Width(IndIdxW),
          .Len  (Len)
      ) u_idx (
          .push_i (step_push[u]),
          .fold_i (base.folds.ind_idx[t]),
          .bits_i (step_bits[u]),
          .leave_i(step_upd[u].leave[IndBase+t]),
          .fold_o (folds_next.ind_idx[t])
      );

      bkw_hist_fold #(
          .Width(IndTagW),
          .Len  (Len)
      ) u_tag0 (
          .push_i (step_push[u]),
          .fold_i (base.folds.ind_tag0[t]),
          .bits_i (step_bits[u]),
          .leave_i(step_upd[u].leave[IndBase+t]),
          .fold_o (folds_next.ind_tag0[t])
      );

      bkw_hist_fold #(
          .Width(IndTagW - 1),
          .Len  (Len)
      ) u_tag1 (
          .push_i (step_push[u]),
          .fold_i (base.folds.ind_tag1[t][IndTagW-2:0]),
          .bits_i (step_bits[u]),
          .leave_i(step_upd[u].leave[IndBase+t]),
          .fold_o (tag1)
      );

      assign folds_next.ind_tag1[t] = IndTagW'(tag1);
    end

    for (genvar t = 0; t < Cfg.sc_tables; t++) begin : gen_sc_fold
      bkw_hist_fold #(
          .Width(ScIdxW),
          .Len  (hist_len(ScBase + t))
      ) u_idx (
          .push_i (step_push[u]),
          .fold_i (base.folds.sc_idx[t]),
          .bits_i (step_bits[u]),
          .leave_i(step_upd[u].leave[ScBase+t]),
          .fold_o (folds_next.sc_idx[t])
      );
    end
  end

  // FINAL SELECT
  bkw_spec_t early_next;

  assign current    = repair_i.valid ? step_spec[0] : spec_q;
  assign early_next = upd_i.valid ? step_spec[1] : current;
  assign spec_d     = s1_upd_i.valid ? step_spec[2] : early_next;

  assign step_write[0] = repair_i.valid && step_push[0];
  assign step_write[1] = upd_i.valid && !s1_upd_i.valid && step_push[1];
  assign step_write[2] = s1_upd_i.valid && step_push[2];

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q <= '0;
    end else begin
      spec_q <= spec_d;
    end
  end

  // The repair writes the pair just below the one that the update of the same
  // cycle writes, so the two ring writes never collide. An S1 redirect never
  // meets a repair.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q <= '0;
    end else begin
      for (int unsigned u = 0; u < 3; u++) begin
        if (step_write[u]) begin
          ring_q[step_pair[u]] <= step_bits[u];
        end
      end
    end
  end

  assign spec_o = current;

  // The registered fields keep the repair mux off the S0 veto read
  assign path_reg_o = spec_q.path;
  assign imli_reg_o = spec_q.imli;

  // LEAVING BITS
  // Bits below a restored pointer stay valid only while the wrong path wrote
  // at most 384 bits past it (ring size less the longest history), which
  // allows 192 blocks in flight. An odd length straddles two pairs and takes
  // the high bit of the older pair and the low bit of the newer one. The ring
  // write of a pending repair lands at the end of the cycle, which is safe
  // because every history is at least four bits long and never reads that pair.
  pair_idx_t ptr_pair;

  assign ptr_pair = current.ptr[GhistPtrW-1:1];

  for (genvar j = 0; j < NumLens; j++) begin : gen_leave
    localparam int unsigned Len = hist_len(j);

    if (Len < 4) begin : gen_len_check
      $error("bkw_hist needs histories of at least four bits");
    end

    if (Len % 2 == 0) begin : gen_even
      pair_idx_t pair;

      assign pair = ptr_pair - pair_idx_t'(Len / 2);
      assign leave_o[j] = ring_q[pair];
    end else begin : gen_odd
      pair_idx_t older;
      pair_idx_t newer;

      assign older = ptr_pair - pair_idx_t'((Len + 1) / 2);
      assign newer = ptr_pair - pair_idx_t'((Len - 1) / 2);
      assign leave_o[j] = {ring_q[newer][0], ring_q[older][1]};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic bkw_folds_t used_fold_bits();
    bkw_folds_t used = '0;
    for (int unsigned t = 0; t < Cfg.tage_tables; t++) begin
      used.tage_idx[t]  = '1;
      used.tage_tag0[t] = TageTagMaxW'((1 << tage_tag_width(t)) - 1);
      used.tage_tag1[t] = TageTagMaxW'((1 << (tage_tag_width(t) - 1)) - 1);
    end
    for (int unsigned t = 0; t < Cfg.ind_tables; t++) begin
      used.ind_idx[t]  = '1;
      used.ind_tag0[t] = '1;
      used.ind_tag1[t] = IndTagW'((1 << (IndTagW - 1)) - 1);
    end
    for (int unsigned t = 0; t < Cfg.sc_tables; t++) begin
      used.sc_idx[t] = '1;
    end
    return used;
  endfunction

  localparam bkw_folds_t FoldUsed = used_fold_bits();

  // Closed-form fold over the last len bits of the ring
  function automatic logic [TageTagMaxW-1:0] ring_fold(
      logic [RingPairs-1:0][1:0] ring, ghist_ptr_t ptr, int unsigned len, int unsigned width);
    logic [TageTagMaxW-1:0] fold = '0;
    for (int unsigned age = 0; age < len; age++) begin
      ghist_ptr_t pos = ptr - ghist_ptr_t'(age + 1);
      fold[age%width] = fold[age%width] ^ ring[pos[GhistPtrW-1:1]][pos[0]];
    end
    return fold;
  endfunction

  bkw_folds_t folds_shadow;

  always_comb begin
    folds_shadow = '0;
    for (int unsigned t = 0; t < Cfg.tage_tables; t++) begin
      folds_shadow.tage_idx[t] = TageIdxW'(ring_fold(ring_q, spec_q.ptr, hist_len(t), TageIdxW));
      folds_shadow.tage_tag0[t] = ring_fold(ring_q, spec_q.ptr, hist_len(t), tage_tag_width(t));
      folds_shadow.tage_tag1[t] = ring_fold(ring_q, spec_q.ptr, hist_len(t), tage_tag_width(t) - 1);
    end
    for (int unsigned t = 0; t < Cfg.ind_tables; t++) begin
      folds_shadow.ind_idx[t] =
          IndIdxW'(ring_fold(ring_q, spec_q.ptr, hist_len(IndBase + t), IndIdxW));
      folds_shadow.ind_tag0[t] =
          IndTagW'(ring_fold(ring_q, spec_q.ptr, hist_len(IndBase + t), IndTagW));
      folds_shadow.ind_tag1[t] =
          IndTagW'(ring_fold(ring_q, spec_q.ptr, hist_len(IndBase + t), IndTagW - 1));
    end
    for (int unsigned t = 0; t < Cfg.sc_tables; t++) begin
      folds_shadow.sc_idx[t] = ScIdxW'(ring_fold(ring_q, spec_q.ptr, hist_len(ScBase + t), ScIdxW));
    end
  end

  a_ptr_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spec_q.ptr[0] == 1'b0);

  a_base_ptr_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_i.valid |-> upd_i.base.ptr[0] == 1'b0);

  a_fold_unused_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (spec_q.folds & ~FoldUsed) == '0);

  a_base_fold_unused_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_i.valid |-> (upd_i.base.folds & ~FoldUsed) == '0);

  a_s1_ptr_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_upd_i.valid |-> s1_upd_i.base.ptr[0] == 1'b0);

  a_s1_fold_unused_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_upd_i.valid |-> (s1_upd_i.base.folds & ~FoldUsed) == '0);

  a_repair_ptr_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repair_i.valid |-> repair_i.base.ptr[0] == 1'b0);

  a_repair_fold_unused_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repair_i.valid |-> (repair_i.base.folds & ~FoldUsed) == '0);

  // Only S0 can update in a repair cycle, and it builds on the repaired state
  a_repair_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repair_i.valid && upd_i.valid |-> upd_i.base.ptr == current.ptr);

  a_s1_no_repair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_upd_i.valid |-> !repair_i.valid);

  // Closed-form check of the folds, simulation only
  a_fold_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spec_q.folds == folds_shadow);
`endif

endmodule
