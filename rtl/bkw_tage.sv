// Tagged TAGE tables with the S2 provider and alternate selection.
module bkw_tage
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type req_t = bkw_tage_req_t,
    parameter type meta_t = bkw_tage_meta_t,
    parameter type wr_req_t = bkw_tage_wr_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // The hashes use only some of the PC, path and fold bits.
    // verilator lint_off UNUSEDSIGNAL
    input  req_t                                s1_i,
    // verilator lint_on UNUSEDSIGNAL
    output bkw_bank_use_t [Cfg.tage_tables-1:0] bank_o,
    input  logic                                rd_i,
    input  logic          [                1:0] base_dir_i,
    // Only the sign of the use-alternate counter takes part in the choice.
    // verilator lint_off UNUSEDSIGNAL
    input  tage_use_alt_t                       use_alt_i,
    // verilator lint_on UNUSEDSIGNAL
    output meta_t                               meta_o,
    input  wr_req_t       [Cfg.tage_tables-1:0] wr_i,
    input  bkw_sweep_t                          sweep_i,
    input  logic                                pwr_off_i,
    output logic                                busy_o
);

  localparam int unsigned NumTables = Cfg.tage_tables;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned NumSlots = 2;
  localparam int unsigned BankRows = TageRows / NumBanks;
  localparam int unsigned RowW = $clog2(BankRows);
  localparam int unsigned LowTagW = 4;
  localparam int unsigned LowW = TageCtrW + 1 + LowTagW;  // {ctr, useful, tag[3:0]}

  typedef logic [TageIdxW-1:0] idx_t;
  typedef logic [TageTagMaxW-1:0] tag_t;
  typedef logic [TageCtrW-1:0] ctr_t;
  typedef logic [TageProvW-1:0] prov_t;
  typedef logic [RowW-1:0] row_t;

  function automatic idx_t rotate_path(logic [TageIdxW-1:0] path, int unsigned amount);
    idx_t result;
    for (int unsigned i = 0; i < TageIdxW; i++) begin
      result[(i+amount)%TageIdxW] = path[i];
    end
    return result;
  endfunction

  function automatic int unsigned tag_width(int unsigned t);
    return int'(Cfg.tage_tag_bits[t]);
  endfunction

  // S1 HASHES
  logic sweep_on;
  logic read_en;
  idx_t [NumTables-1:0] rd_idx;
  tag_t [NumTables-1:0] rd_tag;

  assign sweep_on = sweep_i.active[GRP_TAGE];
  assign read_en  = rd_i && s1_i.valid && !sweep_on;

  always_comb begin
    for (int unsigned t = 0; t < NumTables; t++) begin
      tag_t full_tag;
      rd_idx[t] = s1_i.pc[14:5] ^ s1_i.pc[24:15] ^ s1_i.folds.tage_idx[t] ^
          rotate_path(s1_i.path[TageIdxW-1:0], t + 1);
      full_tag = s1_i.pc[24:15] ^ s1_i.pc[38:29] ^ s1_i.folds.tage_tag0[t] ^
                 (s1_i.folds.tage_tag1[t] << 1);
      rd_tag[t] = full_tag & tag_t'((1 << tag_width(t)) - 1);
      bank_o[t].valid = s1_i.valid;
      bank_o[t].bank = rd_idx[t][0];
    end
  end

  // ARRAYS
  logic rd_seen_q;
  logic read_q;
  logic [NumTables-1:0] bank_q;
  idx_t [NumTables-1:0] idx_q;
  tag_t [NumTables-1:0] tag_q;
  logic [NumTables-1:0][NumSlots-1:0][LowW-1:0] low_rdata;  // bank already selected
  logic [NumTables-1:0][NumSlots-1:0] tag_match;

  for (genvar t = 0; t < NumTables; t++) begin : gen_table
    localparam int unsigned TagW = tag_width(t);
    localparam int unsigned HighW = TagW - LowTagW;

    logic rd_bank;
    logic wr_bank;
    logic write_en;
    logic [NumBanks-1:0][NumSlots-1:0][LowW-1:0] bank_low;
    logic [NumBanks-1:0][NumSlots-1:0][HighW-1:0] bank_high;

    assign rd_bank  = rd_idx[t][0];
    assign wr_bank  = wr_i[t].row[0];
    assign write_en = wr_i[t].valid && !sweep_on;

    for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
      logic bank_read;
      logic bank_write;
      logic ram_ce;
      row_t ram_addr;
      logic [NumSlots-1:0] low_en;
      logic [NumSlots-1:0] high_en;
      logic [NumSlots-1:0][LowW-1:0] low_wdata;
      logic [NumSlots-1:0][HighW-1:0] high_wdata;
      logic [NumSlots-1:0][LowW-1:0] unused_side_low;
      logic [NumSlots-1:0][HighW-1:0] unused_side_high;

      assign bank_read = read_en && (rd_bank == 1'(bank));
      assign bank_write = sweep_on || (write_en && (wr_bank == 1'(bank)));
      assign ram_ce = bank_read || bank_write;

      always_comb begin
        ram_addr = rd_idx[t][TageIdxW-1:1];
        if (sweep_on) begin
          ram_addr = sweep_i.row[RowW-1:0];
        end else if (bank_write) begin
          ram_addr = wr_i[t].row[TageIdxW-1:1];
        end

        for (int unsigned s = 0; s < NumSlots; s++) begin
          low_en[s] = sweep_on || wr_i[t].lane_en[2*s];
          high_en[s] = sweep_on || wr_i[t].lane_en[2*s+1];
          low_wdata[s] = sweep_on ? '0 : {wr_i[t].data[s].ctr, wr_i[t].data[s].useful,
                                          wr_i[t].data[s].tag[LowTagW-1:0]};
          high_wdata[s] = sweep_on ? '0 : wr_i[t].data[s].tag[TagW-1:LowTagW];
        end
      end

      bkw_sram_1rw #(
          .Depth(BankRows),
          .Lanes(NumSlots),
          .LaneW(LowW)
      ) u_low (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .ce_i        (ram_ce),
          .we_i        (bank_write),
          .side_i      (1'b0),
          .addr_i      (ram_addr),
          .lane_en_i   (low_en),
          .wdata_i     (low_wdata),
          .rdata_o     (bank_low[bank]),
          .side_rdata_o(unused_side_low),
          .pwr_off_i   (pwr_off_i)
      );

      bkw_sram_1rw #(
          .Depth(BankRows),
          .Lanes(NumSlots),
          .LaneW(HighW)
      ) u_high (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .ce_i        (ram_ce),
          .we_i        (bank_write),
          .side_i      (1'b0),
          .addr_i      (ram_addr),
          .lane_en_i   (high_en),
          .wdata_i     (high_wdata),
          .rdata_o     (bank_high[bank]),
          .side_rdata_o(unused_side_high),
          .pwr_off_i   (pwr_off_i)
      );
    end

    // S2 tag compare
    // Both banks are compared and the bank register then picks the match, to keep the
    // bank select out of the compare path.
    logic [NumSlots-1:0][NumBanks-1:0] bank_match;

    always_comb begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        for (int unsigned b = 0; b < NumBanks; b++) begin
          bank_match[s][b] = {bank_high[b][s], bank_low[b][s][LowTagW-1:0]} == tag_q[t][TagW-1:0];
        end
        tag_match[t][s] = bank_match[s][bank_q[t]];
        low_rdata[t][s] = bank_low[bank_q[t]][s];
      end
    end
  end

  // READ REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_seen_q <= 1'b0;
      read_q    <= 1'b0;
      bank_q    <= '0;
      idx_q     <= '0;
      tag_q     <= '0;
    end else begin
      rd_seen_q <= rd_i;
      // A block that read before a sweep began keeps its view until the next read.
      if (rd_i) begin
        read_q <= read_en;
      end
      if (read_en) begin
        idx_q <= rd_idx;
        tag_q <= rd_tag;
        for (int unsigned t = 0; t < NumTables; t++) begin
          bank_q[t] <= rd_idx[t][0];
        end
      end
    end
  end

  // S2 LANES
  logic [NumSlots-1:0][NumTables-1:0] hit;
  logic [NumSlots-1:0][NumTables-1:0] useful;
  ctr_t [NumSlots-1:0][NumTables-1:0] ctr;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      for (int unsigned t = 0; t < NumTables; t++) begin
        hit[s][t] = read_q && tag_match[t][s];
        useful[s][t] = low_rdata[t][s][LowTagW];
        ctr[s][t] = low_rdata[t][s][LowW-1-:TageCtrW];
      end
    end
  end

  // PROVIDER AND ALTERNATE
  prov_t [NumSlots-1:0] provider;
  prov_t [NumSlots-1:0] alt;
  ctr_t  [NumSlots-1:0] provider_ctr;
  ctr_t  [NumSlots-1:0] alt_ctr;
  logic  [NumSlots-1:0] provider_useful;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      provider[s] = '0;
      alt[s] = '0;
      provider_ctr[s] = '0;
      alt_ctr[s] = '0;
      provider_useful[s] = 1'b0;
      for (int unsigned t = 0; t < NumTables; t++) begin
        if (hit[s][t]) begin
          alt[s] = provider[s];
          alt_ctr[s] = provider_ctr[s];
          provider[s] = prov_t'(t + 1);
          provider_ctr[s] = ctr[s][t];
          provider_useful[s] = useful[s][t];
        end
      end
    end
  end

  // USE-ALTERNATE CHOICE
  logic [NumSlots-1:0] provider_weak;
  logic [NumSlots-1:0] alt_dir;
  logic [NumSlots-1:0] alt_used;
  logic [NumSlots-1:0] tage_taken;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      provider_weak[s] = (provider_ctr[s] == '1) || (provider_ctr[s] == '0);
      alt_dir[s] = (alt[s] == '0) ? base_dir_i[s] : !alt_ctr[s][TageCtrW-1];
      alt_used[s] = (provider[s] != '0) && provider_weak[s] && !provider_useful[s] &&
                    !use_alt_i[$bits(tage_use_alt_t)-1];
      if (provider[s] == '0) begin
        tage_taken[s] = base_dir_i[s];
      end else if (alt_used[s]) begin
        tage_taken[s] = alt_dir[s];
      end else begin
        tage_taken[s] = !provider_ctr[s][TageCtrW-1];
      end
    end
  end

  // METADATA
  always_comb begin
    meta_o = '0;
    if (read_q) begin
      meta_o.read  = 1'b1;
      meta_o.index = idx_q;
      meta_o.tag   = tag_q;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        meta_o.slot[s].provider     = provider[s];
        meta_o.slot[s].alt          = alt[s];
        meta_o.slot[s].provider_ctr = provider_ctr[s];
        meta_o.slot[s].alt_ctr      = alt_ctr[s];
        meta_o.slot[s].useful       = useful[s];
        meta_o.slot[s].hit          = hit[s];
        meta_o.slot[s].alt_used     = alt_used[s];
        meta_o.slot[s].tage_taken   = tage_taken[s];
      end
    end
  end

  // BUSY
  logic write_any;

  always_comb begin
    write_any = 1'b0;
    for (int unsigned t = 0; t < NumTables; t++) begin
      write_any = write_any || wr_i[t].valid;
    end
  end

  assign busy_o = rd_i || write_any || sweep_on || rd_seen_q;

  // Parking, training and flush-by-ASID fields are for the pipeline and the update engine
  logic unused_sweep;

  assign unused_sweep = ^{sweep_i.off, sweep_i.drop, sweep_i.asid_only, sweep_i.asid_hash};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (BankRows == (1 << SweepRowW))
    else $fatal(1, "TAGE bank depth differs from the sweep row range");
  end

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({rd_i, sweep_on}))
  else $error("TAGE read or sweep control unknown");

  a_no_access_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pwr_off_i |-> !read_en && !sweep_on && (write_any == 1'b0))
  else $error("TAGE accessed while its macros are powered down");

  for (genvar t = 0; t < NumTables; t++) begin : gen_bank_check
    a_bank_split :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (read_en && wr_i[t].valid && !sweep_on) |-> (rd_idx[t][0] != wr_i[t].row[0]))
    else $error("TAGE table %0d read and write hit the same bank", t + 1);
  end

  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot_check
    a_alt_below_provider :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (meta_o.slot[s].provider == '0) |-> (meta_o.slot[s].alt == '0 && !meta_o.slot[s].alt_used))
    else $error("TAGE slot %0d has an alternate without a provider", s);

    a_alt_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (meta_o.slot[s].provider != '0) |-> (meta_o.slot[s].alt < meta_o.slot[s].provider))
    else $error("TAGE slot %0d alternate is not below its provider", s);
  end
`endif

endmodule
