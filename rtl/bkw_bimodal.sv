// Bimodal direction table, one row of sixteen counters per fetch window.
module bkw_bimodal
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type rd_req_t = bkw_rd_req_t,
    parameter type wr_req_t = bkw_bim_wr_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // The table is untagged, so only the PC of a read is used.
    // verilator lint_off UNUSEDSIGNAL
    input  rd_req_t      rd_i,
    // verilator lint_on UNUSEDSIGNAL
    output bkw_bim_row_t row_o,
    input  wr_req_t      wr_i,
    input  bkw_sweep_t   sweep_i,
    output logic         busy_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankRows = Cfg.bim_entries / (Cfg.block_bytes / 2) / NumBanks;
  localparam int unsigned RowW = $clog2(BankRows);
  localparam bkw_bim_row_t RowInit = {BimLanes{BimLaneInit}};

  typedef logic [BimIdxW-1:0] row_idx_t;
  typedef logic [RowW-1:0] row_t;

  // REQUEST DECODE
  logic     sweep_on;
  logic     sweep_row_ok;
  logic     read_en;
  logic     write_en;
  row_idx_t rd_idx;
  logic     rd_bank;
  logic     wr_bank;
  row_t     rd_row;
  row_t     wr_row;

  assign sweep_on = sweep_i.active[GRP_BIM];
  // Sweep rows run past the bank depth, and those cycles leave the banks idle.
  assign sweep_row_ok = (sweep_i.row >> RowW) == '0;
  assign read_en = rd_i.valid && !sweep_on;
  assign write_en = wr_i.valid && !sweep_on;
  assign rd_idx = bim_row(rd_i.pc);
  assign rd_bank = rd_idx[0];
  assign rd_row = rd_idx[BimIdxW-1:1];
  assign wr_bank = wr_i.row[0];
  assign wr_row = wr_i.row[BimIdxW-1:1];

  // ARRAYS
  bkw_bim_row_t [NumBanks-1:0] bank_rdata;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic bank_read;
    logic bank_write;
    logic ram_ce;
    row_t ram_addr;
    logic [BimLanes-1:0] lane_en;
    bkw_bim_row_t wdata;
    bkw_bim_row_t unused_side_rdata;

    assign bank_read = read_en && (rd_bank == 1'(bank));
    assign bank_write = (sweep_on && sweep_row_ok) || (write_en && (wr_bank == 1'(bank)));
    assign ram_ce = bank_read || bank_write;
    assign ram_addr = sweep_on ? sweep_i.row[RowW-1:0] : (bank_write ? wr_row : rd_row);
    assign lane_en = sweep_on ? '1 : wr_i.lane_en;
    assign wdata = sweep_on ? RowInit : wr_i.data;

    bkw_sram_1rw #(
        .Depth(BankRows),
        .Lanes(BimLanes),
        .LaneW(BimLaneW)
    ) u_sram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .ce_i        (ram_ce),
        .we_i        (bank_write),
        .side_i      (1'b0),
        .addr_i      (ram_addr),
        .lane_en_i   (lane_en),
        .wdata_i     (wdata),
        .rdata_o     (bank_rdata[bank]),
        .side_rdata_o(unused_side_rdata),
        .pwr_off_i   (1'b0)
    );
  end

  // READ REGISTER
  logic rd_seen_q;
  logic row_valid_q;
  logic bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_seen_q   <= 1'b0;
      row_valid_q <= 1'b0;
      bank_q      <= 1'b0;
    end else begin
      rd_seen_q <= rd_i.valid;
      // A sweep voids the held row, and S1 then sees initial lanes until the next read.
      if (rd_i.valid || sweep_on) begin
        row_valid_q <= read_en;
      end
      if (read_en) begin
        bank_q <= rd_bank;
      end
    end
  end

  // The flag voids the row from the second sweep cycle on. In the first one the block held in S1
  // read before the sweep, and it must see initial lanes too.
  logic row_live;

  assign row_live = row_valid_q && !sweep_on;

  assign row_o  = row_live ? bank_rdata[bank_q] : RowInit;
  assign busy_o = rd_i.valid || wr_i.valid || sweep_on || rd_seen_q;

  // Power-down, training and flush-by-ASID fields are not used by this table yet
  logic unused_sweep;

  assign unused_sweep = ^{sweep_i.off, sweep_i.drop, sweep_i.asid_only, sweep_i.asid_hash};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (BankRows <= (1 << SweepRowW))
    else $fatal(1, "bimodal bank deeper than the sweep row range");
  end

  a_bank_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_i.valid && wr_i.valid) |-> (rd_bank != wr_bank))
  else $error("bimodal read and write hit the same bank");
`endif

endmodule
