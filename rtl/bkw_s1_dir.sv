// S1 direction table of the final directions that S2 gave each block under its path.
module bkw_s1_dir
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type rd_t = bkw_s1_dir_rd_t,
    parameter type resp_t = bkw_s1_dir_resp_t,
    parameter type wr_t = bkw_s1_dir_wr_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  rd_t        rd_i,
    output resp_t      resp_o,
    input  wr_t        wr_i,
    // Only the BTB group of the sweep is read.
    // verilator lint_off UNUSEDSIGNAL
    input  bkw_sweep_t sweep_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned Entries = Cfg.s1_dir_entries;

  typedef logic [S1DirIdxW-1:0] idx_t;
  typedef logic [S1DirTagW-1:0] tag_t;

  // STATE
  logic [Entries-1:0] valid_q;
  tag_t               tag_q   [Entries];
  logic [        1:0] dir_q   [Entries];

  // READ
  // The read is combinational, and S0 registers the result with its block for S1. The
  // directions are zero without a hit, so no unwritten entry reaches the stage payload.
  idx_t rd_idx;
  logic rd_hit;

  assign rd_idx = rd_i.idx;
  assign rd_hit = rd_i.valid && valid_q[rd_idx] && (tag_q[rd_idx] == rd_i.tag);

  always_comb begin
    resp_o = '0;
    resp_o.hit = rd_hit;
    resp_o.dir = rd_hit ? dir_q[rd_idx] : 2'b00;
  end

  // WRITE REGISTER
  // The write from S2 is registered, so a block written to the FTQ in one cycle is seen by
  // reads two cycles later.
  logic wr_valid_q;
  // The valid field of the payload copy is replaced by wr_valid_q.
  // verilator lint_off UNUSEDSIGNAL
  wr_t  wr_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_i.valid) begin
      wr_q <= wr_i;
    end
  end

  // UPDATE
  // Every cycle of a sweep of the BTB group, a flush by ASID included, clears every valid bit,
  // which also drops the write that lands in it.
  logic clear;
  idx_t wr_idx;

  assign clear  = sweep_i.active[GRP_BTB];
  assign wr_idx = wr_q.idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else if (wr_valid_q) begin
      valid_q[wr_idx] <= 1'b1;
    end
  end

  // Tags and directions have no reset because the valid bits guard every read of them.
  always_ff @(posedge clk_i) begin
    if (wr_valid_q) begin
      tag_q[wr_idx] <= wr_q.tag;
      dir_q[wr_idx] <= wr_q.dir;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Entries != (1 << S1DirIdxW)) begin : gen_size_check
    $error("bkw_s1_dir: the table size must match S1DirIdxW");
  end

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rd_i.valid, wr_i.valid, wr_valid_q, clear, valid_q}
  ))
  else $error("S1 direction table control unknown");

  a_known_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_i.valid |-> !$isunknown(
      {rd_i.idx, rd_i.tag}
  ))
  else $error("S1 direction table read address unknown");

  a_known_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_q |-> !$isunknown(wr_q))
  else $error("S1 direction table write unknown");

  a_sweep_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear |=> valid_q == '0)
  else $error("S1 direction table holds a valid entry after a sweep cycle");

  a_hit_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_o.hit |-> rd_i.valid)
  else $error("S1 direction table hit without a read");

  a_hit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_o.hit |-> !$isunknown(resp_o.dir))
  else $error("S1 direction table hit on an entry without directions");
`endif

endmodule
