// Reset synchronizer with asynchronous assertion and synchronous release.
module bkw_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_en_i,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // Test mode drives the raw reset so scan can control it
  assign rst_no = test_en_i ? rst_ni : sync_q[1];

endmodule
