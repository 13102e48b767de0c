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
    input  rd_t        veto_rd_i,    // micro-BTB veto read of S0
    output resp_t      veto_resp_o,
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
  // Packed arrays keep synthesis from taking the 8,192 tag bits for a RAM
  logic [Entries-1:0]       valid_q;
  tag_t [Entries-1:0]       tag_q;
  logic [Entries-1:0][1:0]  dir_q;
  logic [Entries-1:0]       stable_q;

  // READS
  // Both reads are combinational. The S1 read goes to S0's payload, and the veto read to the
  // micro-BTB hit beside it. Without a hit the directions and the stable bit are zero, so no
  // unwritten entry reaches a stage.
  rd_t   [1:0] port_rd;
  resp_t [1:0] port_resp;

  assign port_rd[0] = rd_i;
  assign port_rd[1] = veto_rd_i;

  for (genvar p = 0; p < 2; p++) begin : gen_read
    idx_t idx;
    logic hit;

    assign idx = port_rd[p].idx;
    assign hit = port_rd[p].valid && valid_q[idx] && (tag_q[idx] == port_rd[p].tag);

    always_comb begin
      port_resp[p] = '0;
      port_resp[p].hit = hit;
      port_resp[p].dir = hit ? dir_q[idx] : 2'b00;
      port_resp[p].stable = hit && stable_q[idx];
    end
  end

  assign resp_o      = port_resp[0];
  assign veto_resp_o = port_resp[1];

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
  logic wr_repeats;  // the entry already holds this block with the same directions

  assign clear = sweep_i.active[GRP_BTB];
  assign wr_idx = wr_q.idx;
  assign wr_repeats = valid_q[wr_idx] && (tag_q[wr_idx] == wr_q.tag) && (dir_q[wr_idx] == wr_q.dir);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else if (wr_valid_q) begin
      valid_q[wr_idx] <= 1'b1;
    end
  end

  // Tags, directions and stable bits have no reset because the valid bits guard every read
  // of them.
  always_ff @(posedge clk_i) begin
    if (wr_valid_q) begin
      tag_q[wr_idx]    <= wr_q.tag;
      dir_q[wr_idx]    <= wr_q.dir;
      stable_q[wr_idx] <= wr_repeats;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Entries != (1 << S1DirIdxW)) begin : gen_size_check
    $error("bkw_s1_dir: the table size must match S1DirIdxW");
  end

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rd_i.valid, veto_rd_i.valid, wr_i.valid, wr_valid_q, clear, valid_q}
  ))
  else $error("S1 direction table control unknown");

  a_known_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_i.valid |-> !$isunknown(
      {rd_i.idx, rd_i.tag}
  ))
  else $error("S1 direction table read address unknown");

  a_known_veto_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) veto_rd_i.valid |-> !$isunknown(
      {veto_rd_i.idx, veto_rd_i.tag}
  ))
  else $error("S1 direction table veto read address unknown");

  a_known_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_q |-> !$isunknown(wr_q))
  else $error("S1 direction table write unknown");

  a_sweep_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear |=> valid_q == '0)
  else $error("S1 direction table holds a valid entry after a sweep cycle");

  a_hit_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_o.hit |-> rd_i.valid)
  else $error("S1 direction table hit without a read");

  a_veto_hit_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) veto_resp_o.hit |-> veto_rd_i.valid)
  else $error("S1 direction table veto hit without a read");

  a_hit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_o.hit |-> !$isunknown(
      {resp_o.dir, resp_o.stable}
  ))
  else $error("S1 direction table hit on an entry without directions");

  a_veto_hit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) veto_resp_o.hit |-> !$isunknown(
      {veto_resp_o.dir, veto_resp_o.stable}
  ))
  else $error("S1 direction table veto hit on an entry without directions");
`endif

endmodule
