// S1 direction table reads, registered writes and sweeps against an entry model.
module tb_s1_dir;
  import bkw_pkg::*;

  localparam int RandomCycles = 20000;
  localparam int WatchdogCycles = 40000;
  localparam int MaxReports = 20;
  localparam int Entries = BKW_CFG.s1_dir_entries;

  typedef logic [S1DirIdxW-1:0] idx_t;
  typedef logic [S1DirTagW-1:0] tag_t;

  // DUT
  logic clk = 1'b0;
  int cycle = 0;
  logic rst_ni = 1'b0;
  bkw_s1_dir_rd_t rd;
  bkw_s1_dir_resp_t resp;
  bkw_s1_dir_wr_t wr;
  logic flush;
  logic asid_sweep;
  bkw_sweep_t sweep;

  // Both kinds of BTB sweep clear the table, and other groups' sweeps leave it alone
  logic other_sweep;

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

  bkw_s1_dir dut (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .rd_i   (rd),
      .resp_o (resp),
      .wr_i   (wr),
      .sweep_i(sweep)
  );

  always #5 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  // RESULTS
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxReports) begin
        $error("cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // ENTRY MODEL
  class dir_model;
    bit valid[Entries];
    tag_t tag[Entries];
    logic [1:0] dir[Entries];

    function void clear();
      foreach (valid[i]) valid[i] = 0;
    endfunction

    function void write(bkw_s1_dir_wr_t w);
      valid[w.idx] = 1;
      tag[w.idx] = w.tag;
      dir[w.idx] = w.dir;
    endfunction

    function bkw_s1_dir_resp_t read(bkw_s1_dir_rd_t r);
      bkw_s1_dir_resp_t result = '0;
      if (r.valid && valid[r.idx] && tag[r.idx] == r.tag) begin
        result.hit = 1'b1;
        result.dir = dir[r.idx];
      end
      return result;
    endfunction
  endclass

  dir_model model = new();

  // CYCLE DRIVER
  bkw_s1_dir_rd_t next_rd = '0;
  bkw_s1_dir_wr_t next_wr = '0;
  bit next_flush = 0;
  bit next_asid_sweep = 0;
  bit next_other_sweep = 0;
  bkw_s1_dir_wr_t pending = '0;  // registered write, lands at the next edge

  task automatic step();
    bkw_s1_dir_resp_t exp;
    @(negedge clk);
    rd = next_rd;
    wr = next_wr;
    flush = next_flush;
    asid_sweep = next_asid_sweep;
    other_sweep = next_other_sweep;
    #1;
    exp = model.read(rd);
    check(resp == exp, "S1 direction table response");
    if (resp != exp && failed <= MaxReports) begin
      $display("  read %p got %p exp %p", rd, resp, exp);
    end
    @(posedge clk);
    if (flush || asid_sweep) begin
      model.clear();
    end else if (pending.valid) begin
      model.write(pending);
    end
    pending = wr;
    next_rd = '0;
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

  task automatic probe(idx_t idx, tag_t tag, bit hit, logic [1:0] dir, string what);
    next_rd = read_of(idx, tag);
    step();
    check(resp.hit == hit && (!hit || resp.dir == dir), what);
  endtask

  // HASHES
  // The index and tag of the package against the bit formulas of the prediction note
  task automatic hashes();
    for (int n = 0; n < 2000; n++) begin
      vaddr_t pc = {$urandom(), $urandom()};
      path_t path = $urandom();
      imli_t imli = $urandom();
      logic [7:0] idx = '0;
      logic [7:0] tag = '0;
      for (int b = 0; b < 8; b++) begin
        idx[b] = pc[5+b] ^ pc[1+(b%4)] ^ path[b] ^ path[(b < 5) ? 11 + b : b + 3] ^
                 imli[(b+4)%8];
        tag[b] = pc[13+b] ^ ((b >= 4) ? pc[b-3] : 1'b0);
      end
      check(s1_dir_index(pc, path, imli) == idx, "index hash");
      check(s1_dir_tag(pc) == tag, "tag hash");
    end
  endtask

  // DIRECTED SEQUENCES
  task automatic directed();
    // a write in cycle w is seen from cycle w + 2
    next_wr = write_of(8'h21, 8'h5a, 2'b01);
    next_rd = read_of(8'h21, 8'h5a);
    step();
    check(!resp.hit, "write not seen in its own cycle");
    probe(8'h21, 8'h5a, 0, 2'b00, "write not seen in the next cycle");
    probe(8'h21, 8'h5a, 1, 2'b01, "write seen two cycles later");

    // tag compare, overwrite and the three direction pairs
    probe(8'h21, 8'h5b, 0, 2'b00, "other tag at the same index misses");
    probe(8'h22, 8'h5a, 0, 2'b00, "same tag at another index misses");
    next_wr = write_of(8'h21, 8'h77, 2'b10);
    step();
    step();
    probe(8'h21, 8'h5a, 0, 2'b00, "overwritten tag misses");
    probe(8'h21, 8'h77, 1, 2'b10, "new tag hits with slot 1 taken");
    next_wr = write_of(8'h21, 8'h77, 2'b00);
    step();
    step();
    probe(8'h21, 8'h77, 1, 2'b00, "not-taken block hits with both directions clear");
    next_rd = read_of(8'h21, 8'h77);
    next_rd.valid = 1'b0;
    step();
    check(!resp.hit && resp.dir == 2'b00, "no hit without a read");

    // writes in consecutive cycles to one index, the later wins
    next_wr = write_of(8'h40, 8'h01, 2'b01);
    step();
    next_wr = write_of(8'h40, 8'h02, 2'b10);
    step();
    step();
    probe(8'h40, 8'h02, 1, 2'b10, "later write to one index wins");

    // sweeps of other groups leave the table alone
    next_other_sweep = 1;
    step();
    probe(8'h40, 8'h02, 1, 2'b10, "a TAGE or bimodal sweep keeps the entries");

    // A sweep cycle clears every entry and drops the write landing in it, and a write offered
    // in the last sweep cycle lands after it. A read in the first sweep cycle still hits.
    next_wr = write_of(8'h41, 8'h03, 2'b01);
    step();
    next_flush = 1;
    next_wr = write_of(8'h42, 8'h04, 2'b10);
    next_rd = read_of(8'h40, 8'h02);
    step();
    check(resp.hit, "read in the first sweep cycle sees the entry");
    probe(8'h40, 8'h02, 0, 2'b00, "sweep clears the entries");
    probe(8'h41, 8'h03, 0, 2'b00, "write landing in a sweep cycle is dropped");
    probe(8'h42, 8'h04, 1, 2'b10, "write offered in the last sweep cycle lands");

    // a flush by ASID clears the whole table as well
    next_wr = write_of(8'h43, 8'h05, 2'b01);
    step();
    step();
    next_asid_sweep = 1;
    step();
    probe(8'h42, 8'h04, 0, 2'b00, "flush by ASID clears every entry");
    probe(8'h43, 8'h05, 0, 2'b00, "flush by ASID clears entries of any block");
  endtask

  // RESET IN MID-TRAFFIC
  // Reset lands while a write is registered and another is offered. Neither is written, and
  // every entry misses from the reset on.
  task automatic reset_mid_traffic();
    for (int i = 0; i < 4; i++) begin
      next_wr = write_of(idx_t'(i), 8'h10, 2'b01);
      step();
    end
    step();
    next_wr = write_of(8'h05, 8'h10, 2'b01);
    step();
    @(negedge clk);
    wr = write_of(8'h06, 8'h10, 2'b10);
    rd = read_of(8'h00, 8'h10);
    #2;
    rst_ni = 1'b0;
    #1;
    check(!resp.hit, "reset clears every valid bit at once");
    @(negedge clk);
    @(negedge clk);
    wr = '0;
    rst_ni = 1'b1;
    model.clear();
    pending = '0;
    for (int i = 0; i < 7; i++) begin
      probe(idx_t'(i), 8'h10, 0, 2'b00, "entry from before the reset misses");
    end
  endtask

  // RANDOM TRAFFIC
  // A few indices and tags, so reads hit often and writes meet reads of the same entry
  task automatic random_traffic();
    for (int n = 0; n < RandomCycles; n++) begin
      if ($urandom_range(0, 3) != 0) begin
        next_rd = read_of(idx_t'($urandom_range(0, 15) * 17), tag_t'($urandom_range(0, 3)));
      end
      if ($urandom_range(0, 1) == 0) begin
        logic [1:0] dir = $urandom_range(0, 2);
        next_wr = write_of(idx_t'($urandom_range(0, 15) * 17), tag_t'($urandom_range(0, 3)), dir);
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

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_s1_dir failed");
    end
    $finish;
  end

endmodule
