// Single-port RAM with per-lane write enables, on flops or ASAP7 macros.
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

  // MACRO SHAPES
  // The shape functions run only at elaboration, so they are left out of coverage.
  // verilator coverage_off
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned NumShapes = 15;
  localparam int unsigned MacroOverheadBits = 4096;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 2048;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 64;
      5: return 64;
      6: return 64;
      7: return 64;
      8: return 128;
      9: return 256;
      10: return 256;
      11: return 32;
      12: return 512;
      13: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 39;
      1: return 256;
      2: return 32;
      3: return 34;
      4: return 21;
      5: return 25;
      6: return 256;
      7: return 28;
      8: return 64;
      9: return 128;
      10: return 64;
      11: return 46;
      12: return 8;
      13: return 20;
      default: return 22;
    endcase
  endfunction

  function automatic int unsigned shape_rows(int unsigned shape);
    return (Depth + shape_depth(shape) - 1) / shape_depth(shape);
  endfunction

  function automatic int unsigned shape_cols(int unsigned shape);
    return (LaneW + shape_width(shape) - 1) / shape_width(shape);
  endfunction

  // Lowest cost per lane, then fewest macros. A macro's periphery is charged as
  // MacroOverheadBits cells, to avoid columns of many tiny macros.
  function automatic int unsigned pick_shape();
    int unsigned best = 0;
    int unsigned best_bits = 0;
    int unsigned best_count = 0;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      int unsigned count = shape_rows(shape) * shape_cols(shape);
      int unsigned bits = count * (shape_depth(shape) * shape_width(shape) + MacroOverheadBits);
      if (shape == 0 || bits < best_bits || (bits == best_bits && count < best_count)) begin
        best = shape;
        best_bits = bits;
        best_count = count;
      end
    end
    return best;
  endfunction
  // verilator coverage_on

  localparam int unsigned TotalBits = Depth * Lanes * LaneW;
  localparam bit UseMacros = TotalBits > FlopMaxBits;

  localparam int unsigned Shape = pick_shape();
  localparam int unsigned MacroDepth = shape_depth(Shape);
  localparam int unsigned MacroWidth = shape_width(Shape);
  localparam int unsigned Rows = shape_rows(Shape);
  localparam int unsigned Cols = shape_cols(Shape);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowSlots = 1 << RowW;  // read mux inputs, unused ones tied off

  logic read;
  logic main_read;  // a read that rdata_o shows
  logic side_read;
  logic write;

  assign read = ce_i & ~we_i;
  assign main_read = read & ~side_i;
  assign side_read = read & side_i;
  assign write = ce_i & we_i;

  logic [Lanes*LaneW-1:0] raw_rdata;
  logic [Lanes*LaneW-1:0] raw_side_rdata;
  logic macro_enabled;  // some macro or the flop array sees an enable

  if (UseMacros) begin : gen_macros
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] rd_row_q;
    logic rd_valid_q;
    logic [Lanes*LaneW-1:0] hold_q;
    logic [Lanes-1:0][RowSlots-1:0][Cols*MacroWidth-1:0] macro_rdata;
    logic [Lanes*LaneW-1:0] macro_lane_rdata;
    logic [Lanes-1:0][Rows-1:0] macro_ce_all;

    // ADDRESS SPLIT
    if (AddrW > MacroAddrW) begin : gen_rows
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row = RowW'(addr_i[AddrW-1:MacroAddrW]);
    end else begin : gen_one_row
      assign macro_addr = MacroAddrW'(addr_i);
      assign row = '0;
    end

    // MACRO ARRAY
    for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
      logic [Cols*MacroWidth-1:0] lane_wdata;
      assign lane_wdata = (Cols * MacroWidth)'(wdata_i[lane*LaneW+:LaneW]);

      for (genvar r = 0; r < Rows; r++) begin : gen_row
        logic macro_ce;
        assign macro_ce = (read | (write & lane_en_i[lane])) & (row == RowW'(r));
        assign macro_ce_all[lane][r] = macro_ce;

        for (genvar c = 0; c < Cols; c++) begin : gen_col
          logic [MacroWidth-1:0] wd;
          logic [MacroWidth-1:0] rd;
          assign wd = lane_wdata[c*MacroWidth+:MacroWidth];
          assign macro_rdata[lane][r][c*MacroWidth+:MacroWidth] = rd;

          case (Shape)
            0: begin : gen_2048x39
              fakeram7_2048x39 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            1: begin : gen_256x256
              fakeram7_256x256 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            2: begin : gen_256x32
              fakeram7_256x32 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            3: begin : gen_256x34
              fakeram7_256x34 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            4: begin : gen_64x21
              fakeram7_64x21 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            5: begin : gen_64x25
              fakeram7_64x25 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            6: begin : gen_64x256
              fakeram7_64x256 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            7: begin : gen_64x28
              fakeram7_64x28 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            8: begin : gen_128x64
              fakeram7_128x64 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            9: begin : gen_256x128
              fakeram_256x128 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            10: begin : gen_256x64
              fakeram_256x64 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            11: begin : gen_32x46
              fakeram_32x46 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            12: begin : gen_512x8
              fakeram_512x8 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            13: begin : gen_64x20
              fakeram_64x20 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            default:
            begin : gen_64x22
              fakeram_64x22 u_ram (
                  .clk    (clk_i),
                  .ce_in  (macro_ce),
                  .we_in  (we_i),
                  .addr_in(macro_addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
          endcase
        end
      end

      for (genvar r = Rows; r < RowSlots; r++) begin : gen_unused_row
        assign macro_rdata[lane][r] = '0;
      end

      assign macro_lane_rdata[lane*LaneW+:LaneW] = macro_rdata[lane][rd_row_q][LaneW-1:0];
    end

    // READ HOLD
    // The macros drive no defined data after a write or an idle cycle, so the
    // last read is kept in a register and muxed in behind the macro output.
    // A side read leaves rd_valid_q low, so rdata_o shows the hold register
    // while side_rdata_o takes the macro output.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_valid_q <= 1'b0;
        rd_row_q   <= '0;
      end else begin
        rd_valid_q <= main_read;
        if (read) rd_row_q <= row;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q <= '0;
      end else if (rd_valid_q) begin
        hold_q <= macro_lane_rdata;
      end
    end

    assign raw_rdata = rd_valid_q ? macro_lane_rdata : hold_q;
    assign raw_side_rdata = macro_lane_rdata;
    assign macro_enabled = macro_ce_all != '0;

  end else begin : gen_flops
    logic [Lanes-1:0][LaneW-1:0] mem_q[Depth];
    logic [Lanes*LaneW-1:0] rdata_q;
    logic [Lanes*LaneW-1:0] side_rdata_q;

    // FLOP ARRAY
    always_ff @(posedge clk_i) begin
      if (write) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (lane_en_i[lane]) mem_q[addr_i][lane] <= wdata_i[lane*LaneW+:LaneW];
        end
      end
    end

    // Side reads load their own register, so rdata_q keeps the read before
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rdata_q <= '0;
      end else if (main_read) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        side_rdata_q <= '0;
      end else if (side_read) begin
        side_rdata_q <= mem_q[addr_i];
      end
    end

    assign raw_rdata = rdata_q;
    assign raw_side_rdata = side_rdata_q;
    assign macro_enabled = ce_i;
  end

`ifndef SYNTHESIS
  // POWER LOSS MODEL
  // Contents lost while off are tracked here rather than in the array, so the
  // same model covers the flops, the macro models and a macro netlist.
  logic [Lanes-1:0] lost_q[Depth];
  logic [Lanes-1:0] rd_lost_q;
  logic [Lanes-1:0] side_lost_q;
  logic [Lanes*LaneW-1:0] lost_mask;
  logic [Lanes*LaneW-1:0] side_lost_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q      <= '{default: '0};
      rd_lost_q   <= '0;
      side_lost_q <= '0;
    end else begin
      if (pwr_off_i) begin
        lost_q <= '{default: '1};
      end else if (write) begin
        lost_q[addr_i] <= lost_q[addr_i] & ~lane_en_i;
      end
      if (main_read) rd_lost_q <= lost_q[addr_i];
      if (side_read) side_lost_q <= lost_q[addr_i];
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lost
    assign lost_mask[lane*LaneW+:LaneW] = {LaneW{rd_lost_q[lane]}};
    assign side_lost_mask[lane*LaneW+:LaneW] = {LaneW{side_lost_q[lane]}};
  end

  assign rdata_o = (raw_rdata & ~lost_mask) | (lost_mask & {(Lanes * LaneW) {1'bx}});
  assign side_rdata_o = (raw_side_rdata & ~side_lost_mask) |
      (side_lost_mask & {(Lanes * LaneW) {1'bx}});

  // ASSERTIONS
  ctrl_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({ce_i, pwr_off_i}))
  else $error("bkw_sram_1rw: X on ce_i or pwr_off_i");

  access_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ce_i |-> !$isunknown(
      {we_i, side_i, addr_i}
  ))
  else $error("bkw_sram_1rw: X on we_i, side_i or addr_i during an access");

  side_is_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ce_i && side_i) |-> !we_i)
  else $error("bkw_sram_1rw: side_i with a write");

  lanes_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> !$isunknown(lane_en_i))
  else $error("bkw_sram_1rw: X on lane_en_i during a write");

  addr_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ce_i |-> 32'(addr_i) < Depth)
  else $error("bkw_sram_1rw: address out of range");

  no_access_off_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pwr_off_i |-> !ce_i)
  else $error("bkw_sram_1rw: access while powered off");

  no_macro_enable_off_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pwr_off_i |-> !macro_enabled)
  else $error("bkw_sram_1rw: macro enabled while powered off");
`else
  assign rdata_o = raw_rdata;
  assign side_rdata_o = raw_side_rdata;
`endif

endmodule
