// Block formation from two BTB slots and their directions.
module bkw_pred_form
  import bkw_pkg::*;
(
    input  vaddr_t             pc_i,
    input  bkw_slot_t    [1:0] slot_i,
    input  logic         [1:0] dir_i,         // taken, read for conditional slots only
    input  logic               cut_i,
    output logic               taken_o,
    output logic               taken_slot_o,
    output off_t               end_off_o,
    output vaddr_t             target_o,
    output bkw_spec_op_t       op_o
);

  typedef logic [VaW-1:WinLsb] window_t;
  typedef logic [WinLsb:0] low_sum_t;

  // SLOT DECODE
  window_t        window;
  window_t        window_next;
  logic     [1:0] is_cond;
  logic     [1:0] takes;
  vaddr_t   [1:0] branch_pc;
  low_sum_t [1:0] low_sum;
  vaddr_t   [1:0] after_branch;
  logic     [1:0] backward;
  off_t           chosen_off;
  br_type_e       chosen_type;
  vaddr_t         chosen_target;

  // The address after a branch only carries into the window bits, so the
  // window increment is formed from pc_i alone and the slot picks it. This
  // keeps a full-width adder off the path of the BTB output.
  assign window      = pc_i[VaW-1:WinLsb];
  assign window_next = window + 1'b1;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      low_sum[s] = {1'b0, slot_i[s].off, 1'b0} + (slot_i[s].rvc ? low_sum_t'(2) : low_sum_t'(4));
      is_cond[s] = slot_i[s].valid && (slot_i[s].br_type == BR_COND);
      takes[s] = slot_i[s].valid && (!is_cond[s] || dir_i[s]);
      branch_pc[s] = slot_pc(pc_i, slot_i[s].off);
      after_branch[s] = {low_sum[s][WinLsb] ? window_next : window, low_sum[s][WinLsb-1:0]};
      backward[s] = slot_i[s].target < branch_pc[s];
    end
  end

  // END AND TARGET
  assign taken_o       = |takes;
  assign taken_slot_o  = !takes[0] && takes[1];
  assign chosen_off    = slot_i[taken_slot_o].off;
  assign chosen_type   = slot_i[taken_slot_o].br_type;
  assign chosen_target = slot_i[taken_slot_o].target;

  always_comb begin
    if (taken_o) begin
      end_off_o = chosen_off;
      target_o  = chosen_target;
    end else if (cut_i && slot_i[1].valid) begin
      end_off_o = slot_i[1].off;
      target_o  = after_branch[1];
    end else begin
      end_off_o = '1;
      target_o  = {window_next, {WinLsb{1'b0}}};
    end
  end

  // SPECULATIVE-STATE OPERATION
  // Fields that do not apply are zeroed so that two operations can be compared as vectors.
  logic   imli_clear;
  logic   imli_inc;
  vaddr_t taken_pc;

  assign taken_pc = branch_pc[taken_slot_o];

  always_comb begin
    imli_clear = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (is_cond[s] && !takes[s] && backward[s] && (slot_i[s].off <= end_off_o)) begin
        imli_clear = 1'b1;
      end
    end
  end

  assign imli_inc = taken_o && (chosen_type == BR_COND) && backward[taken_slot_o];

  always_comb begin
    op_o            = '0;
    op_o.valid      = taken_o || imli_clear;
    op_o.imli_clear = imli_clear;
    op_o.imli_inc   = imli_inc;
    if (taken_o) begin
      op_o.taken  = 1'b1;
      op_o.br_pc  = taken_pc;
      op_o.target = chosen_target;
      op_o.call   = is_call(chosen_type);
      op_o.ret    = chosen_type == BR_RET;
      if (op_o.call) begin
        op_o.ret_addr = after_branch[taken_slot_o];
      end
    end
  end

endmodule
