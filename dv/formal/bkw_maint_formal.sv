// Maintenance partner and tracked generation of the L2 harness.
module bkw_maint_formal
  import bkw_ref_rules_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic accept_i,   // an operation is accepted at the end of this cycle
    input  logic done_i,     // last hold cycle of the operation
    input  logic mark_i,     // the generation that starts now is the tracked one
    output logic hold_o,
    output logic hold_q_o,   // held in an earlier cycle of the same operation
    output logic start_q_o,  // first cycle of a generation
    output logic chose_q_o,
    output logic in_gen_q_o,
    output logic in_gen_o    // this cycle belongs to the tracked generation
);

  // MAINTENANCE PARTNER
  // The hold covers the transfer cycle up to the last cycle of the operation. A new operation
  // needs the hold low.
  logic hold_q;

  assign hold_o   = accept_i || hold_q;
  assign hold_q_o = hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      if (accept_i) begin
        hold_q <= 1'b1;
      end else if (done_i) begin
        hold_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni && accept_i) begin
      assume (!hold_q);
    end
  end

  // TRACKED GENERATION
  // Any one generation, chosen freely in its first cycle, is the tracked one.
  logic start_q;
  logic chose_q;
  logic in_gen_q;
  logic chosen;

  assign chosen     = start_q && mark_i && !chose_q;
  assign in_gen_o   = in_gen_q || chosen;
  assign start_q_o  = start_q;
  assign chose_q_o  = chose_q;
  assign in_gen_q_o = in_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q  <= 1'b1;
      chose_q  <= 1'b0;
      in_gen_q <= 1'b0;
    end else begin
      start_q  <= accept_i;
      chose_q  <= chose_q || chosen;
      in_gen_q <= in_gen_o && !accept_i;
    end
  end

endmodule
