// Gate-level netlist of the top level, run beside the RTL and compared with it.
module bkw_tb_gate
  import bkw_pkg::bkw_fetch_t, bkw_pkg::bkw_resolve_t, bkw_pkg::bkw_commit_t,
      bkw_pkg::bkw_maint_req_t, bkw_pkg::bkw_ctx_t;
  import bkw_ref_rules_pkg::*;
  import bkw_tb_pkg::*;
#(
    parameter int SampleDelay = 2  // time units after the falling edge, as the testbench samples
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 test_en_i,
    input  logic                 fetch_ready_i,
    input  logic           [1:0] resolve_valid_i,
    input  bkw_resolve_t   [1:0] resolve_i,
    input  logic           [1:0] commit_valid_i,
    input  bkw_commit_t    [1:0] commit_i,
    input  logic                 maint_valid_i,
    input  bkw_maint_req_t       maint_i,
    input  bkw_ctx_t             ctx_i,
    input  logic                 pwr_req_i,
    input  logic                 rtl_fetch_valid_i,
    input  bkw_fetch_t           rtl_fetch_i,
    input  logic                 rtl_maint_ready_i,
    input  logic                 rtl_maint_done_i,
    input  logic                 rtl_pwr_ack_i,
    output logic                 fetch_valid_o,
    output bkw_fetch_t           fetch_o,
    output logic                 maint_ready_o,
    output logic                 maint_done_o,
    output logic                 pwr_ack_o,
    output int unsigned          compared_o
);

  // NETLIST
  logic [$bits(bkw_fetch_t)-1:0] fetch_bits;

  bkw_bpu_gate netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (test_en_i),
      .fetch_valid_o  (fetch_valid_o),
      .fetch_ready_i  (fetch_ready_i),
      .fetch_o        (fetch_bits),
      .resolve_valid_i(resolve_valid_i),
      .resolve_i      (resolve_i),
      .commit_valid_i (commit_valid_i),
      .commit_i       (commit_i),
      .maint_valid_i  (maint_valid_i),
      .maint_ready_o  (maint_ready_o),
      .maint_i        (maint_i),
      .maint_done_o   (maint_done_o),
      .ctx_i          (ctx_i),
      .pwr_req_i      (pwr_req_i),
      .pwr_ack_o      (pwr_ack_o)
  );

  assign fetch_o = bkw_fetch_t'(fetch_bits);

  // COMPARISON WITH THE RTL
  // A bit that the RTL leaves unknown may take any value. The fetch entry is
  // compared only while the RTL offers it.
  function automatic bit differs(logic [$bits(bkw_fetch_t)-1:0] rtl,
                                 logic [$bits(bkw_fetch_t)-1:0] gate);
    for (int bit_index = 0; bit_index < $bits(rtl); bit_index++)
      if (!$isunknown(rtl[bit_index]) && gate[bit_index] !== rtl[bit_index]) return 1'b1;
    return 1'b0;
  endfunction

  int unsigned compared = 0;
  int unsigned differences = 0;

  always @(negedge clk_i) begin
    string field;
    #(SampleDelay);
    field = "";
    if (differs(rtl_fetch_valid_i, fetch_valid_o)) field = "fetch_valid_o";
    else if (rtl_fetch_valid_i === 1'b1 && differs(rtl_fetch_i, fetch_o)) field = "fetch_o";
    else if (differs(rtl_maint_ready_i, maint_ready_o)) field = "maint_ready_o";
    else if (differs(rtl_maint_done_i, maint_done_o)) field = "maint_done_o";
    else if (differs(rtl_pwr_ack_i, pwr_ack_o)) field = "pwr_ack_o";
    compared++;
    if (field != "") begin
      differences++;
      check(0, $sformatf("the netlist's %s differs from the RTL's (difference %0d)", field,
                         differences));
    end
  end

  assign compared_o = compared;

endmodule
