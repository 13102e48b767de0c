// Stand-in TAGE training rule that copies metadata fields into eight writes.
module bkw_tage_train
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type entry_t = bkw_ftq_entry_t,
    parameter type wr_req_t = bkw_tage_wr_t
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  entry_t                                    entry_i,
    input  wr_req_t       [Cfg.updq_entries-1:0][7:0] fwd_i,
    input  logic                                      accept_i,
    output wr_req_t       [                 7:0]      wr_o,
    output tage_use_alt_t                             use_alt_o,
    output tage_use_alt_t                             use_alt_next_o
);

  // WRITE COUNTER
  // The count of accepted entries with a tagged write is placed in the counter field of slot 1
  // and in use_alt_o, so the testbench can see when accept_i and clear_i reach it. Like the
  // use-alternate counter, it moves only for an entry that writes.
  tage_use_alt_t counter_q;
  logic          writes;

  always_comb begin
    writes = 1'b0;
    for (int t = 0; t < 8; t++) begin
      writes = writes || wr_o[t].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else if (clear_i) begin
      counter_q <= '0;
    end else if (accept_i && writes) begin
      counter_q <= counter_q + tage_use_alt_t'(1);
    end
  end

  assign use_alt_o = counter_q;
  assign use_alt_next_o = counter_q + tage_use_alt_t'(writes);

  // WRITES
  // Slot 0's low and high tag bits each come from the newest record of their own column.
  always_comb begin
    for (int t = 0; t < 8; t++) begin
      logic low_found;
      logic high_found;
      wr_o[t] = '0;
      wr_o[t].valid = entry_i.meta.tage.read && entry_i.meta.tage.tag[t][0];
      wr_o[t].row = entry_i.meta.tage.index[t];
      wr_o[t].lane_en = entry_i.meta.tage.tag[t][4:1];
      wr_o[t].data[0].tag = entry_i.meta.tage.tag[t];
      wr_o[t].data[1].ctr = counter_q[TageCtrW-1:0];
      low_found = 1'b0;
      high_found = 1'b0;
      for (int k = 0; k < Cfg.updq_entries; k++) begin
        if (fwd_i[k][t].valid && (fwd_i[k][t].row == wr_o[t].row)) begin
          if (fwd_i[k][t].lane_en[0] && !low_found) begin
            wr_o[t].data[0].tag[3:0] = fwd_i[k][t].data[0].tag[3:0] + 4'd1;
          end
          if (fwd_i[k][t].lane_en[1] && !high_found) begin
            wr_o[t].data[0].tag[9:4] = fwd_i[k][t].data[0].tag[9:4] + 6'd1;
          end
          low_found  = low_found || fwd_i[k][t].lane_en[0];
          high_found = high_found || fwd_i[k][t].lane_en[1];
        end
      end
    end
  end

  logic unused_fields;  // most of the entry has no part in the stand-in
  assign unused_fields = ^{entry_i, Cfg};

endmodule
