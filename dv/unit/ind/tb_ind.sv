// Indirect target predictor against a table, region and training model.
module tb_ind;
  import bkw_pkg::IndIdxW, bkw_pkg::IndTagW, bkw_pkg::vaddr_t, bkw_pkg::off_t, bkw_pkg::ghist_ptr_t,
      bkw_pkg::path_t, bkw_pkg::priv_t, bkw_pkg::asid_hash_t, bkw_pkg::br_type_e,
      bkw_pkg::bkw_folds_t, bkw_pkg::bkw_ftq_entry_t, bkw_pkg::bkw_ind_base_t,
      bkw_pkg::bkw_ind_entry_t, bkw_pkg::bkw_ind_wr_t, bkw_pkg::bkw_ind_req_t,
      bkw_pkg::bkw_ind_resp_t, bkw_pkg::bkw_sweep_t, bkw_pkg::BR_NONE, bkw_pkg::BR_COND,
      bkw_pkg::BR_JUMP, bkw_pkg::BR_CALL, bkw_pkg::BR_RET, bkw_pkg::BR_IND, bkw_pkg::BR_INDCALL,
      bkw_pkg::GRP_TAGE, bkw_pkg::GRP_SC, bkw_pkg::GRP_IND;
  import bkw_ref_rules_pkg::*;

  localparam int NumTables = 4;
  localparam int NumEntries = 64;
  localparam int NumRegions = 16;
  localparam int SweepRows = 512;
  localparam int NumSites = 8;
  localparam int NumHist = 4;
  localparam int NumTargets = 40;
  localparam int RandomCycles = 40000;
  localparam int WatchdogCycles = 120000;
  localparam int MaxReports = 20;

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  bkw_ind_req_t rd;
  bkw_ind_resp_t base;
  bkw_ind_resp_t s1;
  logic train;
  bkw_ftq_entry_t entry;
  bkw_ind_wr_t wr;
  bkw_sweep_t sweep;
  logic busy;

  bkw_ind dut (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .rd_i   (rd),
      .base_o (base),
      .s1_o   (s1),
      .train_i(train),
      .entry_i(entry),
      .wr_o   (wr),
      .sweep_i(sweep),
      .busy_o (busy)
  );

  always #5 clk = ~clk;

  // DUT TABLES
  // Each tagged table is an array of its own, copied out so that the model can compare them.
  bkw_ind_entry_t dut_tagged[NumTables][NumEntries];

  for (genvar t = 0; t < NumTables; t++) begin : gen_peek
    for (genvar i = 0; i < NumEntries; i++) begin : gen_entry
      assign dut_tagged[t][i] = dut.gen_table[t].entry_q[i];
    end
  end

  `include "bkw_unit_cycle_check.svh"

  // HASHES
  function automatic int bits_of(longint value, int lsb, int width);
    return int'((value >> lsb) & ((longint'(1) << width) - 1));
  endfunction

  function automatic int ctx_of(int priv, int asid_hash);
    return (asid_hash << 2) | priv;
  endfunction

  function automatic int base_index(longint pc, int priv, int asid_hash);
    return bits_of(pc, 5, 6) ^ bits_of(pc, 11, 6) ^ ctx_of(priv, asid_hash);
  endfunction

  // Table t counts from 1 here, as in the target note
  function automatic int tagged_index(longint pc, int t, int fold_idx, longint path, int priv,
                                      int asid_hash);
    return bits_of(pc, 5, 6) ^ fold_idx ^ bits_of(path, 6 * t - 6, 6) ^ ctx_of(priv, asid_hash);
  endfunction

  function automatic int tagged_tag(longint pc, int fold_tag0, int fold_tag1, int priv,
                                    int asid_hash);
    return (bits_of(pc, 11, 9) ^ fold_tag0 ^ (fold_tag1 << 1) ^ (ctx_of(priv, asid_hash) << 3)) &
        511;
  endfunction

  // MODEL STATE
  typedef struct {
    bit valid;
    int priv;
    int low;     // target bits 20:1
    int region;  // pointer
  } base_entry_t;

  typedef struct {
    bit valid;
    int tag;
    int low;
    int region;
    int ctr;
    bit useful;
  } tag_entry_t;

  base_entry_t base_tbl[NumEntries];
  tag_entry_t tag_tbl[1:NumTables][NumEntries];
  longint region_tbl[NumRegions];  // target bits 38:21
  int region_ptr = 0;
  bit tables_known = 0;
  int rows_back = 0;  // rows rewritten in order by the sweep since the contents were lost

  bit held_base_hit = 0;
  longint held_base_target = 0;
  bit held_hit[1:NumTables] = '{0, 0, 0, 0};
  longint held_target[1:NumTables] = '{0, 0, 0, 0};

  function automatic longint rebuild(int region, int low);
    return (region_tbl[region] << 21) | (longint'(low) << 1);
  endfunction

  function automatic void clear_row(int row);
    if (row < NumEntries) begin
      base_tbl[row] = '{0, 0, 0, 0};
      for (int t = 1; t <= NumTables; t++) tag_tbl[t][row] = '{0, 0, 0, 0, 0, 0};
    end
    if (row == 0) begin
      foreach (region_tbl[r]) region_tbl[r] = 0;
      region_ptr = 0;
    end
  endfunction

  // READS
  function automatic void model_base_read(bkw_ind_req_t r);
    int idx = base_index(r.pc, int'(r.priv), int'(r.asid_hash));
    base_entry_t e = base_tbl[idx];
    held_base_hit = e.valid && e.priv == int'(r.priv);
    held_base_target = rebuild(e.region, e.low);
  endfunction

  function automatic void model_tagged_read(bkw_ind_req_t r);
    for (int t = 1; t <= NumTables; t++) begin
      int idx = tagged_index(
          r.pc, t, int'(r.folds.ind_idx[t-1]), longint'(r.path), int'(r.priv), int'(r.asid_hash)
      );
      int tag = tagged_tag(
          r.pc,
          int'(r.folds.ind_tag0[t-1]),
          int'(r.folds.ind_tag1[t-1]),
          int'(r.priv),
          int'(r.asid_hash)
      );
      tag_entry_t e = tag_tbl[t][idx];
      held_hit[t] = e.valid && e.tag == tag;
      held_target[t] = rebuild(e.region, e.low);
    end
  endfunction

  // TRAINING MODEL
  typedef struct {
    bit trains;  // final taken branch is an indirect one with an outcome
    bit base_en;
    int base_idx;
    base_entry_t base;
    bit tag_en[1:NumTables];
    int tag_idx[1:NumTables];
    tag_entry_t tag_e[1:NumTables];
    bit region_en;
    int region_idx;
    longint region_val;
    // for coverage
    int provider;
    int alt;
    bit base_hit;
    bit base_right;
    bit prov_right;
    bit alt_right;
    int alloc_table;
    bit cleared;
    bit replaced;
    bit region_hit;
    bit stores;
  } train_t;

  // The final taken branch: the taken extra outcome at the end offset, or else the predicted
  // slot at the end offset with a recorded taken outcome. None for a trapped or fall-through
  // entry.
  function automatic bit final_branch(bkw_ftq_entry_t e, output br_type_e kind,
                                      output longint target);
    kind   = BR_NONE;
    target = 0;
    if (e.outcome.trap || !e.block.taken) return 0;
    if (e.outcome.extra.valid && e.outcome.extra.taken && e.outcome.extra.off == e.block.end_off)
        begin
      kind   = e.outcome.extra.br_type;
      target = longint'(e.outcome.extra.target);
      return 1;
    end
    for (int s = 0; s < 2; s++) begin
      if (e.block.slot[s].valid && e.block.slot[s].off == e.block.end_off &&
          e.outcome.slot[s].valid && e.outcome.slot[s].taken) begin
        kind   = e.block.slot[s].br_type;
        target = longint'(e.outcome.slot[s].target);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit same_base_entry(base_entry_t a, base_entry_t b);
    return a.valid == b.valid && a.priv == b.priv && a.low == b.low && a.region == b.region;
  endfunction

  function automatic bit same_tag_entry(tag_entry_t a, tag_entry_t b);
    return a.valid == b.valid && a.tag == b.tag && a.low == b.low && a.region == b.region &&
        a.ctr == b.ctr && a.useful == b.useful;
  endfunction

  function automatic train_t expect_train(bkw_ftq_entry_t e, bit active);
    train_t res;
    br_type_e kind;
    longint tgt;
    longint pc = longint'(e.block.start_pc);
    int priv = int'(e.block.priv);
    int ah = int'(e.block.asid_hash);
    bit hit[1:NumTables];
    bit right[1:NumTables];
    int tag[1:NumTables];
    base_entry_t old_base;
    bit final_right;
    int alt;
    int store_region = -1;

    res = '{default: 0};
    res.alloc_table = 0;
    if (!final_branch(e, kind, tgt)) return res;
    if (kind != BR_IND && kind != BR_INDCALL) return res;
    res.trains = 1;
    if (!active) return res;

    // lookup
    res.base_idx = base_index(pc, priv, ah);
    old_base = base_tbl[res.base_idx];
    res.base_hit = old_base.valid && old_base.priv == priv;
    res.base_right = res.base_hit && rebuild(old_base.region, old_base.low) == tgt;
    res.provider = 0;
    for (int t = 1; t <= NumTables; t++) begin
      tag_entry_t te;
      res.tag_idx[t] =
          tagged_index(pc, t, int'(e.ckpt.folds.ind_idx[t-1]), longint'(e.ckpt.path), priv, ah);
      tag[t] = tagged_tag(pc, int'(e.ckpt.folds.ind_tag0[t-1]), int'(e.ckpt.folds.ind_tag1[t-1]),
                          priv, ah);
      te = tag_tbl[t][res.tag_idx[t]];
      res.tag_e[t] = te;
      hit[t] = te.valid && te.tag == tag[t];
      right[t] = hit[t] && rebuild(te.region, te.low) == tgt;
      if (hit[t]) res.provider = t;
    end

    // alternate: the next lower tagged hit, or the base
    alt = 0;
    for (int t = res.provider - 1; t >= 1; t--) begin
      if (hit[t] && alt == 0) alt = t;
    end
    res.alt = alt;
    res.alt_right = (alt != 0) ? right[alt] : res.base_right;
    res.prov_right = (res.provider != 0) && right[res.provider];
    final_right = (res.provider != 0) ? res.prov_right : res.base_right;

    // region of T, looked up once a write stores T
    res.region_hit = 0;
    for (int r = NumRegions - 1; r >= 0; r--) begin
      if (region_tbl[r] == (tgt >> 21)) begin
        res.region_hit = 1;
        store_region   = r;
      end
    end
    if (!res.region_hit) store_region = region_ptr;

    // rules 1 and 2
    if (res.provider != 0) begin
      tag_entry_t p = res.tag_e[res.provider];
      if (res.prov_right) begin
        if (p.ctr < 3) p.ctr++;
        if (!res.alt_right) p.useful = 1;
      end else if (p.ctr > 0) begin
        p.ctr--;
      end else begin
        p.low = bits_of(tgt, 1, 20);
        p.region = store_region;
        res.replaced = 1;
        res.stores = 1;
      end
      res.tag_e[res.provider] = p;
    end

    // rule 3
    if (!final_right) begin
      for (int t = res.provider + 1; t <= NumTables; t++) begin
        if (res.alloc_table == 0 && !tag_tbl[t][res.tag_idx[t]].useful) res.alloc_table = t;
      end
      if (res.alloc_table != 0) begin
        res.tag_e[res.alloc_table] = '{
            1,
            tag[res.alloc_table],
            bits_of(tgt, 1, 20),
            store_region,
            1,
            0
        };
        res.stores = 1;
      end else begin
        for (int t = res.provider + 1; t <= NumTables; t++) begin
          if (res.tag_e[t].useful) begin
            res.tag_e[t].useful = 0;
            res.cleared = 1;
          end
        end
      end
    end

    // rule 4
    res.base = old_base;
    if (!res.base_right) begin
      res.base   = '{1, priv, bits_of(tgt, 1, 20), store_region};
      res.stores = 1;
    end
    res.base_en = !same_base_entry(res.base, old_base);

    for (int t = 1; t <= NumTables; t++) begin
      res.tag_en[t] = !same_tag_entry(res.tag_e[t], tag_tbl[t][res.tag_idx[t]]);
    end

    res.region_en  = res.stores && !res.region_hit;
    res.region_idx = region_ptr;
    res.region_val = tgt >> 21;
    return res;
  endfunction

  function automatic void apply_train(train_t res);
    if (res.base_en) base_tbl[res.base_idx] = res.base;
    for (int t = 1; t <= NumTables; t++) begin
      if (res.tag_en[t]) tag_tbl[t][res.tag_idx[t]] = res.tag_e[t];
    end
    if (res.region_en) begin
      region_tbl[res.region_idx] = res.region_val;
      region_ptr = (region_ptr + 1) % NumRegions;
    end
  endfunction

  // COMPARISON WITH THE DUT
  function automatic bit wr_matches(train_t res, output string why);
    why = "";
    if (wr.base_en != res.base_en) why = "base enable";
    else if (res.base_en && (int'(wr.base_idx) != res.base_idx || wr.base.valid != res.base.valid ||
             int'(wr.base.priv) != res.base.priv || int'(wr.base.target) != res.base.low ||
             int'(wr.base.region) != res.base.region))
      why = "base write";
    for (int t = 1; t <= NumTables; t++) begin
      bkw_ind_entry_t got = wr.tagged_entry[t-1];
      tag_entry_t exp = res.tag_e[t];
      if (wr.tagged_en[t-1] != res.tag_en[t]) why = $sformatf("table %0d enable", t);
      else if (res.tag_en[t] && (int'(wr.tagged_idx[t-1]) != res.tag_idx[t] ||
               got.valid != exp.valid || int'(got.tag) != exp.tag ||
               int'(got.target) != exp.low || int'(got.region) != exp.region ||
               int'(got.ctr) != exp.ctr || got.useful != exp.useful))
        why = $sformatf("table %0d write", t);
    end
    if (wr.region_en != res.region_en) why = "region enable";
    else if (res.region_en && (int'(wr.region_idx) != res.region_idx ||
             longint'(wr.region) != res.region_val))
      why = "region write";
    return why == "";
  endfunction

  task automatic compare_tables();
    bit ok = 1;
    if (!tables_known) return;
    for (int i = 0; i < NumEntries; i++) begin
      bkw_ind_base_t b = dut.base_q[i];
      base_entry_t   m = base_tbl[i];
      if (b.valid != m.valid) ok = 0;
      if (m.valid && (int'(b.priv) != m.priv || int'(b.target) != m.low ||
                      int'(b.region) != m.region))
        ok = 0;
      for (int t = 1; t <= NumTables; t++) begin
        bkw_ind_entry_t d = dut_tagged[t-1][i];
        tag_entry_t x = tag_tbl[t][i];
        if (d.valid != x.valid || d.useful != x.useful || int'(d.ctr) != x.ctr) ok = 0;
        if (x.valid && (int'(d.tag) != x.tag || int'(d.target) != x.low ||
                        int'(d.region) != x.region))
          ok = 0;
      end
    end
    for (int r = 0; r < NumRegions; r++) begin
      if (longint'(dut.region_q[r]) != region_tbl[r]) ok = 0;
    end
    check(ok, "table contents");
    check(int'(dut.region_ptr_q) == region_ptr, "region pointer");
  endtask

  // COVERAGE
  int cov_base_hit = 0;
  int cov_base_priv_miss = 0;
  int cov_s1_provider[0:NumTables] = '{0, 0, 0, 0, 0};
  int cov_s1_base = 0;  // base target without a tagged hit
  int cov_s1_over_base = 0;  // tagged target over a base hit with another target
  int cov_train_provider[0:NumTables] = '{0, 0, 0, 0, 0};
  int cov_ctr_up = 0;
  int cov_ctr_sat = 0;
  int cov_ctr_down = 0;
  int cov_replace = 0;
  int cov_useful_set = 0;
  int cov_alloc[1:NumTables] = '{0, 0, 0, 0};
  int cov_clear = 0;
  int cov_base_write = 0;
  int cov_region_hit = 0;
  int cov_region_miss = 0;
  int cov_region_wrap = 0;
  int cov_no_write = 0;
  int cov_far_target = 0;
  int cov_train_closed = 0;
  int cov_read_closed = 0;
  int cov_alt_tagged = 0;
  int cov_base_write_in_place = 0;  // region replaced under an unchanged base entry

  function automatic void cover_train(bkw_ftq_entry_t e, train_t res);
    bit any = res.base_en || res.region_en;
    br_type_e kind;
    longint tgt;
    void'(final_branch(e, kind, tgt));
    for (int t = 1; t <= NumTables; t++) any |= res.tag_en[t];
    cov_train_provider[res.provider]++;
    if (res.provider != 0) begin
      tag_entry_t old = tag_tbl[res.provider][res.tag_idx[res.provider]];
      if (res.prov_right && old.ctr < 3) cov_ctr_up++;
      if (res.prov_right && old.ctr == 3) cov_ctr_sat++;
      if (res.prov_right && !res.alt_right && !old.useful) cov_useful_set++;
      if (!res.prov_right && old.ctr > 0) cov_ctr_down++;
      if (res.alt != 0) cov_alt_tagged++;
    end
    if (res.replaced) cov_replace++;
    if (res.alloc_table != 0) cov_alloc[res.alloc_table]++;
    if (res.cleared) cov_clear++;
    if (res.base_en) cov_base_write++;
    if (!res.base_right && !res.base_en) cov_base_write_in_place++;
    if (res.stores && res.region_hit) cov_region_hit++;
    if (res.region_en) begin
      cov_region_miss++;
      if (res.region_idx == NumRegions - 1) cov_region_wrap++;
    end
    if (!any) cov_no_write++;
    if ((tgt - longint'(e.block.start_pc)) > (1 << 20) ||
        (longint'(e.block.start_pc) - tgt) > (1 << 20))
      cov_far_target++;
  endfunction

  // CYCLE DRIVER
  bkw_ind_req_t next_rd = '0;
  logic next_train = 1'b0;
  bkw_ftq_entry_t next_entry = '0;
  bkw_sweep_t next_sweep = '0;
  bit held_known = 0;

  task automatic step();
    train_t res;
    bit closed;
    bit read;
    string why;
    @(negedge clk);
    rd = next_rd;
    train = next_train;
    entry = next_entry;
    sweep = next_sweep;
    closed = sweep.active[GRP_IND] || sweep.off[GRP_IND];
    read = rd.valid && !closed;

    // The contents are lost while the group is parked, until a sweep has rewritten every row
    if (sweep.off[GRP_IND]) begin
      tables_known = 0;
      rows_back = 0;
    end
    #1;

    // held reads: S1 takes the longest tagged hit, else the base
    if (held_known) begin
      int prov = 0;
      bit hit;
      longint target;
      for (int t = 1; t <= NumTables; t++) if (held_hit[t]) prov = t;
      hit = (prov != 0) || held_base_hit;
      target = (prov != 0) ? held_target[prov] : held_base_target;
      check(
          base.hit == held_base_hit && (!held_base_hit || longint'(base.target) ==
            held_base_target) && base.provider == '0,
          $sformatf(
          "base hit %0b target %h, expected %0b %h",
          base.hit,
          base.target,
          held_base_hit,
          held_base_target
          ));
      check(
          s1.hit == hit && int'(s1.provider) == prov && (!hit || longint'(s1.target) == target),
          $sformatf(
          "S1 provider %0d hit %0b target %h, expected %0d %0b %h",
          s1.provider,
          s1.hit,
          s1.target,
          prov,
          hit,
          target
          ));
      if (held_base_hit) cov_base_hit++;
      cov_s1_provider[prov]++;
      if (prov == 0 && held_base_hit) cov_s1_base++;
      if (prov != 0 && held_base_hit && held_target[prov] != held_base_target) cov_s1_over_base++;
    end

    // training writes of this cycle
    res = expect_train(entry, train && !closed && tables_known);
    if (tables_known) begin
      check(wr_matches(res, why), $sformatf("training writes: %s", why));
    end
    if (closed || !train) begin
      check(!wr.base_en && wr.tagged_en == '0 && !wr.region_en,
            "no write without training or while closed");
    end

    // clock request
    begin
      bit writes = res.base_en || res.region_en;
      bit allowed;
      for (int t = 1; t <= NumTables; t++) writes |= res.tag_en[t];
      if (read || writes || sweep.active[GRP_IND]) begin
        check(busy, "busy with a read, a write or a sweep");
      end
      allowed = read || sweep.active[GRP_IND] || (train && !closed && res.trains);
      if (!allowed) check(!busy, "busy without a read, a trained entry or a sweep");
    end

    if (train && closed && res.trains) cov_train_closed++;
    if (rd.valid && closed) cov_read_closed++;
    if (train && !closed && tables_known && res.trains) cover_train(entry, res);

    @(posedge clk);
    #1;
    // a read sees the tables as they were before this cycle's writes
    if (read) begin
      int idx = base_index(rd.pc, int'(rd.priv), int'(rd.asid_hash));
      if (base_tbl[idx].valid && base_tbl[idx].priv != int'(rd.priv)) cov_base_priv_miss++;
      model_base_read(rd);
      model_tagged_read(rd);
      held_known = 1;
    end
    if (sweep.active[GRP_IND]) begin
      clear_row(int'(sweep.row));
      if (!tables_known && int'(sweep.row) == rows_back) rows_back++;
      if (rows_back == NumEntries) tables_known = 1;
    end else if (!closed && train) begin
      apply_train(res);
    end
    compare_tables();

    next_rd = '0;
    next_train = 1'b0;
    next_entry = '0;
    next_sweep = '0;
  endtask

  // SITES AND TARGETS
  // A site is a branch at one PC and context, with a few histories that each favour one
  // target. Targets fall into more regions than the table holds, some share their low bits
  // and some their region.
  typedef struct {
    vaddr_t pc;
    int priv;
    int asid_hash;
    int fold_idx[NumHist][NumTables];
    int fold_tag0[NumHist][NumTables];
    int fold_tag1[NumHist][NumTables];
    longint path[NumHist];
    int favourite[NumHist];
  } site_t;

  site_t site[NumSites];
  vaddr_t target_pool[NumTargets];
  int site_targets = 6;  // targets in use, raised to spread over many regions

  function automatic void make_targets();
    for (int k = 0; k < NumTargets; k++) begin
      target_pool[k] = vaddr_t'({$urandom(), $urandom()}) & 39'h7F_FFFF_FFFE;
    end
    target_pool[1] = (target_pool[0] & 39'h7F_FFE0_0000) | (target_pool[1] & 39'h1F_FFFE);
    target_pool[2] = (target_pool[2] & 39'h7F_FFE0_0000) | (target_pool[0] & 39'h1F_FFFE);
    target_pool[3] = target_pool[3] & 39'h1F_FFFE;  // region 0
    target_pool[5] = '0;  // the stored target of a cleared entry
    target_pool[6] = target_pool[0] & 39'h7F_FFE0_0000;
    target_pool[4] = (target_pool[0] & 39'h7F_FFE0_0000) ^ 39'h40_0000_0000 |
        (target_pool[0] & 39'h1F_FFFE);
  endfunction

  function automatic void make_sites();
    for (int c = 0; c < NumSites; c++) begin
      site[c].pc = vaddr_t'({$urandom(), $urandom()}) & 39'h7F_FFFF_FFFE;
      site[c].priv = $urandom_range(0, 3);
      site[c].asid_hash = $urandom_range(0, 15);
      for (int h = 0; h < NumHist; h++) begin
        for (int t = 0; t < NumTables; t++) begin
          site[c].fold_idx[h][t]  = $urandom_range(0, 63);
          site[c].fold_tag0[h][t] = $urandom_range(0, 511);
          site[c].fold_tag1[h][t] = $urandom_range(0, 511);
        end
        site[c].path[h] = longint'($urandom());
        site[c].favourite[h] = $urandom_range(0, NumTargets - 1);
      end
      // the first history of a site keeps every fold at 0
      for (int t = 0; t < NumTables; t++) begin
        site[c].fold_idx[0][t]  = 0;
        site[c].fold_tag0[0][t] = 0;
        site[c].fold_tag1[0][t] = 0;
      end
    end
    // site 1 shares the base row of site 0 with another privilege
    site[1].priv = site[0].priv ^ 1;
    site[1].asid_hash = site[0].asid_hash;
    site[1].pc = site[0].pc ^ 39'h20;
    // site 3 has privilege 0 and tag 0 in its first history, as a cleared entry has
    site[3].priv = 0;
    site[3].pc[19:11] = 9'(site[3].asid_hash << 5);
    // site 2 shares the tagged rows of site 0 with other tags
    site[2].priv = site[0].priv;
    site[2].asid_hash = site[0].asid_hash;
    site[2].pc = site[0].pc ^ 39'h2_0000;
    site[2].fold_idx = site[0].fold_idx;
    site[2].path = site[0].path;
  endfunction

  function automatic bkw_folds_t folds_of(int c, int h);
    bkw_folds_t f = '0;
    for (int t = 0; t < NumTables; t++) begin
      f.ind_idx[t]  = IndIdxW'(site[c].fold_idx[h][t]);
      f.ind_tag0[t] = IndTagW'(site[c].fold_tag0[h][t]);
      f.ind_tag1[t] = IndTagW'(site[c].fold_tag1[h][t]);
    end
    // the TAGE and corrector folds are not used
    f.tage_idx = 80'({$urandom(), $urandom(), $urandom()});
    f.sc_idx   = $urandom();
    return f;
  endfunction

  function automatic bkw_ind_req_t read_of(int c, int h);
    bkw_ind_req_t r = '0;
    r.valid = 1'b1;
    r.pc = site[c].pc;
    r.priv = priv_t'(site[c].priv);
    r.asid_hash = asid_hash_t'(site[c].asid_hash);
    r.folds = folds_of(c, h);
    r.path = path_t'(site[c].path[h]);
    return r;
  endfunction

  function automatic vaddr_t pick_target(int c, int h, int noise_pct);
    if ($urandom_range(0, 99) < noise_pct) begin
      return target_pool[$urandom_range(0, site_targets-1)];
    end
    return target_pool[site[c].favourite[h]%site_targets];
  endfunction

  // An entry of site c and history h whose final taken branch is the indirect one at the end
  // offset, found in slot 0, slot 1 or the extra outcome.
  function automatic bkw_ftq_entry_t entry_of(int c, int h, vaddr_t target);
    bkw_ftq_entry_t e = '0;
    int where = $urandom_range(0, 2);
    br_type_e kind = $urandom_range(0, 1) ? BR_IND : BR_INDCALL;
    e.block.start_pc = site[c].pc;
    e.block.priv = priv_t'(site[c].priv);
    e.block.asid_hash = asid_hash_t'(site[c].asid_hash);
    e.block.end_off = off_t'($urandom_range(4, 15));
    e.block.taken = 1'b1;
    e.ckpt.folds = folds_of(c, h);
    e.ckpt.path = path_t'(site[c].path[h]);
    e.ckpt.ptr = ghist_ptr_t'($urandom());
    e.block.slot[0].valid = 1'b1;
    e.block.slot[0].br_type = BR_COND;
    e.block.slot[0].off = off_t'($urandom_range(0, 3));
    e.outcome.slot[0].valid = 1'b1;
    e.outcome.slot[0].taken = 1'b0;
    e.outcome.slot[0].target = vaddr_t'({$urandom(), $urandom()}) & 39'h7F_FFFF_FFFE;
    if (where == 0) begin
      e.block.slot[0].br_type = kind;
      e.block.slot[0].off = e.block.end_off;
      e.outcome.slot[0].taken = 1'b1;
      e.outcome.slot[0].target = target;
    end else if (where == 1) begin
      e.block.slot[1].valid = 1'b1;
      e.block.slot[1].br_type = kind;
      e.block.slot[1].off = e.block.end_off;
      e.outcome.slot[1].valid = 1'b1;
      e.outcome.slot[1].taken = 1'b1;
      e.outcome.slot[1].target = target;
    end else begin
      e.outcome.truncated = 1'b1;
      e.outcome.extra.valid = 1'b1;
      e.outcome.extra.off = e.block.end_off;
      e.outcome.extra.br_type = kind;
      e.outcome.extra.taken = 1'b1;
      e.outcome.extra.target = target;
      // a predicted indirect slot at the same offset loses to the extra outcome
      if ($urandom_range(0, 3) == 0) begin
        e.block.slot[1].valid = 1'b1;
        e.block.slot[1].br_type = BR_IND;
        e.block.slot[1].off = e.block.end_off;
        e.outcome.slot[1].valid = 1'b1;
        e.outcome.slot[1].taken = 1'b1;
        e.outcome.slot[1].target = target ^ 39'h100;
      end
    end
    return e;
  endfunction

  // Entries that must not train: another final type, a trap, a fall-through block, no
  // recorded outcome, or an indirect slot before the end offset
  function automatic bkw_ftq_entry_t untrained_of(int c, int h);
    bkw_ftq_entry_t e = entry_of(c, h, pick_target(c, h, 0));
    int how = $urandom_range(0, 5);
    case (how)
      0: begin
        e.outcome.trap = 1'b1;
      end
      1: begin
        e.block.taken = 1'b0;
      end
      2: begin
        e.outcome.slot[0].valid = 1'b0;
        e.outcome.slot[1].valid = 1'b0;
        e.outcome.extra.valid   = 1'b0;
      end
      3: begin
        e.outcome.extra.br_type = BR_JUMP;
        e.block.slot[0].br_type = (e.block.slot[0].off == e.block.end_off) ? BR_CALL :
            e.block.slot[0].br_type;
        e.block.slot[1].br_type = BR_RET;
      end
      4: begin
        e.block.slot[0].off = e.block.slot[0].off - 1'b1;
        e.block.slot[1].off = e.block.slot[1].off - 1'b1;
        e.outcome.extra.off = e.outcome.extra.off - 1'b1;
      end
      default: begin
        e.outcome.slot[0].taken = 1'b0;
        e.outcome.slot[1].taken = 1'b0;
        e.outcome.extra.taken   = 1'b0;
      end
    endcase
    return e;
  endfunction

  // SEQUENCES
  task automatic reset_and_sweep();
    rst_ni = 1'b0;
    held_known = 0;
    tables_known = 0;
    rows_back = 0;
    region_ptr = 0;
    repeat (2) @(negedge clk);
    check(!base.hit && !s1.hit && dut.region_ptr_q == '0, "reset clears the held reads");
    held_known = 1;
    held_base_hit = 0;
    foreach (held_hit[t]) held_hit[t] = 0;
    rd = '0;
    train = 1'b0;
    sweep = '0;
    rst_ni = 1'b1;
    sweep_rows(SweepRows, 1);
    tables_known = 1;
    compare_tables();
  endtask

  // A sweep of rows 0 to count-1. With traffic, reads are dropped and training writes nothing.
  task automatic sweep_rows(int count, bit traffic);
    for (int r = 0; r < count; r++) begin
      next_sweep.active[GRP_IND] = 1'b1;
      next_sweep.row = 9'(r);
      if (traffic) random_inputs(50);
      step();
    end
  endtask

  function automatic void random_inputs(int train_pct);
    int c = $urandom_range(0, NumSites - 1);
    int h = $urandom_range(0, NumHist - 1);
    if ($urandom_range(0, 2) != 0) begin
      next_rd = read_of($urandom_range(0, NumSites - 1), $urandom_range(0, NumHist - 1));
    end
    if ($urandom_range(0, 99) < train_pct) begin
      next_train = 1'b1;
      next_entry = ($urandom_range(0, 7) == 0) ? untrained_of(c, h) :
          entry_of(c, h, pick_target(c, h, 20));
    end
  endfunction

  // Train one site and history with a target, then read it back
  task automatic train_and_read(int c, int h, vaddr_t target);
    next_train = 1'b1;
    next_entry = entry_of(c, h, target);
    step();
    next_rd = read_of(c, h);
    step();
    step();
  endtask

  task automatic directed_basic();
    // cleared entries with privilege 0, tag 0 and target 0 give no hit
    next_rd = read_of(3, 0);
    step();
    train_and_read(3, 0, target_pool[5]);
    train_and_read(3, 0, target_pool[5]);
    // first training: base write, allocation in table 1, region miss
    train_and_read(0, 1, target_pool[0]);
    // right twice: counter up, then the base is right too
    train_and_read(0, 1, target_pool[0]);
    train_and_read(0, 1, target_pool[0]);
    // same low bits in another region, then the region neighbour
    train_and_read(0, 1, target_pool[4]);
    train_and_read(0, 1, target_pool[1]);
    train_and_read(0, 1, target_pool[2]);
    // a chain of allocations up to table 4
    for (int n = 0; n < 6; n++) train_and_read(0, 1, target_pool[6+n%2]);
    // the base row of site 0 read with another privilege
    next_rd = read_of(1, 0);
    step();
    step();
    train_and_read(1, 0, target_pool[3]);
    // another tag on the same tagged rows
    train_and_read(2, 1, target_pool[7]);
    train_and_read(0, 1, target_pool[6]);
    // a read in the cycle of a write sees the old entry
    next_train = 1'b1;
    next_entry = entry_of(0, 1, target_pool[8]);
    next_rd = read_of(0, 1);
    step();
    next_rd = read_of(0, 1);
    step();
    step();
  endtask

  // Many distinct regions, so that the pointer wraps and replaced regions move the targets
  // of entries that still point to them
  task automatic directed_regions();
    for (int n = 0; n < 3 * NumRegions; n++) begin
      int c = n % NumSites;
      train_and_read(c, n % NumHist, target_pool[n%NumTargets]);
    end
  endtask

  // Sweeps in the middle of traffic, and a parked group
  task automatic directed_closed();
    for (int n = 0; n < 200; n++) begin
      random_inputs(60);
      step();
    end
    sweep_rows(70, 1);
    for (int n = 0; n < 300; n++) begin
      random_inputs(60);
      step();
    end
    for (int n = 0; n < 100; n++) begin
      random_inputs(80);
      next_sweep.off[GRP_IND] = 1'b1;
      step();
    end
    sweep_rows(SweepRows, 1);
  endtask

  // From a fresh sweep: site 4 stores a target in region entry 0, fifteen other regions from
  // sites on other base rows move the pointer round to 0, and a target with the same low bits in a new region then
  // replaces region entry 0 under the unchanged base entry of site 4.
  task automatic directed_region_reuse();
    vaddr_t first = vaddr_t'(39'h12_3456_7ABC);
    vaddr_t fresh;
    int others[$];
    int home = base_index(site[4].pc, site[4].priv, site[4].asid_hash);
    for (int c = 0; c < NumSites; c++) begin
      if (base_index(site[c].pc, site[c].priv, site[c].asid_hash) != home) others.push_back(c);
    end
    train_and_read(4, 0, first);
    for (int k = 1; k < NumRegions; k++) begin
      fresh = vaddr_t'({18'(k * 4099 + 7), 20'($urandom()), 1'b0});
      train_and_read(others[k%others.size()], k % NumHist, fresh);
    end
    train_and_read(4, 0, vaddr_t'({18'h3_1F2E, first[20:0]}));
    train_and_read(4, 1, first);
  endtask

  task automatic reset_mid_traffic();
    for (int n = 0; n < 50; n++) begin
      random_inputs(80);
      step();
    end
    @(negedge clk);
    rd = read_of(0, 0);
    train = 1'b1;
    entry = entry_of(0, 0, target_pool[9]);
    #2;
    rst_ni = 1'b0;
    #1;
    check(!base.hit && !s1.hit, "reset clears the held reads at once");
    reset_and_sweep();
  endtask

  task automatic random_traffic();
    int sweep_left = 0;
    int sweep_row = 0;
    int park_left = 0;
    for (int n = 0; n < RandomCycles; n++) begin
      if (n == RandomCycles / 4) site_targets = 12;
      if (n == RandomCycles / 2) site_targets = NumTargets;
      if (sweep_left == 0 && park_left == 0) begin
        if ($urandom_range(0, 4999) == 0) begin
          sweep_left = $urandom_range(2, 80);
          sweep_row  = 0;
        end else if ($urandom_range(0, 4999) == 0) begin
          park_left = $urandom_range(2, 30);
        end
      end
      random_inputs(50);
      if (sweep_left > 0) begin
        next_sweep.active[GRP_IND] = 1'b1;
        next_sweep.row = 9'(sweep_row);
        sweep_row++;
        sweep_left--;
      end else if (park_left > 0) begin
        next_sweep.off[GRP_IND] = 1'b1;
        park_left--;

        // A wake sweep follows every parking, as in the unit
        if (park_left == 0) begin
          sweep_left = $urandom_range(NumEntries, 80);
          sweep_row  = 0;
        end
      end
      // other groups do not matter
      if ($urandom_range(0, 9) == 0) next_sweep.active[GRP_TAGE] = 1'b1;
      if ($urandom_range(0, 9) == 0) next_sweep.off[GRP_SC] = 1'b1;
      if ($urandom_range(0, 9) == 0) next_sweep.drop = '1;
      step();
    end
  endtask

  // MAIN
  initial begin
    rd = '0;
    train = 1'b0;
    entry = '0;
    sweep = '0;
    foreach (base_tbl[i]) base_tbl[i] = '{0, 0, 0, 0};
    foreach (tag_tbl[t, i]) tag_tbl[t][i] = '{0, 0, 0, 0, 0, 0};
    foreach (region_tbl[r]) region_tbl[r] = 0;
    make_targets();
    make_sites();
    repeat (3) @(negedge clk);

    reset_and_sweep();
    directed_basic();
    directed_regions();
    directed_closed();
    reset_mid_traffic();
    directed_region_reuse();
    random_traffic();

    check(cov_base_hit > 0 && cov_base_priv_miss > 0, "base hits and privilege misses");
    check(cov_s1_base > 0, "S1 base target without a tagged hit");
    check(cov_s1_over_base > 0, "S1 tagged target over another base target");
    for (int t = 0; t <= NumTables; t++) begin
      check(cov_s1_provider[t] > 0, $sformatf("S1 provider %0d seen", t));
      check(cov_train_provider[t] > 0, $sformatf("training provider %0d seen", t));
    end
    for (int t = 1; t <= NumTables; t++) begin
      check(cov_alloc[t] > 0, $sformatf("allocation in table %0d", t));
    end
    check(cov_ctr_up > 0 && cov_ctr_sat > 0 && cov_ctr_down > 0, "counter up, saturated, down");
    check(cov_replace > 0, "replacement at counter 0");
    check(cov_useful_set > 0, "useful bit set");
    check(cov_clear > 0, "useful bits cleared without a free table");
    check(cov_alt_tagged > 0, "a tagged alternate");
    check(cov_base_write > 0, "base writes");
    check(cov_region_hit > 0 && cov_region_miss > 0 && cov_region_wrap > 0,
          "region hits, misses and a wrapped pointer");
    check(cov_no_write > 0, "trained entries without a write");
    check(cov_base_write_in_place > 0, "a region replaced under an unchanged base entry");
    check(cov_far_target > 0, "targets more than 1 MiB away");
    check(cov_train_closed > 0 && cov_read_closed > 0, "training and reads while closed");
    $display("coverage: providers %p, allocations %p", cov_train_provider, cov_alloc);
    $display("coverage: S1 providers %p, base alone %0d, tagged over base %0d", cov_s1_provider,
             cov_s1_base, cov_s1_over_base);
    $display(
        "coverage: up %0d saturated %0d down %0d replace %0d useful %0d clear %0d alt tagged %0d",
        cov_ctr_up, cov_ctr_sat, cov_ctr_down, cov_replace, cov_useful_set, cov_clear,
        cov_alt_tagged);
    $display("coverage: base writes %0d, region hit %0d miss %0d wrap %0d, no write %0d",
             cov_base_write, cov_region_hit, cov_region_miss, cov_region_wrap, cov_no_write);
    $display("coverage: base unchanged under a new region %0d", cov_base_write_in_place);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_ind failed");
    end
    $finish;
  end

endmodule
