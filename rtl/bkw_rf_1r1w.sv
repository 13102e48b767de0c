// Register file with one read and one write port, on flops or ASAP7 macros.
module bkw_rf_1r1w #(
    parameter  int unsigned Depth = 32,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i
);

  // Read data follows in the next cycle and is held until the next read. A
  // read and a write of one address in the same cycle return the old word.

  // MACRO SHAPES
  // The shape functions run only at elaboration, so they are left out of coverage.
  // verilator coverage_off
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned NumShapes = 3;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 128;
      1: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 64;
      1: return 46;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_rows(int unsigned shape);
    return (Depth + shape_depth(shape) - 1) / shape_depth(shape);
  endfunction

  function automatic int unsigned shape_cols(int unsigned shape);
    return (Width + shape_width(shape) - 1) / shape_width(shape);
  endfunction

  // Fewest macro bits, then fewest macros
  function automatic int unsigned pick_shape();
    int unsigned best = 0;
    int unsigned best_bits = 0;
    int unsigned best_count = 0;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      int unsigned count = shape_rows(shape) * shape_cols(shape);
      int unsigned bits = count * shape_depth(shape) * shape_width(shape);
      if (shape == 0 || bits < best_bits || (bits == best_bits && count < best_count)) begin
        best = shape;
        best_bits = bits;
        best_count = count;
      end
    end
    return best;
  endfunction
  // verilator coverage_on

  localparam int unsigned TotalBits = Depth * Width;
  localparam bit UseMacros = TotalBits > FlopMaxBits;

  localparam int unsigned Shape = pick_shape();
  localparam int unsigned MacroDepth = shape_depth(Shape);
  localparam int unsigned MacroWidth = shape_width(Shape);
  localparam int unsigned Rows = shape_rows(Shape);
  localparam int unsigned Cols = shape_cols(Shape);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowSlots = 1 << RowW;  // read mux inputs, unused ones tied off

  if (UseMacros) begin : gen_macros
    logic [MacroAddrW-1:0] macro_raddr;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] rd_row_q;
    logic rd_valid_q;
    logic [Width-1:0] hold_q;
    logic [Cols*MacroWidth-1:0] padded_wdata;
    logic [RowSlots-1:0][Cols*MacroWidth-1:0] macro_rdata;
    logic [Width-1:0] row_rdata;

    // ADDRESS SPLIT
    if (AddrW > MacroAddrW) begin : gen_rows
      assign macro_raddr = raddr_i[MacroAddrW-1:0];
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
      assign read_row = RowW'(raddr_i[AddrW-1:MacroAddrW]);
      assign write_row = RowW'(waddr_i[AddrW-1:MacroAddrW]);
    end else begin : gen_one_row
      assign macro_raddr = MacroAddrW'(raddr_i);
      assign macro_waddr = MacroAddrW'(waddr_i);
      assign read_row = '0;
      assign write_row = '0;
    end

    assign padded_wdata = (Cols * MacroWidth)'(wdata_i);

    // MACRO ARRAY
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic macro_ren;
      logic macro_wen;
      assign macro_ren = re_i & (read_row == RowW'(r));
      assign macro_wen = we_i & (write_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;
        assign wd = padded_wdata[c*MacroWidth+:MacroWidth];
        assign macro_rdata[r][c*MacroWidth+:MacroWidth] = rd;

        case (Shape)
          0: begin : gen_128x64
            fakeregfile_128x64 u_rf (
                .wclk     (clk_i),
                .wen_in   (macro_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (macro_ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd)
            );
          end
          1: begin : gen_32x46
            fakeregfile_32x46 u_rf (
                .wclk     (clk_i),
                .wen_in   (macro_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (macro_ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd)
            );
          end
          default:
          begin : gen_64x64
            fakeregfile_64x64 u_rf (
                .wclk     (clk_i),
                .wen_in   (macro_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (macro_ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd)
            );
          end
        endcase
      end
    end

    for (genvar r = Rows; r < RowSlots; r++) begin : gen_unused_row
      assign macro_rdata[r] = '0;
    end

    assign row_rdata = macro_rdata[rd_row_q][Width-1:0];

    // READ HOLD
    // The macro output is not defined after a cycle without a read, so the
    // last read is kept in a register and muxed in behind the macro output.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_valid_q <= 1'b0;
        rd_row_q   <= '0;
      end else begin
        rd_valid_q <= re_i;
        if (re_i) rd_row_q <= read_row;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q <= '0;
      end else if (rd_valid_q) begin
        hold_q <= row_rdata;
      end
    end

    assign rdata_o = rd_valid_q ? row_rdata : hold_q;

  end else begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // FLOP ARRAY
    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rdata_q <= '0;
      end else if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  ctrl_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({re_i, we_i}))
  else $error("bkw_rf_1r1w: X on re_i or we_i");

  raddr_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> !$isunknown(raddr_i))
  else $error("bkw_rf_1r1w: X on raddr_i during a read");

  waddr_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !$isunknown(waddr_i))
  else $error("bkw_rf_1r1w: X on waddr_i during a write");

  raddr_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < Depth)
  else $error("bkw_rf_1r1w: read address out of range");

  waddr_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < Depth)
  else $error("bkw_rf_1r1w: write address out of range");
`endif

endmodule
