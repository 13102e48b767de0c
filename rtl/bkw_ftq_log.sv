// Recent landed writes of one table, kept until the blocks that read before them are in the FTQ.
module bkw_ftq_log #(
    parameter type         write_t    = logic,
    parameter int unsigned Depth      = 12,
    parameter int unsigned UsesNeeded = 2
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,   // a write landed in the last cycle
    input  write_t             write_i,
    input  logic               use_i,    // an entry took the log in this cycle
    input  logic               clear_i,  // the table is swept
    output logic   [Depth-1:0] valid_o,  // index 0 is the newest
    output write_t [Depth-1:0] write_o
);

  typedef logic [$clog2(UsesNeeded + 1)-1:0] uses_t;

  // Every use counts on every slot, so uses never decrease towards the older
  // slots and the slots that are done sit at the top.
  write_t [Depth-1:0] write_q;
  logic   [Depth-1:0] valid_q;
  uses_t  [Depth-1:0] uses_q;
  logic   [Depth-1:0] valid_next;
  uses_t  [Depth-1:0] uses_next;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      uses_next[i]  = uses_q[i] + uses_t'(use_i && valid_q[i]);
      valid_next[i] = valid_q[i] && !clear_i && (uses_next[i] != uses_t'(UsesNeeded));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      uses_q  <= '0;
    end else if (push_i) begin
      for (int unsigned i = 1; i < Depth; i++) begin
        valid_q[i] <= valid_next[i-1];
        uses_q[i]  <= uses_next[i-1];
      end
      valid_q[0] <= !clear_i;
      uses_q[0]  <= '0;
    end else begin
      valid_q <= valid_next;
      uses_q  <= uses_next;
    end
  end

  // Data needs no reset because every slot is guarded by its valid bit
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      for (int unsigned i = 1; i < Depth; i++) begin
        write_q[i] <= write_q[i-1];
      end
      write_q[0] <= write_i;
    end
  end

  assign valid_o = valid_q;
  assign write_o = write_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A write leaves early only if the log is too shallow
  a_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !valid_next[Depth-1])
  else $error("a logged table write was dropped before the FTQ took it");

  // Live slots form one run from slot 0
  a_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q & (valid_q + 1'b1)) == '0)
  else $error("the log holds a gap");
`endif

endmodule
