// Registered table writes and the log of recent ones that the FTQ applies to its saved values.
module bkw_ftq_snoop
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  bkw_btb_wr_t                          btb_wr_i,
    input  bkw_bim_wr_t                          bim_wr_i,
    input  bkw_tage_wr_t   [Cfg.tage_tables-1:0] tage_wr_i,
    // Only the group flags of the sweep are needed.
    // verilator lint_off UNUSEDSIGNAL
    input  bkw_sweep_t                           sweep_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                 write_i,        // the allocate entry is written
    input  logic                                 alloc_i,        // and the write allocates it
    input  bkw_ftq_entry_t                       write_entry_i,
    output bkw_btb_wr_t                          btb_o,          // writes of the last cycle
    output bkw_bim_wr_t                          bim_o,
    output bkw_tage_wr_t   [Cfg.tage_tables-1:0] tage_o,
    output bkw_ftq_entry_t                       fresh_entry_o   // entry of the last cycle, updated
);

  localparam int unsigned NumTables = Cfg.tage_tables;

  // A logged write serves the blocks that were in S1 or S2 when it landed. They
  // are the next two blocks written to the FTQ at most, so a write leaves the
  // log after two entries have taken it. Each table keeps its own log, because
  // the tables of one record can land in different cycles. The depth covers the
  // writes of one table that land while S2 waits for a free entry, which are
  // the pending ones and one more per entry trained meanwhile.
  localparam int unsigned LogDepth = 12;
  localparam int unsigned UsesNeeded = 2;

  typedef struct packed {
    logic [TageCtrW-1:0] ctr;
    logic                useful;
  } tage_low_t;

  typedef struct packed {
    logic [TageIdxW-1:0] row;
    logic [1:0]          lane_en;  // low column of slot 0 and slot 1
    tage_low_t [1:0]     data;
  } tage_log_t;

  // Only the low columns of the tagged tables are applied, and the valid bit
  // travels apart.
  // verilator lint_off UNUSEDSIGNAL
  function automatic tage_log_t tage_compress(bkw_tage_wr_t wr);
    tage_log_t result;
    result.lane_en = {wr.lane_en[2], wr.lane_en[0]};
    result.row     = wr.row;
    for (int unsigned s = 0; s < 2; s++) begin
      result.data[s].ctr    = wr.data[s].ctr;
      result.data[s].useful = wr.data[s].useful;
    end
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic bkw_tage_wr_t tage_expand(logic valid, tage_log_t slot);
    bkw_tage_wr_t result;
    result = '0;
    result.valid = valid;
    result.row = slot.row;
    result.lane_en[0] = slot.lane_en[0];
    result.lane_en[2] = slot.lane_en[1];
    for (int unsigned s = 0; s < 2; s++) begin
      result.data[s].ctr    = slot.data[s].ctr;
      result.data[s].useful = slot.data[s].useful;
    end
    return result;
  endfunction

  // WRITES OF THE LAST CYCLE
  logic alloc_q;  // an entry was allocated in the last cycle
  logic btb_valid_q;
  logic bim_valid_q;
  logic [NumTables-1:0] tage_valid_q;
  bkw_btb_wr_t btb_q;
  bkw_bim_wr_t bim_q;
  tage_log_t [NumTables-1:0] tage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      btb_valid_q <= 1'b0;
      bim_valid_q <= 1'b0;
      tage_valid_q <= '0;
    end else begin
      alloc_q <= alloc_i;
      btb_valid_q <= btb_wr_i.valid;
      bim_valid_q <= bim_wr_i.valid;
      for (int unsigned t = 0; t < NumTables; t++) begin
        tage_valid_q[t] <= tage_wr_i[t].valid && (tage_wr_i[t].lane_en[0] || tage_wr_i[t].lane_en[2]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (btb_wr_i.valid) begin
      btb_q <= btb_wr_i;
    end
    if (bim_wr_i.valid) begin
      bim_q <= bim_wr_i;
    end
    for (int unsigned t = 0; t < NumTables; t++) begin
      if (tage_wr_i[t].valid) begin
        tage_q[t] <= tage_compress(tage_wr_i[t]);
      end
    end
  end

  always_comb begin
    btb_o = btb_q;
    btb_o.valid = btb_valid_q;
    bim_o = bim_q;
    bim_o.valid = bim_valid_q;
    for (int unsigned t = 0; t < NumTables; t++) begin
      tage_o[t] = tage_expand(tage_valid_q[t], tage_q[t]);
    end
  end

  // LOGS
  // A sweep clears its tables without a shown write, so older writes must not
  // be applied to blocks that enter the FTQ from its first cycle on.
  logic [LogDepth-1:0] btb_log_valid;
  logic [LogDepth-1:0] bim_log_valid;
  logic [NumTables-1:0][LogDepth-1:0] tage_log_valid;
  bkw_btb_wr_t [LogDepth-1:0] btb_log;
  bkw_bim_wr_t [LogDepth-1:0] bim_log;
  tage_log_t [NumTables-1:0][LogDepth-1:0] tage_log;

  bkw_ftq_log #(
      .write_t   (bkw_btb_wr_t),
      .Depth     (LogDepth),
      .UsesNeeded(UsesNeeded)
  ) u_btb_log (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (btb_valid_q),
      .write_i(btb_o),
      .use_i  (alloc_q),
      .clear_i(sweep_i.active[GRP_BTB]),
      .valid_o(btb_log_valid),
      .write_o(btb_log)
  );

  bkw_ftq_log #(
      .write_t   (bkw_bim_wr_t),
      .Depth     (LogDepth),
      .UsesNeeded(UsesNeeded)
  ) u_bim_log (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (bim_valid_q),
      .write_i(bim_o),
      .use_i  (alloc_q),
      .clear_i(sweep_i.active[GRP_BIM]),
      .valid_o(bim_log_valid),
      .write_o(bim_log)
  );

  for (genvar t = 0; t < NumTables; t++) begin : gen_tage_log
    bkw_ftq_log #(
        .write_t   (tage_log_t),
        .Depth     (LogDepth),
        .UsesNeeded(UsesNeeded)
    ) u_log (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (tage_valid_q[t]),
        .write_i(tage_q[t]),
        .use_i  (alloc_q),
        .clear_i(sweep_i.active[GRP_TAGE]),
        .valid_o(tage_log_valid[t]),
        .write_o(tage_log[t])
    );
  end

  // NEWEST ENTRY
  // The entry written in the last cycle takes every logged write and the
  // writes of the last cycle, the newest of them for each field. Writes older
  // than its own reads change nothing, because the value they leave is the one
  // that the read saw or one that a later write replaces.
  bkw_ftq_entry_t fresh_entry_q;
  bkw_btb_wr_t [LogDepth:0] btb_source;
  bkw_bim_wr_t [LogDepth:0] bim_source;
  bkw_tage_wr_t [LogDepth:0][NumTables-1:0] tage_source;

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      fresh_entry_q <= write_entry_i;
    end
  end

  always_comb begin
    btb_source[0]  = btb_o;
    bim_source[0]  = bim_o;
    tage_source[0] = tage_o;
    for (int unsigned i = 0; i < LogDepth; i++) begin
      btb_source[i+1] = btb_log[i];
      btb_source[i+1].valid = btb_log_valid[i];
      bim_source[i+1] = bim_log[i];
      bim_source[i+1].valid = bim_log_valid[i];
      for (int unsigned t = 0; t < NumTables; t++) begin
        tage_source[i+1][t] = tage_expand(tage_log_valid[t][i], tage_log[t][i]);
      end
    end
  end

  bkw_ftq_patch #(
      .Cfg    (Cfg),
      .Sources(LogDepth + 1)
  ) u_fresh_patch (
      .entry_i(fresh_entry_q),
      .btb_i  (btb_source),
      .bim_i  (bim_source),
      .tage_i (tage_source),
      .entry_o(fresh_entry_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The logs count on no training write landing in a table under sweep
  a_no_btb_write_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_i.active[GRP_BTB] |-> !btb_wr_i.valid);

  a_no_bim_write_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_i.active[GRP_BIM] |-> !bim_wr_i.valid);

  for (genvar t = 0; t < NumTables; t++) begin : gen_tage_checks
    a_no_tage_write_in_sweep :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sweep_i.active[GRP_TAGE] |-> !tage_wr_i[t].valid);
  end
`endif

endmodule
