// RAM wrapper stand-in whose read data come from registers that the proof leaves free.
module bkw_sram_1rw #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Lanes = 1,
    parameter  int unsigned LaneW = 8,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   ce_i,
    input  logic                   we_i,
    input  logic                   side_i,
    input  logic [      AddrW-1:0] addr_i,
    input  logic [      Lanes-1:0] lane_en_i,
    input  logic [Lanes*LaneW-1:0] wdata_i,
    output logic [Lanes*LaneW-1:0] rdata_o,
    output logic [Lanes*LaneW-1:0] side_rdata_o,
    input  logic                   pwr_off_i
);

  // Every register is a cut point of the proof, so its value is any value on both sides
  logic [Lanes*LaneW-1:0] rdata_q;
  logic [Lanes*LaneW-1:0] side_rdata_q;

  always_ff @(posedge clk_i) begin
    rdata_q      <= wdata_i ^ {(Lanes * LaneW) {ce_i ^ we_i ^ side_i ^ pwr_off_i ^ rst_ni}} ^
        {(Lanes * LaneW) {^{addr_i, lane_en_i}}};
    side_rdata_q <= rdata_q;
  end

  assign rdata_o      = rdata_q;
  assign side_rdata_o = side_rdata_q;

endmodule
