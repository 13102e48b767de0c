// IMLI outcome history, read in S0 for the whole window and written by training.
module bkw_imli
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type wr_t = bkw_imli_wr_t,
    parameter type sweep_t = bkw_sweep_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  vaddr_t                   rd_pc_i,
    input  imli_t                    rd_imli_i,
    output logic   [OhPositions-1:0] oh_o,
    input  logic                     train_i,
    // Training reads the block, the outcomes and the IMLI counter of the checkpoint.
    // verilator lint_off UNUSEDSIGNAL
    input  entry_t                   entry_i,
    // verilator lint_on UNUSEDSIGNAL
    output wr_t                      wr_o,
    input  sweep_t                   sweep_i,
    output logic                     busy_o
);

  localparam int unsigned Entries = Cfg.imli_oh_entries;
  localparam int unsigned NumSlots = 2;

  typedef logic [ImliOhIdxW-1:0] index_t;

  // HISTORY
  logic [Entries-1:0] history_q;

  // S0 READ
  always_comb begin
    for (int unsigned k = 0; k < OhPositions; k++) begin
      oh_o[k] = history_q[imli_oh_index(rd_pc_i, 3'(k), rd_imli_i)];
    end
  end

  // TRAINING WRITES
  logic swept;

  assign swept = sweep_i.active[GRP_SC];

  always_comb begin
    wr_o = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      off_t off;
      off = entry_i.block.slot[s].off;
      wr_o.en[s] = train_i && !swept && entry_i.block.slot[s].valid &&
                   (entry_i.block.slot[s].br_type == BR_COND) && entry_i.outcome.slot[s].valid &&
                   trained_off(off, entry_i.block.end_off, entry_i.outcome.trap);
      wr_o.idx[s] = imli_oh_index(entry_i.block.start_pc, off[OffW-1:1], entry_i.ckpt.imli);
      wr_o.taken[s] = entry_i.outcome.slot[s].taken;
    end
  end

  // Slot 1 is applied after slot 0, so it wins on a shared index. A sweep clears one entry
  // per cycle, in its first 256 cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (swept) begin
      history_q[index_t'(sweep_i.row)] <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (wr_o.en[s]) begin
          history_q[wr_o.idx[s]] <= wr_o.taken[s];
        end
      end
    end
  end

  assign busy_o = wr_o.en != '0;

  // The parking, drop and ASID fields of the sweep are left unread. The update engine lowers
  // train_i while the corrector group is parked or dropped, and the history holds no ASID.
  logic unused_sweep;

  assign unused_sweep = ^{sweep_i.off, sweep_i.drop, sweep_i.asid_only, sweep_i.asid_hash};

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Entries != (1 << ImliOhIdxW)) begin : gen_size_check
    $error("bkw_imli: the history size must match ImliOhIdxW");
  end

  a_no_write_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swept |-> wr_o.en == '0);

  a_known_train :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({train_i, wr_o.en}));
`endif

endmodule
