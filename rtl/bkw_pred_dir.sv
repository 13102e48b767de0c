// S2 direction of each slot from TAGE, the corrector or the bimodal table, with the corrector's metadata.
module bkw_pred_dir
  import bkw_pkg::*;
(
    input  logic                 sc_read_i,    // the corrector was read for the block
    input  logic           [1:0] sc_used_i,
    input  bkw_sc_opts_t   [1:0] sc_opts_i,
    input  logic           [1:0] oh_j_i,
    input  logic           [1:0] oh_j1_i,
    input  logic                 tage_read_i,
    // Only the direction and the provider's confidence are read.
    // verilator lint_off UNUSEDSIGNAL
    input  bkw_tage_meta_t       tage_meta_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [1:0] bim_dir_i,
    output logic           [1:0] dir_o,
    output bkw_sc_meta_t         sc_meta_o
);

  // The corrected direction of each bias lane is ready from registers, and the late TAGE
  // direction and confidence only pick one.
  logic    [1:0][3:0] final_dir;
  logic    [1:0]      tage_taken;
  logic    [1:0]      confident;
  logic    [1:0][1:0] lane_pick;
  sc_sum_t [1:0][3:0] sum;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      sum[s] = sc_opts_i[s].sum;
      for (int unsigned lane = 0; lane < 4; lane++) begin
        logic lane_taken;
        logic sc_taken;
        lane_taken = lane[1];
        sc_taken = !sum[s][lane][ScSumW-1];
        final_dir[s][lane] = (sc_taken != lane_taken && sc_opts_i[s].above[lane]) ?
                             sc_taken : lane_taken;
      end
      tage_taken[s] = tage_meta_i.slot[s].tage_taken;
      confident[s] = tage_confident(tage_meta_i.slot[s].provider, tage_meta_i.slot[s].provider_ctr);
      lane_pick[s] = {tage_taken[s], confident[s]};
      if (sc_used_i[s]) begin
        dir_o[s] = final_dir[s][lane_pick[s]];
      end else begin
        dir_o[s] = tage_read_i ? tage_taken[s] : bim_dir_i[s];
      end
    end
  end

  // CORRECTOR METADATA
  always_comb begin
    sc_meta_o = '0;
    sc_meta_o.read = sc_read_i;
    for (int unsigned s = 0; s < 2; s++) begin
      sc_meta_o.slot[s].oh_j  = oh_j_i[s];
      sc_meta_o.slot[s].oh_j1 = oh_j1_i[s];
      if (sc_used_i[s]) begin
        sc_meta_o.slot[s].used  = 1'b1;
        sc_meta_o.slot[s].lane  = lane_pick[s];
        sc_meta_o.slot[s].sum   = sum[s][lane_pick[s]];
        sc_meta_o.slot[s].above = sc_opts_i[s].above[lane_pick[s]];
      end
    end
  end

endmodule
