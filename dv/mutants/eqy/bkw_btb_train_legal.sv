// BTB training fed only with entries the FTQ can deliver, with a registered write.
module bkw_btb_train_legal
  import bkw_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  bkw_ftq_entry_t                            entry_i,
    input  bkw_btb_wr_t    [BKW_CFG.updq_entries-1:0] fwd_i,
    output bkw_btb_wr_t                               wr_o,
    output bkw_btb_vic_fwd_t                          vic_o
);

  bkw_ftq_entry_t entry;
  bkw_btb_wr_t    wr;
  bkw_btb_wr_t    wr_q;
  bkw_btb_vic_fwd_t vic;
  bkw_btb_vic_fwd_t vic_q;

  // A valid slot or extra outcome never has type BR_NONE
  always_comb begin
    entry = entry_i;
    for (int s = 0; s < 2; s++) begin
      entry.block.slot[s].valid = entry_i.block.slot[s].valid &&
                                  (entry_i.block.slot[s].br_type != BR_NONE);
    end
    entry.outcome.extra.valid = entry_i.outcome.extra.valid &&
                                (entry_i.outcome.extra.br_type != BR_NONE);
  end

  bkw_btb_train u_train (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .entry_i (entry),
      .fwd_i   (fwd_i),
      .wr_o    (wr),
      .vic_o   (vic)
  );

  // The write is registered, because the output port would otherwise be matched as a cut
  // point inside the training logic, where its fields double as the new entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q  <= '0;
      vic_q <= '0;
    end else begin
      wr_q  <= wr;
      vic_q <= vic;
    end
  end

  assign wr_o  = wr_q;
  assign vic_o = vic_q;

endmodule
