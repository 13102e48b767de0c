// TAGE tables and TAGE training rule against table and rule models and hand-computed cases.
module tb_tage;
  import bkw_pkg::bkw_bim_row_t, bkw_pkg::bkw_tage_slot_meta_t, bkw_pkg::bkw_tage_meta_t,
      bkw_pkg::bkw_ftq_entry_t, bkw_pkg::bkw_tage_wr_t, bkw_pkg::bkw_bank_use_t,
      bkw_pkg::bkw_tage_req_t, bkw_pkg::tage_use_alt_t, bkw_pkg::bkw_sweep_t, bkw_pkg::BR_COND,
      bkw_pkg::BR_JUMP, bkw_pkg::GRP_TAGE;
  import bkw_ref_rules_pkg::*;

  localparam int NumTables = 8;
  localparam int NumFwd = 16;
  localparam int NumRows = 1024;
  localparam int SweepRows = 512;
  localparam int RandomCycles = 12000;
  localparam int RandomEntries = 20000;
  localparam int WatchdogCycles = 80000;
  localparam int MaxReports = 20;
  localparam int NumContexts = 12;
  localparam int TagWidth[NumTables] = '{7, 7, 8, 8, 9, 9, 10, 10};

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  bkw_tage_req_t s1;
  bkw_bank_use_t [NumTables-1:0] bank_use;
  logic rd;
  logic [1:0] base_dir;
  tage_use_alt_t use_alt;
  bkw_tage_meta_t meta;
  bkw_tage_wr_t [NumTables-1:0] wr;
  bkw_sweep_t sweep;
  logic busy;

  bkw_tage dut (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .s1_i      (s1),
      .bank_o    (bank_use),
      .rd_i      (rd),
      .base_dir_i(base_dir),
      .use_alt_i (use_alt),
      .meta_o    (meta),
      .wr_i      (wr),
      .sweep_i   (sweep),
      .pwr_off_i (1'b0),
      .busy_o    (busy)
  );

  logic train_clear;
  bkw_ftq_entry_t train_entry;
  bkw_tage_wr_t [NumFwd-1:0][NumTables-1:0] train_fwd;
  logic train_accept;
  bkw_tage_wr_t [NumTables-1:0] train_wr;
  tage_use_alt_t train_use_alt;
  tage_use_alt_t train_use_alt_next;  // as S2 sees it while the entry is in the rule stage

  bkw_tage_train train (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .clear_i       (train_clear),
      .entry_i       (train_entry),
      .fwd_i         (train_fwd),
      .accept_i      (train_accept),
      .wr_o          (train_wr),
      .use_alt_o     (train_use_alt),
      .use_alt_next_o(train_use_alt_next)
  );

  always #5 clk = ~clk;

  `include "bkw_unit_cycle_check.svh"

  // HASHES
  function automatic int rotl10(int value, int amount);
    return ((value << amount) | (value >> (10 - amount))) & 'h3ff;
  endfunction

  function automatic int tag_mask(int t);
    return (1 << TagWidth[t]) - 1;
  endfunction

  function automatic int index_of(bkw_tage_req_t req, int t);
    longint pc = longint'(req.pc);
    int fold = int'(req.folds.tage_idx[t]);
    return int'((pc >> 5) & 'h3ff) ^ int'((pc >> 15) & 'h3ff) ^ fold ^ rotl10(
        int'(req.path) & 'h3ff, t + 1
    );
  endfunction

  function automatic int tag_of(bkw_tage_req_t req, int t);
    longint pc = longint'(req.pc);
    int tag0 = int'(req.folds.tage_tag0[t]);
    int tag1 = int'(req.folds.tage_tag1[t]);
    return (int'((pc >> 15) & 'h3ff) ^ int'((pc >> 29) & 'h3ff) ^ tag0 ^ (tag1 << 1)) & tag_mask(t);
  endfunction

  function automatic int signed_ctr(logic [2:0] raw);
    return (raw >= 4) ? int'(raw) - 8 : int'(raw);
  endfunction

  // TABLE MODEL
  typedef struct {
    int ctr;
    bit useful;
    int tag;
  } lane_t;

  lane_t mem[NumTables][NumRows][2];

  function automatic void model_clear();
    foreach (mem[t, r, s]) mem[t][r][s] = '{ctr: 0, useful: 0, tag: 0};
  endfunction

  function automatic void model_write(bkw_tage_wr_t [NumTables-1:0] w);
    for (int t = 0; t < NumTables; t++) begin
      if (w[t].valid) begin
        int r = int'(w[t].row);
        for (int s = 0; s < 2; s++) begin
          int tag = int'(w[t].data[s].tag) & tag_mask(t);
          if (w[t].lane_en[2*s]) begin
            mem[t][r][s].ctr = signed_ctr(w[t].data[s].ctr);
            mem[t][r][s].useful = w[t].data[s].useful;
            mem[t][r][s].tag = (mem[t][r][s].tag & ~'hf) | (tag & 'hf);
          end
          if (w[t].lane_en[2*s+1]) begin
            mem[t][r][s].tag = (mem[t][r][s].tag & 'hf) | (tag & ~'hf);
          end
        end
      end
    end
  endfunction

  // Last read, held until the next one
  bit held_read = 0;
  lane_t held_lane[NumTables][2];
  int held_index[NumTables];
  int held_tag[NumTables];

  function automatic bkw_tage_meta_t expect_meta(logic [1:0] dir, tage_use_alt_t choice);
    bkw_tage_meta_t m = '0;
    if (!held_read) return m;
    m.read = 1'b1;
    for (int t = 0; t < NumTables; t++) begin
      m.index[t] = 10'(held_index[t]);
      m.tag[t]   = 10'(held_tag[t]);
    end
    for (int s = 0; s < 2; s++) begin
      int hits[$];
      int provider_ctr = 0;
      int alt_ctr = 0;
      bit alt_taken;
      for (int t = 0; t < NumTables; t++) begin
        m.slot[s].useful[t] = held_lane[t][s].useful;
        if (held_lane[t][s].tag == held_tag[t]) begin
          m.slot[s].hit[t] = 1'b1;
          hits.push_front(t);
        end
      end
      if (hits.size() == 0) begin
        m.slot[s].tage_taken = dir[s];
        continue;
      end
      m.slot[s].provider = 4'(hits[0] + 1);
      provider_ctr = held_lane[hits[0]][s].ctr;
      m.slot[s].provider_ctr = 3'(provider_ctr);
      alt_taken = dir[s];
      if (hits.size() > 1) begin
        m.slot[s].alt = 4'(hits[1] + 1);
        alt_ctr = held_lane[hits[1]][s].ctr;
        m.slot[s].alt_ctr = 3'(alt_ctr);
        alt_taken = alt_ctr >= 0;
      end
      m.slot[s].alt_used = (provider_ctr == -1 || provider_ctr == 0) &&
                           !held_lane[hits[0]][s].useful && (choice >= 0);
      m.slot[s].tage_taken = m.slot[s].alt_used ? alt_taken : (provider_ctr >= 0);
    end
    return m;
  endfunction

  // TABLE CYCLE DRIVER
  int provider_hits = 0;
  int alternate_hits = 0;
  int alternates_used = 0;
  bkw_tage_req_t next_s1 = '0;
  logic next_rd = 1'b0;
  logic [1:0] next_dir = '0;
  tage_use_alt_t next_use_alt = '0;
  bkw_tage_wr_t [NumTables-1:0] next_wr = '0;
  bkw_sweep_t next_sweep = '0;
  bit prev_rd = 0;

  task automatic step();
    bit sweeping;
    bit reading;
    bit any_write;
    lane_t snap[NumTables][2];
    bkw_tage_meta_t exp;
    @(negedge clk);
    s1 = next_s1;
    rd = next_rd;
    base_dir = next_dir;
    use_alt = next_use_alt;
    wr = next_wr;
    sweep = next_sweep;
    sweeping = sweep.active[GRP_TAGE];
    reading = rd && s1.valid && !sweeping;
    any_write = 0;
    for (int t = 0; t < NumTables; t++) any_write |= wr[t].valid;
    #1;
    check(busy == (rd || any_write || sweeping || prev_rd), "busy_o");
    for (int t = 0; t < NumTables; t++) begin
      check(bank_use[t].valid == s1.valid && bank_use[t].bank == 1'(index_of(s1, t)), "bank_o");
    end
    exp = expect_meta(base_dir, use_alt);
    for (int s = 0; s < 2; s++) begin
      if (exp.slot[s].provider != 0) provider_hits++;
      if (exp.slot[s].alt != 0) alternate_hits++;
      if (exp.slot[s].alt_used) alternates_used++;
    end
    check(meta == exp, "S2 metadata");
    if (meta != exp && failed <= MaxReports) begin
      $display("  got %p\n  exp %p", meta, exp);
    end
    if (reading) begin
      for (int t = 0; t < NumTables; t++) begin
        for (int s = 0; s < 2; s++) snap[t][s] = mem[t][index_of(s1, t)][s];
      end
    end
    @(posedge clk);
    #1;
    prev_rd = rd;
    if (sweeping) begin
      for (int t = 0; t < NumTables; t++) begin
        for (int b = 0; b < 2; b++) begin
          for (int s = 0; s < 2; s++)
          mem[t][2*int'(sweep.row)+b][s] = '{ctr: 0, useful: 0, tag: 0};
        end
      end
    end else begin
      model_write(wr);
    end
    if (rd) held_read = reading;
    if (reading) begin
      held_lane = snap;
      for (int t = 0; t < NumTables; t++) begin
        held_index[t] = index_of(s1, t);
        held_tag[t]   = tag_of(s1, t);
      end
    end
    next_rd = 1'b0;
    next_wr = '0;
    next_sweep = '0;
  endtask

  task automatic full_sweep();
    for (int r = 0; r < SweepRows; r++) begin
      next_sweep.active[GRP_TAGE] = 1'b1;
      next_sweep.row = 9'(r);
      step();
    end
  endtask

  function automatic bkw_tage_wr_t lane_write(bkw_tage_req_t req, int t, int slot, int ctr,
                                              bit useful, bit matching);
    bkw_tage_wr_t w = '0;
    w.valid = 1'b1;
    w.row = 10'(index_of(req, t));
    w.lane_en[2*slot] = 1'b1;
    w.lane_en[2*slot+1] = 1'b1;
    w.data[slot].ctr = 3'(ctr);
    w.data[slot].useful = useful;
    w.data[slot].tag = 10'(matching ? tag_of(req, t) : (tag_of(req, t) ^ 1));
    return w;
  endfunction

  // DIRECTED TABLE CASES
  function automatic bkw_tage_req_t hand_request();
    bkw_tage_req_t req = '0;
    req.valid = 1'b1;
    req.pc = 39'h12_3456_7A46;
    req.path = 32'h0000_02D5;
    for (int t = 0; t < NumTables; t++) begin
      req.folds.tage_idx[t]  = 10'(17 * t + 3);
      req.folds.tage_tag0[t] = 10'((29 * t + 11) & tag_mask(t));
      req.folds.tage_tag1[t] = 10'((13 * t + 5) & (tag_mask(t) >> 1));
    end
    return req;
  endfunction

  task automatic read_hand(bkw_tage_req_t req, logic [1:0] dir, tage_use_alt_t choice);
    next_s1 = req;
    next_rd = 1'b1;
    step();
    next_s1 = '0;
    next_dir = dir;
    next_use_alt = choice;
    step();
  endtask

  task automatic directed_table();
    bkw_tage_req_t req = hand_request();
    bkw_tage_slot_meta_t s0;
    bkw_tage_slot_meta_t s1_meta;

    for (int t = 0; t < NumTables; t++) begin
      if (tag_of(req, t) == 0) $fatal(1, "hand request hits the swept tables in table %0d", t + 1);
    end

    // No hit takes the bimodal directions
    read_hand(req, 2'b10, 4'sd3);
    check(meta.read && meta.slot[0].provider == 0 && meta.slot[1].provider == 0,
          "no hit gives the base provider");
    check(meta.slot[0].tage_taken == 1'b0 && meta.slot[1].tage_taken == 1'b1,
          "no hit takes the bimodal direction");
    check(meta.slot[0].hit == '0 && !meta.slot[0].alt_used, "no hit, no alternate");

    // Hits in tables 2, 5 and 7 of slot 0, table 2 of slot 1
    next_wr[1] = lane_write(req, 1, 0, 2, 1'b0, 1'b1);
    next_wr[1].lane_en[3:2] = 2'b11;
    next_wr[1].data[1] = '{ctr: 3'd2, useful: 1'b0, tag: 10'(tag_of(req, 1))};
    next_wr[4] = lane_write(req, 4, 0, -2, 1'b1, 1'b1);
    next_wr[6] = lane_write(req, 6, 0, 0, 1'b0, 1'b1);
    next_wr[7] = lane_write(req, 7, 0, 3, 1'b1, 1'b0);
    step();

    read_hand(req, 2'b00, -4'sd1);
    s0 = meta.slot[0];
    s1_meta = meta.slot[1];
    check(s0.provider == 7 && s0.alt == 5, "provider is the longest hit, alternate the next");
    check(s0.hit == 8'b0101_0010 && s0.useful == 8'b1001_0000, "slot 0 hit and useful bits");
    check(s0.provider_ctr == 3'd0 && s0.alt_ctr == 3'b110, "slot 0 counters");
    check(!s0.alt_used && s0.tage_taken, "negative use-alternate keeps a weak provider");
    check(
        s1_meta.provider == 2 && s1_meta.alt == 0 && s1_meta.provider_ctr == 3'd2 &&
          s1_meta.tage_taken,
        "slot 1 single strong hit");

    next_use_alt = 4'sd0;
    step();
    check(meta.slot[0].alt_used && !meta.slot[0].tage_taken,
          "weak provider without useful bit takes the alternate");

    // A useful provider is kept
    next_wr[6] = lane_write(req, 6, 0, 0, 1'b1, 1'b1);
    step();
    read_hand(req, 2'b00, 4'sd0);
    check(!meta.slot[0].alt_used && meta.slot[0].tage_taken, "useful weak provider is kept");

    // Weak single hit falls back to the bimodal direction
    next_wr[1] = '0;
    next_wr[1].valid = 1'b1;
    next_wr[1].row = 10'(index_of(req, 1));
    next_wr[1].lane_en = 4'b0100;
    next_wr[1].data[1] = '{ctr: 3'b111, useful: 1'b0, tag: 10'(tag_of(req, 1))};
    step();
    read_hand(req, 2'b10, 4'sd7);
    check(
        meta.slot[1].provider == 2 && meta.slot[1].alt == 0 && meta.slot[1].alt_used &&
          meta.slot[1].tage_taken,
        "weak single hit uses the taken bimodal direction");
    next_dir = 2'b00;
    step();
    check(meta.slot[1].alt_used && !meta.slot[1].tage_taken,
          "weak single hit uses the not-taken bimodal direction");

    // A held read outlives the start of a sweep
    read_hand(req, 2'b00, 4'sd0);
    next_sweep.active[GRP_TAGE] = 1'b1;
    next_sweep.row = 9'd0;
    step();
    step();
    check(meta.read && meta.slot[1].provider == 2, "held read outlives the start of a sweep");

    // A read without a tagged request clears the metadata
    next_s1 = req;
    next_s1.valid = 1'b0;
    next_rd = 1'b1;
    step();
    next_s1 = '0;
    step();
    check(meta == '0, "read without a request gives zero metadata");
  endtask

  // EQUAL TAGS IN SEVERAL TABLES
  // Tables 1 and 2 and tables 7 and 8 share their tag widths, so equal folds give equal tags.
  function automatic bkw_tage_req_t equal_tag_request();
    bkw_tage_req_t req = hand_request();
    req.folds.tage_tag0[1] = req.folds.tage_tag0[0];
    req.folds.tage_tag1[1] = req.folds.tage_tag1[0];
    req.folds.tage_tag0[7] = req.folds.tage_tag0[6];
    req.folds.tage_tag1[7] = req.folds.tage_tag1[6];
    for (int t = 0; t < NumTables; t++) begin
      if (tag_of(req, t) == 0)
        $fatal(1, "equal-tag request hits the swept tables in table %0d", t + 1);
    end
    if (tag_of(req, 0) != tag_of(req, 1) || tag_of(req, 6) != tag_of(req, 7)) begin
      $fatal(1, "equal-tag request does not give equal tags");
    end
    return req;
  endfunction

  task automatic clear_lanes(bkw_tage_req_t req);
    for (int t = 0; t < NumTables; t++) begin
      next_wr[t] = lane_write(req, t, 0, 0, 1'b0, 1'b0);
      next_wr[t].lane_en = 4'b1111;
      next_wr[t].data[1] = next_wr[t].data[0];
    end
    step();
  endtask

  task automatic directed_equal_tags();
    bkw_tage_req_t req = equal_tag_request();

    // tables 7 and 8 both hit slot 0, a weak table 8 without useful bit yields to table 7
    clear_lanes(req);
    next_wr[6] = lane_write(req, 6, 0, 3, 1'b0, 1'b1);
    next_wr[7] = lane_write(req, 7, 0, -1, 1'b0, 1'b1);
    step();
    read_hand(req, 2'b00, 4'sd0);
    check(meta.slot[0].provider == 8 && meta.slot[0].alt == 7 && meta.slot[0].hit == 8'b1100_0000,
          "equal tags in tables 7 and 8, provider 8 and alternate 7");
    check(meta.slot[0].alt_used && meta.slot[0].tage_taken && meta.slot[0].alt_ctr == 3'd3,
          "weak table 8 yields to a taken table 7");
    next_use_alt = -4'sd1;
    step();
    check(!meta.slot[0].alt_used && !meta.slot[0].tage_taken,
          "negative use-alternate keeps the weak not-taken table 8");

    // every table hits, provider 8 and alternate 7
    for (int t = 0; t < 6; t++) next_wr[t] = lane_write(req, t, 0, -4, 1'b1, 1'b1);
    step();
    read_hand(req, 2'b11, 4'sd0);
    check(meta.slot[0].provider == 8 && meta.slot[0].alt == 7 && meta.slot[0].hit == '1,
          "all tables hit, provider 8 and alternate 7");

    // tables 1 and 8 only: the alternate skips the six misses
    for (int t = 1; t < 7; t++) next_wr[t] = lane_write(req, t, 0, 2, 1'b0, 1'b0);
    step();
    read_hand(req, 2'b11, 4'sd0);
    check(
        meta.slot[0].provider == 8 && meta.slot[0].alt == 1 && meta.slot[0].alt_used &&
          !meta.slot[0].tage_taken,
        "tables 1 and 8, a weak provider takes table 1's direction");

    // equal tags in tables 1 and 2 on slot 1 leave slot 0 alone
    next_wr[0] = lane_write(req, 0, 1, 1, 1'b0, 1'b1);
    next_wr[1] = lane_write(req, 1, 1, 0, 1'b1, 1'b1);
    step();
    read_hand(req, 2'b00, 4'sd0);
    check(
        meta.slot[1].provider == 2 && meta.slot[1].alt == 1 && !meta.slot[1].alt_used &&
          meta.slot[1].tage_taken,
        "equal tags in tables 1 and 2, a useful weak provider is kept");
    check(meta.slot[0].provider == 8 && meta.slot[0].alt == 1, "slot 0 unchanged by slot 1 writes");
    clear_lanes(req);
  endtask

  // BANKS OF ONE TABLE
  // The row index differs in bit 0 only, so both rows share their row in bank and differ in bank.
  task automatic directed_banks();
    bkw_tage_req_t req = hand_request();
    bkw_tage_req_t pair = hand_request();
    for (int t = 0; t < NumTables; t++) pair.folds.tage_idx[t] ^= 10'd1;
    clear_lanes(req);
    clear_lanes(pair);

    // read one bank while the other bank of every table takes a hitting write
    next_s1 = req;
    next_rd = 1'b1;
    for (int t = 0; t < NumTables; t++) begin
      next_wr[t] = lane_write(pair, t, 0, 3, 1'b1, 1'b1);
      check(index_of(pair, t) == (index_of(req, t) ^ 1), "paired rows differ in the bank bit");
    end
    step();
    next_s1 = '0;
    next_dir = 2'b00;
    next_use_alt = 4'sd0;
    step();
    check(meta.read && meta.slot[0].hit == '0, "read beside writes to the other banks misses");
    read_hand(pair, 2'b00, 4'sd0);
    check(meta.slot[0].hit == '1 && meta.slot[0].provider == 8,
          "the other banks hold the writes of that cycle");
    read_hand(req, 2'b00, 4'sd0);
    check(meta.slot[0].hit == '0, "the first banks were left alone");
    clear_lanes(pair);
  endtask

  // RESET IN MID-TRAFFIC
  // Reset lands with a held read and a new read in flight. The metadata is zero from the reset
  // on, a read in the first sweep cycle reads nothing, and after the sweep no lane hits.
  task automatic reset_mid_traffic();
    bkw_tage_req_t req = hand_request();
    next_wr[3] = lane_write(req, 3, 0, 2, 1'b1, 1'b1);
    step();
    read_hand(req, 2'b00, 4'sd0);
    check(meta.read && meta.slot[0].provider == 4, "read before the reset hits table 4");
    @(negedge clk);
    s1 = req;
    rd = 1'b1;
    wr = '0;
    #2;
    rst_ni = 1'b0;
    #1;
    check(meta == '0, "reset clears the metadata at once");
    repeat (2) begin
      @(negedge clk);
      #1;
      check(meta == '0, "metadata stays zero in reset");
    end
    rd = 1'b0;
    s1 = '0;
    rst_ni = 1'b1;
    held_read = 0;
    prev_rd = 0;

    next_s1 = req;
    next_rd = 1'b1;
    next_sweep.active[GRP_TAGE] = 1'b1;
    next_sweep.row = 9'd0;
    step();
    next_s1 = '0;
    for (int r = 1; r < SweepRows; r++) begin
      next_sweep.active[GRP_TAGE] = 1'b1;
      next_sweep.row = 9'(r);
      step();
      if (r == 1) check(meta == '0, "read in the first sweep cycle gives no metadata");
    end
    read_hand(req, 2'b01, 4'sd0);
    check(meta.read && meta.slot[0].hit == '0 && meta.slot[0].tage_taken,
          "first read after the post-reset sweep hits nothing");
  endtask

  // RANDOM TABLE TRAFFIC
  bkw_tage_req_t contexts[NumContexts];

  function automatic bkw_tage_req_t random_request();
    bkw_tage_req_t req = '0;
    req.valid = 1'b1;
    req.pc = {$urandom(), $urandom()};
    req.path = $urandom();
    for (int t = 0; t < NumTables; t++) begin
      req.folds.tage_idx[t]  = 10'($urandom());
      req.folds.tage_tag0[t] = 10'($urandom() & tag_mask(t));
      req.folds.tage_tag1[t] = 10'($urandom() & (tag_mask(t) >> 1));
    end
    return req;
  endfunction

  task automatic random_table();
    foreach (contexts[i]) contexts[i] = random_request();
    for (int n = 0; n < RandomCycles; n++) begin
      bkw_tage_req_t req = contexts[$urandom_range(NumContexts-1)];
      if ($urandom_range(9) == 0) req = random_request();
      if ($urandom_range(19) == 0) req.valid = 1'b0;
      next_s1 = req;
      next_rd = $urandom_range(2) != 0;
      next_dir = 2'($urandom());
      next_use_alt = 4'($urandom());
      for (int t = 0; t < NumTables; t++) begin
        if ($urandom_range(3) == 0) begin
          bkw_tage_req_t target = contexts[$urandom_range(NumContexts-1)];
          bit matching = $urandom_range(3) != 0;
          bkw_tage_wr_t w = lane_write(target, t, 0, $urandom_range(7), 1'($urandom()), matching);
          w.data[1] = w.data[0];
          w.data[1].ctr = 3'($urandom());
          w.data[1].useful = 1'($urandom());
          w.lane_en = 4'($urandom());
          if (next_rd && req.valid && w.row[0] == 1'(index_of(req, t))) w.valid = 1'b0;
          next_wr[t] = w;
        end
      end
      if ($urandom_range(1999) == 0) begin
        full_sweep();
      end else begin
        step();
      end
    end
    next_s1 = '0;
    step();
  endtask

  // TRAINING MODEL
  int training_writes = 0;
  int aging_writes = 0;

  typedef struct {
    int use_alt;
    int lfsr;
    int fails;
    int credit;
    int attempts;
  } train_state_t;

  localparam train_state_t StateInit = '{
      use_alt: 0,
      lfsr: 1,
      fails: 0,
      credit: 32,
      attempts: 0
  };

  train_state_t state = StateInit;

  typedef struct {
    bit low;
    bit high;
    int ctr;
    bit useful;
    int tag;
  } expect_lane_t;

  function automatic bit slot_trained(bkw_ftq_entry_t e, int s);
    int off = int'(e.block.slot[s].off);
    int last = e.outcome.trap ? int'(e.block.end_off) - 1 : int'(e.block.end_off);
    return e.meta.tage.read && e.block.slot[s].valid && e.block.slot[s].br_type == BR_COND &&
           e.outcome.slot[s].valid && off <= last;
  endfunction

  // Steps 1 to 5 per trained slot, on the entry as the training queue leaves it
  function automatic void train_model(bkw_ftq_entry_t e,
                                      bkw_tage_wr_t [NumFwd-1:0][NumTables-1:0] fwd,
                                      ref train_state_t st, ref expect_lane_t out[NumTables][2]);
    bkw_tage_meta_t m = e.meta.tage;
    foreach (out[t, s]) out[t][s] = '{low: 0, high: 0, ctr: 0, useful: 0, tag: 0};
    for (int s = 0; s < 2; s++) begin
      int ctr[NumTables];
      bit useful[NumTables];
      bit gone[NumTables];
      int low_tag[NumTables];
      int high_tag[NumTables];
      bit low_found[NumTables];
      bit high_found[NumTables];
      int provider = int'(m.slot[s].provider);
      int alt = int'(m.slot[s].alt);
      bit outcome = e.outcome.slot[s].taken;
      int off = int'(e.block.slot[s].off);
      bit bim_dir = e.meta.bim[off/4][off%4];
      bit provider_ok;
      bit provider_dir;
      bit alt_dir;
      int new_ctr;
      bit new_useful;
      int saved_ctr;

      if (!slot_trained(e, s)) continue;

      for (int t = 0; t < NumTables; t++) begin
        int tag = int'(m.tag[t]) & tag_mask(t);
        ctr[t] = 0;
        if (provider == t + 1) ctr[t] = signed_ctr(m.slot[s].provider_ctr);
        if (alt == t + 1) ctr[t] = signed_ctr(m.slot[s].alt_ctr);
        useful[t] = m.slot[s].useful[t];
        low_found[t] = 0;
        high_found[t] = 0;
        low_tag[t] = tag & 'hf;
        high_tag[t] = tag & ~'hf;
        for (int k = 0; k < NumFwd; k++) begin
          bkw_tage_wr_t w = fwd[k][t];
          if (!w.valid || int'(w.row) != int'(m.index[t])) continue;
          if (!low_found[t] && w.lane_en[2*s]) begin
            low_found[t] = 1;
            ctr[t] = signed_ctr(w.data[s].ctr);
            useful[t] = w.data[s].useful;
            low_tag[t] = int'(w.data[s].tag) & 'hf;
          end
          if (!high_found[t] && w.lane_en[2*s+1]) begin
            high_found[t] = 1;
            high_tag[t]   = int'(w.data[s].tag) & tag_mask(t) & ~'hf;
          end
        end
        gone[t] = (low_tag[t] | high_tag[t]) != tag;
      end

      provider_ok  = provider > 0 && !gone[provider-1];
      provider_dir = provider > 0 && ctr[provider-1] >= 0;
      if (alt == 0) alt_dir = bim_dir;
      else if (gone[alt-1]) alt_dir = signed_ctr(m.slot[s].alt_ctr) >= 0;
      else alt_dir = ctr[alt-1] >= 0;

      if (provider_ok) begin
        int old_ctr = ctr[provider-1];
        bit old_useful = useful[provider-1];
        bit provider_weak = old_ctr == 0 || old_ctr == -1;
        new_ctr = outcome ? (old_ctr == 3 ? 3 : old_ctr + 1) : (old_ctr == -4 ? -4 : old_ctr - 1);
        if (provider_dir == alt_dir && !provider_weak) new_ctr = old_ctr;
        new_useful = old_useful;
        if (provider_dir != alt_dir) begin
          if (provider_weak && !old_useful) begin
            if (alt_dir == outcome) st.use_alt = st.use_alt == 7 ? 7 : st.use_alt + 1;
            else st.use_alt = st.use_alt == -8 ? -8 : st.use_alt - 1;
          end
          new_useful = provider_dir == outcome;
          if (new_useful && !old_useful && !provider_weak)
            st.credit = st.credit == 63 ? 63 : st.credit + 1;
        end
        if (new_ctr != old_ctr || new_useful != old_useful) begin
          out[provider-1][s] = '{
              low: 1,
              high: 0,
              ctr: new_ctr,
              useful: new_useful,
              tag: low_tag[provider-1]
          };
        end
      end

      // A weak provider that gave the outcome lost to the alternate and makes no attempt
      saved_ctr = signed_ctr(m.slot[s].provider_ctr);
      if (provider > 0 && saved_ctr inside {-1, 0} && (saved_ctr >= 0) == outcome) continue;

      if (m.slot[s].tage_taken != outcome && provider < NumTables) begin
        int lfsr_bit = ((st.lfsr >> 15) ^ (st.lfsr >> 13) ^ (st.lfsr >> 12) ^ (st.lfsr >> 10)) & 1;
        bit allowed = st.credit > 0 || st.attempts == 7;
        int candidates[$];
        st.lfsr = ((st.lfsr << 1) | lfsr_bit) & 'hffff;
        st.attempts = (st.attempts + 1) % 8;
        for (int t = provider; t < NumTables; t++) begin
          if (!useful[t]) candidates.push_back(t);
        end
        if (candidates.size() == 0) begin
          if (st.fails == 3) begin
            aging_writes++;
            out[provider][s] = '{
                low: 1,
                high: 0,
                ctr: low_found[provider] ? ctr[provider] : 0,
                useful: 0,
                tag: low_found[provider] ? low_tag[provider] : 0
            };
          end
          st.fails = (st.fails + 1) % 4;
        end else if (allowed) begin
          int c = (lfsr_bit == 1 && candidates.size() > 1) ? candidates[1] : candidates[0];
          int tag = int'(m.tag[c]) & tag_mask(c);
          int fill_ctr = outcome ? 0 : -1;
          bit low_same = low_found[c] && ctr[c] == fill_ctr && !useful[c] && low_tag[c] == (tag & 'hf);
          bit high_same = high_found[c] && high_tag[c] == (tag & ~'hf);
          out[c][s] = '{low: !low_same, high: !high_same, ctr: fill_ctr, useful: 0, tag: tag};
          if (st.credit > 0) st.credit--;
        end
      end
    end
  endfunction

  function automatic bit writes_match(bkw_tage_wr_t [NumTables-1:0] got, bkw_ftq_entry_t e,
                                      expect_lane_t exp[NumTables][2]);
    bit ok = 1;
    for (int t = 0; t < NumTables; t++) begin
      bit any = 0;
      for (int s = 0; s < 2; s++) begin
        any |= exp[t][s].low || exp[t][s].high;
        if (got[t].lane_en[2*s] != exp[t][s].low || got[t].lane_en[2*s+1] != exp[t][s].high) ok = 0;
        if (exp[t][s].low) begin
          if (signed_ctr(
                  got[t].data[s].ctr
              ) != exp[t][s].ctr || got[t].data[s].useful != exp[t][s].useful ||
                  (int'(got[t].data[s].tag) & 'hf) != (exp[t][s].tag & 'hf))
            ok = 0;
        end
        if (exp[t][s].high && (int'(got[t].data[s].tag) & tag_mask(
                t
            ) & ~'hf) != (exp[t][s].tag & ~'hf))
          ok = 0;
      end
      if (got[t].valid != any) ok = 0;
      if (any && got[t].row != e.meta.tage.index[t]) ok = 0;
    end
    return ok;
  endfunction

  // TRAINING CYCLE DRIVER
  task automatic train_step(bkw_ftq_entry_t e, bkw_tage_wr_t [NumFwd-1:0][NumTables-1:0] fwd,
                            bit accept, bit clear, output bkw_tage_wr_t [NumTables-1:0] got);
    expect_lane_t exp[NumTables][2];
    train_state_t next_state = state;
    @(negedge clk);
    train_entry = e;
    train_fwd = fwd;
    train_accept = accept;
    train_clear = clear;
    #1;
    train_model(e, fwd, next_state, exp);
    got = train_wr;
    for (int t = 0; t < NumTables; t++) training_writes += int'(train_wr[t].valid);
    check(writes_match(train_wr, e, exp), "TAGE training writes");
    check(int'(train_use_alt) == state.use_alt, "use-alternate counter");
    check(int'(train_use_alt_next) == next_state.use_alt, "use-alternate counter after the entry");
    @(posedge clk);
    #1;
    if (clear) state = StateInit;
    else if (accept) state = next_state;
    train_accept = 1'b0;
    train_clear  = 1'b0;
  endtask

  // DIRECTED TRAINING CASES
  function automatic bkw_ftq_entry_t hand_entry(int provider, logic [2:0] provider_ctr,
                                                logic [7:0] useful, bit predicted, bit outcome);
    bkw_ftq_entry_t e = '0;
    e.block.end_off = 4'd15;
    e.block.slot[0].valid = 1'b1;
    e.block.slot[0].br_type = BR_COND;
    e.block.slot[0].off = 4'd2;
    e.outcome.slot[0].valid = 1'b1;
    e.outcome.slot[0].taken = outcome;
    e.meta.tage.read = 1'b1;
    for (int t = 0; t < NumTables; t++) begin
      e.meta.tage.index[t] = 10'(37 * t + 5);
      e.meta.tage.tag[t]   = 10'((11 * t + 3) & tag_mask(t));
    end
    e.meta.tage.slot[0].provider = 4'(provider);
    if (provider > 0) e.meta.tage.slot[0].hit[provider-1] = 1'b1;
    e.meta.tage.slot[0].provider_ctr = provider_ctr;
    e.meta.tage.slot[0].useful = useful;
    e.meta.tage.slot[0].tage_taken = predicted;
    return e;
  endfunction

  function automatic bit only_writes(bkw_tage_wr_t [NumTables-1:0] got, logic [7:0] tables);
    for (int t = 0; t < NumTables; t++) begin
      if (got[t].valid != tables[t]) return 0;
    end
    return 1;
  endfunction

  bkw_tage_wr_t [NumTables-1:0] got_wr;

  task automatic clear_training();
    train_step('0, '0, 1'b0, 1'b1, got_wr);
  endtask

  task automatic directed_training();
    bkw_ftq_entry_t e;
    bkw_tage_wr_t [NumFwd-1:0][NumTables-1:0] fwd;

    // Allocation above table 2 into table 4 or 6
    clear_training();
    e = hand_entry(2, 3'd1, 8'b1101_0100, 1'b1, 1'b0);
    train_step(e, '0, 1'b1, 1'b0, got_wr);
    check(only_writes(got_wr, 8'b0000_1010), "allocation writes tables 2 and 4");
    check(
        got_wr[1].lane_en == 4'b0001 && got_wr[1].data[0].ctr == 3'd0 && !got_wr[1].data[0].useful,
        "provider counter steps toward not taken");
    check(
        got_wr[3].lane_en == 4'b0011 && got_wr[3].data[0].ctr == 3'b111 &&
          !got_wr[3].data[0].useful && got_wr[3].data[0].tag == e.meta.tage.tag[3],
        "new entry takes the tag, counter -1 and useful 0");

    // The LFSR gives its first 1 at the eleventh attempt after reset
    for (int n = 2; n <= 10; n++) begin
      train_step(e, '0, 1'b1, 1'b0, got_wr);
      check(got_wr[3].valid && !got_wr[5].valid, "first candidate while the LFSR bit is 0");
    end
    train_step(e, '0, 1'b1, 1'b0, got_wr);
    check(!got_wr[3].valid && got_wr[5].valid && got_wr[5].lane_en == 4'b0011,
          "second candidate at the eleventh attempt");

    // Tables 7 and 8 useful, aging of table 7 at every fourth failure
    clear_training();
    e = hand_entry(6, 3'd2, 8'b1110_0000, 1'b1, 1'b0);
    for (int n = 1; n <= 4; n++) begin
      train_step(e, '0, 1'b1, 1'b0, got_wr);
      check(got_wr[6].valid == (n == 4), "aging only at the fourth failure");
      check(
          got_wr[5].valid && got_wr[5].lane_en == 4'b0001 && got_wr[5].data[0].ctr == 3'd1 &&
            !got_wr[5].data[0].useful,
          "wrong provider loses its useful bit");
    end
    check(
        got_wr[6].lane_en == 4'b0001 && !got_wr[6].data[0].useful &&
          got_wr[6].data[0].ctr == 3'd0 && got_wr[6].data[0].tag[3:0] == 4'd0,
        "aged lane without a queued value takes initial counter and low tag");
    fwd = '0;
    fwd[9][6].valid = 1'b1;
    fwd[9][6].row = e.meta.tage.index[6];
    fwd[9][6].lane_en = 4'b0001;
    fwd[9][6].data[0] = '{ctr: 3'd3, useful: 1'b1, tag: 10'h2A};
    for (int n = 5; n <= 8; n++) begin
      train_step(e, fwd, 1'b1, 1'b0, got_wr);
      check(got_wr[6].valid == (n == 8), "queued useful bit still blocks allocation");
    end
    check(
        got_wr[6].lane_en == 4'b0001 && !got_wr[6].data[0].useful &&
          got_wr[6].data[0].ctr == 3'd3 && got_wr[6].data[0].tag[3:0] == 4'hA,
        "aging keeps a queued counter and low tag");

    // Throttle once 32 allocations have used up the credit
    clear_training();
    e = hand_entry(0, 3'd0, 8'h00, 1'b1, 1'b0);
    for (int n = 1; n <= 48; n++) begin
      bit expect_write = (n <= 32) || (n == 40) || (n == 48);
      train_step(e, '0, 1'b1, 1'b0, got_wr);
      check(!only_writes(got_wr, 8'h00) == expect_write, $sformatf("throttled attempt %0d", n));
    end
    train_step(e, '0, 1'b0, 1'b0, got_wr);
    check(only_writes(got_wr, 8'h00), "no allocation while credit is 0 and the attempt count is 0");

    // A weak provider that was right makes no attempt, and its useful bit earns no credit
    begin
      bkw_ftq_entry_t weak_right;
      bkw_ftq_entry_t strong_right;
      weak_right = hand_entry(3, 3'd0, 8'h00, 1'b0, 1'b1);
      train_step(weak_right, '0, 1'b1, 1'b0, got_wr);
      check(only_writes(got_wr, 8'b0000_0100
            ) && got_wr[2].data[0].ctr == 3'd1 && got_wr[2].data[0].useful,
            "weak right provider is trained and allocates nothing");
      train_step(e, '0, 1'b1, 1'b0, got_wr);
      check(only_writes(got_wr, 8'h00), "useful bit of a weak provider earns no credit");
      strong_right = hand_entry(3, 3'd1, 8'h00, 1'b1, 1'b1);
      train_step(strong_right, '0, 1'b1, 1'b0, got_wr);
      train_step(e, '0, 1'b1, 1'b0, got_wr);
      check(!only_writes(got_wr, 8'h00),
            "useful bit of a provider that was not weak earns a credit");
    end

    // A provider that agrees with its alternate keeps a counter that is not weak
    clear_training();
    e = hand_entry(3, 3'b101, 8'h00, 1'b0, 1'b1);
    train_step(e, '0, 1'b1, 1'b0, got_wr);
    check(only_writes(got_wr, 8'b0000_1000),
          "agreeing provider keeps its counter, table 4 allocated");
    e = hand_entry(3, 3'b111, 8'h00, 1'b0, 1'b1);
    train_step(e, '0, 1'b1, 1'b0, got_wr);
    check(got_wr[2].valid && got_wr[2].lane_en == 4'b0001 && got_wr[2].data[0].ctr == 3'd0,
          "agreeing weak provider still moves");

    // Queued records on the provider lane
    clear_training();
    e = hand_entry(3, 3'd1, 8'h00, 1'b1, 1'b1);
    train_step(e, '0, 1'b0, 1'b0, got_wr);
    check(only_writes(got_wr, 8'b0000_0100
          ) && got_wr[2].lane_en == 4'b0001 && got_wr[2].data[0].ctr == 3'd2 &&
              got_wr[2].data[0].useful,
          "right provider strengthens and becomes useful");
    fwd = '0;
    fwd[3][2].valid = 1'b1;
    fwd[3][2].row = e.meta.tage.index[2];
    fwd[3][2].lane_en = 4'b0001;
    fwd[3][2].data[0] = '{ctr: 3'd1, useful: 1'b0, tag: e.meta.tage.tag[2] ^ 10'h1};
    train_step(e, fwd, 1'b0, 1'b0, got_wr);
    check(only_writes(got_wr, 8'h00), "low column with another tag removes the provider");

    fwd[3][2].lane_en = 4'b0010;
    fwd[3][2].data[0].tag = e.meta.tage.tag[2] ^ 10'h10;
    train_step(e, fwd, 1'b0, 1'b0, got_wr);
    check(only_writes(got_wr, 8'h00), "high column with another tag removes the provider");

    fwd[3][2].lane_en = 4'b0001;
    fwd[3][2].data[0] = '{ctr: 3'd3, useful: 1'b1, tag: e.meta.tage.tag[2]};
    train_step(e, fwd, 1'b0, 1'b0, got_wr);
    check(only_writes(got_wr, 8'h00), "saturated queued counter writes nothing");

    fwd[8][2] = fwd[3][2];
    fwd[8][2].data[0].tag = e.meta.tage.tag[2] ^ 10'h3;
    fwd[3][2].data[0] = '{ctr: 3'b111, useful: 1'b0, tag: e.meta.tage.tag[2]};
    train_step(e, fwd, 1'b0, 1'b0, got_wr);
    check(only_writes(got_wr, 8'b0000_0100
          ) && got_wr[2].data[0].ctr == 3'b000 && !got_wr[2].data[0].useful,
          "newest queued record wins");

    // Use-alternate counter follows the alternate when a weak provider disagrees
    e = hand_entry(3, 3'd0, 8'h00, 1'b1, 1'b0);
    train_step(e, '0, 1'b0, 1'b0, got_wr);
    check(train_use_alt == 4'sd0, "use-alternate held without accept");
    train_step(e, '0, 1'b1, 1'b0, got_wr);
    train_step('0, '0, 1'b0, 1'b0, got_wr);
    check(train_use_alt == 4'sd1, "use-alternate steps toward a right alternate");

    // A queued alternate counter decides the direction, unless the record replaced the entry
    clear_training();
    e = hand_entry(5, 3'd0, 8'h00, 1'b0, 1'b0);
    e.meta.tage.slot[0].alt = 4'd2;
    e.meta.tage.slot[0].alt_ctr = 3'b110;
    e.meta.tage.slot[0].hit[1] = 1'b1;
    fwd = '0;
    fwd[0][1].valid = 1'b1;
    fwd[0][1].row = e.meta.tage.index[1];
    fwd[0][1].lane_en = 4'b0001;
    fwd[0][1].data[0] = '{ctr: 3'd2, useful: 1'b0, tag: e.meta.tage.tag[1]};
    train_step(e, fwd, 1'b1, 1'b0, got_wr);
    check(only_writes(got_wr, 8'b0001_0000) && got_wr[4].data[0].ctr == 3'b111,
          "weak provider steps toward not taken");
    check(train_use_alt == 4'sd0, "queued alternate agreeing with the provider leaves the counter");
    fwd[0][1].data[0].tag = e.meta.tage.tag[1] ^ 10'h4;
    train_step(e, fwd, 1'b1, 1'b0, got_wr);
    check(train_use_alt == 4'sd1, "replaced alternate keeps the direction it was read with");

    // A trapped entry does not train its end offset
    e = hand_entry(3, 3'd1, 8'h00, 1'b1, 1'b0);
    e.block.end_off = 4'd2;
    e.outcome.trap = 1'b1;
    train_step(e, '0, 1'b1, 1'b0, got_wr);
    check(only_writes(got_wr, 8'h00), "branch at the trap offset is not trained");
  endtask


  // Both slots of one entry move the use-alternate counter, which S2 sees in the same cycle
  function automatic bkw_ftq_entry_t weak_pair(bit outcome);
    bkw_ftq_entry_t e = hand_entry(3, 3'd0, 8'h00, 1'b1, outcome);
    e.block.slot[1] = e.block.slot[0];
    e.block.slot[1].off = 4'd9;
    e.outcome.slot[1] = e.outcome.slot[0];
    e.meta.tage.slot[1] = e.meta.tage.slot[0];
    e.meta.tage.slot[1].provider = 4'd5;
    e.meta.tage.slot[1].hit = 8'b0001_0000;
    return e;
  endfunction

  task automatic directed_use_alt_pair();
    bkw_ftq_entry_t e;
    clear_training();

    // weak taken providers over a not-taken base, both wrong. After each edge the entry is
    // still offered, so the value after it is two steps past the committed one.
    e = weak_pair(1'b0);
    train_step(e, '0, 1'b1, 1'b0, got_wr);
    check(train_use_alt == 4'sd2 && train_use_alt_next == 4'sd4,
          "two slots move the counter twice within the rule stage");
    for (int n = 0; n < 2; n++) train_step(e, '0, 1'b1, 1'b0, got_wr);
    check(train_use_alt == 4'sd6 && train_use_alt_next == 4'sd7, "the second slot saturates at 7");
    train_step(e, '0, 1'b1, 1'b0, got_wr);
    check(train_use_alt == 4'sd7 && train_use_alt_next == 4'sd7, "saturated at 7");

    // slot 0 up at 7 saturates, then slot 1 steps down
    e = weak_pair(1'b0);
    e.outcome.slot[1].taken = 1'b1;
    train_step(e, '0, 1'b1, 1'b0, got_wr);
    check(train_use_alt == 4'sd6 && train_use_alt_next == 4'sd6,
          "up and down within one entry from 7 in slot order");

    // both right, down to -8
    e = weak_pair(1'b1);
    e.meta.tage.slot[0].tage_taken = 1'b1;
    e.meta.tage.slot[1].tage_taken = 1'b1;
    for (int n = 0; n < 8; n++) train_step(e, '0, 1'b1, 1'b0, got_wr);
    check(train_use_alt == -4'sd8 && train_use_alt_next == -4'sd8,
          "two steps per entry saturate at -8");

    // a queued record that makes slot 1's provider strong stops its step
    e = weak_pair(1'b0);
    begin
      bkw_tage_wr_t [NumFwd-1:0][NumTables-1:0] fwd = '0;
      fwd[0][4].valid = 1'b1;
      fwd[0][4].row = e.meta.tage.index[4];
      fwd[0][4].lane_en = 4'b0100;
      fwd[0][4].data[1] = '{ctr: 3'd2, useful: 1'b0, tag: e.meta.tage.tag[4]};
      train_step(e, fwd, 1'b0, 1'b0, got_wr);
      check(train_use_alt_next == -4'sd7, "forwarded strong counter stops the second step");
    end
  endtask

  // RANDOM TRAINING
  function automatic bkw_ftq_entry_t random_entry();
    bkw_ftq_entry_t e = '0;
    int first_off = $urandom_range(14);
    e.block.slot[0].off = 4'(first_off);
    e.block.slot[1].off = 4'($urandom_range(15, first_off + 1));
    e.block.end_off = 4'($urandom_range(15, first_off));
    e.outcome.trap = $urandom_range(9) == 0;
    e.meta.tage.read = $urandom_range(9) != 0;
    e.meta.bim = bkw_bim_row_t'({$urandom(), $urandom()});
    for (int t = 0; t < NumTables; t++) begin
      e.meta.tage.index[t] = 10'($urandom());
      e.meta.tage.tag[t]   = 10'($urandom() & tag_mask(t));
    end
    for (int s = 0; s < 2; s++) begin
      int hits[$];
      e.block.slot[s].valid   = $urandom_range(9) != 0;
      e.block.slot[s].br_type = ($urandom_range(4) != 0) ? BR_COND : BR_JUMP;
      e.outcome.slot[s].valid = $urandom_range(9) != 0;
      e.outcome.slot[s].taken = 1'($urandom());
      for (int t = NumTables - 1; t >= 0; t--) begin
        if ($urandom_range(3) == 0) begin
          e.meta.tage.slot[s].hit[t] = 1'b1;
          hits.push_back(t);
        end
        e.meta.tage.slot[s].useful[t] = $urandom_range(4) < 3;
      end
      if (hits.size() > 0) begin
        e.meta.tage.slot[s].provider = 4'(hits[0] + 1);
        e.meta.tage.slot[s].provider_ctr = 3'($urandom());
      end
      if (hits.size() > 1) begin
        e.meta.tage.slot[s].alt = 4'(hits[1] + 1);
        e.meta.tage.slot[s].alt_ctr = 3'($urandom());
      end
      e.meta.tage.slot[s].alt_used   = 1'($urandom());
      e.meta.tage.slot[s].tage_taken = 1'($urandom());
    end
    return e;
  endfunction

  function automatic void random_fwd(bkw_ftq_entry_t e,
                                     ref bkw_tage_wr_t [NumFwd-1:0][NumTables-1:0] fwd);
    fwd = '0;
    for (int k = 0; k < NumFwd; k++) begin
      for (int t = 0; t < NumTables; t++) begin
        if ($urandom_range(5) == 0) begin
          fwd[k][t].valid = $urandom_range(7) != 0;
          fwd[k][t].row = ($urandom_range(2) != 0) ? e.meta.tage.index[t] : 10'($urandom());
          fwd[k][t].lane_en = 4'($urandom());
          for (int s = 0; s < 2; s++) begin
            fwd[k][t].data[s].ctr = 3'($urandom());
            fwd[k][t].data[s].useful = 1'($urandom());
            fwd[k][t].data[s].tag = ($urandom_range(2) != 0) ? e.meta.tage.tag[t] :
                10'($urandom() & tag_mask(t));
          end
        end
      end
    end
  endfunction

  task automatic random_training();
    bkw_ftq_entry_t e;
    bkw_tage_wr_t [NumFwd-1:0][NumTables-1:0] fwd;
    clear_training();
    for (int n = 0; n < RandomEntries; n++) begin
      e = random_entry();
      random_fwd(e, fwd);
      train_step(e, fwd, $urandom_range(4) != 0, $urandom_range(999) == 0, got_wr);
    end
  endtask

  // MAIN
  initial begin
    s1 = '0;
    rd = 1'b0;
    base_dir = '0;
    use_alt = '0;
    wr = '0;
    sweep = '0;
    train_clear = 1'b0;
    train_entry = '0;
    train_fwd = '0;
    train_accept = 1'b0;
    model_clear();
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    full_sweep();
    directed_table();
    directed_equal_tags();
    directed_banks();
    reset_mid_traffic();
    random_table();
    directed_training();
    directed_use_alt_pair();
    random_training();

    $display("S2 checks with a provider %0d, with an alternate %0d, alternate used %0d",
             provider_hits, alternate_hits, alternates_used);
    $display("training writes %0d, aging writes %0d", training_writes, aging_writes);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_tage failed");
    end
    $finish;
  end

endmodule
