// S1 direction table reads, registered writes, stable bits and sweeps against an entry model.
module tb_s1_dir;
  import bkw_pkg::BKW_CFG, bkw_pkg::S1DirIdxW, bkw_pkg::S1DirTagW, bkw_pkg::vaddr_t,
      bkw_pkg::path_t, bkw_pkg::imli_t, bkw_pkg::bkw_s1_dir_rd_t, bkw_pkg::bkw_s1_dir_resp_t,
      bkw_pkg::bkw_s1_dir_wr_t, bkw_pkg::bkw_sweep_t, bkw_pkg::GRP_BTB, bkw_pkg::GRP_BIM,
      bkw_pkg::GRP_TAGE;
  import bkw_ref_rules_pkg::*;

  localparam int RandomCycles = 20000;
  localparam int WatchdogCycles = 40000;
  localparam int MaxReports = 20;
  localparam int Entries = BKW_CFG.s1_dir_entries;

  typedef logic [S1DirIdxW-1:0] idx_t;
  typedef logic [S1DirTagW-1:0] tag_t;

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  bkw_s1_dir_rd_t rd;
  bkw_s1_dir_resp_t resp;
  bkw_s1_dir_rd_t veto_rd;
  bkw_s1_dir_resp_t veto_resp;
  bkw_s1_dir_wr_t wr;
  logic flush;
  logic asid_sweep;
  bkw_sweep_t sweep;
  logic other_sweep;

  bkw_s1_dir dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .rd_i       (rd),
      .resp_o     (resp),
      .veto_rd_i  (veto_rd),
      .veto_resp_o(veto_resp),
      .wr_i       (wr),
      .sweep_i    (sweep)
  );

  always #5 clk = ~clk;

  `include "bkw_unit_cycle_check.svh"

  int stable_hits = 0;

  // Both kinds of BTB sweep clear the table, and other groups' sweeps leave it alone
  always_comb begin
    sweep = '0;
    sweep.active[GRP_BTB] = flush || asid_sweep;
    sweep.active[GRP_TAGE] = other_sweep;
    sweep.active[GRP_BIM] = other_sweep;
    sweep.off[GRP_TAGE] = other_sweep;
    sweep.asid_only = asid_sweep && !flush;
    sweep.asid_hash = 4'h5;
    sweep.row = 9'(cycle);
  end

  // ENTRY MODEL
  // An entry is stable when its last write repeated the tag and directions of a valid entry
  class dir_model;
    bit valid[Entries];
    tag_t tag[Entries];
    logic [1:0] dir[Entries];
    bit stable[Entries];

    function void clear();
      foreach (valid[i]) valid[i] = 0;
    endfunction

    function void write(bkw_s1_dir_wr_t w);
      stable[w.idx] = valid[w.idx] && tag[w.idx] == w.tag && dir[w.idx] == w.dir;
      valid[w.idx] = 1;
      tag[w.idx] = w.tag;
      dir[w.idx] = w.dir;
    endfunction

    function bkw_s1_dir_resp_t read(bkw_s1_dir_rd_t r);
      bkw_s1_dir_resp_t result = '0;
      if (r.valid && valid[r.idx] && tag[r.idx] == r.tag) begin
        result.hit = 1'b1;
        result.dir = dir[r.idx];
        result.stable = stable[r.idx];
      end
      return result;
    endfunction
  endclass

  dir_model model = new();

  // CYCLE DRIVER
  bkw_s1_dir_rd_t next_rd = '0;
  bkw_s1_dir_rd_t next_veto_rd = '0;
  bkw_s1_dir_wr_t next_wr = '0;
  bit next_flush = 0;
  bit next_asid_sweep = 0;
  bit next_other_sweep = 0;
  bkw_s1_dir_wr_t pending = '0;  // registered write, lands at the next edge

  task automatic step();
    bkw_s1_dir_resp_t exp;
    bkw_s1_dir_resp_t veto_exp;
    @(negedge clk);
    rd = next_rd;
    veto_rd = next_veto_rd;
    wr = next_wr;
    flush = next_flush;
    asid_sweep = next_asid_sweep;
    other_sweep = next_other_sweep;
    #1;
    exp = model.read(rd);
    veto_exp = model.read(veto_rd);
    check(resp == exp, "S1 read response");
    if (resp != exp && failed <= MaxReports) begin
      $display("  read %p got %p exp %p", rd, resp, exp);
    end
    check(veto_resp == veto_exp, "veto read response");
    if (veto_resp != veto_exp && failed <= MaxReports) begin
      $display("  veto read %p got %p exp %p", veto_rd, veto_resp, veto_exp);
    end
    if (veto_exp.stable) begin
      stable_hits++;
    end
    @(posedge clk);
    if (flush || asid_sweep) begin
      model.clear();
    end else if (pending.valid) begin
      model.write(pending);
    end
    pending = wr;
    next_rd = '0;
    next_veto_rd = '0;
    next_wr = '0;
    next_flush = 0;
    next_asid_sweep = 0;
    next_other_sweep = 0;
  endtask

  function automatic bkw_s1_dir_wr_t write_of(idx_t idx, tag_t tag, logic [1:0] dir);
    return '{valid: 1'b1, idx: idx, tag: tag, dir: dir};
  endfunction

  function automatic bkw_s1_dir_rd_t read_of(idx_t idx, tag_t tag);
    return '{valid: 1'b1, idx: idx, tag: tag};
  endfunction

  // Both ports read the entry, and the expected stable bit is checked on the veto port
  task automatic probe(idx_t idx, tag_t tag, bit hit, logic [1:0] dir, string what,
                       bit stable = 0);
    next_rd = read_of(idx, tag);
    next_veto_rd = read_of(idx, tag);
    step();
    check(resp.hit == hit && (!hit || resp.dir == dir), what);
    check(veto_resp.hit == hit && (!hit || veto_resp.dir == dir), {what, ", veto read"});
    check(veto_resp.stable == (hit && stable), {what, ", stable bit"});
  endtask

  // Write and wait until the write is visible
  task automatic write_settled(idx_t idx, tag_t tag, logic [1:0] dir);
    next_wr = write_of(idx, tag, dir);
    step();
    step();
  endtask

  // HASHES
  // The index and tag of the package against the bit formulas of the prediction note
  task automatic hashes();
    for (int n = 0; n < 2000; n++) begin
      vaddr_t pc = {$urandom(), $urandom()};
      path_t path = $urandom();
      imli_t imli = $urandom();
      idx_t idx = '0;
      tag_t tag = '0;
      for (int b = 0; b < 10; b++) begin
        idx[b] = pc[5+b] ^ pc[(b < 2) ? 1 + b : 1 + (b - 2) % 4] ^ path[b] ^
                 path[(b < 7) ? 13 + b : b + 3];
        if (b >= 2) begin
          idx[b] ^= imli[(b < 6) ? b + 2 : b - 6];
        end
      end
      for (int b = 0; b < 8; b++) begin
        tag[b] = pc[13+b] ^ ((b >= 4) ? pc[b-3] : 1'b0);
      end
      check(s1_dir_index(pc, path, imli) == idx, "index hash");
      check(s1_dir_tag(pc) == tag, "tag hash");
    end
  endtask

  // DIRECTED SEQUENCES
  task automatic directed();
    // a write in cycle w is seen from cycle w + 2
    next_wr = write_of(10'h321, 8'h5a, 2'b01);
    next_rd = read_of(10'h321, 8'h5a);
    next_veto_rd = read_of(10'h321, 8'h5a);
    step();
    check(!resp.hit && !veto_resp.hit, "write not seen in its own cycle");
    probe(10'h321, 8'h5a, 0, 2'b00, "write not seen in the next cycle");
    probe(10'h321, 8'h5a, 1, 2'b01, "write seen two cycles later");

    // tag compare, overwrite and the three direction pairs
    probe(10'h321, 8'h5b, 0, 2'b00, "other tag at the same index misses");
    probe(10'h121, 8'h5a, 0, 2'b00, "same tag at an index that differs in bit 9 misses");
    probe(10'h322, 8'h5a, 0, 2'b00, "same tag at another index misses");
    write_settled(10'h321, 8'h77, 2'b10);
    probe(10'h321, 8'h5a, 0, 2'b00, "overwritten tag misses");
    probe(10'h321, 8'h77, 1, 2'b10, "new tag hits with slot 1 taken");
    write_settled(10'h321, 8'h77, 2'b00);
    probe(10'h321, 8'h77, 1, 2'b00, "not-taken block hits with both directions clear");
    next_rd = read_of(10'h321, 8'h77);
    next_rd.valid = 1'b0;
    next_veto_rd = next_rd;
    step();
    check(!resp.hit && resp.dir == 2'b00 && !resp.stable, "no hit without a read");
    check(!veto_resp.hit && veto_resp.dir == 2'b00 && !veto_resp.stable,
          "no veto hit without a read");

    // The stable bit follows a repeat of tag and directions and nothing else. The first write
    // to an entry after reset or a sweep finds it invalid.
    write_settled(10'h2f0, 8'h31, 2'b00);
    probe(10'h2f0, 8'h31, 1, 2'b00, "first write is not stable", 0);
    write_settled(10'h2f0, 8'h31, 2'b00);
    probe(10'h2f0, 8'h31, 1, 2'b00, "repeated not-taken write is stable", 1);
    write_settled(10'h2f0, 8'h31, 2'b00);
    probe(10'h2f0, 8'h31, 1, 2'b00, "third repeat stays stable", 1);
    write_settled(10'h2f0, 8'h31, 2'b01);
    probe(10'h2f0, 8'h31, 1, 2'b01, "changed direction clears stable", 0);
    write_settled(10'h2f0, 8'h31, 2'b01);
    probe(10'h2f0, 8'h31, 1, 2'b01, "repeated taken write is stable", 1);
    write_settled(10'h2f0, 8'h32, 2'b01);
    probe(10'h2f0, 8'h32, 1, 2'b01, "changed tag clears stable", 0);
    probe(10'h2f0, 8'h31, 0, 2'b00, "old tag misses after the change");

    // the stable bit follows the write that lands, not the read of the cycle before
    next_wr = write_of(10'h2f1, 8'h40, 2'b10);
    step();
    next_wr = write_of(10'h2f1, 8'h40, 2'b10);
    step();
    probe(10'h2f1, 8'h40, 1, 2'b10, "first of two back-to-back writes", 0);
    probe(10'h2f1, 8'h40, 1, 2'b10, "second back-to-back write finds the first", 1);

    // the two ports read different entries in one cycle
    next_rd = read_of(10'h2f0, 8'h32);
    next_veto_rd = read_of(10'h2f1, 8'h40);
    step();
    check(resp.hit && resp.dir == 2'b01 && !resp.stable, "S1 read of one entry");
    check(veto_resp.hit && veto_resp.dir == 2'b10 && veto_resp.stable,
          "veto read of another entry in the same cycle");

    // writes in consecutive cycles to one index, the later wins
    next_wr = write_of(10'h040, 8'h01, 2'b01);
    step();
    next_wr = write_of(10'h040, 8'h02, 2'b10);
    step();
    step();
    probe(10'h040, 8'h02, 1, 2'b10, "later write to one index wins");

    // sweeps of other groups leave the table alone
    next_other_sweep = 1;
    step();
    probe(10'h040, 8'h02, 1, 2'b10, "a TAGE or bimodal sweep keeps the entries");
    probe(10'h2f1, 8'h40, 1, 2'b10, "a TAGE or bimodal sweep keeps the stable bits", 1);

    // A sweep cycle clears every entry and drops the write landing in it, and a write offered
    // in the last sweep cycle lands after it. A read in the first sweep cycle still hits.
    next_wr = write_of(10'h041, 8'h03, 2'b01);
    step();
    next_flush = 1;
    next_wr = write_of(10'h042, 8'h04, 2'b10);
    next_rd = read_of(10'h040, 8'h02);
    next_veto_rd = read_of(10'h2f1, 8'h40);
    step();
    check(resp.hit, "read in the first sweep cycle sees the entry");
    check(veto_resp.hit && veto_resp.stable, "veto read in the first sweep cycle sees the entry");
    probe(10'h040, 8'h02, 0, 2'b00, "sweep clears the entries");
    probe(10'h041, 8'h03, 0, 2'b00, "write landing in a sweep cycle is dropped");
    probe(10'h042, 8'h04, 1, 2'b10, "write offered in the last sweep cycle lands");
    write_settled(10'h2f1, 8'h40, 2'b10);
    probe(10'h2f1, 8'h40, 1, 2'b10, "first write after a sweep is not stable", 0);

    // a flush by ASID clears the whole table as well
    write_settled(10'h043, 8'h05, 2'b01);
    next_asid_sweep = 1;
    step();
    probe(10'h042, 8'h04, 0, 2'b00, "flush by ASID clears every entry");
    probe(10'h043, 8'h05, 0, 2'b00, "flush by ASID clears entries of any block");
    write_settled(10'h043, 8'h05, 2'b01);
    probe(10'h043, 8'h05, 1, 2'b01, "first write after a flush by ASID is not stable", 0);
  endtask

  // RESET IN MID-TRAFFIC
  // Reset lands while a write is registered and another is offered. Neither is written, and
  // every entry misses from the reset on. A repeat of an entry from before the reset finds
  // it invalid.
  task automatic reset_mid_traffic();
    for (int i = 0; i < 4; i++) begin
      next_wr = write_of(idx_t'(i), 8'h10, 2'b01);
      step();
    end
    step();
    next_wr = write_of(10'h005, 8'h10, 2'b01);
    step();
    @(negedge clk);
    wr = write_of(10'h006, 8'h10, 2'b10);
    rd = read_of(10'h000, 8'h10);
    veto_rd = read_of(10'h001, 8'h10);
    #2;
    rst_ni = 1'b0;
    #1;
    check(!resp.hit && !veto_resp.hit, "reset clears every valid bit at once");
    @(negedge clk);
    @(negedge clk);
    wr = '0;
    rst_ni = 1'b1;
    model.clear();
    pending = '0;
    for (int i = 0; i < 7; i++) begin
      probe(idx_t'(i), 8'h10, 0, 2'b00, "entry from before the reset misses");
    end
    write_settled(10'h000, 8'h10, 2'b01);
    probe(10'h000, 8'h10, 1, 2'b01, "first write after reset is not stable", 0);
  endtask

  // RANDOM TRAFFIC
  // A few indices and tags, so reads hit often and writes meet reads of the same entry. Most
  // writes keep one tag per index and repeat its last directions, so that entries become
  // stable.
  task automatic random_traffic();
    logic [1:0] last_dir[16][4];
    foreach (last_dir[i, j]) last_dir[i][j] = 2'b00;
    for (int n = 0; n < RandomCycles; n++) begin
      if ($urandom_range(0, 3) != 0) begin
        next_rd = read_of(idx_t'($urandom_range(0, 15) * 65), tag_t'($urandom_range(0, 3)));
      end
      if ($urandom_range(0, 3) == 0) begin
        next_veto_rd = next_rd;
      end else if ($urandom_range(0, 2) != 0) begin
        next_veto_rd = read_of(idx_t'($urandom_range(0, 15) * 65), tag_t'($urandom_range(0, 3)));
      end
      if ($urandom_range(0, 1) == 0) begin
        int unsigned row = $urandom_range(0, 15);
        int unsigned tag = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 3) : row % 4;
        if ($urandom_range(0, 3) == 0) begin
          last_dir[row][tag] = $urandom_range(0, 2);
        end
        next_wr = write_of(idx_t'(row * 65), tag_t'(tag), last_dir[row][tag]);
      end
      next_flush = $urandom_range(0, 499) == 0;
      next_asid_sweep = $urandom_range(0, 499) == 0;
      next_other_sweep = $urandom_range(0, 99) == 0;
      step();
    end
  endtask

  // MAIN
  initial begin
    rd = '0;
    veto_rd = '0;
    wr = '0;
    flush = 1'b0;
    asid_sweep = 1'b0;
    other_sweep = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    hashes();
    directed();
    reset_mid_traffic();
    random_traffic();

    check(stable_hits > 1000, $sformatf("%0d veto reads of stable entries", stable_hits));
    $display("%0d veto reads of stable entries", stable_hits);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_s1_dir failed");
    end
    $finish;
  end

endmodule
