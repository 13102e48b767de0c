// Every expected value goes through one 1024-bit compare, and checks read a few
// fields of whole structs, so width and unused-bit warnings are off.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
module tb_ref_model;
  import bkw_pkg::BKW_CFG, bkw_pkg::BtbShortW, bkw_pkg::BtbLongW, bkw_pkg::TageTagMaxW,
      bkw_pkg::ScIdxW, bkw_pkg::ScCtrW, bkw_pkg::IndIdxW, bkw_pkg::NumFolds, bkw_pkg::br_type_e,
      bkw_pkg::bkw_resolve_t, bkw_pkg::bkw_commit_t, bkw_pkg::bkw_slot_t, bkw_pkg::bkw_block_t,
      bkw_pkg::bkw_tage_slot_meta_t, bkw_pkg::bkw_sc_slot_meta_t, bkw_pkg::bkw_folds_t,
      bkw_pkg::bkw_ras_ckpt_t, bkw_pkg::bkw_sweep_t, bkw_pkg::bkw_spec_t, bkw_pkg::bkw_spec_op_t,
      bkw_pkg::bkw_ftq_entry_t, bkw_pkg::bkw_btb_entry_t, bkw_pkg::bkw_btb_wr_t,
      bkw_pkg::bkw_l2_entry_t, bkw_pkg::bkw_bim_wr_t,
      bkw_pkg::bkw_tage_entry_t, bkw_pkg::bkw_tage_wr_t, bkw_pkg::bkw_sc_lane_wr_t,
      bkw_pkg::bkw_imli_wr_t, bkw_pkg::bkw_ind_wr_t, bkw_pkg::bkw_ras_train_t,
      bkw_pkg::bkw_rd_req_t, bkw_pkg::bkw_ftq_wr_t, bkw_pkg::bkw_btb_resp_t, bkw_pkg::vaddr_t,
      bkw_pkg::off_t, bkw_pkg::sc_sum_t, bkw_pkg::window_t, bkw_pkg::bkw_bim_row_t,
      bkw_pkg::bkw_leave_t, bkw_pkg::BR_NONE, bkw_pkg::BR_COND, bkw_pkg::BR_JUMP, bkw_pkg::BR_CALL,
      bkw_pkg::BR_RET, bkw_pkg::BR_IND, bkw_pkg::BR_INDCALL, bkw_pkg::GRP_BTB, bkw_pkg::GRP_BIM,
      bkw_pkg::GRP_TAGE, bkw_pkg::GRP_SC, bkw_pkg::bkw_sc_wr_t;
  import bkw_ref_rules_pkg::*;
  import bkw_ref_pkg::*;

  int unsigned  passed = 0;
  int unsigned  failed = 0;
  bkw_ref_model model;

  function automatic void expect_eq(string name, logic [1023:0] seen, logic [1023:0] expected);
    if (seen === expected) begin
      passed++;
    end else begin
      failed++;
      $error("%s: expected %0h seen %0h", name, expected, seen);
    end
  endfunction

  // SETUP HELPERS
  function automatic bkw_btb_entry_t way_entry(vaddr_t pc, off_t off, br_type_e br_type, bit rvc,
                                               vaddr_t target, int way);
    bkw_btb_entry_t entry = '0;
    entry.tag = btb_tag(pc);
    entry.off = off;
    entry.br_type = br_type;
    entry.rvc = rvc;
    entry.target = target_field(target, way >= 2);
    return entry;
  endfunction

  function automatic bkw_slot_t make_slot(off_t off, br_type_e br_type, int way, vaddr_t target);
    bkw_slot_t slot = '0;
    slot.valid = 1'b1;
    slot.off = off;
    slot.br_type = br_type;
    slot.way = way;
    slot.target = target;
    return slot;
  endfunction

  // Row write of a single way
  function automatic bkw_btb_wr_t one_way(logic [9:0] set, int way, bkw_btb_entry_t entry);
    bkw_btb_wr_t wr = '0;
    wr.valid = 1'b1;
    wr.set = set;
    wr.way_en[way] = 1'b1;
    wr.entry[way] = entry;
    return wr;
  endfunction

  // Lowest written way, -1 for none
  function automatic int way_of(bkw_btb_wr_t wr);
    for (int w = 0; w < 4; w++) if (wr.way_en[w]) return w;
    return -1;
  endfunction

  // Places a block straight into the FTQ mirror as if written and fetched
  function automatic void place(vaddr_t pc, bkw_slot_t slot0, bkw_slot_t slot1, off_t end_off);
    int idx = model.slot_of(model.alloc_n);
    bkw_ftq_entry_t entry = '0;
    entry.block.start_pc = pc;
    entry.block.slot[0] = slot0;
    entry.block.slot[1] = slot1;
    entry.block.end_off = end_off;
    entry.block.target = next_window(pc);
    model.ftq[idx].entry = entry;
    model.ftq[idx].alloc_cycle = model.cycle;
    model.alloc_n++;
    model.issue_n = model.alloc_n;
  endfunction

  function automatic bkw_resolve_t make_resolve(int idx, off_t off, br_type_e br_type, bit taken,
                                                vaddr_t target, bit mispredict);
    bkw_resolve_t res = '0;
    res.ftq_idx = idx;
    res.off = off;
    res.br_type = br_type;
    res.taken = taken;
    res.target = target;
    res.mispredict = mispredict;
    return res;
  endfunction

  function automatic void resolve_pair(bit [1:0] valid, bkw_resolve_t res0, bkw_resolve_t res1);
    bkw_resolve_t [1:0] res;
    res[0] = res0;
    res[1] = res1;
    model.cycle++;
    void'(model.resolve(valid, res, '0, 1'b0));
  endfunction

  // TARGET REBUILD
  // The model's rebuild, named in full because the design package has one of the same name
  function automatic vaddr_t model_target(vaddr_t br_pc, logic [BtbLongW-1:0] field,
                                          logic long_form);
    return bkw_ref_pkg::rebuild_target(br_pc, field, long_form);
  endfunction

  task automatic test_targets();
    expect_eq("short +2047", model_target(39'h1000, target_field(39'h1ffe, 0), 0), 39'h1ffe);
    expect_eq("short -2048", model_target(39'h1000, target_field(39'h0000, 0), 0), 39'h0000);
    expect_eq("short across zero", model_target(39'h2, target_field(39'h7f_ffff_fffe, 0), 0),
              39'h7f_ffff_fffe);
    expect_eq("long +2^19-1", model_target(39'h40_0000, target_field(39'h4f_fffe, 1), 1),
              39'h4f_fffe);
    expect_eq("long -2^19", model_target(39'h40_0000, target_field(39'h30_0000, 1), 1),
              39'h30_0000);
    expect_eq("long across top", model_target(39'h7f_ffff_fff0, target_field(39'h10, 1), 1),
              39'h10);
    expect_eq("short field", target_field(39'h12_3456, 0), 20'h0_0a2b);
    expect_eq("long field", target_field(39'h12_3456, 1), 20'h9_1a2b);
    expect_eq("fits short 2047", fits_short(39'h1000, 39'h1ffe), 1);
    expect_eq("fits short 2048", fits_short(39'h1000, 39'h2000), 0);
    expect_eq("fits short -2048", fits_short(39'h1000, 39'h0000), 1);
    expect_eq("fits short -2049", fits_short(39'h1002, 39'h0000), 0);
    expect_eq("fits long far jump", fits_way(BR_JUMP, 39'h0, 39'h10_0000, 2), 0);
    expect_eq("fits long far indirect", fits_way(BR_IND, 39'h0, 39'h10_0000, 2), 1);
    expect_eq("fits short far indirect", fits_way(BR_IND, 39'h0, 39'h10_0000, 1), 0);
  endtask

  // SLOT SELECTION
  task automatic test_slots();
    vaddr_t pc = 39'h12_3448;  // window 12_3440, start offset 4
    btb_set_t set;
    bkw_btb_resp_t resp;
    bkw_block_t block;
    bkw_spec_op_t op;
    bkw_bim_row_t row = bim_row_init();

    set[0] = way_entry(pc, 4'd6, BR_COND, 0, 39'h12_3400, 0);
    set[1] = way_entry(pc, 4'd9, BR_COND, 1, 39'h12_3500, 1);
    set[2] = way_entry(pc, 4'd6, BR_JUMP, 0, 39'h15_0000, 2);
    set[3] = way_entry(pc, 4'd12, BR_COND, 0, 39'h12_3000, 3);

    resp   = btb_lookup(pc, '0, '0, set, 0);
    expect_eq("dup slot0 off", resp.slot[0].off, 6);
    expect_eq("dup slot0 way", resp.slot[0].way, 2);
    expect_eq("dup slot0 target", resp.slot[0].target, 39'h15_0000);
    expect_eq("slot1 off", resp.slot[1].off, 9);
    expect_eq("slot1 target", resp.slot[1].target, 39'h12_3500);
    expect_eq("cut", resp.cut, 1);
    expect_eq("way_hit", resp.meta.way_hit, 4'b1111);

    // Jump at slot 0 is taken
    form_block(pc, '0, '0, resp, row, block, op);
    expect_eq("jump end", block.end_off, 6);
    expect_eq("jump target", block.target, 39'h15_0000);
    expect_eq("jump cut flag", block.cut, 0);
    expect_eq("jump op br_pc", op.br_pc, 39'h12_344c);

    // Two not-taken conditionals and a third branch make a cut block
    set[2] = way_entry(pc, 4'd6, BR_COND, 0, 39'h12_3460, 2);
    resp   = btb_lookup(pc, '0, '0, set, 0);
    form_block(pc, '0, '0, resp, row, block, op);
    expect_eq("cut taken", block.taken, 0);
    expect_eq("cut end", block.end_off, 9);
    expect_eq("cut target", block.target, 39'h12_3454);
    expect_eq("cut flag", block.cut, 1);
    expect_eq("cut op taken", op.taken, 0);
    expect_eq("cut imli_clear", op.imli_clear, 0);

    // Slot 1 taken, backward
    row[2][1] = 1'b1;
    set[1] = way_entry(pc, 4'd9, BR_COND, 1, 39'h12_3000, 1);
    resp = btb_lookup(pc, '0, '0, set, 0);
    form_block(pc, '0, '0, resp, row, block, op);
    expect_eq("slot1 taken", block.taken, 1);
    expect_eq("slot1 taken_slot", block.taken_slot, 1);
    expect_eq("slot1 taken target", block.target, 39'h12_3000);
    expect_eq("slot1 taken cut flag", block.cut, 0);
    expect_eq("slot1 imli_inc", op.imli_inc, 1);

    // A privilege mismatch drops way 3 and the offset before the start is no candidate
    set[3].priv = 2'd3;
    set[0] = way_entry(pc, 4'd2, BR_COND, 0, 39'h12_3400, 0);
    row = bim_row_init();
    resp = btb_lookup(pc, '0, '0, set, 0);
    form_block(pc, '0, '0, resp, row, block, op);
    expect_eq("no cut way_hit", resp.meta.way_hit, 4'b0111);
    expect_eq("no cut slot0 way", resp.slot[0].way, 2);
    expect_eq("no cut", block.cut, 0);
    expect_eq("fall-through end", block.end_off, 15);
    expect_eq("fall-through target", block.target, 39'h12_3460);

    // Swept BTB gives no way
    resp = btb_lookup(pc, '0, '0, set, 1);
    expect_eq("swept valid", resp.meta.way_valid, 0);
    expect_eq("swept slot", resp.slot[0].valid, 0);

    // Backward not-taken conditional in the block clears IMLI
    set[2] = way_entry(pc, 4'd6, BR_COND, 0, 39'h12_3400, 2);
    resp   = btb_lookup(pc, '0, '0, set, 0);
    form_block(pc, '0, '0, resp, row, block, op);
    expect_eq("imli_clear", op.imli_clear, 1);
  endtask

  // BIMODAL
  task automatic test_bimodal();
    bkw_ftq_entry_t entry = '0;
    bkw_bim_wr_t wr;
    vaddr_t pc = 39'h4000;

    entry.block.start_pc = pc;
    entry.block.end_off = 15;
    entry.meta.bim = bim_row_init();
    entry.block.slot[0] = make_slot(4'd0, BR_COND, 0, 39'h3000);
    entry.block.slot[1] = make_slot(4'd1, BR_COND, 1, 39'h3000);
    entry.outcome.slot[0] = '{valid: 1, taken: 1, target: 39'h3000};
    entry.outcome.slot[1] = '{valid: 1, taken: 1, target: 39'h3000};
    wr = model.train_bim(entry, 0);
    expect_eq("shared lane en", wr.lane_en, 4'b0001);
    expect_eq("shared lane data", wr.data[0], 5'b10001);
    expect_eq("shared row", wr.row, bim_row(pc));

    entry.block.slot[0] = make_slot(4'd4, BR_COND, 0, 39'h3000);
    entry.block.slot[1] = '0;
    entry.outcome.slot[0] = '{valid: 1, taken: 0, target: 39'h4008};
    entry.outcome.slot[1] = '0;
    wr = model.train_bim(entry, 0);
    expect_eq("down lane en", wr.lane_en, 4'b0010);
    expect_eq("down lane data", wr.data[1], 5'b00000);

    entry.meta.bim[1] = 5'b11111;
    entry.outcome.slot[0].taken = 1'b1;
    wr = model.train_bim(entry, 0);
    expect_eq("saturated no write", wr.valid, 0);

    // Slot beyond the trap offset is not trained
    entry.meta.bim = bim_row_init();
    entry.outcome.trap = 1'b1;
    entry.block.end_off = 4;
    wr = model.train_bim(entry, 0);
    expect_eq("trap no write", wr.valid, 0);
  endtask

  // FOLDS
  task automatic test_folds();
    bkw_ref_hist hist = new();
    bkw_spec_op_t op = '0;
    bkw_folds_t folds;
    bkw_leave_t leave;
    vaddr_t pcs[4] = '{39'h2, 39'h4, 39'h6, 39'h0};
    op.taken = 1'b1;

    foreach (pcs[i]) begin
      op.br_pc = pcs[i];
      hist.apply(op);
    end
    folds = hist.folds();
    leave = hist.leave();
    expect_eq("ptr", hist.ptr, 8);
    expect_eq("path", hist.path, 32'h6c);
    expect_eq("tage0 idx", folds.tage_idx[0], 10'hc);
    expect_eq("tage1 idx", folds.tage_idx[1], 10'h9c);
    expect_eq("tage1 tag0", folds.tage_tag0[1], 10'h1d);
    expect_eq("tage1 tag1", folds.tage_tag1[1], 10'h1e);
    expect_eq("ind0 idx", folds.ind_idx[0], 6'h1e);
    expect_eq("ind0 tag0", folds.ind_tag0[0], 9'h9c);
    expect_eq("ind0 tag1", folds.ind_tag1[0], 9'h9c);
    expect_eq("sc0 idx", folds.sc_idx[0], 8'h1c);
    expect_eq("sc1 idx", folds.sc_idx[1], 8'h9c);
    expect_eq("leave L4", leave[0], 2'b11);
    expect_eq("leave L8", leave[1], 2'b01);
    expect_eq("leave L17", leave[2], 2'b00);

    op = '0;
    op.imli_inc = 1'b1;
    hist.apply(op);
    hist.apply(op);
    expect_eq("imli inc", hist.imli, 2);
    op.imli_clear = 1'b1;
    hist.apply(op);
    expect_eq("imli clear then inc", hist.imli, 1);
  endtask

  // Incremental fold update of prediction.rst against the closed form
  task automatic test_fold_updates();
    bkw_ref_hist hist = new();
    bkw_spec_op_t op = '0;
    int unsigned value[NumFolds];
    int unsigned width[NumFolds];
    int unsigned length[NumFolds];
    bkw_folds_t folds;
    int errors = 0;

    for (int t = 0; t < NumFolds; t++) begin
      value[t]  = 0;
      length[t] = hist.hist_length(t);
      width[t]  = t < 8 ? BKW_CFG.tage_tag_bits[t] - 1 : (t < 12 ? IndIdxW : ScIdxW);
    end
    op.taken = 1'b1;

    for (int n = 0; n < 700; n++) begin
      logic [1:0] bits;
      bkw_leave_t leave = hist.leave();
      op.br_pc = {$urandom, $urandom} & 39'h7f_ffff_fffe;
      op.target = {$urandom, $urandom} & 39'h7f_ffff_fffe;
      bits = ghist_bits(op.br_pc, op.target);
      for (int t = 0; t < NumFolds; t++)
      for (int k = 0; k < 2; k++) begin
        int unsigned top = (value[t] >> (width[t] - 1)) & 1;
        value[t] = ((value[t] << 1) & ((1 << width[t]) - 1)) | top;
        value[t] ^= bits[k];
        value[t] ^= leave[t][k] << (length[t] % width[t]);
      end
      hist.apply(op);
      folds = hist.folds();
      for (int t = 0; t < NumFolds; t++) begin
        int unsigned closed;
        if (t < 8) closed = folds.tage_tag1[t];
        else if (t < 12) closed = folds.ind_idx[t-8];
        else closed = folds.sc_idx[t-12];
        if (closed != value[t]) errors++;
      end
    end
    expect_eq("incremental folds", errors, 0);
  endtask

  // FTQ RESOLVE RULES
  task automatic test_resolve();
    vaddr_t pc0 = 39'h1_0000;
    vaddr_t pc1 = 39'h2_0000;
    vaddr_t pc2 = 39'h3_0000;
    bkw_slot_t none = '0;
    bkw_resolve_t port0;
    bkw_resolve_t port1;

    model.reset();
    place(pc0, make_slot(4'd3, BR_COND, 0, 39'h8000), make_slot(4'd9, BR_COND, 1, 39'h8000), 15);
    place(pc1, none, none, 15);
    place(pc2, none, none, 15);
    place(39'h4_0000, none, none, 15);

    // Two mispredicts, the older entry wins
    port0 = make_resolve(2, 4'd3, BR_JUMP, 1, 39'h5_0000, 1);
    port1 = make_resolve(1, 4'd10, BR_JUMP, 1, 39'h6_0000, 1);
    resolve_pair(2'b11, port0, port1);
    expect_eq("older entry wins", model.last_redirect.target, 39'h6_0000);
    expect_eq("alloc after winner", model.alloc_n, 2);
    expect_eq("winner end", model.ftq[1].entry.block.end_off, 10);
    expect_eq("winner extra", model.ftq[1].entry.outcome.extra.valid, 1);
    expect_eq("loser untouched", model.ftq[2].entry.outcome.extra.valid, 0);
    expect_eq("issue after winner", model.issue_n, 2);

    // Same entry, lower offset wins
    port0 = make_resolve(0, 4'd9, BR_COND, 1, 39'h8000, 1);
    port1 = make_resolve(0, 4'd3, BR_COND, 1, 39'h8000, 1);
    resolve_pair(2'b11, port0, port1);
    expect_eq("lower offset wins end", model.ftq[0].entry.block.end_off, 3);
    expect_eq("lower offset mispredict", model.ftq[0].entry.outcome.mispredict, 2'b01);
    expect_eq("squashes entry 1", model.alloc_n, 1);

    // Mispredict at the end of a truncated entry is ignored, a plain one is recorded
    resolve_pair(2'b01, make_resolve(0, 4'd3, BR_COND, 0, 39'h1_0008, 1), '0);
    expect_eq("end mispredict ignored", model.last_redirect.valid, 0);
    resolve_pair(2'b01, make_resolve(0, 4'd9, BR_COND, 0, 39'h1_0014, 1), '0);
    expect_eq("beyond end ignored", model.last_redirect.valid, 0);
    resolve_pair(2'b01, make_resolve(1, 4'd0, BR_JUMP, 1, 39'h7_0000, 1), '0);
    expect_eq("not live ignored", model.last_redirect.valid, 0);

    // Older branch resolves after a younger one: truncated again
    model.reset();
    place(pc0, make_slot(4'd3, BR_COND, 0, 39'h8000), make_slot(4'd9, BR_COND, 1, 39'h8000), 15);
    resolve_pair(2'b01, make_resolve(0, 4'd9, BR_COND, 1, 39'h8000, 1), '0);
    expect_eq("first truncation", model.ftq[0].entry.block.end_off, 9);
    resolve_pair(2'b10, '0, make_resolve(0, 4'd3, BR_COND, 1, 39'h9000, 1));
    expect_eq("second truncation end", model.ftq[0].entry.block.end_off, 3);
    expect_eq("second truncation target", model.ftq[0].entry.block.target, 39'h9000);
    expect_eq("second truncation redirect", model.last_redirect.target, 39'h9000);

    // Plain resolve older than the mispredict is recorded, younger dropped
    model.reset();
    place(pc0, make_slot(4'd3, BR_COND, 0, 39'h8000), none, 15);
    place(pc1, make_slot(4'd2, BR_COND, 0, 39'h8000), none, 15);
    place(pc2, make_slot(4'd2, BR_COND, 0, 39'h8000), none, 15);
    port0 = make_resolve(0, 4'd3, BR_COND, 0, 39'h1_0008, 0);
    port1 = make_resolve(1, 4'd5, BR_JUMP, 1, 39'ha000, 1);
    resolve_pair(2'b11, port0, port1);
    expect_eq("older plain recorded", model.ftq[0].entry.outcome.slot[0].valid, 1);
    port0 = make_resolve(1, 4'd2, BR_COND, 0, 39'h2_0008, 0);
    port1 = make_resolve(0, 4'd1, BR_NONE, 0, 39'hb000, 1);
    resolve_pair(2'b11, port0, port1);
    expect_eq("younger plain dropped", model.ftq[1].entry.outcome.slot[0].valid, 0);
    expect_eq("trap flag", model.ftq[0].entry.outcome.trap, 1);
    expect_eq("trap end", model.ftq[0].entry.block.end_off, 1);
    expect_eq("trap not taken", model.ftq[0].entry.block.taken, 0);
    expect_eq("trap op", model.last_redirect.op.taken, 0);
    resolve_pair(2'b01, make_resolve(0, 4'd1, BR_COND, 1, 39'hc000, 1), '0);
    expect_eq("trap offset excluded", model.last_redirect.valid, 0);
    resolve_pair(2'b01, make_resolve(0, 4'd0, BR_JUMP, 1, 39'hc000, 1), '0);
    expect_eq("before trap applies", model.last_redirect.valid, 1);

    // Commits
    model.reset();
    place(pc0, none, none, 15);
    place(pc1, none, none, 15);
    place(pc2, none, none, 15);
    model.commit(2'b01, {bkw_commit_t'(0), bkw_commit_t'(1)});
    expect_eq("commit not oldest ignored", model.commit_n, 0);
    model.commit(2'b11, {bkw_commit_t'(1), bkw_commit_t'(0)});
    expect_eq("two commits", model.commit_n, 2);
    resolve_pair(2'b01, make_resolve(0, 4'd0, BR_JUMP, 1, 39'hc000, 1), '0);
    expect_eq("committed entry not live", model.last_redirect.valid, 0);
  endtask

  // BTB TRAINING
  task automatic test_btb_training();
    bkw_ftq_entry_t entry = '0;
    bkw_btb_wr_t wr;
    vaddr_t pc = 39'h5_0004;  // start offset 2

    model.reset();
    entry.block.start_pc = pc;
    entry.block.priv = 2'd1;
    entry.block.asid_hash = 4'h5;

    // Unknown jump fills the lowest invalid way
    entry.outcome.truncated = 1'b1;
    entry.outcome.extra = '{
        valid: 1,
        off: 4'd5,
        br_type: BR_JUMP,
        rvc: 1,
        taken: 1,
        target: 39'h5_0100
    };
    entry.block.taken = 1'b1;
    entry.block.end_off = 5;
    entry.block.target = 39'h5_0100;
    wr = model.train_btb(entry, 0);
    expect_eq("fill valid", wr.valid, 1);
    expect_eq("fill set", wr.set, btb_set(pc));
    expect_eq("fill way", way_of(wr), 0);
    expect_eq("fill tag", wr.entry[way_of(wr)].tag, btb_tag(pc));
    expect_eq("fill priv", wr.entry[way_of(wr)].priv, 1);
    expect_eq("fill asid", wr.entry[way_of(wr)].asid_hash, 5);
    expect_eq("fill off", wr.entry[way_of(wr)].off, 5);
    expect_eq("fill target", wr.entry[way_of(wr)].target[11:0], 12'h080);

    // Far target goes to the lowest invalid long way
    entry.meta.btb.way_valid = 4'b0101;
    entry.outcome.extra.target = 39'h6_0000;
    wr = model.train_btb(entry, 0);
    expect_eq("long fill way", way_of(wr), 3);
    expect_eq("long fill target", wr.entry[way_of(wr)].target, 20'h3_0000);

    // In a full set the branch offset picks the way, short then long, on every fill alike
    entry.meta.btb.way_valid = 4'b1111;
    entry.outcome.extra.target = 39'h5_0100;
    wr = model.train_btb(entry, 0);
    expect_eq("replace offset 5", way_of(wr), 0);
    wr = model.train_btb(entry, 0);
    expect_eq("replace offset 5 again", way_of(wr), 0);
    entry.block.end_off = 6;
    entry.outcome.extra.off = 4'd6;
    wr = model.train_btb(entry, 0);
    expect_eq("replace offset 6", way_of(wr), 3);
    entry.outcome.extra.target = 39'h6_0000;
    wr = model.train_btb(entry, 0);
    expect_eq("replace long offset 6", way_of(wr), 3);
    entry.block.end_off = 5;
    entry.outcome.extra.off = 4'd5;
    wr = model.train_btb(entry, 0);
    expect_eq("replace long offset 5", way_of(wr), 2);

    // A slot updated in place, and left alone when unchanged
    entry = '0;
    entry.block.start_pc = pc;
    entry.block.taken = 1'b1;
    entry.block.end_off = 7;
    entry.block.slot[0] = make_slot(4'd7, BR_JUMP, 1, 39'h5_0200);
    entry.meta.btb.way_valid = 4'b0010;
    entry.meta.btb.way_hit = 4'b0010;
    entry.meta.btb.way_off[1] = 4'd7;
    entry.outcome.slot[0] = '{valid: 1, taken: 1, target: 39'h5_0200};
    wr = model.train_btb(entry, 0);
    expect_eq("unchanged slot no write", wr.valid, 0);
    entry.outcome.slot[0].target = 39'h5_0300;
    wr = model.train_btb(entry, 0);
    expect_eq("in place way", way_of(wr), 1);
    expect_eq("in place target", wr.entry[way_of(wr)].target[11:0], 12'h180);

    // Target too far for the short way moves to a long way
    entry.outcome.slot[0].target = 39'h7_0000;
    wr = model.train_btb(entry, 0);
    expect_eq("too far for way 1", way_of(wr), 2);

    // A queued record replaced the way, so the block fills again
    entry.outcome.slot[0].target = 39'h5_0300;
    model.queue.push_back('{valid: 1'b1,
                          btb: one_way(btb_set(pc), 1, way_entry(39'h2_0000_0000, 4'd7, BR_COND, 0,
                                                                 39'h5_0000, 1)),
                          bim: '0, tage: '0});
    wr = model.train_btb(entry, 1);
    expect_eq("replaced way refills", way_of(wr), 0);

    // Trapped entries and not-taken blocks do not train the BTB
    entry.outcome.trap = 1'b1;
    wr = model.train_btb(entry, 0);
    expect_eq("trap no btb", wr.valid, 0);
  endtask

  // SWEEP MARK
  task automatic test_sweep_mark();
    bkw_rd_req_t rd = '{valid: 1'b1, pc: 39'h8_0000, priv: '0, asid_hash: '0};
    vaddr_t pc = rd.pc;
    int set = btb_set(pc);
    bkw_ftq_entry_t entry;
    bkw_spec_op_t op;
    bkw_ftq_wr_t ftq_wr;
    bkw_sweep_t sweep = '0;
    bkw_btb_wr_t wr;

    // Read before a BTB sweep, written after its end
    model.reset();
    model.cycle = 10;
    model.tables.btb[set][2] = way_entry(pc, 4'd6, BR_JUMP, 0, 39'h9_0000, 2);
    model.next_pc = pc;
    model.early_read(rd);
    model.cycle = 11;
    sweep.active[GRP_BTB] = 1'b1;
    model.sweep(sweep);
    model.cycle = 12;
    sweep = '0;
    model.sweep(sweep);
    model.predict(model.inflight[0], entry, op);
    expect_eq("no way after the sweep", entry.block.taken, 0);
    ftq_wr = '0;
    ftq_wr.entry = entry;
    ftq_wr.entry.meta.btb.swept = 1'b1;
    model.ftq_write(ftq_wr);
    expect_eq("marked by a sweep in flight", model.mismatches, 0);

    // Bimodal read in the last cycle of a BTB sweep
    model.cycle = 20;
    model.next_pc = pc;
    sweep.active[GRP_BTB] = 1'b1;
    model.sweep(sweep);
    model.bim_read(rd);
    model.cycle = 21;
    sweep = '0;
    model.sweep(sweep);
    model.cycle = 22;
    model.sweep(sweep);
    model.predict(model.inflight[0], entry, op);
    ftq_wr = '0;
    ftq_wr.idx = 1;
    ftq_wr.entry = entry;
    ftq_wr.entry.meta.btb.swept = 1'b1;
    model.ftq_write(ftq_wr);
    expect_eq("marked when fired in the sweep", model.mismatches, 0);

    // Read in the cycle after the sweep
    model.cycle = 23;
    model.next_pc = pc;
    model.sweep(sweep);
    model.early_read(rd);
    model.cycle = 25;
    model.sweep(sweep);
    model.predict(model.inflight[0], entry, op);
    ftq_wr = '0;
    ftq_wr.idx = 2;
    ftq_wr.entry = entry;
    model.ftq_write(ftq_wr);
    expect_eq("unmarked after the sweep", model.mismatches, 0);

    // Fired without a read while the bimodal group was swept
    model.cycle = 30;
    model.next_pc = pc;
    sweep.active[GRP_BTB] = 1'b1;
    sweep.active[GRP_BIM] = 1'b1;
    model.sweep(sweep);
    model.cycle = 31;
    sweep = '0;
    model.sweep(sweep);
    model.cycle = 33;
    model.sweep(sweep);
    model.predict(model.tables.snapshot(rd, 1'b1, 1'b1), entry, op);
    ftq_wr = '0;
    ftq_wr.idx = 3;
    ftq_wr.entry = entry;
    ftq_wr.entry.meta.btb.swept = 1'b1;
    model.ftq_write(ftq_wr);
    expect_eq("marked when fired in a bimodal sweep", model.mismatches, 0);

    // A marked entry forms no BTB write, so no fill and no victim
    entry = '0;
    entry.block.start_pc = pc;
    entry.block.taken = 1'b1;
    entry.block.end_off = 5;
    entry.block.target = 39'h5_0100;
    entry.outcome.truncated = 1'b1;
    entry.outcome.extra = '{
        valid: 1,
        off: 4'd5,
        br_type: BR_JUMP,
        rvc: 1,
        taken: 1,
        target: 39'h5_0100
    };
    entry.meta.btb.way_valid = 4'b1111;
    wr = model.train_btb(entry, 0);
    expect_eq("unmarked entry replaces", wr.valid && wr.replace, 1);
    entry.meta.btb.swept = 1'b1;
    wr = model.train_btb(entry, 0);
    expect_eq("marked entry writes nothing", wr, '0);
  endtask

  // TAGE INDEX AND TAG
  // The history is that of test_folds (path 0x6c). All three folds of table 1 are
  // 0xc, those of table 2 are 0x9c, 0x1d and 0x1e, and those of table 8 are 0x9c.
  // The block has pc[38:29] = 1, pc[24:15] = 3 and pc[14:5] = 5.
  task automatic test_tage_hash();
    bkw_ref_hist hist = new();
    bkw_spec_op_t op = '0;
    bkw_folds_t folds;
    vaddr_t pcs[4] = '{39'h2, 39'h4, 39'h6, 39'h0};
    vaddr_t pc = 39'h2001_80a0;
    op.taken = 1'b1;
    foreach (pcs[i]) begin
      op.br_pc = pcs[i];
      hist.apply(op);
    end
    folds = hist.folds();
    expect_eq("tage1 tag0 fold", folds.tage_tag0[0], 10'hc);
    expect_eq("tage1 tag1 fold", folds.tage_tag1[0], 10'hc);
    expect_eq("tage8 tag1 fold", folds.tage_tag1[7], 10'h9c);
    expect_eq("tage1 index", tage_index(pc, folds, hist.path, 1), 10'h0d2);
    expect_eq("tage1 tag", tage_tag(pc, folds, 1), 10'h16);
    expect_eq("tage2 index", tage_index(pc, folds, hist.path, 2), 10'h12a);
    expect_eq("tage2 tag", tage_tag(pc, folds, 2), 10'h23);
    expect_eq("tage8 index", tage_index(pc, folds, hist.path, 8), 10'h081);
    expect_eq("tage8 tag", tage_tag(pc, folds, 8), 10'h1a6);
  endtask

  // PROVIDER AND ALTERNATE
  task automatic test_tage_select();
    bkw_tage_entry_t [TageTables-1:0] lanes = '0;
    logic [TageTables-1:0][TageTagMaxW-1:0] tags;
    bkw_tage_slot_meta_t meta;

    for (int t = 0; t < TageTables; t++) begin
      tags[t] = 10'h5;
      lanes[t].tag = 10'h6;
    end
    lanes[1] = '{ctr: 3'b010, useful: 1'b1, tag: 10'h5};
    lanes[4] = '{ctr: 3'b110, useful: 1'b0, tag: 10'h5};
    lanes[6] = '{ctr: 3'b000, useful: 1'b0, tag: 10'h5};
    meta = tage_slot_predict(lanes, tags, 1'b1, 4'sd0);
    expect_eq("three hits", meta.hit, 8'b0101_0010);
    expect_eq("longest provides", meta.provider, 7);
    expect_eq("next is alternate", meta.alt, 5);
    expect_eq("provider ctr", meta.provider_ctr, 3'b000);
    expect_eq("alt ctr", meta.alt_ctr, 3'b110);
    expect_eq("weak new provider uses alt", meta.alt_used, 1);
    expect_eq("alt direction", meta.tage_taken, 0);

    meta = tage_slot_predict(lanes, tags, 1'b1, -4'sd1);
    expect_eq("negative use-alt keeps provider", meta.alt_used, 0);
    expect_eq("provider direction", meta.tage_taken, 1);

    lanes[6].useful = 1'b1;
    meta = tage_slot_predict(lanes, tags, 1'b1, 4'sd3);
    expect_eq("useful provider kept", meta.alt_used, 0);
    expect_eq("useful bits", meta.useful, 8'b0100_0010);

    lanes[4].tag = 10'h6;
    lanes[6].tag = 10'h6;
    lanes[1].ctr = 3'b101;
    meta = tage_slot_predict(lanes, tags, 1'b1, 4'sd0);
    expect_eq("single hit provider", meta.provider, 2);
    expect_eq("single hit base alt", meta.alt, 0);
    expect_eq("strong provider", meta.tage_taken, 0);

    lanes[1].tag = 10'h6;
    meta = tage_slot_predict(lanes, tags, 1'b1, 4'sd0);
    expect_eq("no hit base provider", meta.provider, 0);
    expect_eq("no hit base direction", meta.tage_taken, 1);

    // Table 1 keeps seven tag bits
    lanes[0].tag = 10'h385;
    meta = tage_slot_predict(lanes, tags, 1'b1, 4'sd0);
    expect_eq("tag cut to width", meta.provider, 1);
  endtask

  // TAGE TRAINING
  task automatic test_tage_training();
    bkw_ftq_entry_t entry = '0;
    tage_state_t state = TageStateInit;
    tage_writes_t wr;
    logic [TageTables-1:0][1:0] aged;
    bkw_bim_wr_t bim;

    model.reset();
    entry.block.start_pc = 39'h6000;
    entry.block.end_off = 15;
    entry.block.slot[0] = make_slot(4'd2, BR_COND, 0, 39'h5000);
    entry.meta.bim = bim_row_init();
    entry.meta.tage.read = 1'b1;
    for (int t = 0; t < TageTables; t++) begin
      entry.meta.tage.index[t] = 10'h100 + t;
      entry.meta.tage.tag[t]   = 10'h40 + t;
    end
    entry.meta.tage.slot[0].provider = 2;
    entry.meta.tage.slot[0].provider_ctr = 3'b111;
    entry.meta.tage.slot[0].hit = 8'b0000_0010;
    entry.meta.tage.slot[0].useful = 8'b0000_0100;
    entry.meta.tage.slot[0].tage_taken = 1'b0;
    entry.outcome.slot[0] = '{valid: 1, taken: 1, target: 39'h5000};

    // Provider moves to 0, and the first LFSR bit is 0 and picks table 4
    model.train_tage(entry, 0, state, wr, aged);
    expect_eq("provider write", wr[1].valid, 1);
    expect_eq("provider row", wr[1].row, 10'h101);
    expect_eq("provider low column", wr[1].lane_en, 4'b0001);
    expect_eq("provider ctr", wr[1].data[0].ctr, 3'b000);
    expect_eq("provider tag", wr[1].data[0].tag, 10'h41);
    expect_eq("table 3 useful skipped", wr[2].valid, 0);
    expect_eq("alloc table 4", wr[3].valid, 1);
    expect_eq("alloc both columns", wr[3].lane_en, 4'b0011);
    expect_eq("alloc entry", wr[3].data[0], {3'b000, 1'b0, 10'h43});
    expect_eq("second candidate left", wr[4].valid, 0);
    expect_eq("lfsr stepped", state.lfsr, 16'h0002);
    expect_eq("credit spent", state.credit, 31);
    expect_eq("use-alt unchanged", state.use_alt, 0);

    // A not-taken outcome allocates at -1, and an LFSR bit of 1 picks table 5
    entry.outcome.slot[0].taken = 1'b0;
    entry.meta.tage.slot[0].tage_taken = 1'b1;
    entry.meta.tage.slot[0].provider_ctr = 3'b000;
    state.lfsr = 16'h8000;
    model.train_tage(entry, 0, state, wr, aged);
    expect_eq("second candidate", wr[4].valid, 1);
    expect_eq("second candidate entry", wr[4].data[0], {3'b111, 1'b0, 10'h44});
    expect_eq("only one alloc", wr[3].valid, 0);
    expect_eq("lfsr shifts left", state.lfsr, 16'h0001);

    // Weak provider that differs from the base moves the use-alt counter and its useful bit
    entry.meta.tage.slot[0].tage_taken = 1'b1;
    entry.meta.tage.slot[0].useful = 8'b1111_1100;
    state = TageStateInit;
    model.train_tage(entry, 0, state, wr, aged);
    expect_eq("use-alt toward base", state.use_alt, 1);
    expect_eq("provider ctr down", wr[1].data[0].ctr, 3'b111);
    expect_eq("provider was wrong", wr[1].data[0].useful, 0);
    expect_eq("no candidate", wr[4].valid, 0);
    expect_eq("one failure", state.failures, 1);

    // Every fourth failure ages the table above the provider
    state.failures = 2'd3;
    model.train_tage(entry, 0, state, wr, aged);
    expect_eq("aging write", wr[2].valid, 1);
    expect_eq("aging low column", wr[2].lane_en, 4'b0001);
    expect_eq("aging useful", wr[2].data[0].useful, 0);
    expect_eq("aging unknown entry", aged[2], 2'b01);

    // Throttled at zero credit until the eighth attempt
    entry.meta.tage.slot[0].useful = 8'b0000_0000;
    state = TageStateInit;
    state.credit = 0;
    for (int i = 0; i < 7; i++) begin
      model.train_tage(entry, 0, state, wr, aged);
      if (wr[2].valid) expect_eq("throttled", i, -1);
    end
    model.train_tage(entry, 0, state, wr, aged);
    expect_eq("eighth attempt allocates", wr[2].valid || wr[3].valid, 1);

    // The slot trains the bimodal table only when the base provided
    bim = model.train_bim(entry, 0);
    expect_eq("tagged provider skips bimodal", bim.valid, 0);
    entry.meta.tage.slot[0].provider = 0;
    bim = model.train_bim(entry, 0);
    expect_eq("base provider trains bimodal", bim.valid, 1);

    // A queued record for the provider lane with another tag skips steps 1 to 3
    entry.meta.tage.slot[0].provider = 2;
    entry.meta.tage.slot[0].tage_taken = 1'b0;
    entry.meta.tage.slot[0].useful = 8'b1111_1100;
    model.queue.push_back('{valid: 1'b1, btb: '0, bim: '0, tage: '0});
    model.queue[0].tage[1] = '{
        valid: 1'b1,
        row: 10'h101,
        lane_en: 4'b0011,
        data: {14'h0, 3'b010, 1'b1, 10'h55}
    };
    state = TageStateInit;
    model.train_tage(entry, 1, state, wr, aged);
    expect_eq("gone provider not written", wr[1].valid, 0);
    expect_eq("gone provider keeps use-alt", state.use_alt, 0);

    // Allocation over forwarded columns writes only the columns that change
    entry.meta.tage.slot[0].provider = 0;
    entry.meta.tage.slot[0].hit = '0;
    entry.meta.tage.slot[0].tage_taken = 1'b1;
    entry.meta.tage.slot[0].useful = 8'b1111_1110;
    model.queue.delete();
    model.queue.push_back('{valid: 1'b1, btb: '0, bim: '0, tage: '0});
    model.queue[0].tage[0] = '{
        valid: 1'b1,
        row: 10'h100,
        lane_en: 4'b0011,
        data: {14'h0, 3'b001, 1'b0, 10'h4f}
    };
    state = TageStateInit;
    model.train_tage(entry, 1, state, wr, aged);
    expect_eq("known high column kept", wr[0].lane_en, 4'b0001);
    expect_eq("new low column", wr[0].data[0], {3'b111, 1'b0, 10'h40});
    model.queue[0].tage[0].lane_en = 4'b0001;
    state = TageStateInit;
    model.train_tage(entry, 1, state, wr, aged);
    expect_eq("unknown high column written", wr[0].lane_en, 4'b0011);

    // Provider 2 against the not-taken base from here on
    model.queue.delete();
    entry.meta.tage.slot[0].provider = 2;
    entry.meta.tage.slot[0].hit = 8'b0000_0010;
    entry.meta.tage.slot[0].useful = 8'b0000_0100;

    // A provider that agrees with the base and is not weak keeps its counter
    entry.meta.tage.slot[0].provider_ctr = 3'b101;
    entry.meta.tage.slot[0].tage_taken = 1'b0;
    entry.outcome.slot[0].taken = 1'b1;
    state = TageStateInit;
    model.train_tage(entry, 0, state, wr, aged);
    expect_eq("agreeing provider kept", wr[1].valid, 0);
    expect_eq("agreeing provider still allocates", wr[3].valid, 1);

    // A weak provider that gave the outcome is trained but makes no allocation attempt, and
    // its new useful bit earns no credit
    entry.meta.tage.slot[0].provider_ctr = 3'b000;
    state = TageStateInit;
    model.train_tage(entry, 0, state, wr, aged);
    expect_eq("weak right provider ctr", wr[1].data[0].ctr, 3'b001);
    expect_eq("weak right provider useful", wr[1].data[0].useful, 1);
    expect_eq("no allocation", wr[2].valid || wr[3].valid || wr[4].valid, 0);
    expect_eq("no attempt", state.lfsr, 16'h0001);
    expect_eq("no credit from a weak provider", state.credit, 32);

    // A provider that was not weak earns a credit when its useful bit is set
    entry.meta.tage.slot[0].provider_ctr = 3'b001;
    entry.meta.tage.slot[0].tage_taken = 1'b1;
    state = TageStateInit;
    model.train_tage(entry, 0, state, wr, aged);
    expect_eq("strong right provider useful", wr[1].data[0].useful, 1);
    expect_eq("credit earned", state.credit, 33);
  endtask

  // WRITES THAT CHANGE NOTHING
  task automatic test_unchanged_writes();
    bkw_bim_wr_t  bim = '0;
    bkw_btb_wr_t  btb = '0;
    bkw_tage_wr_t tage = '0;
    int unsigned  previous;

    model.reset();
    bim.valid = 1'b1;
    bim.row = 9'h12;
    bim.lane_en = 4'b0100;
    bim.data = bim_row_init();
    expect_eq("bimodal same value", model.tables.bim_write_changes(bim), 0);
    bim.data[1] = 5'b00001;
    expect_eq("bimodal change in a disabled lane", model.tables.bim_write_changes(bim), 0);
    bim.lane_en = 4'b0110;
    expect_eq("bimodal change", model.tables.bim_write_changes(bim), 1);

    btb.valid = 1'b1;
    btb.set   = 10'h5;
    btb.way_en = 4'b0010;
    btb.entry[1] = way_entry(39'h1000, 4'd2, BR_JUMP, 0, 39'h1800, 1);
    expect_eq("btb fill", model.tables.btb_write_changes(btb) != '0, 1);
    model.tables.btb[10'h5][1] = btb.entry[1];
    expect_eq("btb same entry", model.tables.btb_write_changes(btb) != '0, 0);
    btb.entry[1].target[BtbLongW-1:BtbShortW] = '1;
    expect_eq("btb bits a short way drops", model.tables.btb_write_changes(btb) != '0, 0);
    btb.entry[1].rvc = 1'b1;
    expect_eq("btb other size", model.tables.btb_write_changes(btb) != '0, 1);

    tage.valid = 1'b1;
    tage.row = 10'h20;
    tage.lane_en = 4'b0010;
    tage.data[0] = '{ctr: 3'b001, useful: 1'b1, tag: 10'h00f};
    expect_eq("tage low change under high enable", model.tables.tage_write_changes(0, tage), 0);
    tage.data[0].tag = 10'h38f;
    expect_eq("tage high bits beyond the width", model.tables.tage_write_changes(0, tage), 0);
    tage.data[0].tag = 10'h01f;
    expect_eq("tage high change", model.tables.tage_write_changes(0, tage), 1);
    tage.lane_en = 4'b0100;
    expect_eq("tage other lane", model.tables.tage_write_changes(0, tage), 0);

    // An expected write that changes nothing is counted, and is a mismatch unless
    // allowed. The mismatch itself would stop this testbench, so the count is
    // checked with the allowance on.
    expect_eq("unchanged writes fail by default", model.allow_unchanged_writes, 0);
    model.allow_unchanged_writes = 1'b1;
    previous = model.mismatches;
    bim.lane_en = 4'b0100;
    model.bim_expected.push_back('{wr: bim, blind: 1'b0, cycle: model.cycle, ftq_idx: 0,
                                   start_pc: '0});
    model.cycle += FirstWrite;
    model.bim_write(bim);
    expect_eq("unchanged write counted", model.unchanged_writes, 1);
    expect_eq("allowed unchanged write", model.mismatches, previous);
    model.allow_unchanged_writes = 1'b0;

    // An in-place update of a way that training could not see is kept as it is
    btb.entry[1].rvc = 1'b0;
    model.btb_expected.push_back('{wr: btb, blind: 4'b0010, vic_known: '0, cycle: model.cycle,
                                 ftq_idx: 0,
                                 start_pc: '0});
    model.cycle += FirstWrite;
    model.btb_write(btb);
    expect_eq("unseen way counted", model.unseen_writes, 1);
    expect_eq("unseen way kept", model.mismatches, previous);

    // Tagged lanes that training could not see
    tage.lane_en = 4'b0001;
    tage.data[0] = model.tables.tage[0][10'h20][0];
    model.tage_expected[0].push_back('{wr: tage, aged: '0, blind: 4'b0101, cycle: model.cycle,
                                     ftq_idx: 0, start_pc: '0});
    model.cycle += FirstWrite;
    model.tage_write(0, tage);
    expect_eq("unseen lane counted", model.unseen_writes, 2);
    expect_eq("unseen lane kept", model.mismatches, previous);
  endtask

  // CONTENTS TRAINING CANNOT SEE
  task automatic test_unseen_contents();
    bkw_ftq_entry_t entry = '0;
    record_t record = '{valid: 1'b1, btb: '0, bim: '0, tage: '0};

    model.reset();
    entry.block.start_pc = 39'h4_0000;
    entry.block.slot[0]  = make_slot(4'd3, BR_COND, 1, 39'h4_0100);
    expect_eq("way of a predicted slot", model.way_known(entry, 1), 1);
    expect_eq("other way", model.way_known(entry, 2), 0);
    record.btb.valid = 1'b1;
    record.btb.set   = btb_set(entry.block.start_pc);
    record.btb.way_en = 4'b0100;
    model.queue.push_back(record);
    expect_eq("way of a queued record", model.way_known(entry, 2), 1);
    expect_eq("way of no record", model.way_known(entry, 3), 0);

    entry.meta.tage.read = 1'b1;
    entry.meta.tage.index[2] = 10'h31;
    entry.meta.tage.slot[0].provider = 3;
    entry.meta.tage.slot[1].alt = 3;
    entry.meta.tage.slot[1].hit = 8'b0000_0100;
    expect_eq("provider and alternate of table 3", model.tage_blind(entry, 2), 4'b0010);
    expect_eq("table 4 unseen", model.tage_blind(entry, 3), 4'b1111);
    record.btb = '0;
    record.tage[3].valid = 1'b1;
    record.tage[3].row = entry.meta.tage.index[3];
    record.tage[3].lane_en = 4'b0110;
    model.queue.push_back(record);
    expect_eq("table 4 through the queue", model.tage_blind(entry, 3), 4'b1001);
    record.tage[3].row = entry.meta.tage.index[3] + 1;
    record.tage[3].lane_en = 4'b1001;
    model.queue.push_back(record);
    expect_eq("queued record of another row", model.tage_blind(entry, 3), 4'b1001);
  endtask

  // SAVED VALUES KEPT CURRENT
  // Writes that land from the read on reach the entry at S2 and at training.
  task automatic test_saved_values();
    bkw_rd_req_t rd = '{valid: 1'b1, pc: 39'h8_0000, priv: '0, asid_hash: '0};
    vaddr_t pc = rd.pc;
    int set = btb_set(pc);
    bkw_ftq_entry_t entry;
    bkw_spec_op_t op;
    bkw_ftq_wr_t ftq_wr;
    bkw_btb_wr_t btb = '0;
    bkw_bim_wr_t bim = '0;

    // One jump in way 2 and a conditional branch in way 0 that the bimodal table
    // predicts not taken
    model.reset();
    model.cycle = 10;
    model.tables.btb[set][0] = way_entry(pc, 4'd1, BR_COND, 0, pc + 39'h40, 0);
    model.tables.btb[set][2] = way_entry(pc, 4'd6, BR_JUMP, 0, 39'h9_0000, 2);
    model.next_pc = pc;
    model.early_read(rd);

    // A bimodal write in the read cycle and a BTB write one cycle later
    bim.valid = 1'b1;
    bim.row = bim_row(pc);
    bim.lane_en = 4'b0001;
    bim.data[0] = 5'b00010;
    model.bim_expected.push_back('{wr: bim, blind: 1'b0, cycle: 0, ftq_idx: 0, start_pc: pc});
    model.bim_write(bim);
    model.cycle++;
    btb.valid = 1'b1;
    btb.set   = set;
    btb.way_en = 4'b0100;
    btb.entry[2] = way_entry(pc, 4'd6, BR_JUMP, 1, 39'h9_1000, 2);
    model.btb_expected.push_back('{wr: btb, blind: '0, vic_known: '0, cycle: 0, ftq_idx: 0,
                                 start_pc: pc});
    model.btb_write(btb);

    // S2 writes the block and the values as read
    model.cycle++;
    model.predict(model.inflight[0], entry, op);
    expect_eq("predicted from the read", entry.block.target, 39'h9_0000);
    ftq_wr = '0;
    ftq_wr.entry = entry;
    model.ftq_write(ftq_wr);
    expect_eq("S2 write as read", model.mismatches, 0);

    // A bimodal write in the S2 cycle reaches the entry later
    bim.data[0] = 5'b00011;
    model.bim_expected.push_back('{wr: bim, blind: 1'b0, cycle: 0, ftq_idx: 0, start_pc: pc});
    model.bim_write(bim);
    model.cycle++;
    entry = model.patched(model.ftq[0], model.cycle);
    expect_eq("training sees the bimodal write", entry.meta.bim[0], 5'b00011);
    expect_eq("training sees the slot target", entry.block.slot[1].target, 39'h9_1000);
    expect_eq("jump way still hits", entry.meta.btb.way_hit, 4'b0101);

    // A write of another tag to the slot's way clears its hit and keeps the slot
    btb.entry[2] = way_entry(39'h2_0000_0000, 4'd6, BR_JUMP, 0, 39'h9_2000, 2);
    model.btb_expected.push_back('{wr: btb, blind: '0, vic_known: '0, cycle: 0, ftq_idx: 0,
                                 start_pc: pc});
    model.btb_write(btb);
    model.cycle++;
    entry = model.patched(model.ftq[0], model.cycle);
    expect_eq("replaced way misses", entry.meta.btb.way_hit, 4'b0001);
    expect_eq("replaced way still valid", entry.meta.btb.way_valid, 4'b0101);
    expect_eq("slot keeps its target", entry.block.slot[1].target, 39'h9_1000);

    // The port shows the writes up to two cycles before the first offer, also when
    // the handshake comes later
    bim.data[0] = 5'b00111;
    model.bim_expected.push_back('{wr: bim, blind: 1'b0, cycle: 0, ftq_idx: 0, start_pc: pc});
    model.bim_write(bim);
    model.cycle++;
    model.commit_n = model.alloc_n;
    model.train_offer();
    model.cycle++;
    model.train_offer();
    model.cycle++;
    expect_eq("write of the cycle before the offer left out", entry.meta.bim[0], 5'b00011);
    model.train(entry);
    expect_eq("no mismatch", model.mismatches, 0);
    expect_eq("offer cleared", model.train_shown, -1);
  endtask

  // TAGGED WRITES ON SAVED VALUES
  task automatic test_saved_tage();
    bkw_ftq_entry_t entry = '0;
    bkw_tage_wr_t wr = '0;
    ftq_slot_t slot;

    model.reset();
    entry.meta.tage.read = 1'b1;
    entry.meta.tage.index[3] = 10'h44;
    entry.meta.tage.slot[0].provider = 4;
    entry.meta.tage.slot[0].provider_ctr = 3'b001;
    entry.meta.tage.slot[0].hit = 8'b0000_1000;
    entry.meta.tage.slot[1].alt = 4;
    entry.meta.tage.slot[1].alt_ctr = 3'b110;
    slot = '{entry: entry, alloc_cycle: 0, commit_seq: 0, patch_from: '{0, 0, 5}, bim_unread: 0,
             queued_dir: '0, queued_offs: '0, unknown_misp: 1'b0};

    wr.valid = 1'b1;
    wr.row = 10'h44;
    wr.lane_en = 4'b1011;
    wr.data[0] = '{ctr: 3'b010, useful: 1'b1, tag: 10'h3ff};
    wr.data[1] = '{ctr: 3'b101, useful: 1'b1, tag: 10'h3ff};
    model.cycle = 4;
    model.note_landed(GRP_TAGE, 3, '0, '0, wr);
    entry = model.patched(slot, 10);
    expect_eq("write before the read", entry.meta.tage.slot[0].provider_ctr, 3'b001);

    model.cycle = 5;
    model.note_landed(GRP_TAGE, 3, '0, '0, wr);
    entry = model.patched(slot, 5);
    expect_eq("write in the cycle of training", entry.meta.tage.slot[0].provider_ctr, 3'b001);
    entry = model.patched(slot, 6);
    expect_eq("provider counter", entry.meta.tage.slot[0].provider_ctr, 3'b010);
    expect_eq("provider useful", entry.meta.tage.slot[0].useful, 8'b0000_1000);
    expect_eq("hit kept", entry.meta.tage.slot[0].hit, 8'b0000_1000);
    expect_eq("high column only leaves slot 1", entry.meta.tage.slot[1].alt_ctr, 3'b110);

    wr.lane_en = 4'b0100;
    model.note_landed(GRP_TAGE, 3, '0, '0, wr);
    entry = model.patched(slot, 6);
    expect_eq("alternate counter", entry.meta.tage.slot[1].alt_ctr, 3'b101);
    wr.row = 10'h45;
    wr.data[1].ctr = 3'b000;
    model.note_landed(GRP_TAGE, 3, '0, '0, wr);
    entry = model.patched(slot, 6);
    expect_eq("other row", entry.meta.tage.slot[1].alt_ctr, 3'b101);
    model.landed.delete();

    // A block in flight when a sweep starts takes the writes from the sweep on
    model.sweep_start[GRP_BIM] = 7;
    model.cycle = 8;
    expect_eq("sweep after the read", model.patch_start(GRP_BIM, 6), 7);
    expect_eq("sweep before the read", model.patch_start(GRP_BIM, 7), 7);
    expect_eq("other group", model.patch_start(GRP_BTB, 6), 6);
  endtask

  // TAGGED READ SNAPSHOT
  task automatic test_tage_undo();
    bkw_tage_wr_t wr = '0;
    model.reset();
    wr.valid = 1'b1;
    wr.row = 10'h3;
    wr.lane_en = 4'b0100;
    wr.data[1] = '{ctr: 3'b011, useful: 1'b1, tag: 10'h3ff};
    model.tables.write_tage(5, wr, 20);
    expect_eq("read before the write", model.tables.tage_row_at(5, 3, 20), '0);
    expect_eq("read after the write", model.tables.tage_row_at(5, 3, 21), {
              3'b011, 1'b1, 10'h00f, 14'h0});
    model.tables.prune_tage(21);
    expect_eq("pruned", model.tables.tage_undo.size(), 0);
  endtask

  // CORRECTOR
  // Block at 0x12340: pc[10:5] = pc[12:5] = pc[11:5] = 0x1a, pc[9:5] = 0x1a, pc[16:11] = 0x24,
  // so the bias row is 0x3e.
  localparam vaddr_t ScPc = 39'h1_2340;

  function automatic logic [ScCtrW-1:0] ctr5(int value);
    return ScCtrW'(value);
  endfunction

  task automatic test_sc_sum();
    bkw_spec_t ckpt = '0;
    bkw_sc_slot_meta_t meta;

    model.reset();
    ckpt.imli = 8'd5;
    ckpt.folds.sc_idx[0] = 8'h55;  // row (0x1a ^ 0x55) >> 1 = 0x27
    ckpt.folds.sc_idx[1] = 8'h0f;  // row 0x0a
    ckpt.folds.sc_idx[2] = 8'hf0;  // row 0x75
    ckpt.folds.sc_idx[3] = 8'h00;  // row 0x0d
    model.tables.sc[0][1][8'hfa] = ctr5(15);  // bias lane {taken, not confident}
    model.tables.sc[0][1][8'hfb] = ctr5(-16);  // bias lane {taken, confident}
    model.tables.sc[1][1][8'h27] = ctr5(-16);
    model.tables.sc[2][1][8'h0a] = ctr5(3);
    model.tables.sc[3][1][8'h75] = ctr5(0);
    model.tables.sc[4][1][8'h0d] = ctr5(-1);
    model.tables.sc[5][1][8'h1f] = ctr5(7);  // 0x1a ^ imli 5
    model.tables.sc[6][1][8'h6a] = ctr5(-5);  // {0x1a, oh_j 1, oh_j1 0}
    model.tables.sc[0][0][8'hfa] = ctr5(-16);  // slot 0 lane, not read by slot 1

    // 31 - 31 + 7 + 1 - 1 + 15 - 9
    meta = model.sc_slot_predict(ScPc, ckpt, 1, 1'b1, 1'b0, 1'b1, 1'b0, 12, -1);
    expect_eq("sc used", meta.used, 1);
    expect_eq("sc bias lane", meta.lane, 2'b10);
    expect_eq("sc sum", meta.sum, 10'sd13);
    expect_eq("sc sum at threshold 12", meta.above, 1);
    expect_eq("sc oh bits", {meta.oh_j, meta.oh_j1}, 2'b10);
    meta = model.sc_slot_predict(ScPc, ckpt, 1, 1'b1, 1'b0, 1'b1, 1'b0, 14, -1);
    expect_eq("sc sum below threshold 14", meta.above, 0);

    // The confident lane takes the other bias entry: 13 - 31 - 31
    meta = model.sc_slot_predict(ScPc, ckpt, 1, 1'b1, 1'b1, 1'b1, 1'b0, 12, -1);
    expect_eq("sc confident lane", meta.lane, 2'b11);
    expect_eq("sc confident sum", meta.sum, -10'sd49);
    expect_eq("sc negative sum above", meta.above, 1);

    // Without the IMLI components: 13 - 15 + 9
    model.imli_off = 1'b1;
    meta = model.sc_slot_predict(ScPc, ckpt, 1, 1'b1, 1'b0, 1'b1, 1'b0, 12, -1);
    expect_eq("sc sum without IMLI", meta.sum, 10'sd7);
    model.imli_off = 1'b0;

    // A read before a write sees the old counter
    model.tables.write_sc(5, 1, 8'h1f, ctr5(-7), 30);
    meta = model.sc_slot_predict(ScPc, ckpt, 1, 1'b1, 1'b0, 1'b1, 1'b0, 12, 30);
    expect_eq("sc read before the write", meta.sum, 10'sd13);
    meta = model.sc_slot_predict(ScPc, ckpt, 1, 1'b1, 1'b0, 1'b1, 1'b0, 12, 31);
    expect_eq("sc read after the write", meta.sum, -10'sd15);
    model.tables.prune_sc(31);
    expect_eq("sc undo pruned", model.tables.sc_undo.size(), 0);

    expect_eq("confident -4", tage_confident(3'd2, 3'b100), 1);
    expect_eq("confident 2", tage_confident(3'd2, 3'b010), 1);
    expect_eq("weak -1", tage_confident(3'd2, 3'b111), 0);
    expect_eq("bimodal provider", tage_confident(3'd0, 3'b011), 0);
  endtask

  // A conditional branch at offset 4 and one at offset 9, both forward. The bimodal table
  // says not taken and no tagged table hits, so the bias lane is 0.
  task automatic test_sc_override();
    btb_set_t set = '0;
    bkw_rd_req_t rd = '{valid: 1'b1, pc: ScPc, priv: '0, asid_hash: '0};
    read_snap_t snap;
    bkw_ftq_entry_t entry;
    bkw_spec_op_t op;

    model.reset();
    model.tage_on = 1'b1;
    model.sc_on = 1'b1;
    set[0] = way_entry(ScPc, 4'd4, BR_COND, 0, ScPc + 39'h40, 0);
    set[1] = way_entry(ScPc, 4'd9, BR_COND, 0, ScPc + 39'h40, 1);
    model.tables.btb[btb_set(ScPc)] = set;
    model.tables.sc[0][0][8'hf8] = ctr5(15);
    model.tables.oh[8'hca] = 1'b1;  // {0x1a, 3'd2} ^ imli 3 rotated to 0x18
    model.hist.imli = 8'd3;
    model.hist.imli_vec[2] = 1'b1;  // {pc[5], 3'd2}
    snap = model.tables.snapshot(rd, 0, 0);
    snap.late = 1'b1;
    snap.sc_read = 1'b1;
    snap.sc_thr = 12;
    snap.cycle = -1;

    // 31 + 6 overrides the TAGE direction
    model.predict(snap, entry, op);
    expect_eq("override read", entry.meta.sc.read, 1);
    expect_eq("override tage not taken", entry.meta.tage.slot[0].tage_taken, 0);
    expect_eq("override slot 0", entry.meta.sc.slot[0], bkw_sc_slot_meta_t'{used: 1'b1, lane: 2'b00, sum: 10'sd37,
              above: 1'b1, oh_j: 1'b1, oh_j1: 1'b1});
    expect_eq("override taken", entry.block.taken, 1);
    expect_eq("override end", entry.block.end_off, 4);
    expect_eq("slot 1 sum", entry.meta.sc.slot[1].sum, 10'sd7);
    expect_eq("slot 1 below", entry.meta.sc.slot[1].above, 0);
    expect_eq("vector write up to the end", op.vec_en, 2'b01);
    expect_eq("vector index", op.vec_idx[0], 4'd2);
    expect_eq("vector bit", op.vec_bit[0], 1);

    // Below the threshold the TAGE direction stands
    snap.sc_thr = 38;
    model.predict(snap, entry, op);
    expect_eq("no override above", entry.meta.sc.slot[0].above, 0);
    expect_eq("no override taken", entry.block.taken, 0);
    expect_eq("vector writes of both slots", op.vec_en, 2'b11);
    expect_eq("slot 1 vector index", op.vec_idx[1], 4'd4);

    // An unread corrector leaves lane, sum and flag at zero, reads no outcome history bit of its
    // closed group and keeps the j-1 bit of the snapshot
    snap.sc_read = 1'b0;
    model.predict(snap, entry, op);
    expect_eq("unread", entry.meta.sc.read, 0);
    expect_eq("unread slot 0", entry.meta.sc.slot[0], bkw_sc_slot_meta_t'{used: 1'b0, lane: 2'b00, sum: 10'sd0,
              above: 1'b0, oh_j: 1'b0, oh_j1: 1'b1});
    expect_eq("unread taken", entry.block.taken, 0);

    // Without the tagged read the slot does not use it
    snap.sc_read = 1'b1;
    snap.late = 1'b0;
    model.predict(snap, entry, op);
    expect_eq("no tagged read", entry.meta.sc.slot[0].used, 0);
    model.tage_on = 1'b0;
    model.sc_on = 1'b0;
  endtask

  function automatic bkw_ftq_entry_t sc_entry_taken(bit taken, int sum, bit above);
    bkw_ftq_entry_t entry = '0;
    entry.block.start_pc = ScPc;
    entry.block.end_off = 15;
    entry.block.slot[0] = make_slot(4'd4, BR_COND, 0, ScPc + 39'h40);
    entry.ckpt.imli = 8'd3;
    entry.meta.tage.read = 1'b1;
    entry.meta.sc.read = 1'b1;
    entry.meta.sc.slot[0] = '{used: 1'b1, lane: 2'b00, sum: sc_sum_t'(sum), above: above,
                              oh_j: 1'b1, oh_j1: 1'b1};
    entry.outcome.slot[0] = '{valid: 1'b1, taken: taken, target: ScPc + 39'h40};
    return entry;
  endfunction

  task automatic test_sc_training();
    bkw_ftq_entry_t entry = sc_entry_taken(1'b1, 5, 1'b0);
    bkw_sc_wr_t sc;
    bkw_imli_wr_t imli;

    // Right but below the threshold: all seven counters move, the threshold counter falls
    model.reset();
    model.train_sc(entry, sc, imli);
    expect_eq("bias write", sc[0][0], bkw_sc_lane_wr_t'{en: 1'b1, idx: 8'hf8, ctr: ctr5(1)});
    for (int t = 1; t <= 4; t++) expect_eq("global write", sc[t][0], bkw_sc_lane_wr_t'{en: 1, idx: 8'h0d, ctr: 1});
    expect_eq("SIC write", sc[5][0], bkw_sc_lane_wr_t'{en: 1'b1, idx: 8'h19, ctr: ctr5(1)});
    expect_eq("OH write", sc[6][0], bkw_sc_lane_wr_t'{en: 1'b1, idx: 8'h6b, ctr: ctr5(1)});
    expect_eq("other lane", sc[0][1].en, 0);
    expect_eq("history write", imli, bkw_imli_wr_t'{en: 2'b01, idx: {8'h00, 8'hca}, taken: 2'b01});
    expect_eq("right corrector", model.sc_thr_ctr, -1);
    expect_eq("threshold kept", model.sc_thr, 12);

    // Saturated counters are not written
    foreach (model.tables.sc[t]) model.tables.sc[t][0][t == 0 ? 8'hf8 : t == 5 ? 8'h19 :
                                                       t == 6 ? 8'h6b : 8'h0d] = ctr5(15);
    model.train_sc(entry, sc, imli);
    expect_eq("saturated", sc, '0);

    // Right and above the threshold trains no counter
    model.reset();
    entry = sc_entry_taken(1'b1, 20, 1'b1);
    model.train_sc(entry, sc, imli);
    expect_eq("confident and right", sc, '0);
    expect_eq("history written anyway", imli.en, 2'b01);

    // Agreeing with TAGE leaves the threshold alone
    entry = sc_entry_taken(1'b0, -3, 1'b0);
    model.train_sc(entry, sc, imli);
    expect_eq("agrees with TAGE", model.sc_thr_ctr, -1);
    expect_eq("agreeing counter", sc[0][0].ctr, ctr5(-1));

    // Thirty-one wrong overrides grow the threshold
    model.sc_thr_ctr = 0;
    entry = sc_entry_taken(1'b0, 5, 1'b0);
    for (int n = 0; n < 30; n++) model.train_sc(entry, sc, imli);
    expect_eq("counter at 30", model.sc_thr_ctr, 30);
    expect_eq("threshold before", model.sc_thr, 12);
    model.train_sc(entry, sc, imli);
    expect_eq("threshold grows", model.sc_thr, 13);
    expect_eq("counter returns to 0", model.sc_thr_ctr, 0);

    // Thirty-two right ones shrink it
    entry = sc_entry_taken(1'b1, 5, 1'b0);
    for (int n = 0; n < 32; n++) model.train_sc(entry, sc, imli);
    expect_eq("threshold shrinks", model.sc_thr, 12);
    expect_eq("counter returns to 0 again", model.sc_thr_ctr, 0);

    // Bounds
    model.sc_thr = 31;
    model.sc_thr_ctr = 30;
    entry = sc_entry_taken(1'b0, 5, 1'b0);
    model.train_sc(entry, sc, imli);
    expect_eq("threshold at most 31", model.sc_thr, 31);
    model.sc_thr = 6;
    model.sc_thr_ctr = -31;
    entry = sc_entry_taken(1'b1, 5, 1'b0);
    model.train_sc(entry, sc, imli);
    expect_eq("threshold at least 6", model.sc_thr, 6);

    // A slot that did not use the corrector writes the history only, and a slot after
    // the end nothing
    model.reset();
    entry.meta.sc.slot[0].used = 1'b0;
    model.train_sc(entry, sc, imli);
    expect_eq("unused slot", sc, '0);
    expect_eq("unused slot history", imli.en, 2'b01);
    entry.block.end_off = 3;
    model.train_sc(entry, sc, imli);
    expect_eq("after the end", imli.en, 2'b00);
  endtask

  // Writes of the rule stage land at the end of the cycle after acceptance
  task automatic test_sc_rule_stage();
    bkw_ftq_entry_t entry = sc_entry_taken(1'b1, 5, 1'b0);
    bkw_sc_wr_t sc = '0;
    bkw_imli_wr_t imli = '0;

    model.reset();
    model.sc_on = 1'b1;
    model.cycle = 100;
    model.sc_accept(entry, 0);
    model.sc_rule_stage('0, '0);
    expect_eq("nothing in the cycle of acceptance", model.mismatches, 0);
    model.cycle = 101;
    sc[0][0] = '{en: 1'b1, idx: 8'hf8, ctr: ctr5(1)};
    for (int t = 1; t <= 4; t++) sc[t][0] = '{en: 1'b1, idx: 8'h0d, ctr: ctr5(1)};
    sc[5][0] = '{en: 1'b1, idx: 8'h19, ctr: ctr5(1)};
    sc[6][0] = '{en: 1'b1, idx: 8'h6b, ctr: ctr5(1)};
    imli.en[0] = 1'b1;
    imli.idx[0] = 8'hca;
    imli.taken[0] = 1'b1;
    model.sc_rule_stage(sc, imli);
    expect_eq("rule stage writes", model.mismatches, 0);
    expect_eq("bias landed", model.tables.sc[0][0][8'hf8], ctr5(1));
    expect_eq("history landed", model.tables.oh[8'hca], 1);
    expect_eq("read in the rule stage cycle", model.tables.oh_at(8'hca, 101), 0);
    expect_eq("read in the next cycle", model.tables.oh_at(8'hca, 102), 1);
    expect_eq("threshold counter", model.sc_thr_ctr, -1);
    model.cycle = 102;
    model.sc_rule_stage('0, '0);
    expect_eq("one rule stage", model.mismatches, 0);

    // A sweep in the cycle of acceptance suppresses the writes and holds the threshold
    model.sc_thr = 20;
    model.sweep_now[GRP_SC] = 1'b1;
    model.sc_accept(entry, 0);
    model.sweep_now[GRP_SC] = 1'b0;
    model.cycle = 103;
    model.sc_rule_stage('0, '0);
    expect_eq("swept at acceptance", model.mismatches, 0);
    model.sweep_now[GRP_SC] = 1'b1;
    model.sc_rule_stage('0, '0);
    expect_eq("threshold held", model.sc_thr, 12);
    model.sweep_now[GRP_SC] = 1'b0;
    model.sc_on = 1'b0;
  endtask

  // Vector writes of the back-end repair and of the history
  task automatic test_imli_vector();
    bkw_ftq_entry_t entry = '0;
    bkw_resolve_t res;
    bkw_spec_op_t op = '0;
    bkw_ref_hist hist = new();
    bkw_spec_t ckpt;

    entry.block.start_pc = 39'h4_0020;  // pc[5] = 1
    entry.block.end_off = 15;
    entry.block.slot[0] = make_slot(4'd3, BR_COND, 0, 39'h4_0100);
    entry.block.slot[1] = make_slot(4'd9, BR_COND, 1, 39'h4_0100);
    entry.meta.sc.slot[0].oh_j = 1'b1;
    res = make_resolve(0, 4'd9, BR_COND, 1, 39'h4_0100, 1);
    op = model.resolve_op(entry, res);
    expect_eq("repair writes both", op.vec_en, 2'b11);
    expect_eq("repair slot 0 index", op.vec_idx[0], 4'b1001);
    expect_eq("repair slot 1 index", op.vec_idx[1], 4'b1100);
    expect_eq("repair bits", op.vec_bit, 2'b01);
    res.br_type = BR_NONE;
    op = model.resolve_op(entry, res);
    expect_eq("trap at slot 1", op.vec_en, 2'b01);
    res = make_resolve(0, 4'd2, BR_JUMP, 1, 39'h4_0100, 1);
    op = model.resolve_op(entry, res);
    expect_eq("before both slots", op.vec_en, 2'b00);

    // The later write of one bit wins, and a restore brings the vector back
    op = '0;
    op.vec_en = 2'b11;
    op.vec_idx[0] = 4'd5;
    op.vec_idx[1] = 4'd5;
    op.vec_bit = 2'b01;
    hist.apply(op);
    expect_eq("later write wins", hist.imli_vec, 16'h0000);
    op.vec_en = 2'b01;
    hist.apply(op);
    expect_eq("vector bit", hist.imli_vec, 16'h0020);
    ckpt = hist.ckpt();
    expect_eq("vector in the checkpoint", ckpt.imli_vec, 16'h0020);
    hist.reset();
    hist.restore(ckpt);
    expect_eq("vector restored", hist.imli_vec, 16'h0020);
  endtask

  // One inner loop of 16 iterations whose branch repeats the outcome of the previous outer
  // iteration at the iteration before (the IMLI-OH case). The loop branch sits three windows
  // further on at another instruction pair, so that it shares neither an outcome-history entry
  // nor a j-1 vector bit with the branch at any IMLI value of the loop.
  task automatic test_sc_trace();
    bkw_trace_rec_t trace[$];
    bkw_accuracy_t with_imli;
    bkw_accuracy_t without;
    logic [15:0] lfsr = 16'hace1;
    bit row[16];
    bit prev[16];

    foreach (row[j]) row[j] = 1'b0;
    for (int i = 0; i < 120; i++) begin
      bit out;
      prev = row;
      for (int j = 0; j < 16; j++) begin
        if (j == 0) begin
          lfsr = lfsr_step(lfsr, out);
          row[j] = out;
        end else begin
          row[j] = prev[j-1];
        end
        trace.push_back('{pc: 39'h1004, rvc: 0, br_type: BR_COND, taken: row[j],
                        target: 39'h1040, insns: 2});
        trace.push_back('{pc: 39'h106c, rvc: 0, br_type: BR_COND, taken: j != 15,
                        target: j != 15 ? 39'h1000 : 39'h1070, insns: 2});
      end
      trace.push_back('{pc: 39'h1070, rvc: 0, br_type: BR_JUMP, taken: 1, target: 39'h1000,
                      insns: 1});
    end
    with_imli = model.run_trace(trace, 39'h1000);
    model.imli_off = 1'b1;
    without = model.run_trace(trace, 39'h1000);
    model.imli_off = 1'b0;
    $display("IMLI-OH trace: %0d mispredicts with IMLI, %0d without", with_imli.misp,
             without.misp);
    expect_eq("IMLI-OH halves the mispredicts", with_imli.misp * 2 < without.misp, 1);
  endtask

  // IMMEDIATE TRAINING
  task automatic test_trace();
    bkw_trace_rec_t trace  [$];
    bkw_accuracy_t  result;

    for (int i = 0; i < 10; i++)
      trace.push_back('{pc: 39'h1000, rvc: 0, br_type: BR_JUMP, taken: 1, target: 39'h1000,
                      insns: 4});
    result = model.run_trace(trace, 39'h1000);
    expect_eq("jump loop misp", result.misp, 0);
    expect_eq("jump loop insns", result.insns, 40);
    expect_eq("jump loop blocks", result.blocks, 10);

    trace.delete();
    for (int i = 0; i < 6; i++)
      trace.push_back('{pc: 39'h2004, rvc: 0, br_type: BR_COND, taken: 1, target: 39'h2000,
                      insns: 2});
    trace.push_back('{pc: 39'h2004, rvc: 0, br_type: BR_COND, taken: 0, target: 39'h2008,
                    insns: 2});
    result = model.run_trace(trace, 39'h2000);
    expect_eq("cond loop misp", result.misp, 2);
    expect_eq("cond loop insns", result.insns, 14);
    expect_eq("cond loop mpki x10", int'(mpki(result) * 10.0), 1429);

    // The first four records train nothing, so the fifth one is still a cold mispredict
    result = model.run_trace(trace, 39'h2000, 4);
    expect_eq("cond loop misp, four untrained records", result.misp, 6);

    // Three marked records train the bimodal table but fill no BTB way
    result = model.run_trace(trace, 39'h2000, 0, 3);
    expect_eq("cond loop misp, three marked records", result.misp, 5);
  endtask

  // RETURN STACK
  function automatic bkw_spec_op_t call_op(vaddr_t br_pc, bit rvc);
    bkw_spec_op_t op = '0;
    op.valid = 1'b1;
    op.taken = 1'b1;
    op.call = 1'b1;
    op.br_pc = br_pc;
    op.target = 39'h9000;
    op.ret_addr = after_insn(br_pc, rvc);
    return op;
  endfunction

  function automatic bkw_spec_op_t ret_op(vaddr_t br_pc);
    bkw_spec_op_t op = '0;
    op.valid = 1'b1;
    op.taken = 1'b1;
    op.ret = 1'b1;
    op.br_pc = br_pc;
    op.ret_addr = after_insn(br_pc, 1'b0);
    return op;
  endfunction

  function automatic bkw_ras_train_t ras_wr(int oldest, bit write, int idx, vaddr_t addr);
    bkw_ras_train_t wr = '0;
    wr.valid = 1'b1;
    wr.oldest = oldest;
    wr.write = write;
    wr.idx = idx;
    wr.addr = addr;
    return wr;
  endfunction

  task automatic test_ras_ops();
    bkw_ref_targets stack = new();
    bkw_ras_ckpt_t state = '0;
    bkw_ras_ckpt_t after;

    // Push and pop
    state = stack.ras_apply(state, call_op(39'h1000, 0), -1);
    expect_eq("call top", state.top, 0);
    expect_eq("call wr", state.wr, 1);
    expect_eq("call depth", state.depth, 1);
    expect_eq("call link", stack.spec[0].link, 0);
    expect_eq("call entry depth", stack.spec[0].depth, 1);
    expect_eq("addr after call", stack.ras_addr(state, -1), 39'h1004);
    state = stack.ras_apply(state, call_op(39'h2002, 1), -1);
    expect_eq("second call addr", stack.ras_addr(state, -1), 39'h2004);
    state = stack.ras_apply(state, ret_op(39'h3000), -1);
    expect_eq("ret top follows link", state.top, 0);
    expect_eq("ret depth", state.depth, 1);
    expect_eq("ret wr kept", state.wr, 2);
    expect_eq("addr after ret", stack.ras_addr(state, -1), 39'h1004);

    // A trained push is no longer live, so the committed array answers
    stack.ras_train(ras_wr(1, 1, 1, 39'h1004), 5);
    expect_eq("trained top not usable", stack.ras_usable(state, -1), 0);
    expect_eq("committed answers", stack.ras_addr(state, -1), 39'h1004);
    expect_eq("read before training", stack.ras_usable(state, 5), 1);
    expect_eq("oldest before training", stack.oldest_at(5), 0);
    expect_eq("oldest after training", stack.oldest_at(6), 1);

    // A return from an unusable top keeps it and lowers the depth
    after = stack.ras_apply(state, ret_op(39'h3000), -1);
    expect_eq("unusable ret top", after.top, 0);
    expect_eq("unusable ret depth", after.depth, 0);

    // Depth below zero reads the committed array at 63 mod 32
    after = stack.ras_apply(after, ret_op(39'h3000), -1);
    expect_eq("depth wraps", after.depth, 63);
    stack.ras_train(ras_wr(2, 1, 31, 39'h7777_0000), 6);
    expect_eq("committed index 31", stack.ras_addr(after, -1), 39'h7777_0000);
    expect_eq("committed before its write", stack.ras_addr(after, 6), 39'h0);
  endtask

  task automatic test_ras_wrap();
    bkw_ref_targets stack = new();
    bkw_ras_ckpt_t state = '0;
    bkw_ras_ckpt_t old_state;

    // Write pointer wraps from 63 to 0, liveness counts from oldest
    stack.oldest = 6'd60;
    state.wr = 6'd60;
    state.top = 6'd59;
    state.depth = 6'd10;
    for (int i = 0; i < 6; i++) state = stack.ras_apply(state, call_op(39'h4000 + 8 * i, 0), -1);
    expect_eq("wr wrapped", state.wr, 2);
    expect_eq("top after wrap", state.top, 1);
    expect_eq("depth after six calls", state.depth, 16);
    expect_eq("entry 1 live", stack.ras_live(1, state, -1), 1);
    expect_eq("entry 63 live", stack.ras_live(63, state, -1), 1);
    expect_eq("entry 2 not live", stack.ras_live(2, state, -1), 0);
    expect_eq("entry 59 not live", stack.ras_live(59, state, -1), 0);
    expect_eq("wrapped top addr", stack.ras_addr(state, -1), 39'h4000 + 8 * 5 + 4);
    state = stack.ras_apply(state, ret_op(39'h5000), -1);
    expect_eq("ret across wrap", state.top, 0);
    state = stack.ras_apply(state, ret_op(39'h5000), -1);
    expect_eq("ret to 63", state.top, 63);

    // Committed index wraps at 32
    stack.ras_train(ras_wr(61, 1, 0, 39'h6660), 1);
    state.depth = 6'd32;
    state.top = 6'd59;
    expect_eq("depth 32 reads committed 0", stack.ras_addr(state, -1), 39'h6660);

    // Depth check: after a return and 64 calls the old top is live again, holding another push
    stack = new();
    state = '0;
    state = stack.ras_apply(state, call_op(39'h1000, 0), -1);
    old_state = state;
    stack.ras_train(ras_wr(1, 1, 1, 39'h1004), 1);
    state = stack.ras_apply(state, ret_op(39'h3000), -1);
    for (int i = 0; i < 64; i++) begin
      state = stack.ras_apply(state, call_op(39'h8000 + 4 * i, 0), -1);
      if (i == 40) stack.ras_train(ras_wr(40, 0, 0, 0), 2);
    end
    expect_eq("entry 0 rewritten", stack.spec[0].addr, 39'h8000 + 4 * 63 + 4);
    expect_eq("entry 0 depth", stack.spec[0].depth, 0);
    expect_eq("old top live again", stack.ras_live(0, old_state, -1), 1);
    expect_eq("depth check fails", stack.ras_usable(old_state, -1), 0);
    expect_eq("depth check reads committed", stack.ras_addr(old_state, -1), 39'h1004);
  endtask

  // Training of one entry ending in a call, a return and a trap
  task automatic test_ras_training();
    bkw_ftq_entry_t entry = '0;
    bkw_ras_train_t wr;
    model = new();
    entry.block.start_pc = 39'h1000;
    entry.block.taken = 1'b1;
    entry.block.taken_slot = 1'b0;
    entry.block.end_off = 4'd3;
    entry.block.slot[0] = make_slot(4'd3, BR_INDCALL, 2, 39'h9000);
    entry.block.slot[0].rvc = 1'b1;
    entry.outcome.slot[0] = '{valid: 1'b1, taken: 1'b1, target: 39'h9100};
    entry.ckpt.ras = '{top: 6'd5, wr: 6'd63, depth: 6'd31};
    wr = model.train_ras(entry);
    expect_eq("call train valid", wr.valid, 1);
    expect_eq("call train oldest wraps", wr.oldest, 0);
    expect_eq("call train write", wr.write, 1);
    expect_eq("call train idx wraps", wr.idx, 0);
    expect_eq("call train addr", wr.addr, 39'h1008);

    entry.block.slot[0].br_type = BR_RET;
    wr = model.train_ras(entry);
    expect_eq("ret train oldest", wr.oldest, 63);
    expect_eq("ret train write", wr.write, 0);

    // Truncated at an unknown call, which the extra outcome holds
    entry.block.slot[0].br_type = BR_COND;
    entry.outcome.slot[0] = '{valid: 1'b1, taken: 1'b0, target: 39'h1008};
    entry.outcome.truncated = 1'b1;
    entry.block.end_off = 4'd6;
    entry.outcome.extra = '{
        valid: 1'b1,
        off: 4'd6,
        br_type: BR_CALL,
        rvc: 1'b0,
        taken: 1'b1,
        target: 39'h9200
    };
    wr = model.train_ras(entry);
    expect_eq("extra call write", wr.write, 1);
    expect_eq("extra call addr", wr.addr, 39'h1010);
    expect_eq("extra call oldest", wr.oldest, 0);

    entry.outcome.trap = 1'b1;
    entry.block.taken = 1'b0;
    wr = model.train_ras(entry);
    expect_eq("trap train valid", wr.valid, 1);
    expect_eq("trap train write", wr.write, 0);
    expect_eq("trap train oldest", wr.oldest, 63);
  endtask

  // INDIRECT PREDICTOR
  function automatic bkw_ftq_entry_t ind_entry(vaddr_t pc, vaddr_t target);
    bkw_ftq_entry_t entry = '0;
    entry.block.start_pc = pc;
    entry.block.taken = 1'b1;
    entry.block.end_off = pc[4:1] + 4'd1;
    entry.block.slot[0] = make_slot(pc[4:1] + 4'd1, BR_IND, 2, 39'h0);
    entry.outcome.slot[0] = '{valid: 1'b1, taken: 1'b1, target: target};
    return entry;
  endfunction

  task automatic test_ind_training();
    vaddr_t pc = 39'h40_1230;
    vaddr_t far = 39'h12_3456_7890;
    vaddr_t near = 39'h12_3400_0010;
    bkw_ftq_entry_t entry;
    bkw_ind_wr_t wr;
    ind_lookup_t lookup;
    int base_idx = ind_base_index(pc, '0, '0);
    model = new();
    model.tgt_on = 1'b1;

    // Cold miss: base written, allocation in table 1, one region entry at the pointer
    entry = ind_entry(pc, far);
    model.train_ind(entry, wr);
    expect_eq("cold base_en", wr.base_en, 1);
    expect_eq("cold base_idx", wr.base_idx, base_idx);
    expect_eq("cold base target", wr.base.target, far[20:1]);
    expect_eq("cold base region", wr.base.region, 0);
    expect_eq("cold tagged_en", wr.tagged_en, 4'b0001);
    expect_eq("cold alloc ctr", wr.tagged_entry[0].ctr, 1);
    expect_eq("cold alloc useful", wr.tagged_entry[0].useful, 0);
    expect_eq("cold region_en", wr.region_en, 1);
    expect_eq("cold region_idx", wr.region_idx, 0);
    expect_eq("cold region", wr.region, far[38:21]);
    model.apply_ind(wr, 10);
    expect_eq("pointer advanced", model.targets.pointer, 1);
    expect_eq("base before the write", model.targets.base_at(base_idx, 10), '0);

    // Right again: the provider counter rises, the base is right, the alternate is the base
    model.train_ind(entry, wr);
    expect_eq("right tagged_en", wr.tagged_en, 4'b0001);
    expect_eq("right ctr", wr.tagged_entry[0].ctr, 2);
    expect_eq("right useful kept", wr.tagged_entry[0].useful, 0);
    expect_eq("right base_en", wr.base_en, 0);
    expect_eq("right region_en", wr.region_en, 0);
    model.apply_ind(wr, 11);

    // Another target in the same region: provider counter falls, base replaced, table 2
    // allocated, region hit
    entry = ind_entry(pc, far + 39'h100);
    model.train_ind(entry, wr);
    expect_eq("wrong tagged_en", wr.tagged_en, 4'b0011);
    expect_eq("wrong provider ctr", wr.tagged_entry[0].ctr, 1);
    expect_eq("wrong provider target kept", wr.tagged_entry[0].target, far[20:1]);
    expect_eq("wrong alloc target", wr.tagged_entry[1].target, far[20:1] + 20'h80);
    expect_eq("wrong region hit", wr.region_en, 0);
    expect_eq("wrong base target", wr.base.target, far[20:1] + 20'h80);
    model.apply_ind(wr, 12);

    // Table 2 right while table 1 is wrong: useful bit set
    model.train_ind(entry, wr);
    expect_eq("useful tagged_en", wr.tagged_en, 4'b0010);
    expect_eq("useful set", wr.tagged_entry[1].useful, 1);
    expect_eq("useful ctr", wr.tagged_entry[1].ctr, 2);
    model.apply_ind(wr, 13);

    // A new region: table 2 falls, table 3 allocated, region at the pointer
    entry = ind_entry(pc, near);
    model.train_ind(entry, wr);
    expect_eq("region tagged_en", wr.tagged_en, 4'b0110);
    expect_eq("region provider ctr", wr.tagged_entry[1].ctr, 1);
    expect_eq("region_en", wr.region_en, 1);
    expect_eq("region_idx", wr.region_idx, 1);
    expect_eq("region alloc pointer", wr.tagged_entry[2].region, 1);
    expect_eq("region base pointer", wr.base.region, 1);
    model.apply_ind(wr, 14);
    lookup = model.ind_lookup(pc, '0, '0, entry.ckpt, -1);
    expect_eq("provider table 3", lookup.provider, 3);
    expect_eq("provider target", lookup.target[2], near);

    // Counter at 0 replaces the target, and without a free table above every useful bit clears
    model.targets.tagged_table[2][lookup.index[2]].ctr = '0;
    model.targets.tagged_table[3][lookup.index[3]].useful = 1'b1;
    entry = ind_entry(pc, far);
    model.train_ind(entry, wr);
    expect_eq("replace tagged_en", wr.tagged_en, 4'b1100);
    expect_eq("replace target", wr.tagged_entry[2].target, far[20:1]);
    expect_eq("replace region", wr.tagged_entry[2].region, 0);
    expect_eq("replace ctr", wr.tagged_entry[2].ctr, 0);
    expect_eq("useful cleared", wr.tagged_entry[3].useful, 0);
    expect_eq("useful cleared valid", wr.tagged_entry[3].valid, 0);

    // A trap or a direct final branch trains nothing
    entry.block.slot[0].br_type = BR_JUMP;
    model.train_ind(entry, wr);
    expect_eq("direct trains nothing", wr, '0);
    entry.block.slot[0].br_type = BR_IND;
    entry.outcome.trap = 1'b1;
    model.train_ind(entry, wr);
    expect_eq("trap trains nothing", wr, '0);
  endtask

  // The S0 read gives S1 the tagged provider's target, else the base target when it hits
  task automatic test_ind_predict();
    vaddr_t pc = 39'h40_1230;
    vaddr_t far = 39'h12_3456_7890;
    btb_set_t set;
    read_snap_t snap;
    bkw_ftq_entry_t entry;
    bkw_spec_op_t op;
    bkw_ind_wr_t wr;
    bkw_rd_req_t rd = '{valid: 1'b1, pc: pc, priv: '0, asid_hash: '0};
    model = new();
    model.tgt_on = 1'b1;
    foreach (set[w]) set[w] = '0;
    set[2] = way_entry(pc, 4'd9, BR_IND, 0, 39'h40_2000, 2);
    model.tables.btb[btb_set(pc)] = set;
    snap = model.tables.snapshot(rd, 0, 0);
    snap.cycle = 20;
    snap.s1_cycle = 21;
    snap.ind_read = 1'b1;

    model.predict(snap, entry, op);
    expect_eq("cold target is the BTB's", entry.block.target, 39'h40_2000);
    expect_eq("cold base_hit", entry.meta.ind.base_hit, 0);
    expect_eq("tagged read with the base", entry.meta.ind.tagged_read, 1);

    // The first training writes the base and allocates in the first tagged table
    model.train_ind(ind_entry(pc, far), wr);
    model.apply_ind(wr, 5);
    model.predict(snap, entry, op);
    expect_eq("provider target", entry.block.target, far);
    expect_eq("slot keeps the BTB target", entry.block.slot[0].target, 39'h40_2000);
    expect_eq("base_hit", entry.meta.ind.base_hit, 1);
    expect_eq("provider", entry.meta.ind.provider, 1);

    // The S0 read came before the write
    snap.cycle = 4;
    model.predict(snap, entry, op);
    expect_eq("read before the write", entry.block.target, 39'h40_2000);
    expect_eq("no provider before the write", entry.meta.ind.provider, 0);

    // Without the tagged entry the base hit provides
    snap.cycle = 20;
    model.targets.write_tagged(0, wr.tagged_idx[0], '0, 6);
    model.predict(snap, entry, op);
    expect_eq("base target", entry.block.target, far);
    expect_eq("base without provider", entry.meta.ind.provider, 0);

    // A closed indirect group reads neither table
    snap.ind_read = 1'b0;
    model.predict(snap, entry, op);
    expect_eq("no read keeps the BTB target", entry.block.target, 39'h40_2000);
    expect_eq("no tagged read", entry.meta.ind.tagged_read, 0);

    // A return slot takes the stack of its snapshot in the cycle S1 fired
    set[2] = way_entry(pc, 4'd9, BR_RET, 0, 39'h40_2000, 2);
    model.tables.btb[btb_set(pc)] = set;
    snap = model.tables.snapshot(rd, 0, 0);
    snap.cycle = 30;
    snap.s1_cycle = 31;
    model.targets.ras_train(ras_wr(0, 1, 0, 39'h55_5550), 30);
    model.predict(snap, entry, op);
    expect_eq("return from committed", entry.block.target, 39'h55_5550);
    snap.s1_cycle = 30;
    model.predict(snap, entry, op);
    expect_eq("return before the training", entry.block.target, 39'h0);
  endtask

  // Immediate training predicts a return from the committed array after one pass
  task automatic test_target_trace();
    bkw_trace_rec_t trace[$];
    bkw_accuracy_t result;
    model = new();
    for (int i = 0; i < 8; i++) begin
      vaddr_t site = i % 2 == 0 ? 39'h1000 : 39'h1100;
      trace.push_back('{pc: site, rvc: 0, br_type: BR_CALL, taken: 1, target: 39'h2000, insns: 1});
      trace.push_back('{pc: 39'h2010, rvc: 0, br_type: BR_RET, taken: 1, target: site + 4,
                      insns: 5});
      trace.push_back('{pc: site + 4, rvc: 0, br_type: BR_JUMP, taken: 1,
                      target: i % 2 == 0 ? 39'h1100 : 39'h1000, insns: 1});
    end
    result = model.run_trace(trace, 39'h1000);
    expect_eq("only the cold return mispredicts", result.ret_misp, 1);
    expect_eq("no indirect records", result.ind_misp, 0);

    trace.delete();
    for (int i = 0; i < 12; i++)
      trace.push_back('{pc: 39'h3000, rvc: 0, br_type: BR_IND, taken: 1,
                      target: 39'h3000, insns: 3});
    result = model.run_trace(trace, 39'h3000);
    expect_eq("stable indirect learns at once", result.ind_misp, 1);
  endtask

  // L2 BTB
  function automatic bkw_l2_entry_t l2_entry(vaddr_t pc, off_t off, br_type_e br_type,
                                             bit long_form, logic [BtbLongW-1:0] target);
    bkw_l2_entry_t entry = '0;
    entry.tag = btb_tag(pc);
    entry.priv = 2'd1;
    entry.asid_hash = 4'h3;
    entry.off = off;
    entry.br_type = br_type;
    entry.long_form = long_form;
    entry.target = target;
    return entry;
  endfunction

  // Set remap and the way that a victim write takes
  task automatic test_l2_victims();
    l2_ways_t set = '0;
    bkw_l2_entry_t victim = l2_entry(39'h4_0000, 4'd5, BR_JUMP, 1'b0, 20'h0_0123);
    bkw_btb_entry_t way;
    bkw_ref_l2 l2 = new();
    l2_victim_t queued;
    vaddr_t pc = 39'h12_3456_7890;

    expect_eq("L2 set remap", l2_set(10'h3c5, 8'h12), 10'h189);
    expect_eq("L2 set of a window", l2_set_of(pc), l2_set(btb_set(pc), btb_tag(pc)));
    expect_eq("L2 bank takes tag bits 3:2", l2_set_of(pc) & 10'h3,
              (btb_set(pc) ^ (btb_tag(pc) >> 2)) & 10'h3);

    expect_eq("victim into an empty set", l2_write_way(set, victim), 0);
    set[0] = l2_entry(39'h8_0000, 4'd4, BR_COND, 1'b0, '0);
    expect_eq("victim into the lowest invalid way", l2_write_way(set, victim), 1);
    for (int w = 1; w < 4; w++) set[w] = l2_entry(39'h8_0000, off_t'(w), BR_COND, 1'b0, '0);
    expect_eq("victim at offset 5 in a full set", l2_write_way(set, victim), 0);
    victim.off = 4'd6;
    expect_eq("victim at offset 6 in a full set", l2_write_way(set, victim), 3);
    set[2] = victim;
    set[2].target = 20'h0_0456;
    expect_eq("victim over its own branch", l2_write_way(set, victim), 2);
    set[2].priv = 2'd0;
    expect_eq("another privilege is another branch", l2_write_way(set, victim), 3);

    // The queue's victim is written in the L2 set of its main set and tag
    queued = '{main_set: 10'h0c4, entry: victim, taken: 0, due: 0};
    l2.l2[l2_set(10'h0c4, victim.tag)] = set;
    expect_eq("queued victim way", l2.victim_way(queued), 3);
    l2.l2[l2_set(10'h0c4, victim.tag)][1].br_type = BR_NONE;
    expect_eq("queued victim into a freed way", l2.victim_way(queued), 1);
    l2.write_victim(10'h0c4, victim);
    expect_eq("baseline victim written", l2.l2[l2_set(10'h0c4, victim.tag)][1], victim);

    // A short way keeps its 12-bit field, zero-extended
    way = way_entry(39'h4_0000, 4'd5, BR_COND, 1'b1, 39'h4_0100, 1);
    way.target = 20'hf_f080;
    victim = l2_from_btb(way, 1);
    expect_eq("short victim form", victim.long_form, 0);
    expect_eq("short victim field", victim.target, 20'h0_0080);
    victim = l2_from_btb(way, 3);
    expect_eq("long victim form", victim.long_form, 1);
    expect_eq("long victim field", victim.target, 20'hf_f080);
  endtask

  // S1 slots from the main and L2 ways
  task automatic test_l2_slots();
    vaddr_t pc = 39'h4_0004;  // start offset 2
    btb_set_t main = '0;
    l2_ways_t l2 = '0;
    bkw_btb_resp_t resp;
    bkw_btb_entry_t cond = way_entry(pc, 4'd3, BR_COND, 0, pc + 39'h40, 1);
    cond.priv = 2'd1;
    cond.asid_hash = 4'h3;
    main[1] = cond;
    l2[0] = l2_entry(pc, 4'd3, BR_COND, 1'b0, target_field(pc + 39'h80, 1'b0));
    l2[2] = l2_entry(pc, 4'd6, BR_JUMP, 1'b0, target_field(39'h4_0200, 1'b0));
    l2[3] = l2_entry(pc, 4'd1, BR_JUMP, 1'b0, target_field(39'h4_0200, 1'b0));

    // An L2 slot beside a main slot at another offset
    resp = s1_candidates(pc, 2'd1, 4'h3, main, 1'b1, l2, 1'b1);
    expect_eq("main slot first", resp.slot[0].off, 3);
    expect_eq("L2 slot second", resp.slot[1].off, 6);
    expect_eq("L2 slot type", resp.slot[1].br_type, BR_JUMP);
    expect_eq("L2 slot way", resp.slot[1].way, 0);
    expect_eq("L2 slot target", resp.slot[1].target, 39'h4_0200);
    expect_eq("L2 slot flags", resp.meta.slot_l2, 2'b10);
    expect_eq("L2 read flag", resp.meta.l2_read, 1);
    expect_eq("main ways only in the way metadata", resp.meta.way_hit, 4'b0010);
    expect_eq("no cut", resp.cut, 0);

    // The main way wins at an equal offset
    expect_eq("main wins at offset 3", resp.slot[0].target, pc + 39'h40);
    expect_eq("main slot way", resp.slot[0].way, 1);

    // A third candidate from the L2 cuts the block, one below the start is not a candidate
    l2[1] = l2_entry(pc, 4'd9, BR_COND, 1'b1, target_field(39'h4_1000, 1'b1));
    resp = s1_candidates(pc, 2'd1, 4'h3, main, 1'b1, l2, 1'b1);
    expect_eq("third L2 candidate cuts", resp.cut, 1);
    expect_eq("slot 1 stays at offset 6", resp.slot[1].off, 6);

    // Another context or no read gives the main slots alone
    resp = s1_candidates(pc, 2'd0, 4'h3, main, 1'b1, l2, 1'b1);
    expect_eq("other privilege misses both", resp.slot[0].valid, 0);
    resp = s1_candidates(pc, 2'd1, 4'h3, main, 1'b1, l2, 1'b0);
    expect_eq("without the read", resp.meta.slot_l2, 2'b00);
    expect_eq("without the read slot 1", resp.slot[1].valid, 0);
    resp = s1_candidates(pc, 2'd1, 4'h3, main, 1'b0, l2, 1'b1);
    expect_eq("a swept BTB voids the L2 ways too", resp.slot[0].valid, 0);
  endtask

  // Moves of L2 slots in the BTB record
  task automatic test_l2_moves();
    vaddr_t pc = 39'h6_0000;
    bkw_ftq_entry_t entry = '0;
    bkw_btb_wr_t wr;

    // A not-taken L2 slot moves beside an unchanged main jump
    model.reset();
    entry.block.start_pc = pc;
    entry.block.taken = 1'b1;
    entry.block.taken_slot = 1'b1;
    entry.block.end_off = 7;
    entry.block.target = 39'h6_0200;
    entry.block.slot[0] = make_slot(4'd3, BR_COND, 0, 39'h6_0100);
    entry.block.slot[1] = make_slot(4'd7, BR_JUMP, 2, 39'h6_0200);
    entry.meta.btb.l2_read = 1'b1;
    entry.meta.btb.slot_l2 = 2'b01;
    entry.meta.btb.way_valid = 4'b0100;
    entry.meta.btb.way_hit = 4'b0100;
    entry.meta.btb.way_off[2] = 4'd7;
    entry.outcome.slot[0] = '{valid: 1, taken: 0, target: 39'h6_0008};
    entry.outcome.slot[1] = '{valid: 1, taken: 1, target: 39'h6_0200};
    wr = model.train_btb(entry, 0);
    expect_eq("not-taken move", wr.way_en, 4'b0001);
    expect_eq("not-taken move flag", wr.move, 4'b0001);
    expect_eq("not-taken move into a free way", wr.replace, 4'b0000);
    expect_eq("move keeps the type", wr.entry[0].br_type, BR_COND);
    expect_eq("move keeps the predicted target", wr.entry[0].target[11:0],
              target_field(39'h6_0100, 1'b0) & 12'hfff);

    // Without a resolve, or for a swept entry, nothing moves
    entry.outcome.slot[0].valid = 1'b0;
    expect_eq("unresolved slot stays", model.train_btb(entry, 0).valid, 0);
    entry.outcome.slot[0].valid = 1'b1;
    entry.meta.btb.swept = 1'b1;
    expect_eq("swept entry moves nothing", model.train_btb(entry, 0).valid, 0);

    // Two moves into a full set take their own replacement ways
    entry = '0;
    entry.block.start_pc = pc;
    entry.block.end_off = 15;
    entry.block.target = next_window(pc);
    entry.block.slot[0] = make_slot(4'd5, BR_COND, 0, 39'h6_0100);
    entry.block.slot[1] = make_slot(4'd6, BR_COND, 0, 39'h6_0180);
    entry.meta.btb.slot_l2 = 2'b11;
    entry.meta.btb.way_valid = 4'b1111;
    for (int w = 0; w < 4; w++) entry.meta.btb.way_off[w] = off_t'(w + 8);
    entry.outcome.slot[0] = '{valid: 1, taken: 0, target: 39'h6_0010};
    entry.outcome.slot[1] = '{valid: 1, taken: 0, target: 39'h6_0010};
    wr = model.train_btb(entry, 0);
    expect_eq("two moves ways", wr.way_en, 4'b1001);
    expect_eq("two moves replace", wr.replace, 4'b1001);
    expect_eq("two moves flags", wr.move, 4'b1001);
    expect_eq("first move offset", wr.entry[0].off, 5);
    expect_eq("second move offset", wr.entry[3].off, 6);

    // Both slots on one replacement way: the second is skipped
    entry.block.slot[1].off = 4'd10;
    wr = model.train_btb(entry, 0);
    expect_eq("shared replacement way", wr.way_en, 4'b0001);

    // A taken L2 slot is the final branch, placed first and flagged as a move
    entry.block.slot[1] = make_slot(4'd6, BR_JUMP, 0, 39'h6_0400);
    entry.block.taken = 1'b1;
    entry.block.taken_slot = 1'b1;
    entry.block.end_off = 6;
    entry.block.target = 39'h6_0400;
    entry.outcome.slot[1] = '{valid: 1, taken: 1, target: 39'h6_0400};
    wr = model.train_btb(entry, 0);
    expect_eq("final L2 slot and move", wr.way_en, 4'b1001);
    expect_eq("final L2 slot flags", wr.move, 4'b1001);
    expect_eq("final L2 slot way", wr.entry[3].br_type, BR_JUMP);
  endtask

  // The baseline's L2 takes the victims of a set that holds more branches than ways
  task automatic test_l2_trace();
    bkw_trace_rec_t trace[$];
    bkw_accuracy_t result;
    bkw_ref_model nol2 = new();
    longint unsigned with_l2;

    for (int lap = 0; lap < 20; lap++)
    for (int i = 0; i < 6; i++) begin
      vaddr_t region = 39'h1000 + (vaddr_t'(i) << 25);
      vaddr_t next = 39'h1000 + (vaddr_t'((i + 1) % 6) << 25);
      trace.push_back('{pc: region, rvc: 0, br_type: BR_JUMP, taken: 1, target: region + 39'h40,
                        insns: 1});
      trace.push_back('{pc: region + 39'h40, rvc: 0, br_type: BR_IND, taken: 1, target: next,
                        insns: 1});
    end
    result = model.run_trace(trace, 39'h1000);
    with_l2 = model.unknown_misp;
    expect_eq("baseline victims written", model.l2.victims_written > 0, 1);
    nol2.l2_baseline = 1'b0;
    result = nol2.run_trace(trace, 39'h1000);
    expect_eq("no L2 activity without the option", nol2.l2.victims_written, 0);
    $display("unknown-branch mispredicts: %0d with the L2, %0d without", with_l2,
             nol2.unknown_misp);
    expect_eq("the L2 costs no unknown-branch mispredicts", with_l2 <= nol2.unknown_misp, 1);
  endtask

  initial begin
    model = new();
    test_targets();
    test_slots();
    test_bimodal();
    test_folds();
    test_fold_updates();
    test_resolve();
    test_btb_training();
    test_sweep_mark();
    test_tage_hash();
    test_tage_select();
    test_tage_training();
    test_unchanged_writes();
    test_saved_values();
    test_saved_tage();
    test_unseen_contents();
    test_tage_undo();
    test_trace();
    test_sc_sum();
    test_sc_override();
    test_sc_training();
    test_sc_rule_stage();
    test_imli_vector();
    test_sc_trace();
    test_ras_ops();
    test_ras_wrap();
    test_ras_training();
    test_ind_training();
    test_ind_predict();
    test_target_trace();
    test_l2_victims();
    test_l2_slots();
    test_l2_moves();
    test_l2_trace();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "reference model self-test failed");
    $finish;
  end

  // WATCHDOG
  logic clk;
  int unsigned cycles;
  initial begin
    clk = 1'b0;
    cycles = 0;
  end
  always #5 clk = ~clk;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 100_000) $fatal(1, "watchdog expired after %0d cycles", cycles);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
