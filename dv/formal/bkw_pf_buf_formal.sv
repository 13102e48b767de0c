// Formal harness of the prefetch buffer for the epoch rule.
module bkw_pf_buf_formal
  import bkw_pkg::BKW_CFG, bkw_pkg::EpochW, bkw_pkg::bkw_cfg_t, bkw_pkg::off_t, bkw_pkg::priv_t,
      bkw_pkg::asid_hash_t, bkw_pkg::window_t, bkw_pkg::epoch_t, bkw_pkg::bkw_slot_t,
      bkw_pkg::bkw_pf_rec_t;
  import bkw_ref_rules_pkg::*;
#(
    parameter int unsigned Records = BKW_CFG.pf_records,
    parameter bit Invariants = 1'b1  // induction helpers
) (
    input logic clk_i,
    input logic rst_ni,
    input logic accept_i,  // an operation is accepted at the end of this cycle
    input logic done_i,  // last hold cycle of the operation
    input logic mark_i,  // the generation that starts now is the tracked one
    input logic sweep_clear_i,  // a sweep or a parked L2 clears the buffer
    input logic lookup_i,
    input window_t window_i,
    input off_t start_off_i,
    input priv_t priv_i,
    input asid_hash_t asid_hash_i,
    input bkw_pf_rec_t [BKW_CFG.l2_banks-1:0] rec_i,
    input logic [BKW_CFG.l2_banks-1:0][1:0] rec_age_i  // generations since the record was formed
);

  // SIZES
  function automatic bkw_cfg_t small_cfg();
    bkw_cfg_t cfg;
    cfg = BKW_CFG;
    cfg.pf_records = Records;
    return cfg;
  endfunction

  localparam bkw_cfg_t Cfg = small_cfg();
  localparam int unsigned NumLanes = Cfg.l2_banks;
  localparam int unsigned NumBranches = Cfg.l2_ways;

  typedef logic [2:0] back_t;

  // START IN RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // MAINTENANCE PARTNER AND TRACKED GENERATION
  // Bit 0 of every branch target field is set in the records formed in the tracked generation
  // and clear in all others. The harness counts the generations since the tracked one ended and
  // since reset, up to the point where the epoch repeats.
  logic   hold;
  logic   hold_q;
  epoch_t epoch_q;
  logic   start_q;
  logic   chose_q;
  logic   in_gen_q;
  logic   in_gen;

  bkw_maint_formal u_maint (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .accept_i  (accept_i),
      .done_i    (done_i),
      .mark_i    (mark_i),
      .hold_o    (hold),
      .hold_q_o  (hold_q),
      .epoch_o   (epoch_q),
      .start_q_o (start_q),
      .chose_q_o (chose_q),
      .in_gen_q_o(in_gen_q),
      .in_gen_o  (in_gen)
  );

  back_t gone_q;  // generations since the tracked one, 0 while it lasts or before it
  back_t since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gone_q        <= '0;
      since_reset_q <= '0;
    end else begin
      if (accept_i && (in_gen || ((gone_q != '0) && (gone_q != back_t'(4))))) begin
        gone_q <= gone_q + back_t'(1);
      end
      if (accept_i && (since_reset_q != back_t'(4))) begin
        since_reset_q <= since_reset_q + back_t'(1);
      end
    end
  end

  function automatic logic formed_in_gen(logic [1:0] back);
    return (back == 2'd0) ? in_gen : (gone_q == back_t'(back));
  endfunction

  // L2 PARTNER
  // A record may come from any of the last four generations since reset and carries the epoch of
  // its own. An older one would repeat the current epoch, and the L2 proof shows that only records
  // of the current generation are installed.
  always_comb begin
    if (rst_ni) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (rec_i[lane].valid) begin
          assume (back_t'(rec_age_i[lane]) <= since_reset_q);
          assume (rec_i[lane].epoch == epoch_q - EpochW'(rec_age_i[lane]));
          for (int b = 0; b < NumBranches; b++) begin
            assume (rec_i[lane].branch[b].target[0] == formed_in_gen(rec_age_i[lane]));
          end
        end
      end
    end
  end

  // DESIGN
  logic            hit;
  bkw_slot_t [1:0] slot;
  logic            cut;
  logic            busy;

  bkw_pf_buf #(
      .Cfg(Cfg)
  ) u_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lookup_i   (lookup_i),
      .window_i   (window_i),
      .start_off_i(start_off_i),
      .priv_i     (priv_i),
      .asid_hash_i(asid_hash_i),
      .epoch_i    (epoch_q),
      .rec_i      (rec_i),
      .clear_i    (hold || sweep_clear_i),
      .hit_o      (hit),
      .slot_o     (slot),
      .cut_o      (cut),
      .busy_o     (busy)
  );

  // LOOKUP GENERATION
  logic lookup_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_gen_q <= 1'b0;
    end else if (lookup_i) begin
      lookup_gen_q <= in_gen;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // A lookup hits records of the current generation only
      if (lookup_i) begin
        for (int r = 0; r < Records; r++) begin
          if (u_buf.hit[r]) begin
            assert (u_buf.rec_q[r].branch[0].target[0] == in_gen);
          end
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (slot[s].valid) begin
          assert (slot[s].target[1] == lookup_gen_q);
        end
      end

      // Nothing is kept after the transfer cycle
      if (hold_q) begin
        assert (u_buf.valid_q == '0);
      end
    end
  end

  // INDUCTION HELPERS
  always_comb begin
    if (rst_ni && Invariants) begin
      for (int r = 0; r < Records; r++) begin
        if (u_buf.valid_q[r] && (u_buf.rec_q[r].epoch == epoch_q)) begin
          for (int b = 0; b < NumBranches; b++) begin
            assert (u_buf.rec_q[r].branch[b].target[0] == in_gen);
          end
        end
      end
      if (!chose_q) begin
        assert (!in_gen_q && (gone_q == '0));
      end
      if (in_gen_q) begin
        assert (gone_q == '0);
      end
      assert (gone_q <= since_reset_q);
      assert (since_reset_q <= back_t'(4));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni) begin
      cover (lookup_i && (u_buf.hit != '0) && in_gen && (since_reset_q == back_t'(2)));
      cover (slot[1].valid && lookup_gen_q && hit);
      cover (lookup_i && (u_buf.valid_q != '0) && (u_buf.hit == '0) && (since_reset_q == back_t'(1)));
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{cut, busy};

endmodule
