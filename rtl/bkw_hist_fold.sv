// One folded history advanced by a two-bit insertion.
module bkw_hist_fold #(
    parameter int unsigned Width = 10,
    parameter int unsigned Len   = 4
) (
    input  logic             push_i,
    input  logic [Width-1:0] fold_i,
    input  logic [      1:0] bits_i,   // {b1, b0}
    input  logic [      1:0] leave_i,  // {with b1, with b0}
    output logic [Width-1:0] fold_o
);

  // REMOVAL POSITIONS
  // The bit leaving with b0 is shifted once more by the b1 insertion, so it
  // is removed one position above the one leaving with b1.
  localparam int unsigned PosLate = Len % Width;
  localparam int unsigned PosEarly = (Len + 1) % Width;

  // TWO SHIFTS IN ONE STEP
  logic [Width-1:0] pushed;

  always_comb begin
    pushed = {fold_i[Width-3:0], fold_i[Width-1-:2]};
    pushed[0] = pushed[0] ^ bits_i[1];
    pushed[1] = pushed[1] ^ bits_i[0];
    pushed[PosLate] = pushed[PosLate] ^ leave_i[1];
    pushed[PosEarly] = pushed[PosEarly] ^ leave_i[0];
  end

  assign fold_o = push_i ? pushed : fold_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Width < 3) begin : gen_width_check
    $error("bkw_hist_fold needs a width of at least 3");
  end
`endif

endmodule
