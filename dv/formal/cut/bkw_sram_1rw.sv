// Cut RAM whose read data is free in every cycle.
module bkw_sram_1rw #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Lanes = 1,
    parameter  int unsigned LaneW = 8,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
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

  // The outputs are left undriven here, and the script turns them into free values.
  logic unused_inputs;

  assign unused_inputs = ^{clk_i, rst_ni, ce_i, we_i, side_i, addr_i, lane_en_i, wdata_i,
                           pwr_off_i};

endmodule
