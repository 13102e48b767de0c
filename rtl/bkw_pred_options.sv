// Blocks of the four direction pairs with late slot targets, compared with the stage before.
module bkw_pred_options
  import bkw_pkg::*;
(
    input  vaddr_t             pc_i,
    input  bkw_slot_t    [1:0] slot_i,
    input  logic               cut_i,
    input  logic         [1:0] patch_en_i,         // the slot's target is replaced
    input  vaddr_t       [1:0] patch_target_i,
    input  logic               prev_taken_i,
    input  logic               prev_taken_slot_i,
    input  off_t               prev_end_off_i,
    input  vaddr_t             prev_target_i,
    input  bkw_spec_op_t       prev_op_i,
    output logic         [3:0] taken_o,
    output logic         [3:0] taken_slot_o,
    output off_t         [3:0] end_off_o,
    output vaddr_t       [3:0] target_o,
    output bkw_spec_op_t [3:0] op_o,
    output logic         [3:0] differs_o,
    output logic         [1:0] target_match_o      // the slot's final target is prev_target_i
);

  // REPLACED TARGETS
  // The replacement targets do not depend on the slot path, so their compares with the stage
  // before run beside it. Each option forms its block from the slot targets as read and only
  // swaps the target and its compare at the end, which keeps a multiplexer level off that path.
  logic [1:0] patch_differs;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      patch_differs[s] = (patch_target_i[s] != prev_target_i) ||
                         (patch_target_i[s] != prev_op_i.target);
      target_match_o[s] = patch_en_i[s] ? patch_target_i[s] == prev_target_i :
                                          slot_i[s].target == prev_target_i;
    end
  end

  // OPTIONS
  for (genvar d = 0; d < 4; d++) begin : g_option
    logic         form_taken;
    logic         form_taken_slot;
    off_t         form_end_off;
    vaddr_t       form_target;
    bkw_spec_op_t form_op;
    bkw_spec_op_t form_op_rest;
    bkw_spec_op_t prev_op_rest;
    logic         patched;
    logic         rest_differs;
    logic         target_differs;

    bkw_pred_form u_form (
        .pc_i        (pc_i),
        .slot_i      (slot_i),
        .dir_i       (2'(d)),
        .cut_i       (cut_i),
        .taken_o     (form_taken),
        .taken_slot_o(form_taken_slot),
        .end_off_o   (form_end_off),
        .target_o    (form_target),
        .op_o        (form_op)
    );

    assign patched = form_taken && patch_en_i[form_taken_slot];

    always_comb begin
      op_o[d] = form_op;
      target_o[d] = form_target;
      if (patched) begin
        op_o[d].target = patch_target_i[form_taken_slot];
        target_o[d]    = patch_target_i[form_taken_slot];
      end
    end

    // Compare without the targets
    always_comb begin
      form_op_rest = form_op;
      prev_op_rest = prev_op_i;
      form_op_rest.target = '0;
      prev_op_rest.target = '0;
    end

    assign rest_differs = (form_taken != prev_taken_i) || (form_taken_slot != prev_taken_slot_i) ||
                          (form_end_off != prev_end_off_i) || (form_op_rest != prev_op_rest);
    assign target_differs = (form_target != prev_target_i) || (form_op.target != prev_op_i.target);

    assign taken_o[d] = form_taken;
    assign taken_slot_o[d] = form_taken_slot;
    assign end_off_o[d] = form_end_off;
    assign differs_o[d] = rest_differs ||
                          (patched ? patch_differs[form_taken_slot] : target_differs);
  end

endmodule
