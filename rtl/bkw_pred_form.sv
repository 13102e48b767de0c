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

  // SLOT DECODE
  logic     [1:0] is_cond;
  logic     [1:0] takes;
  vaddr_t   [1:0] branch_pc;
  logic     [1:0] backward;
  off_t           chosen_off;
  br_type_e       chosen_type;
  logic           chosen_rvc;
  vaddr_t         chosen_target;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      is_cond[s]   = slot_i[s].valid && (slot_i[s].br_type == BR_COND);
      takes[s]     = slot_i[s].valid && (!is_cond[s] || dir_i[s]);
      branch_pc[s] = slot_pc(pc_i, slot_i[s].off);
      backward[s]  = slot_i[s].target < branch_pc[s];
    end
  end

  // END AND TARGET
  assign taken_o       = |takes;
  assign taken_slot_o  = !takes[0] && takes[1];
  assign chosen_off    = slot_i[taken_slot_o].off;
  assign chosen_type   = slot_i[taken_slot_o].br_type;
  assign chosen_rvc    = slot_i[taken_slot_o].rvc;
  assign chosen_target = slot_i[taken_slot_o].target;

  always_comb begin
    if (taken_o) begin
      end_off_o = chosen_off;
      target_o  = chosen_target;
    end else if (cut_i && slot_i[1].valid) begin
      end_off_o = slot_i[1].off;
      target_o  = after_insn(branch_pc[1], slot_i[1].rvc);
    end else begin
      end_off_o = '1;
      target_o  = next_window(pc_i);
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
      op_o.call   = (chosen_type == BR_CALL) || (chosen_type == BR_INDCALL);
      op_o.ret    = chosen_type == BR_RET;
      if (op_o.call) begin
        op_o.ret_addr = after_insn(taken_pc, chosen_rvc);
      end
    end
  end

endmodule
