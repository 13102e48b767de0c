// The linter does not follow the use of class members and wants one class per file, so both
// warnings are off for this package of testbench classes.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package bkw_tb_pkg;
  import bkw_pkg::BKW_CFG, bkw_pkg::VaW, bkw_pkg::OffW, bkw_pkg::WinLsb, bkw_pkg::UbtbCtrW,
      bkw_pkg::S1DirTagW, bkw_pkg::BtbSetW, bkw_pkg::BtbTagW, bkw_pkg::BtbShortW, bkw_pkg::BtbLongW,
      bkw_pkg::BimLanes, bkw_pkg::BimIdxW, bkw_pkg::ScRowW, bkw_pkg::NumScTables, bkw_pkg::ScSumW,
      bkw_pkg::ImliOhIdxW, bkw_pkg::IndIdxW, bkw_pkg::AsidHashW, bkw_pkg::PrivW, bkw_pkg::SweepRowW,
      bkw_pkg::WindowW, bkw_pkg::NumGroups, bkw_pkg::br_type_e, bkw_pkg::taken_slot_e,
      bkw_pkg::maint_op_e, bkw_pkg::bkw_fetch_t, bkw_pkg::bkw_resolve_t, bkw_pkg::bkw_commit_t,
      bkw_pkg::bkw_maint_req_t, bkw_pkg::bkw_ctx_t, bkw_pkg::bkw_slot_t, bkw_pkg::bkw_btb_meta_t,
      bkw_pkg::bkw_block_t, bkw_pkg::bkw_tage_slot_meta_t, bkw_pkg::bkw_sc_slot_meta_t,
      bkw_pkg::bkw_ind_meta_t, bkw_pkg::bkw_ras_ckpt_t, bkw_pkg::bkw_spec_t, bkw_pkg::bkw_spec_op_t,
      bkw_pkg::bkw_ftq_entry_t, bkw_pkg::bkw_btb_entry_t, bkw_pkg::bkw_btb_wr_t,
      bkw_pkg::bkw_l2_entry_t, bkw_pkg::bkw_vic_rd_t, bkw_pkg::bkw_l2_victim_t,
      bkw_pkg::bkw_l2_wr_t, bkw_pkg::bkw_l2_rd_t, bkw_pkg::bkw_bim_wr_t, bkw_pkg::bkw_tage_wr_t,
      bkw_pkg::bkw_sc_lane_wr_t, bkw_pkg::bkw_imli_wr_t, bkw_pkg::bkw_rd_req_t,
      bkw_pkg::bkw_ftq_wr_t, bkw_pkg::bkw_btb_resp_t, bkw_pkg::bkw_redirect_t, bkw_pkg::bkw_sweep_t,
      bkw_pkg::vaddr_t, bkw_pkg::off_t, bkw_pkg::ftq_idx_t, bkw_pkg::priv_t, bkw_pkg::asid_t,
      bkw_pkg::asid_hash_t, bkw_pkg::window_t, bkw_pkg::bkw_bim_row_t,
      bkw_pkg::BR_NONE, bkw_pkg::BR_COND, bkw_pkg::BR_JUMP, bkw_pkg::BR_CALL, bkw_pkg::BR_RET,
      bkw_pkg::BR_IND, bkw_pkg::BR_INDCALL, bkw_pkg::SLOT_NONE, bkw_pkg::SLOT_0, bkw_pkg::SLOT_1,
      bkw_pkg::MAINT_FLUSH_ALL, bkw_pkg::MAINT_FLUSH_ASID, bkw_pkg::MAINT_FENCE_I, bkw_pkg::GRP_BTB,
      bkw_pkg::GRP_BIM, bkw_pkg::GRP_TAGE, bkw_pkg::GRP_SC, bkw_pkg::GRP_IND, bkw_pkg::GRP_RAS,
      bkw_pkg::GRP_L2, bkw_pkg::bkw_sc_wr_t;
  import bkw_ref_rules_pkg::*;

  localparam int unsigned FtqEntries = BKW_CFG.ftq_entries;

  // MACRO WATCH
  longint unsigned macro_enables_reduced[NumGroups];  // macro enables while pwr_ack_o is high

  function automatic bit path_has(string path, string part);
    for (int k = 0; k + part.len() <= path.len(); k++)
    if (path.substr(k, k + part.len() - 1) == part) return 1'b1;
    return 1'b0;
  endfunction

  // Table group of a macro instance, read from its path, or -1
  function automatic int macro_group(string path);
    path = path.tolower();
    if (path_has(path, "tage")) return GRP_TAGE;
    if (path_has(path, "btb")) return GRP_BTB;
    if (path_has(path, "bim")) return GRP_BIM;
    if (path_has(path, "ind")) return GRP_IND;
    if (path_has(path, "ras")) return GRP_RAS;
    if (path_has(path, "sc")) return GRP_SC;
    return -1;
  endfunction

  // CHECK COUNTERS
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  int unsigned messages_left = 40;

  function automatic void check(bit condition, string message);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (messages_left > 0) begin
        messages_left--;
        $display("%0t CHECK FAILED: %s", $time, message);
      end
    end
  endfunction

  // Ends the run at once, with the summary line still printed last before the fatal message.
  function automatic void abort(string message);
    checks_failed++;
    $display("%0t CHECK FAILED: %s", $time, message);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $fatal(1, "%s", message);
  endfunction

  // Deterministic generator for program behaviour, separate from the timing randomness so that
  // the architectural path does not depend on the design's timing.
  class bkw_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 64'd1;
    endfunction

    function bit [31:0] next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return 32'((state * 64'h2545_f491_4f6c_dd1d) >> 32);
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % (high - low + 1));
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // PROGRAM IMAGE
  typedef struct packed {
    br_type_e br_type;    // BR_NONE for a plain instruction
    logic     rvc;
    logic     xret;       // return from the trap handler
    vaddr_t   target;     // direct target
    int       behaviour;
  } insn_t;

  typedef enum int {
    OUTCOME_LOOP,
    OUTCOME_BIAS,
    OUTCOME_PATTERN,
    OUTCOME_CORRELATED,
    OUTCOME_RECURSION,
    TARGET_CYCLE,
    TARGET_RANDOM,
    TARGET_CORRELATED
  } behaviour_kind_e;

  class bkw_behaviour;
    behaviour_kind_e        kind;
    int                     trip               = 1;  // loop trip count, recursion depth
    int                     trip_low           = 1;
    int                     trip_high          = 1;
    int                     iter               = 0;
    int                     percent            = 50;
    bit              [31:0] pattern            = '0;
    int                     pattern_length     = 1;
    int                     position           = 0;
    int                     outer              = -1;  // behaviour ids of the enclosing loops
    int                     inner              = -1;
    int                     relation           = 0;
    vaddr_t                 targets       [$];
  endclass

  class bkw_image;
    insn_t insn[vaddr_t];
    bkw_behaviour behaviour[$];
    vaddr_t starts[$];
    vaddr_t boot_addr;
    vaddr_t handler;
    vaddr_t base;
    bit outside_rvc = 1;  // length of an instruction the image does not hold
    vaddr_t loop_tops[$];  // one-block loops that a directed test follows
    vaddr_t pair_top;  // one-block loop of two iterations
    bit inner_branches[vaddr_t];  // conditional branches of a nested inner loop, one IMLI step apart

    function bit has(vaddr_t pc);
      return insn.exists(pc);
    endfunction

    function vaddr_t random_start();
      return starts[$urandom_range(starts.size()-1, 0)];
    endfunction
  endclass

  // PROGRAM GENERATOR
  typedef enum int {
    STATEMENT_RUN,
    STATEMENT_IF,
    STATEMENT_IFELSE,
    STATEMENT_LOOP,
    STATEMENT_NEST2D,
    STATEMENT_CALL,
    STATEMENT_INDCALL,
    STATEMENT_SWITCH,
    STATEMENT_PAIR,
    STATEMENT_RECURSE
  } statement_kind_e;
  localparam int NumStatementKinds = 10;

  typedef enum int {
    SHAPE_MIX,
    SHAPE_LOOPS,
    SHAPE_PAIRS,
    SHAPE_TIGHT,
    SHAPE_S5,
    SHAPE_ALIAS,
    SHAPE_STALE,
    SHAPE_NEST
  } shape_e;

  class bkw_program_generator;
    bkw_image image;
    bkw_rng   rng;
    vaddr_t   cursor;
    vaddr_t   functions      [                $];
    vaddr_t   recursive_fn;
    bit       have_recursive                      = 0;
    bit       in_leaf                             = 0;
    int       open_loops     [                $];

    int       rvc_pct                             = 50;
    int       straddle_pct                        = 12;
    int       code_budget                         = 24 * 1024;
    int       leaf_functions                      = 4;
    int       mid_functions                       = 3;
    int       recursion_max                       = 40;
    int       max_nest                            = 3;
    int       main_statements                     = 8;
    int       stale_loops                         = 40;
    int       stale_trip                          = 48;
    int       nest_pad                            = 0;  // plain windows in the inner body
    int       nest_inner_low                      = 3;
    int       nest_inner_high                     = 3;
    int       nest_outer_low                      = 6;
    int       nest_outer_high                     = 6;
    int       nest_relations [                $]  = '{2, 3};
    int       nest_bias                           = 0;  // taken percent of one more body branch
    bit       ret_alone                           = 0;  // every return in a window of its own
    statement_kind_e main_first[$];  // statements that open the main loop
    int       weight         [NumStatementKinds];

    function new(bkw_rng program_rng);
      rng = program_rng;
      image = new();
      weight = '{6, 5, 3, 5, 2, 3, 2, 2, 3, 1};
    endfunction

    // EMISSION
    function vaddr_t emit(br_type_e br_type, bit rvc, vaddr_t target = '0, int behaviour = -1,
                          bit xret = 1'b0);
      insn_t  insn;
      vaddr_t pc = cursor;
      insn.br_type = br_type;
      insn.rvc = rvc;
      insn.xret = xret;
      insn.target = target;
      insn.behaviour = behaviour;
      image.insn[pc] = insn;
      image.starts.push_back(pc);
      cursor = after_insn(cursor, rvc);
      return pc;
    endfunction

    function void patch(vaddr_t pc, vaddr_t target);
      insn_t insn = image.insn[pc];
      insn.target = target;
      image.insn[pc] = insn;
    endfunction

    // A 4-byte instruction at halfword 15 straddles into the next window.
    function bit pick_rvc();
      if (cursor[4:1] == 4'd15) return rng.chance(30);
      return rng.chance(rvc_pct);
    endfunction

    function void plains(int count);
      repeat (count) void'(emit(BR_NONE, pick_rvc()));
    endfunction

    function void maybe_straddle();
      if (!rng.chance(straddle_pct)) return;
      while (cursor[4:1] != 4'd15) void'(emit(BR_NONE, 1'b1));
    endfunction

    function void return_insn();
      if (ret_alone && cursor[4:1] != 4'd0) fill_to(15);
      void'(emit(BR_RET, pick_rvc()));
      if (ret_alone && cursor[4:1] != 4'd0) fill_to(15);
    endfunction

    function int add_behaviour(bkw_behaviour behaviour);
      image.behaviour.push_back(behaviour);
      return image.behaviour.size() - 1;
    endfunction

    // BEHAVIOURS
    function int loop_behaviour();
      bkw_behaviour behaviour = new();
      behaviour.kind = OUTCOME_LOOP;
      behaviour.trip_low = rng.range(1, 8);
      behaviour.trip_high = rng.chance(50) ? behaviour.trip_low :
          behaviour.trip_low + rng.range(1, 6);
      behaviour.trip = behaviour.trip_high;
      return add_behaviour(behaviour);
    endfunction

    function int cond_behaviour();
      bkw_behaviour behaviour = new();
      int choice = rng.range(0, 9);
      if (choice >= 7 && open_loops.size() > 0) begin
        behaviour.kind = OUTCOME_CORRELATED;
        behaviour.outer = open_loops[0];
        behaviour.inner = open_loops[open_loops.size()-1];
        behaviour.relation = rng.range(0, 3);
      end else if (choice >= 4) begin
        behaviour.kind = OUTCOME_PATTERN;
        behaviour.pattern = rng.next();
        behaviour.pattern_length = rng.range(2, 8);
      end else begin
        int bias[5] = '{3, 15, 50, 85, 97};
        behaviour.kind = OUTCOME_BIAS;
        behaviour.percent = bias[rng.range(0, 4)];
      end
      return add_behaviour(behaviour);
    endfunction

    function int indirect_behaviour(vaddr_t targets[$]);
      bkw_behaviour behaviour = new();
      int choice = rng.range(0, 2);
      behaviour.targets = targets;
      if (choice == 2 && open_loops.size() > 0) begin
        behaviour.kind  = TARGET_CORRELATED;
        behaviour.outer = open_loops[open_loops.size()-1];
      end else if (choice == 1) begin
        behaviour.kind = TARGET_RANDOM;
      end else begin
        behaviour.kind = TARGET_CYCLE;
      end
      return add_behaviour(behaviour);
    endfunction

    // STATEMENTS
    function statement_kind_e pick_kind(int nest);
      int total = 0;
      int draw;
      bit allowed[NumStatementKinds];
      bit restricted = (nest >= max_nest) || (int'(cursor - image.base) > code_budget);
      for (int k = 0; k < NumStatementKinds; k++) begin
        allowed[k] = weight[k] > 0;
      end
      if (restricted) begin
        allowed[STATEMENT_LOOP]   = 0;
        allowed[STATEMENT_NEST2D] = 0;
        allowed[STATEMENT_IFELSE] = 0;
        allowed[STATEMENT_SWITCH] = 0;
      end
      if (in_leaf || functions.size() == 0) begin
        allowed[STATEMENT_CALL] = 0;
        allowed[STATEMENT_INDCALL] = 0;
      end
      if (functions.size() < 2) allowed[STATEMENT_INDCALL] = 0;
      if (in_leaf || !have_recursive) allowed[STATEMENT_RECURSE] = 0;
      for (int k = 0; k < NumStatementKinds; k++) if (allowed[k]) total += weight[k];
      if (total == 0) return STATEMENT_RUN;
      draw = rng.range(0, total - 1);
      for (int k = 0; k < NumStatementKinds; k++) begin
        if (allowed[k]) begin
          if (draw < weight[k]) return statement_kind_e'(k);
          draw -= weight[k];
        end
      end
      return STATEMENT_RUN;
    endfunction

    function void statements(int nest, int count);
      repeat (count) statement(nest);
    endfunction

    function void statement(int nest);
      statement_of(pick_kind(nest), nest);
    endfunction

    function void statement_of(statement_kind_e kind, int nest);
      case (kind)
        STATEMENT_RUN: plains(rng.range(1, 6));
        STATEMENT_IF: begin
          vaddr_t branch;
          maybe_straddle();
          branch = emit(BR_COND, pick_rvc(), '0, cond_behaviour());
          statements(nest + 1, rng.range(1, 2));
          patch(branch, cursor);
        end
        STATEMENT_IFELSE: begin
          vaddr_t branch;
          vaddr_t jump;
          branch = emit(BR_COND, pick_rvc(), '0, cond_behaviour());
          statements(nest + 1, rng.range(1, 2));
          maybe_straddle();
          jump = emit(BR_JUMP, pick_rvc());
          patch(branch, cursor);
          statements(nest + 1, rng.range(1, 2));
          patch(jump, cursor);
        end
        STATEMENT_LOOP: begin
          int loop = loop_behaviour();
          vaddr_t top = cursor;
          open_loops.push_back(loop);
          statements(nest + 1, rng.range(1, 3));
          void'(open_loops.pop_back());
          maybe_straddle();
          void'(emit(BR_COND, pick_rvc(), top, loop));
        end
        STATEMENT_NEST2D: begin
          int outer = loop_behaviour();
          int inner = loop_behaviour();
          vaddr_t outer_top;
          vaddr_t inner_top;
          vaddr_t branch;
          bkw_behaviour correlated = new();
          correlated.kind = OUTCOME_CORRELATED;
          correlated.outer = outer;
          correlated.inner = inner;
          correlated.relation = rng.range(0, 3);
          outer_top = cursor;
          plains(rng.range(1, 2));
          inner_top = cursor;
          plains(rng.range(0, 2));
          branch = emit(BR_COND, pick_rvc(), '0, add_behaviour(correlated));
          plains(rng.range(1, 3));
          patch(branch, cursor);
          plains(rng.range(0, 2));
          maybe_straddle();
          void'(emit(BR_COND, pick_rvc(), inner_top, inner));
          plains(rng.range(0, 2));
          void'(emit(BR_COND, pick_rvc(), outer_top, outer));
        end
        STATEMENT_CALL: begin
          maybe_straddle();
          void'(emit(BR_CALL, pick_rvc(), functions[rng.range(0, functions.size()-1)]));
        end
        STATEMENT_INDCALL: begin
          vaddr_t targets[$];
          int count = rng.range(2, 4);
          for (int k = 0; k < count; k++)
          targets.push_back(functions[rng.range(0, functions.size()-1)]);
          void'(emit(BR_INDCALL, pick_rvc(), '0, indirect_behaviour(targets)));
        end
        STATEMENT_SWITCH: begin
          vaddr_t targets[$];
          vaddr_t jumps[$];
          vaddr_t dispatch;
          int cases = rng.range(2, 5);
          dispatch = emit(BR_IND, pick_rvc());
          for (int k = 0; k < cases; k++) begin
            targets.push_back(cursor);
            plains(rng.range(1, 4));
            if (k != cases - 1) jumps.push_back(emit(BR_JUMP, pick_rvc()));
          end
          foreach (jumps[k]) patch(jumps[k], cursor);
          begin
            insn_t insn = image.insn[dispatch];
            insn.behaviour = indirect_behaviour(targets);
            image.insn[dispatch] = insn;
          end
        end
        STATEMENT_PAIR: begin
          vaddr_t first;
          vaddr_t second;
          first = emit(BR_COND, pick_rvc(), '0, cond_behaviour());
          plains(rng.range(1, 2));
          patch(first, cursor);
          second = emit(BR_COND, pick_rvc(), '0, cond_behaviour());
          plains(1);
          patch(second, cursor);
        end
        STATEMENT_RECURSE: begin
          void'(emit(BR_CALL, pick_rvc(), recursive_fn));
        end
        default: plains(1);
      endcase
    endfunction

    // FUNCTIONS
    function void skip_gap();
      cursor = cursor + vaddr_t'(2 * rng.range(0, 24));
    endfunction

    function vaddr_t function_body(bit leaf, int count);
      vaddr_t start;
      skip_gap();
      start   = cursor;
      in_leaf = leaf;
      plains(rng.range(1, 3));
      statements(1, count);
      return_insn();
      in_leaf = 0;
      return start;
    endfunction

    function void recursive_function();
      bkw_behaviour depth = new();
      vaddr_t exit_branch;
      skip_gap();
      recursive_fn = cursor;
      depth.kind = OUTCOME_RECURSION;
      depth.trip_high = recursion_max;
      depth.trip = rng.range(1, recursion_max);
      plains(rng.range(1, 3));
      exit_branch = emit(BR_COND, pick_rvc(), '0, add_behaviour(depth));
      plains(rng.range(0, 2));
      void'(emit(BR_CALL, pick_rvc(), recursive_fn));
      plains(rng.range(0, 2));
      patch(exit_branch, cursor);
      plains(rng.range(1, 2));
      return_insn();
      have_recursive = 1;
    endfunction

    // The handler holds a jump and a short loop so that its own context trains the BTB.
    function void handler();
      bkw_behaviour loop = new();
      vaddr_t jump;
      vaddr_t top;
      skip_gap();
      image.handler = cursor;
      loop.kind = OUTCOME_LOOP;
      loop.trip_low = 2;
      loop.trip_high = 3;
      loop.trip = 2;
      plains(rng.range(1, 2));
      jump = emit(BR_JUMP, pick_rvc());
      plains(1);
      patch(jump, cursor);
      top = cursor;
      plains(rng.range(1, 2));
      void'(emit(BR_COND, pick_rvc(), top, add_behaviour(loop)));
      void'(emit(BR_NONE, 1'b0, '0, -1, 1'b1));
    endfunction

    // No two windows of a program share a BTB set and tag, so a prediction of a branch that the
    // image does not hold is a design error. A generated program stays below 32 KiB inside one
    // aligned 32 KiB block. A trace program keeps each of its code parts that way and places
    // every part in a 32 MiB region of its own, except large_footprint, which is a known failure.
    function void build(shape_e shape, vaddr_t base);
      image.base = base;
      cursor = base + vaddr_t'(2 * rng.range(0, 15));
      case (shape)
        SHAPE_TIGHT: begin
          build_tight();
          return;
        end
        SHAPE_S5: begin
          build_s5();
          return;
        end
        SHAPE_ALIAS: begin
          build_alias();
          return;
        end
        SHAPE_STALE: begin
          build_stale();
          return;
        end
        SHAPE_NEST: begin
          build_nest();
          return;
        end
        SHAPE_LOOPS: weight = '{4, 2, 1, 8, 5, 1, 0, 0, 1, 1};
        SHAPE_PAIRS: weight = '{2, 3, 1, 3, 1, 1, 0, 0, 9, 0};
        default: ;
      endcase
      handler();
      for (int k = 0; k < leaf_functions; k++)
      functions.push_back(function_body(1, rng.range(1, 4)));
      if (weight[STATEMENT_RECURSE] > 0) recursive_function();
      for (int k = 0; k < mid_functions; k++)
      functions.push_back(function_body(0, rng.range(2, 4)));
      skip_gap();
      image.boot_addr = cursor;
      plains(2);
      if (have_recursive) void'(emit(BR_CALL, pick_rvc(), recursive_fn));
      foreach (main_first[k]) statement_of(main_first[k], 0);
      statements(0, main_statements);
      void'(emit(BR_JUMP, pick_rvc(), image.boot_addr));
    endfunction

    // One window holding a loop of two conditional branches, so that every block reads the
    // bank that training keeps writing.
    function void build_tight();
      bkw_behaviour inner = new();
      bkw_behaviour loop = new();
      vaddr_t top;
      vaddr_t first;
      cursor = {image.base[VaW-1:5], 5'b0};
      handler();
      cursor = {cursor[VaW-1:5] + 1'b1, 5'b0};
      top = cursor;
      image.boot_addr = top;
      inner.kind = OUTCOME_BIAS;
      inner.percent = 50;
      loop.kind = OUTCOME_LOOP;
      loop.trip_low = 2;
      loop.trip_high = 5;
      loop.trip = 3;
      void'(emit(BR_NONE, 1'b1));
      first = emit(BR_COND, 1'b1, '0, add_behaviour(inner));
      void'(emit(BR_NONE, 1'b1));
      patch(first, cursor);
      void'(emit(BR_COND, 1'b1, top, add_behaviour(loop)));
      void'(emit(BR_JUMP, 1'b1, top));
    endfunction

    // Compressed plain instructions up to and including halfword last of the window
    function void fill_to(int last);
      while (int'(cursor[4:1]) <= last) begin
        void'(emit(BR_NONE, 1'b1));
        if (cursor[4:1] == 4'd0) break;
      end
    endfunction

    function int pattern_behaviour(bit [31:0] pattern, int length);
      bkw_behaviour behaviour = new();
      behaviour.kind = OUTCOME_PATTERN;
      behaviour.pattern = pattern;
      behaviour.pattern_length = length;
      return add_behaviour(behaviour);
    endfunction

    // A lead branch taken eight times and then not taken eight times, and a follower in the
    // next window with the same outcomes. Both paths of the lead reach the follower's window,
    // so only the lead's taken history tells the two phases apart. The follower's bimodal entry
    // is trained in the not-taken phase while TAGE learns the taken phase. Targets avoid the
    // start of a window, where a micro-BTB hit and a miss continue alike.
    function void build_s5();
      vaddr_t top;
      vaddr_t lead;
      vaddr_t follower;
      cursor = {image.base[VaW-1:5], 5'b0};
      top = cursor;
      image.boot_addr = top;

      fill_to(1);
      lead = emit(BR_COND, 1'b1, '0, pattern_behaviour(32'h0000_00ff, 16));
      fill_to(15);
      patch(lead, cursor + 2);

      fill_to(1);
      follower = emit(BR_COND, 1'b1, '0, pattern_behaviour(32'h0000_00ff, 16));
      fill_to(15);

      // Not-taken path, then the taken path one window on
      void'(emit(BR_JUMP, 1'b1, top));
      fill_to(15);
      patch(follower, cursor);
      void'(emit(BR_JUMP, 1'b1, top));
    endfunction

    // Two copies of one loop, 2^29 bytes apart, so that their branches share every TAGE row
    // and differ in every TAGE tag. The conditional branch at halfword 7 and the jump after it
    // have the same target and insert the same history bits, and the copies hand over through
    // indirect jumps, so both branches always see one history and fight over the same entries.
    function void build_alias();
      vaddr_t copy_offset = vaddr_t'(1) << 29;
      vaddr_t top[2];
      vaddr_t dispatch[2];
      top[0] = {image.base[VaW-1:5], 5'b0};
      top[1] = top[0] + copy_offset;
      image.boot_addr = top[0];
      for (int copy = 0; copy < 2; copy++) begin
        bkw_behaviour coin = new();
        vaddr_t branch;
        vaddr_t landing;
        coin.kind = OUTCOME_BIAS;
        coin.percent = 50;
        cursor = top[copy];
        fill_to(6);
        branch  = emit(BR_COND, 1'b1, '0, add_behaviour(coin));
        landing = {cursor[VaW-1:5] + 1'b1, 5'b0};
        void'(emit(BR_JUMP, 1'b1, landing + 2));
        patch(branch, landing + 2);
        cursor = landing;
        fill_to(1);
        dispatch[copy] = emit(BR_IND, 1'b1);
      end
      for (int copy = 0; copy < 2; copy++) begin
        vaddr_t targets[$];
        insn_t insn = image.insn[dispatch[copy]];
        targets.push_back(top[1-copy]);
        insn.behaviour = indirect_behaviour(targets);
        image.insn[dispatch[copy]] = insn;
      end
    endfunction

    // New one-block loops in a row, each entered by falling through from the one before, then
    // a loop of two iterations inside an outer loop, and a jump back to the first.
    function void build_stale();
      vaddr_t first;
      vaddr_t inner_top;
      bkw_behaviour twice = new();
      bkw_behaviour outer = new();
      cursor = {image.base[VaW-1:5], 5'b0};
      first = cursor;
      image.boot_addr = first;
      for (int k = 0; k < stale_loops; k++) begin
        bkw_behaviour loop = new();
        vaddr_t top = cursor;
        loop.kind = OUTCOME_LOOP;
        loop.trip_low = stale_trip;
        loop.trip_high = stale_trip;
        loop.trip = stale_trip;
        fill_to(rng.range(0, 12));
        void'(emit(BR_COND, 1'b1, top, add_behaviour(loop)));
        fill_to(15);
        image.loop_tops.push_back(top);
      end

      twice.kind = OUTCOME_LOOP;
      twice.trip_low = 2;
      twice.trip_high = 2;
      twice.trip = 2;
      outer.kind = OUTCOME_LOOP;
      outer.trip_low = 24;
      outer.trip_high = 24;
      outer.trip = 24;
      inner_top = cursor;
      image.pair_top = inner_top;
      fill_to(1);
      void'(emit(BR_COND, 1'b1, inner_top, add_behaviour(twice)));
      fill_to(15);
      fill_to(1);
      void'(emit(BR_COND, 1'b1, inner_top, add_behaviour(outer)));
      fill_to(15);
      void'(emit(BR_JUMP, 1'b1, first));
    endfunction

    function int nest_loop(int low, int high);
      bkw_behaviour loop = new();
      loop.kind = OUTCOME_LOOP;
      loop.trip_low = low;
      loop.trip_high = high;
      loop.trip = high;
      return add_behaviour(loop);
    endfunction

    // Nested loops of compressed instructions. The inner body holds branches on the two
    // iteration numbers, two to a window, then nest_pad windows of plain instructions. The
    // outer back edge is a conditional branch, so every outer iteration after the first of a
    // pass starts the inner loop at IMLI count 1. The body's branches use distinct vector bits.
    function void build_nest();
      int outer = nest_loop(nest_outer_low, nest_outer_high);
      int inner = nest_loop(nest_inner_low, nest_inner_high);
      int body[$];
      vaddr_t outer_top;
      vaddr_t inner_top;
      vaddr_t branch;
      cursor = {image.base[VaW-1:5], 5'b0};
      outer_top = cursor;
      image.boot_addr = outer_top;

      foreach (nest_relations[k]) begin
        bkw_behaviour correlated = new();
        correlated.kind = OUTCOME_CORRELATED;
        correlated.outer = outer;
        correlated.inner = inner;
        correlated.relation = nest_relations[k];
        correlated.pattern = rng.next();
        correlated.pattern_length = rng.range(3, 8);
        body.push_back(add_behaviour(correlated));
      end
      if (nest_bias > 0) begin
        bkw_behaviour biased = new();
        biased.kind = OUTCOME_BIAS;
        biased.percent = nest_bias;
        body.push_back(add_behaviour(biased));
      end

      // Inner body
      fill_to(1);
      inner_top = cursor;
      foreach (body[k]) begin
        if (k > 0 && k % 2 == 0) begin
          fill_to(15);
          fill_to(1);
        end
        branch = emit(BR_COND, 1'b1, '0, body[k]);
        image.inner_branches[branch] = 1'b1;
        void'(emit(BR_NONE, 1'b1));
        void'(emit(BR_NONE, 1'b1));
        patch(branch, cursor);
      end
      repeat (nest_pad) fill_to(15);
      fill_to(7);
      branch = emit(BR_COND, 1'b1, inner_top, inner);
      image.inner_branches[branch] = 1'b1;

      // Outer back edge in a window of its own
      fill_to(15);
      fill_to(1);
      void'(emit(BR_COND, 1'b1, outer_top, outer));
      void'(emit(BR_JUMP, 1'b1, outer_top));
    endfunction
  endclass

  // ARCHITECTURAL PATH
  class bkw_oracle;
    bkw_image image;
    bkw_rng rng;
    vaddr_t pc;
    vaddr_t call_stack[$];
    vaddr_t epc;
    bit in_handler;
    bit straddle;  // the last block fell through a 4-byte instruction at halfword 15
    longint insns;
    longint next_trap;
    bit traps_on = 0;
    int trap_gap_low = 400;
    int trap_gap_high = 2000;
    int max_call_depth = 0;

    function new(bkw_image program_image, bkw_rng program_rng);
      image = program_image;
      rng   = program_rng;
      restart();
      insns = 0;
      next_trap = longint'(trap_gap_high);
    endfunction

    function void restart();
      pc = image.boot_addr;
      call_stack.delete();
      in_handler = 0;
      straddle   = 0;
    endfunction

    function bit trap_due();
      return traps_on && !in_handler && insns >= next_trap;
    endfunction

    virtual function bit finished();
      return 0;
    endfunction

    function void take_trap();
      epc = pc;
      pc = image.handler;
      in_handler = 1;
      next_trap = insns + longint'(rng.range(trap_gap_low, trap_gap_high));
    endfunction

    // Trap at an executed instruction that has not retired. It runs again after the handler.
    function void trap_at(vaddr_t at);
      insns--;
      epc = at;
      pc = image.handler;
      in_handler = 1;
    endfunction

    function void take_xret();
      insns++;
      pc = epc;
      in_handler = 0;
    endfunction

    function int loop_iter(int id);
      if (id < 0) return 0;
      return image.behaviour[id].iter;
    endfunction

    function bit cond_outcome(int id);
      bkw_behaviour behaviour = image.behaviour[id];
      case (behaviour.kind)
        OUTCOME_LOOP: begin
          if (behaviour.iter + 1 < behaviour.trip) begin
            behaviour.iter++;
            return 1;
          end
          behaviour.iter = 0;
          behaviour.trip = rng.range(behaviour.trip_low, behaviour.trip_high);
          return 0;
        end
        OUTCOME_BIAS: return rng.chance(behaviour.percent);
        OUTCOME_PATTERN: begin
          bit outcome = behaviour.pattern[behaviour.position];
          behaviour.position = (behaviour.position + 1) % behaviour.pattern_length;
          return outcome;
        end
        OUTCOME_CORRELATED: begin
          int i = loop_iter(behaviour.outer);
          int j = loop_iter(behaviour.inner);
          case (behaviour.relation)
            0: return j < i;
            1: return j == i;
            2: return i[0];
            3: return (i + j) % 3 == 0;
            4: return behaviour.pattern[j%behaviour.pattern_length];
            default: begin
              // The outcome at (i, j) repeats the one at (i - 1, j - 1)
              int length = behaviour.pattern_length;
              return behaviour.pattern[((j-i)%length+length)%length];
            end
          endcase
        end
        OUTCOME_RECURSION: begin
          behaviour.iter++;
          if (behaviour.iter >= behaviour.trip) begin
            behaviour.iter = 0;
            behaviour.trip = rng.range(behaviour.trip_low, behaviour.trip_high);
            return 1;
          end
          return 0;
        end
        default: return rng.chance(50);
      endcase
    endfunction

    function vaddr_t indirect_target(int id);
      bkw_behaviour behaviour = image.behaviour[id];
      int count = behaviour.targets.size();
      int pick;
      case (behaviour.kind)
        TARGET_RANDOM: pick = rng.range(0, count - 1);
        TARGET_CORRELATED: pick = loop_iter(behaviour.outer) % count;
        default: begin
          pick = behaviour.position % count;
          behaviour.position = (behaviour.position + 1) % count;
        end
      endcase
      return behaviour.targets[pick];
    endfunction

    // EXECUTION
    virtual function void execute(insn_t insn, output bit taken, output vaddr_t next);
      vaddr_t sequential = after_insn(pc, insn.rvc);
      taken = 1;
      case (insn.br_type)
        BR_COND: begin
          taken = cond_outcome(insn.behaviour);
          next  = taken ? insn.target : sequential;
        end
        BR_JUMP: next = insn.target;
        BR_CALL: begin
          call_stack.push_back(sequential);
          next = insn.target;
        end
        BR_RET: begin
          if (call_stack.size() == 0) begin
            check(0, $sformatf("return at %h with an empty call stack", pc));
            next = image.boot_addr;
          end else begin
            next = call_stack.pop_back();
          end
        end
        BR_IND:  next = indirect_target(insn.behaviour);
        BR_INDCALL: begin
          call_stack.push_back(sequential);
          next = indirect_target(insn.behaviour);
        end
        default: begin
          taken = 0;
          next  = sequential;
        end
      endcase
      if (call_stack.size() > max_call_depth) max_call_depth = call_stack.size();
      insns++;
      pc = next;
    endfunction
  endclass

  // TRACE-DRIVEN PATH
  class bkw_trace_oracle extends bkw_oracle;
    bkw_ref_pkg::bkw_trace_rec_t records[$];  // target holds the next pc, insns the file count
    string image_path;
    string trace_path;
    longint file_insns = 0;
    int file_records = 0;
    longint loaded_insns = 0;
    longint path_insns = 0;  // instructions from the first record to the last one loaded
    bit partial = 0;
    int next_record = 0;
    int since = 0;
    int depth = 0;

    function new(bkw_image program_image, bkw_rng program_rng);
      super.new(program_image, program_rng);
    endfunction

    // The runner starts the simulator in a folder of its own below the repository, so a relative
    // prefix is also tried from the parent folders.
    static function string locate(string path);
      string prefix = "";
      for (int level = 0; level < 8; level++) begin
        int fd = $fopen({prefix, path}, "r");
        if (fd != 0) begin
          $fclose(fd);
          return {prefix, path};
        end
        prefix = {prefix, "../"};
      end
      return "";
    endfunction

    function void load(string prefix, longint max_insns);
      int    fd;
      string line;
      int    number;

      // Program image
      image_path = locate({prefix, ".image"});
      if (image_path == "") abort($sformatf("cannot open %s.image", prefix));
      fd = $fopen(image_path, "r");
      number = 0;
      while ($fgets(
          line, fd
      ) != 0) begin
        longint pc;
        int     length;
        int     kind;
        longint target;
        insn_t  insn;
        number++;
        if (line.len() <= 1) continue;
        if ($sscanf(
                line, "%h %d %d %h", pc, length, kind, target
            ) != 4 || !(length inside {2, 4}) || kind > int'(BR_INDCALL))
          abort($sformatf("%s:%0d: unreadable line", image_path, number));
        insn = '0;
        insn.br_type = br_type_e'(kind);
        insn.rvc = length == 2;
        insn.target = vaddr_t'(target);
        insn.behaviour = -1;
        image.insn[vaddr_t'(pc)] = insn;
        image.starts.push_back(vaddr_t'(pc));
      end
      $fclose(fd);
      if (image.starts.size() == 0) abort($sformatf("%s holds no instruction", image_path));

      // Committed path
      trace_path = locate({prefix, ".trace"});
      if (trace_path == "") abort($sformatf("cannot open %s.trace", prefix));
      fd = $fopen(trace_path, "r");
      number = 0;
      while ($fgets(
          line, fd
      ) != 0) begin
        longint                      pc;
        int                          rvc;
        int                          kind;
        int                          taken;
        longint                      next_pc;
        int                          count;
        bkw_ref_pkg::bkw_trace_rec_t record;
        number++;
        if (line.len() <= 1) continue;
        if (line.substr(0, 2) == "end") begin
          if ($sscanf(line, "end %d", count) != 1)
            abort($sformatf("%s:%0d: unreadable line", trace_path, number));
          file_insns += longint'(count);
          continue;
        end
        if ($sscanf(
                line, "%h %d %d %d %h %d", pc, rvc, kind, taken, next_pc, count
            ) != 6 || kind == 0 || kind > int'(BR_INDCALL) || count < 1)
          abort($sformatf("%s:%0d: unreadable line", trace_path, number));
        file_records++;
        file_insns += longint'(count);
        if (max_insns > 0 && loaded_insns + longint'(count) > max_insns) partial = 1;
        if (partial) continue;
        record.pc = vaddr_t'(pc);
        record.rvc = rvc != 0;
        record.br_type = br_type_e'(kind);
        record.taken = taken != 0;
        record.target = vaddr_t'(next_pc);
        record.insns = count;
        loaded_insns += longint'(count);
        path_insns += records.size() == 0 ? 1 : longint'(count);
        records.push_back(record);
      end
      $fclose(fd);
      if (records.size() == 0) abort($sformatf("%s gives no record to run", trace_path));

      // The run starts at the first record, because the trace does not give the entry point
      image.boot_addr   = records[0].pc;
      image.outside_rvc = 1'b0;
      restart();
    endfunction

    virtual function bit finished();
      return next_record >= records.size();
    endfunction

    virtual function void execute(insn_t insn, output bit taken, output vaddr_t next);
      vaddr_t sequential = after_insn(pc, insn.rvc);
      taken = 0;
      next  = sequential;
      since++;
      if (insn.br_type != BR_NONE) begin
        bkw_ref_pkg::bkw_trace_rec_t record;
        if (finished()) abort($sformatf("branch at %h after the last trace record", pc));
        record = records[next_record];
        if (record.pc != pc || record.br_type != insn.br_type || record.rvc != insn.rvc)
          abort($sformatf(
                "trace record %0d is a type %0d branch at %h, the image has type %0d at %h",
                next_record,
                record.br_type,
                record.pc,
                insn.br_type,
                pc
                ));
        if (next_record > 0)
          check(since == int'(record.insns), $sformatf(
                "%0d instructions reach the branch at %h, the trace counts %0d",
                since,
                pc,
                record.insns
                ));
        if (insn.br_type == BR_COND && !record.taken && record.target != sequential)
          abort($sformatf("not-taken branch at %h continues at %h", pc, record.target));
        next_record++;
        since = 0;

        // A jump to the next instruction still counts as taken
        taken = insn.br_type == BR_COND ? record.taken : 1'b1;
        next  = record.target;
        if (insn.br_type inside {BR_CALL, BR_INDCALL}) depth++;
        else if (insn.br_type == BR_RET && depth > 0) depth--;
        if (depth > max_call_depth) max_call_depth = depth;
      end
      insns++;
      pc = next;
    endfunction
  endclass

  // BACK END
  typedef class bkw_backend_block;

  class bkw_resolve_item;
    bkw_backend_block block;
    bkw_resolve_t     resolve;
    int               due;
    bit               wrong;  // younger than the architectural mispredict
    bit               ctx_switch;  // drive ctx_next together with this redirect
    bkw_ctx_t         ctx_next;
    bkw_resolve_item  partner;  // sent in the same cycle when both are due
    bkw_resolve_item  after;  // sent only in a cycle after this item
    bit               sent;
    bit               cancelled;
  endclass

  class bkw_backend_block;
    bkw_fetch_t fetch;
    longint order;
    bit correct;
    int unsent = 0;
    int last_send;
    int ready_at = -1;
    bkw_resolve_item real_mispredict;
    // expected entry at training
    off_t end_off;
    bit taken;
    vaddr_t target;
    bit trap;
    bit truncated;
    // committed-path content
    int insns = 0;
    int conds = 0;
    int cond_mispredicts = 0;
    int ret_mispredicts = 0;
    int ind_mispredicts = 0;  // indirect jumps and calls
    bkw_ref_pkg::bkw_trace_rec_t records[$];
    int wrong_record = -1;  // the record that mispredicted, if any
    int tail = 0;  // instructions after the last record
    bit backward_loop_mispredict = 0;
    bit first_of_two_mispredict = 0;
  endclass

  class bkw_backend;
    bkw_image image;
    bkw_oracle oracle;
    bkw_backend_block blocks[$];
    bkw_resolve_item pending[$];
    bkw_resolve_item winner;  // applied mispredict of this cycle
    bkw_resolve_item sent[$];
    bkw_backend_block committed[$];  // committed this cycle, in order
    bkw_backend_block squashed_now[$];
    longint next_order = 0;
    bit wrong_path = 0;
    int cycle = 0;
    bkw_ctx_t user_ctx;
    bkw_ctx_t handler_ctx;
    bkw_ctx_t ctx;
    bit switch_ctx = 0;
    asid_t asids[$];

    // knobs
    int latency_max = 20;
    int commit_delay_min = 0;
    int commit_delay_max = 6;
    int same_cycle_commit_pct = 10;
    int wrong_resolve_pct = 50;
    int wrong_mispredict_pct = 3;
    int pair_mode = 0;  // 1 same cycle, 2 younger first, 3 either
    int bogus_commit_pct = 0;
    int stale_pct = 0;
    int two_commit_pct = 60;
    int resolve_trap_pct = 0;  // correct conditional branches interrupted after their resolve

    // stale traffic after a reset of the unit
    ftq_idx_t stale_idx[$];
    bit stale_phase = 0;

    // statistics
    longint insns = 0;
    longint conds = 0;
    longint cond_mispredicts = 0;
    longint ret_mispredicts = 0;
    longint ind_mispredicts = 0;
    longint mispredicts = 0;
    longint traps = 0;
    longint resolve_traps = 0;
    longint phantoms = 0;
    longint alias_mispredicts = 0;  // phantoms that an aliasing window explains
    longint blocks_fetched = 0;
    longint blocks_wrong = 0;
    longint blocks_committed = 0;
    longint resolves_sent = 0;
    longint wrong_resolves_sent = 0;
    longint wrong_mispredicts_sent = 0;
    longint pairs_same_cycle = 0;
    longint pairs_younger_first = 0;
    longint cancelled_wrong = 0;
    longint bogus_commits = 0;
    longint stale_sent = 0;
    longint ctx_switches = 0;
    longint loop_exit_mispredicts = 0;
    longint first_of_two_mispredicts = 0;
    longint dropped_transfers = 0;
    longint blocks_beyond = 0;  // fetched after the last trace record, never committed
    bkw_ref_pkg::bkw_trace_rec_t trace[$];
    bit trace_wrong[$];  // per trace record, the unit mispredicted it
    bit alias_branch[logic [BtbSetW+BtbTagW+OffW-1:0]];  // branch offsets by BTB set and tag
    bit alias_built = 0;
    int unsigned carry = 0;

    function new(bkw_image program_image, bkw_oracle program_oracle, bkw_ctx_t start_ctx);
      image = program_image;
      oracle = program_oracle;
      user_ctx = start_ctx;
      ctx = start_ctx;
      handler_ctx = start_ctx;
      handler_ctx.priv = 2'd3;
      handler_ctx.asid = '0;
      asids.push_back(start_ctx.asid);
    endfunction

    function bit younger(bkw_resolve_item a, bkw_resolve_item b);
      if (a.block.order != b.block.order) return a.block.order > b.block.order;
      return a.resolve.off > b.resolve.off;
    endfunction

    function bkw_resolve_item add_item(bkw_backend_block block, off_t off, br_type_e br_type,
                                       bit rvc, bit taken, vaddr_t target, bit mispredict,
                                       bit wrong);
      bkw_resolve_item item = new();
      item.block = block;
      item.resolve.ftq_idx = block.fetch.ftq_idx;
      item.resolve.off = off;
      item.resolve.br_type = br_type;
      item.resolve.rvc = rvc;
      item.resolve.taken = taken;
      item.resolve.target = target;
      item.resolve.mispredict = mispredict;
      item.wrong = wrong;
      item.due = cycle + 1 + $urandom_range(latency_max, 0);
      pending.push_back(item);
      block.unsent++;
      return item;
    endfunction

    // A window can hit the BTB entry of another window with the same set and tag. The map
    // is built at the first phantom, after the directed tests have edited the image.
    function bit aliased_branch(vaddr_t pc);
      if (!alias_built) begin
        foreach (image.insn[branch_pc]) begin
          if (image.insn[branch_pc].br_type != BR_NONE)
            alias_branch[{btb_set(branch_pc), btb_tag(branch_pc), branch_pc[4:1]}] = 1'b1;
        end
        alias_built = 1;
      end
      return alias_branch.exists({btb_set(pc), btb_tag(pc), pc[4:1]});
    endfunction

    function void count_phantom(vaddr_t slot, string message);
      if (aliased_branch(slot)) begin
        alias_mispredicts++;
      end else begin
        phantoms++;
        check(0, message);
      end
    endfunction

    // Wrong-path rest of a block
    function void walk_wrong(bkw_backend_block block, vaddr_t pc, bkw_resolve_item architectural);
      bkw_resolve_item younger_mispredict;
      while (pc[VaW-1:5] == block.fetch.start_pc[VaW-1:5] && pc[4:1] <= block.fetch.end_off) begin
        insn_t insn;
        if (image.has(pc)) begin
          insn = image.insn[pc];
        end else begin
          insn = '0;
          insn.rvc = image.outside_rvc;
        end
        if (insn.br_type != BR_NONE) begin
          bit force_pair = architectural != null && pair_mode != 0 && younger_mispredict == null;
          if (force_pair || $urandom_range(99, 0) < wrong_resolve_pct) begin
            bit taken = insn.br_type == BR_COND ? 1'($urandom_range(1, 0)) : 1'b1;
            bit mispredict = force_pair || $urandom_range(99, 0) < wrong_mispredict_pct;
            vaddr_t target = taken ? (insn.br_type inside {BR_COND, BR_JUMP, BR_CALL} ? insn.target
                                                                                 : image.random_start())
                                   : after_insn(
                pc, insn.rvc
            );
            bkw_resolve_item item;
            if (mispredict) target = image.random_start();
            item = add_item(block, pc[4:1], insn.br_type, insn.rvc, taken, target, mispredict, 1);
            if (force_pair) begin
              int mode = pair_mode == 3 ? $urandom_range(2, 1) : pair_mode;
              younger_mispredict = item;
              if (architectural.due < cycle + 5)
                architectural.due = cycle + 5 + $urandom_range(6, 0);
              if (mode == 1) begin
                item.due = architectural.due;
                item.partner = architectural;
                architectural.partner = item;
              end else begin
                item.due = architectural.due - $urandom_range(3, 1);
              end
            end
          end
        end
        pc = after_insn(pc, insn.rvc);
      end
    endfunction

    function void mispredict_found(bkw_backend_block block, bkw_resolve_item item, vaddr_t next_pc);
      block.real_mispredict = item;
      wrong_path = 1;
      walk_wrong(block, next_pc, item);
    endfunction

    function void walk_correct(bkw_backend_block block, vaddr_t pc);
      bit   predicted_taken = block.fetch.taken_slot != SLOT_NONE;
      off_t end_off = block.fetch.end_off;
      int   branches_seen = 0;
      int   since_record = 0;
      forever begin
        insn_t           insn;
        bit              taken;
        bit              ok;
        bit              last;
        vaddr_t          next;
        vaddr_t          sequential;
        off_t            off;
        bkw_resolve_item item;

        // Past the end of the block without meeting its last instruction
        if (pc[VaW-1:5] != block.fetch.start_pc[VaW-1:5] || pc[4:1] > end_off) begin
          if (!predicted_taken && pc == block.fetch.target) return;
          block.tail = since_record;
          count_phantom(slot_pc(block.fetch.start_pc, end_off), $sformatf(
                        "block %h..%0d predicts a branch at %0d that the image lacks",
                        block.fetch.start_pc,
                        end_off,
                        end_off
                        ));
          item = add_item(block, end_off, BR_NONE, 1'b0, 1'b0, pc, 1'b1, 1'b0);
          mispredict_found(block, item, pc);
          return;
        end

        // The committed path ends with the last trace record
        if (oracle.finished()) begin
          block.tail = since_record;
          return;
        end

        off = pc[4:1];
        if (!image.has(pc)) begin
          abort($sformatf("architectural path left the program image at %h", pc));
        end
        insn = image.insn[pc];

        // Trap before the instruction executes
        if (oracle.trap_due()) begin
          oracle.take_trap();
          traps++;
          block.tail = since_record;
          item = add_item(block, off, BR_NONE, insn.rvc, 1'b0, image.handler, 1'b1, 1'b0);
          if (switch_ctx) begin
            item.ctx_switch = 1;
            item.ctx_next   = handler_ctx;
          end
          mispredict_found(block, item, after_insn(pc, insn.rvc));
          return;
        end

        if (insn.xret) begin
          oracle.take_xret();
          block.insns++;
          block.tail = since_record + 1;
          item = add_item(block, off, BR_NONE, insn.rvc, 1'b0, oracle.pc, 1'b1, 1'b0);
          if (switch_ctx) begin
            item.ctx_switch = 1;
            item.ctx_next = user_ctx;
            item.ctx_next.asid = asids[$urandom_range(asids.size()-1, 0)];
          end
          mispredict_found(block, item, after_insn(pc, insn.rvc));
          return;
        end

        sequential = after_insn(pc, insn.rvc);
        oracle.execute(insn, taken, next);
        block.insns++;
        last = off == end_off;
        if (last) begin
          if (predicted_taken) ok = taken && next == block.fetch.target;
          else
            ok = next == block.fetch.target ||
                    (!taken && off == 4'd15 && !insn.rvc && next == block.fetch.target + 2);
        end else begin
          ok = next == sequential;
        end

        // Interrupt at a branch that has resolved
        if (resolve_trap_pct != 0 && insn.br_type == BR_COND && ok && !oracle.in_handler &&
            $urandom_range(99, 0) < resolve_trap_pct) begin
          block.insns--;
          block.tail = since_record;
          trap_after_resolve(block, pc, insn, taken, next);
          return;
        end

        since_record++;
        if (insn.br_type == BR_COND) block.conds++;
        if (insn.br_type != BR_NONE) begin
          bkw_ref_pkg::bkw_trace_rec_t record;
          record.pc = pc;
          record.rvc = insn.rvc;
          record.br_type = insn.br_type;
          record.taken = taken;
          record.target = next;
          record.insns = since_record;
          block.records.push_back(record);
          since_record = 0;
        end
        block.tail = since_record;

        if (insn.br_type != BR_NONE) begin
          item = add_item(block, off, insn.br_type, insn.rvc, taken, next, !ok, 1'b0);
          branches_seen++;
        end else if (!ok) begin
          count_phantom(pc, $sformatf(
                        "block %h..%0d predicts a taken branch on a plain instruction at %h",
                        block.fetch.start_pc,
                        end_off,
                        pc
                        ));
          item = add_item(block, off, BR_NONE, insn.rvc, 1'b0, next, 1'b1, 1'b0);
        end

        if (!ok) begin
          if (insn.br_type != BR_NONE) block.wrong_record = block.records.size() - 1;
          if (insn.br_type == BR_RET) block.ret_mispredicts++;
          if (is_indirect(insn.br_type)) block.ind_mispredicts++;
          if (insn.br_type == BR_COND) begin
            block.cond_mispredicts++;
            if (insn.target < pc) block.backward_loop_mispredict = 1;
            if (branches_seen == 1 && !last && later_branch(block, sequential))
              block.first_of_two_mispredict = 1;
          end
          // Only a non-last instruction has younger instructions in its own block
          if (last) begin
            block.real_mispredict = item;
            wrong_path = 1;
          end else begin
            mispredict_found(block, item, sequential);
          end
          return;
        end

        if (last) begin
          oracle.straddle = !predicted_taken && next == block.fetch.target + 2;
          return;
        end
        pc = next;
      end
    endfunction

    // The branch resolves without a mispredict, and the trap at it follows in a later cycle
    function void trap_after_resolve(bkw_backend_block block, vaddr_t pc, insn_t insn, bit taken,
                                     vaddr_t next);
      bkw_resolve_item branch;
      bkw_resolve_item trap;
      branch = add_item(block, pc[4:1], insn.br_type, insn.rvc, taken, next, 1'b0, 1'b0);
      trap = add_item(block, pc[4:1], BR_NONE, insn.rvc, 1'b0, image.handler, 1'b1, 1'b0);
      trap.after = branch;
      if (switch_ctx) begin
        trap.ctx_switch = 1;
        trap.ctx_next   = handler_ctx;
      end
      oracle.trap_at(pc);
      traps++;
      resolve_traps++;
      mispredict_found(block, trap, after_insn(pc, insn.rvc));
    endfunction

    function bit later_branch(bkw_backend_block block, vaddr_t pc);
      while (pc[VaW-1:5] == block.fetch.start_pc[VaW-1:5] && pc[4:1] <= block.fetch.end_off) begin
        if (!image.has(pc)) return 0;
        if (image.insn[pc].br_type != BR_NONE) return 1;
        pc = after_insn(pc, image.insn[pc].rvc);
      end
      return 0;
    endfunction

    function void on_transfer(bkw_fetch_t fetch);
      bkw_backend_block block = new();
      block.fetch = fetch;
      block.order = next_order++;
      block.last_send = cycle;
      block.end_off = fetch.end_off;
      block.taken = fetch.taken_slot != SLOT_NONE;
      block.target = fetch.target;
      blocks_fetched++;
      if (oracle.finished()) begin
        block.correct = 0;
        blocks_beyond++;
        walk_wrong(block, fetch.start_pc, null);
      end else if (!wrong_path) begin
        vaddr_t pc = oracle.pc;
        block.correct = 1;
        if (!(fetch.start_pc == pc || (oracle.straddle && fetch.start_pc + 2 == pc))) begin
          bkw_resolve_item item;
          check(0, $sformatf(
                "block at %h is not on the architectural path at %h", fetch.start_pc, pc));
          item = add_item(block, fetch.start_pc[4:1], BR_NONE, 1'b0, 1'b0, pc, 1'b1, 1'b0);
          mispredict_found(block, item, fetch.start_pc);
        end else begin
          oracle.straddle = 0;
          walk_correct(block, pc);
        end
      end else begin
        block.correct = 0;
        blocks_wrong++;
        walk_wrong(block, fetch.start_pc, null);
      end
      blocks.push_back(block);
    endfunction

    function bit correct_blocks_left();
      foreach (blocks[k]) if (blocks[k].correct) return 1;
      return 0;
    endfunction

    function bit is_live(bkw_backend_block block);
      foreach (blocks[k]) if (blocks[k] == block) return 1;
      return 0;
    endfunction

    function bit applies(bkw_resolve_item item);
      bkw_backend_block block = item.block;
      if (block.truncated) return item.resolve.off < block.end_off;
      return item.resolve.off <= block.end_off;
    endfunction

    // PER-CYCLE DRIVE
    function void drive(output logic [1:0] resolve_valid, output bkw_resolve_t [1:0] resolve,
                        output logic [1:0] commit_valid, output bkw_commit_t [1:0] commit);
      bkw_resolve_item due  [$];
      bkw_resolve_item keep [$];
      bkw_resolve_item picks[$];
      resolve_valid = '0;
      resolve = '0;
      commit_valid = '0;
      commit = '0;
      winner = null;
      sent.delete();
      committed.delete();
      squashed_now.delete();

      if (stale_phase) begin
        drive_stale(resolve_valid, resolve, commit_valid, commit);
        return;
      end

      // Resolves due this cycle, two at most, in random order
      foreach (pending[k]) if (pending[k].due <= cycle) due.push_back(pending[k]);
      due.shuffle();
      foreach (due[k]) begin
        bkw_resolve_item item = due[k];
        if (picks.size() >= 2) break;
        if (item.after != null && !item.after.sent && !item.after.cancelled) continue;
        if (item.partner != null && !item.partner.sent && !item.partner.cancelled &&
            item.partner.due <= cycle) begin
          if (picks.size() != 0) continue;
          picks.push_back(item);
          picks.push_back(item.partner);
          break;
        end
        picks.push_back(item);
      end
      if (picks.size() == 2 && picks[0].partner == picks[1]) pairs_same_cycle++;
      if (picks.size() == 2 && $urandom_range(1, 0) == 1) picks.reverse();

      foreach (picks[k]) begin
        bkw_resolve_item item = picks[k];
        resolve_valid[k] = 1'b1;
        resolve[k] = item.resolve;
        sent.push_back(item);
        item.sent = 1;
        item.block.unsent--;
        item.block.last_send = cycle;
        resolves_sent++;
        check(is_live(item.block) && !item.cancelled, $sformatf(
              "resolve of entry %0d after it was squashed or committed", item.resolve.ftq_idx));
        if (item.wrong) wrong_resolves_sent++;
        if (item.resolve.mispredict && (winner == null || younger(winner, item))) winner = item;
      end
      foreach (pending[k]) begin
        bit chosen = 0;
        foreach (picks[j]) if (picks[j] == pending[k]) chosen = 1;
        if (!chosen) keep.push_back(pending[k]);
      end
      pending = keep;

      if (winner != null) apply_winner();
      drive_commits(commit_valid, commit);
    endfunction

    function void apply_winner();
      bkw_resolve_item keep[$];
      bkw_backend_block live[$];
      bkw_backend_block block = winner.block;
      check(applies(winner), $sformatf(
            "mispredict at entry %0d offset %0d lies outside the entry",
            winner.resolve.ftq_idx,
            winner.resolve.off
            ));
      mispredicts++;
      if (winner.wrong) wrong_mispredicts_sent++;
      if (winner.wrong && block.real_mispredict != null && !block.real_mispredict.sent)
        pairs_younger_first++;

      // Truncate the entry and squash everything younger
      block.end_off = winner.resolve.off;
      block.taken = winner.resolve.br_type != BR_NONE && winner.resolve.taken;
      block.target = winner.resolve.target;
      block.trap = winner.resolve.br_type == BR_NONE;
      block.truncated = 1;
      foreach (pending[k]) begin
        if (younger(pending[k], winner)) begin
          pending[k].cancelled = 1;
          pending[k].block.unsent--;
          if (pending[k].wrong) cancelled_wrong++;
        end else begin
          keep.push_back(pending[k]);
        end
      end
      pending = keep;
      foreach (blocks[k]) begin
        if (blocks[k].order > block.order) squashed_now.push_back(blocks[k]);
        else live.push_back(blocks[k]);
      end
      blocks = live;
      if (!winner.wrong) wrong_path = 0;
      if (winner.ctx_switch) begin
        ctx = winner.ctx_next;
        ctx_switches++;
      end
    endfunction

    function void drive_commits(output logic [1:0] commit_valid, output bkw_commit_t [1:0] commit);
      int count = 0;
      commit_valid = '0;
      commit = '0;
      for (int k = 0; k < 2 && k < blocks.size(); k++) begin
        bkw_backend_block block = blocks[k];
        if (!block.correct || block.unsent != 0) break;
        if (block.ready_at < 0) begin
          if (block.last_send == cycle && $urandom_range(99, 0) < same_cycle_commit_pct)
            block.ready_at = cycle;
          else
            block.ready_at = block.last_send + 1 + commit_delay_min + $urandom_range(
                commit_delay_max, 0
            );
        end
        if (block.ready_at > cycle) break;
        if (k == 1 && $urandom_range(99, 0) >= two_commit_pct) break;
        count++;
      end
      for (int k = 0; k < count; k++) begin
        bkw_backend_block block = blocks.pop_front();
        commit_valid[k]   = 1'b1;
        commit[k].ftq_idx = block.fetch.ftq_idx;
        committed.push_back(block);
        account(block);
      end
      if (count == 0 && blocks.size() >= 2 && $urandom_range(99, 0) < bogus_commit_pct) begin
        commit_valid[0]   = 1'b1;
        commit[0].ftq_idx = blocks[1].fetch.ftq_idx;
        bogus_commits++;
      end
    endfunction

    function void account(bkw_backend_block block);
      check(block.correct, $sformatf("wrong-path block %h reached commit", block.fetch.start_pc));
      blocks_committed++;
      insns += longint'(block.insns);
      conds += longint'(block.conds);
      cond_mispredicts += longint'(block.cond_mispredicts);
      ret_mispredicts += longint'(block.ret_mispredicts);
      ind_mispredicts += longint'(block.ind_mispredicts);
      if (block.backward_loop_mispredict) loop_exit_mispredicts++;
      if (block.first_of_two_mispredict) first_of_two_mispredicts++;
      foreach (block.records[k]) begin
        bkw_ref_pkg::bkw_trace_rec_t record = block.records[k];
        record.insns += carry;
        carry = 0;
        trace.push_back(record);
        trace_wrong.push_back(k == block.wrong_record);
      end
      carry += block.tail;
    endfunction

    function void drive_stale(output logic [1:0] resolve_valid, output bkw_resolve_t [1:0] resolve,
                              output logic [1:0] commit_valid, output bkw_commit_t [1:0] commit);
      resolve_valid = '0;
      resolve = '0;
      commit_valid = '0;
      commit = '0;
      if (stale_idx.size() == 0) return;
      for (int k = 0; k < 2; k++) begin
        if ($urandom_range(99, 0) < stale_pct) begin
          resolve_valid[k] = 1'b1;
          resolve[k].ftq_idx = stale_idx[$urandom_range(stale_idx.size()-1, 0)];
          resolve[k].off = off_t'($urandom_range(15, 0));
          resolve[k].br_type = BR_COND;
          resolve[k].taken = 1'b1;
          resolve[k].target = image.random_start();
          resolve[k].mispredict = 1'($urandom_range(1, 0));
          stale_sent++;
        end
        if ($urandom_range(99, 0) < stale_pct) begin
          commit_valid[k]   = 1'b1;
          commit[k].ftq_idx = stale_idx[$urandom_range(stale_idx.size()-1, 0)];
          stale_sent++;
        end
      end
    endfunction

    // A reset of the unit voids every FTQ index, and the core restarts at the boot address.
    function void unit_reset(bit keep_stale);
      stale_idx.delete();
      if (keep_stale) foreach (blocks[k]) stale_idx.push_back(blocks[k].fetch.ftq_idx);
      stale_phase = keep_stale && stale_idx.size() != 0;
      blocks.delete();
      pending.delete();
      winner = null;
      wrong_path = 0;
      oracle.restart();
      ctx = user_ctx;
    endfunction

    function void observe(bit transfer, bkw_fetch_t fetch);
      if (transfer) begin
        if (winner != null) dropped_transfers++;
        else on_transfer(fetch);
      end
      cycle++;
    endfunction
  endclass

  // SCOREBOARD
  typedef bkw_tage_wr_t [7:0] tage_wr_set_t;

  typedef struct {
    logic           rst_n;
    logic           fetch_valid;
    logic           fetch_ready;
    bkw_fetch_t     fetch;
    logic           maint_valid;
    logic           maint_ready;
    logic           maint_done;
    logic           pwr_ack;
    logic           pwr_req;
    bkw_ctx_t       ctx;
    bkw_rd_req_t    early_rd;
    bkw_rd_req_t    bim_rd;  // also set while the BTB group alone is swept
    logic           s1_redirect;
    logic           s2_redirect;
    bkw_redirect_t  be_redirect;
    bkw_ftq_wr_t    ftq_wr;
    bkw_btb_wr_t    btb_wr;
    bkw_bim_wr_t    bim_wr;
    tage_wr_set_t   tage_wr;
    bkw_sc_wr_t     sc_wr;
    bkw_imli_wr_t   imli_wr;
    logic           train_valid;
    logic           train_ready;
    bkw_ftq_entry_t train_entry;
    logic           stall_early;
    logic           stall_late;
    bkw_sweep_t     sweep;
    logic           sweeping;       // any table group is being swept
    int             since_release;  // rising edges since rst_ni rose
    logic           l2_hold;
    logic           l2_trig;
    logic           l2_load;
    bkw_vic_rd_t    vic_rd;
    bkw_l2_victim_t l2_vic;
    logic [3:0]     vic_lost;       // by main-BTB way
    bkw_l2_wr_t     l2_wr;
    logic [3:0]     l2_vic_drop;    // by main-BTB way
    bkw_l2_rd_t     l2_rd;
  } bkw_sample_t;

  // TAGE ALLOCATION FAILURES
  // Applies the allocation rule to the metadata of each trained entry and looks for the aging
  // write it implies at the table's write port. Values forwarded from the training queue are
  // not seen here, so the counts follow the values read at prediction.
  typedef struct {
    int table_idx;
    int row;
    int lane;
    int cycle;
  } bkw_aging_t;

  class bkw_tage_watch;
    localparam int Window = 24;  // cycles from training to the landing of its writes, with margin
    logic [1:0] failure_count = '0;
    bkw_aging_t due[$];
    longint attempts = 0;
    longint failures = 0;
    longint aging_expected = 0;
    longint aging_seen = 0;
    longint aging_missing = 0;
    longint useful_clears = 0;  // lane writes that leave the useful bit at 0
    longint useful_sets = 0;

    function void reset();
      failure_count = '0;
      due.delete();
    endfunction

    function void train(bkw_ftq_entry_t entry, int cycle);
      if (!entry.meta.tage.read) return;
      for (int s = 0; s < 2; s++) begin
        bkw_slot_t slot = entry.block.slot[s];
        bkw_tage_slot_meta_t meta = entry.meta.tage.slot[s];
        bit trained = entry.outcome.trap ? slot.off < entry.block.end_off :
            slot.off <= entry.block.end_off;
        int provider = int'(meta.provider);
        bit free = 0;
        if (!slot.valid || slot.br_type != BR_COND || !entry.outcome.slot[s].valid || !trained)
          continue;
        if (meta.tage_taken == entry.outcome.slot[s].taken || provider == BKW_CFG.tage_tables)
          continue;
        if (provider != 0 && meta.provider_ctr inside {3'b111, 3'b000} &&
            !meta.provider_ctr[2] == entry.outcome.slot[s].taken)
          continue;
        attempts++;
        for (int t = provider + 1; t <= BKW_CFG.tage_tables; t++) if (!meta.useful[t-1]) free = 1;
        if (free) continue;
        failures++;
        failure_count++;
        if (failure_count == 0) begin
          bkw_aging_t aging;
          aging.table_idx = provider;  // index 0 is table 1, so this is the table above
          aging.row = int'(entry.meta.tage.index[provider]);
          aging.lane = s;
          aging.cycle = cycle;
          due.push_back(aging);
          aging_expected++;
        end
      end
    endfunction

    function void step(tage_wr_set_t wr, int cycle);
      bkw_aging_t keep[$];
      for (int t = 0; t < BKW_CFG.tage_tables; t++) begin
        if (wr[t].valid !== 1'b1) continue;
        for (int lane = 0; lane < 2; lane++) begin
          if (!wr[t].lane_en[2*lane]) continue;
          if (wr[t].data[lane].useful) begin
            useful_sets++;
            continue;
          end
          useful_clears++;
          foreach (due[k]) begin
            if (due[k].table_idx == t && due[k].row == int'(wr[t].row) && due[k].lane == lane) begin
              aging_seen++;
              due.delete(k);
              break;
            end
          end
        end
      end
      foreach (due[k]) begin
        if (cycle - due[k].cycle > Window) aging_missing++;
        else keep.push_back(due[k]);
      end
      due = keep;
    endfunction

    function void final_report();
      $display("METRIC tage_alloc_attempts %0d", attempts);
      $display("METRIC tage_alloc_failures %0d", failures);
      $display("METRIC tage_aging_expected %0d", aging_expected);
      $display("METRIC tage_aging_writes_seen %0d", aging_seen);
      $display("METRIC tage_aging_writes_missing %0d", aging_missing);
      $display("METRIC tage_useful_clear_writes %0d", useful_clears);
      $display("METRIC tage_useful_set_writes %0d", useful_sets);
    endfunction
  endclass

  // CORRECTOR AND IMLI CASES
  // Keeps a copy of the IMLI outcome history from the rule stage's writes and counts the cases
  // that the directed corrector tests must reach. A block written in cycle w without a stall
  // was read by S0 in cycle w-2, so only such blocks are compared with the history.
  typedef logic [BKW_CFG.imli_oh_entries-1:0] oh_history_t;

  typedef struct packed {
    logic        read;       // S0 fired in this cycle
    vaddr_t      pc;
    logic        disturbed;
    oh_history_t history;    // as S0 reads it in this cycle
  } bkw_oh_view_t;

  class bkw_sc_watch;
    bkw_image image;
    oh_history_t history = '0;
    bkw_oh_view_t views[$];  // newest last
    bit accepted = 0;  // an entry is in the rule stage
    bkw_ftq_entry_t rule_entry;
    logic [1:0] rule_stale;

    longint oh_j_compared = 0;
    longint stale_oh_j = 0;  // trained slots whose oh_j the history no longer holds
    longint stale_oh_j_trained = 0;  // of those, slots whose rule stage wrote the IMLI-OH table
    longint vector_compared = 0;
    longint vector_differs = 0;  // oh_j1 differs from the history at j-1 at the S0 read
    longint used_slots = 0;
    longint overrides = 0;
    longint loop_redirects = 0;  // back-end redirects on backward conditional branches
    longint loop_redirects_imli = 0;  // of those, with IMLI count and vector non-zero

    function new(bkw_image program_image);
      image = program_image;
    endfunction

    function void reset();
      history = '0;
      views.delete();
      accepted = 0;
    endfunction

    function void step(bkw_sample_t seen, bit write, bit full);
      bkw_oh_view_t now;
      now.read = seen.early_rd.valid;
      now.pc = seen.early_rd.pc;
      now.disturbed = seen.stall_early || seen.stall_late || full || seen.sweeping ||
          seen.be_redirect.valid;
      now.history = history;

      // S0 reads every bit as 0 while the corrector group is swept or parked
      if (seen.sweep.active[GRP_SC] || seen.sweep.off[GRP_SC]) now.history = '0;
      views.push_back(now);
      if (views.size() > 3) void'(views.pop_front());

      if (accepted) rule_stage(seen.sc_wr);
      accepted = 0;
      if (write) predicted(seen.ftq_wr.entry);

      // Writes land at the end of the cycle, slot 1 after slot 0
      for (int w = 0; w < 2; w++)
      if (seen.imli_wr.en[w] === 1'b1) history[seen.imli_wr.idx[w]] = seen.imli_wr.taken[w];
      if (seen.sweep.active[GRP_SC] && seen.sweep.row < SweepRowW'(BKW_CFG.imli_oh_entries))
        history[seen.sweep.row[ImliOhIdxW-1:0]] = 1'b0;

      if (seen.train_valid && seen.train_ready) accept(seen.train_entry);
    endfunction

    function bit used(bkw_ftq_entry_t entry, int s);
      return entry.block.slot[s].valid && entry.block.slot[s].br_type == BR_COND &&
          entry.meta.sc.slot[s].used;
    endfunction

    // The history as the rule stage of the entry finds it, before the entry's own writes
    function void accept(bkw_ftq_entry_t entry);
      accepted   = 1;
      rule_entry = entry;
      rule_stale = '0;
      for (int s = 0; s < 2; s++) begin
        bkw_slot_t slot = entry.block.slot[s];
        bit trained = entry.outcome.slot[s].valid && bkw_ref_pkg::trained_off(entry, slot.off);
        logic [ImliOhIdxW-1:0] index;
        if (!used(entry, s) || !trained) continue;
        index = imli_oh_index(entry.block.start_pc, slot.off[3:1], entry.ckpt.imli);
        oh_j_compared++;
        if (entry.meta.sc.slot[s].oh_j != history[index]) begin
          stale_oh_j++;
          rule_stale[s] = 1'b1;
        end
      end
    endfunction

    // The IMLI-OH lane of a stale slot is indexed with the bits the entry kept
    function void rule_stage(bkw_sc_wr_t wr);
      bkw_sc_lane_wr_t lane;
      for (int s = 0; s < 2; s++) begin
        bkw_sc_slot_meta_t meta = rule_entry.meta.sc.slot[s];
        logic [ScRowW-1:0] row = sc_oh_row(rule_entry.block.start_pc, meta.oh_j, meta.oh_j1);
        lane = wr[NumScTables-1][s];
        if (!rule_stale[s] || lane.en !== 1'b1) continue;
        stale_oh_j_trained++;
        check(lane.idx[ScRowW-1:0] == row, $sformatf(
              "IMLI-OH training of %h slot %0d at row %h, the kept bits give %h",
              rule_entry.block.start_pc,
              s,
              lane.idx[ScRowW-1:0],
              row
              ));
      end
    endfunction

    function void predicted(bkw_ftq_entry_t entry);
      bkw_block_t block = entry.block;
      bkw_oh_view_t read = views[0];
      bit settled = views.size() == 3 && read.read && read.pc == block.start_pc &&
          !views[0].disturbed && !views[1].disturbed && !views[2].disturbed;
      for (int s = 0; s < 2; s++) begin
        bkw_slot_t slot = block.slot[s];
        bkw_sc_slot_meta_t meta = entry.meta.sc.slot[s];
        vaddr_t pc = slot_pc(block.start_pc, slot.off);
        logic [ImliOhIdxW-1:0] index = imli_oh_index(
            block.start_pc, slot.off[3:1], entry.ckpt.imli
        );

        // S0 reads the bit at j in the cycle it fires
        if (settled && slot.valid && slot.br_type == BR_COND)
          check(meta.oh_j == read.history[index], $sformatf(
                "block %h slot %0d keeps oh_j %0b, the outcome history held %0b at its S0 read",
                block.start_pc,
                s,
                meta.oh_j,
                !meta.oh_j
                ));
        if (!used(entry, s)) continue;

        // Final direction against the TAGE direction, where the block shows it
        if (!block.taken || s <= int'(block.taken_slot)) begin
          bit direction = block.taken && s == int'(block.taken_slot);
          used_slots++;
          if (direction != entry.meta.tage.slot[s].tage_taken) overrides++;
        end

        // The j-1 bit of an inner loop comes from the previous iteration, one IMLI step back
        if (settled && image.inner_branches.exists(pc) && entry.ckpt.imli >= 2) begin
          index = imli_oh_index(block.start_pc, slot.off[3:1], entry.ckpt.imli - 1'b1);
          vector_compared++;
          if (meta.oh_j1 != read.history[index]) vector_differs++;
        end
      end
    endfunction

    function void redirect(bkw_resolve_item winner, bkw_spec_t ckpt);
      vaddr_t pc = slot_pc(winner.block.fetch.start_pc, winner.resolve.off);
      if (winner.wrong || winner.resolve.br_type != BR_COND || !image.has(pc)) return;
      if (image.insn[pc].target >= pc) return;
      loop_redirects++;
      if (ckpt.imli != '0 && ckpt.imli_vec != '0) loop_redirects_imli++;
    endfunction

    function void final_report();
      $display("METRIC sc_used_slots %0d", used_slots);
      $display("METRIC sc_overrides %0d", overrides);
      $display("METRIC imli_oh_j_compared %0d", oh_j_compared);
      $display("METRIC imli_oh_j_stale_at_train %0d", stale_oh_j);
      $display("METRIC imli_oh_j_stale_trained %0d", stale_oh_j_trained);
      $display("METRIC imli_vector_compared %0d", vector_compared);
      $display("METRIC imli_vector_differs %0d", vector_differs);
      $display("METRIC loop_branch_redirects %0d", loop_redirects);
      $display("METRIC loop_branch_redirects_imli %0d", loop_redirects_imli);
    endfunction
  endclass

  class bkw_alloc_record;
    ftq_idx_t         idx;
    bkw_block_t       block;
    bkw_spec_t        ckpt;
    int               written;
    bit               issued;
    bit               committed;
    bkw_backend_block be;
  endclass

  // STAGE PREDICTIONS
  // What S0, S1 and S2 each predict for one block, in the fields that decide a disagreement
  typedef struct packed {
    logic   taken;
    logic   taken_slot;
    off_t   end_off;
    vaddr_t target;
    logic   call;
    logic   ret;
    vaddr_t ret_addr;    // zero unless call or ret
    logic   imli_clear;
    logic   imli_inc;
  } bkw_stage_pred_t;

  // Block formation from two slots and their directions, by the model's own rule
  function automatic bkw_stage_pred_t form_pred(vaddr_t pc, bkw_slot_t [1:0] slot, bit cut,
                                                logic [1:0] dir);
    bkw_stage_pred_t pred = '0;
    bkw_btb_resp_t resp = '0;
    bit cond_dir[2];
    bkw_block_t block;
    bkw_spec_op_t op;
    resp.slot = slot;
    resp.cut = cut;
    for (int i = 0; i < 2; i++) cond_dir[i] = dir[i];
    bkw_ref_pkg::form_block_dirs(pc, '0, '0, resp, cond_dir, block, op);

    pred.taken = block.taken;
    pred.taken_slot = block.taken_slot;
    pred.end_off = block.end_off;
    pred.target = block.target;
    pred.call = op.call;
    pred.ret = op.ret;
    if (op.call || op.ret) pred.ret_addr = op.ret_addr;
    pred.imli_clear = op.imli_clear;
    pred.imli_inc = op.imli_inc;
    return pred;
  endfunction

  // A third BTB candidate at or after the start offset cuts the block
  function automatic bit btb_cut(vaddr_t pc, bkw_btb_meta_t meta);
    logic [15:0] offsets = '0;
    for (int way = 0; way < BKW_CFG.btb_ways; way++)
    if (meta.way_hit[way] && meta.way_off[way] >= pc[WinLsb-1:1]) offsets[meta.way_off[way]] = 1'b1;
    return $countones(offsets) > 2;
  endfunction

  // MICRO-BTB SHADOW
  // The micro-BTB entry by entry, with its counters, used bits and replacement. The block
  // written to the FTQ in cycle w is looked up in cycle w + 1 and lands at the end of it.
  typedef struct packed {
    logic                valid;
    vaddr_t              pc;
    priv_t               priv;
    asid_hash_t          asid_hash;
    logic                taken_slot;
    off_t                end_off;
    br_type_e            br_type;
    logic                rvc;
    vaddr_t              target;
    logic                imli_clear;
    logic                imli_inc;
    logic [UbtbCtrW-1:0] ctr;
    logic                used;
  } ubtb_entry_t;

  // S0's lookup. A matching entry with counter 0 or 1 is weak and predicts a fall-through.
  typedef struct packed {
    logic        hit;
    logic        weak_match;
    ubtb_entry_t entry;
  } ubtb_view_t;

  class bkw_ubtb_shadow;
    localparam int Entries = BKW_CFG.ubtb_entries;
    ubtb_entry_t entry[Entries];
    bit pending = 0;
    bkw_block_t pending_block;
    longint allocations = 0;
    longint evictions = 0;
    longint dropped = 0;  // trainings that met a sweep

    function new();
      clear();
    endfunction

    function void clear();
      foreach (entry[k]) entry[k] = '0;
    endfunction

    function void reset();
      clear();
      pending = 0;
    endfunction

    function void clear_hash(asid_hash_t hash);
      foreach (entry[k]) if (entry[k].valid && entry[k].asid_hash == hash) entry[k] = '0;
    endfunction

    function int find(vaddr_t pc, priv_t priv, asid_hash_t hash);
      foreach (entry[k])
      if (entry[k].valid && entry[k].pc == pc && entry[k].priv == priv &&
          entry[k].asid_hash == hash)
        return k;
      return -1;
    endfunction

    function ubtb_view_t lookup(bkw_rd_req_t rd);
      ubtb_view_t view = '0;
      int k = find(rd.pc, rd.priv, rd.asid_hash);
      if (k < 0) return view;
      view.entry = entry[k];
      view.hit = entry[k].ctr >= 2;
      view.weak_match = !view.hit;
      return view;
    endfunction

    // Lowest invalid entry, else the lowest whose used bit is clear
    function int victim();
      foreach (entry[k]) if (!entry[k].valid) return k;
      foreach (entry[k]) if (!entry[k].used) return k;
      check(0, "every micro-BTB shadow entry has its used bit set");
      return 0;
    endfunction

    // A training that would leave every used bit set clears the others
    function void touch(int k);
      bit all = 1;
      entry[k].used = 1'b1;
      foreach (entry[j]) if (!entry[j].used) all = 0;
      if (all) foreach (entry[j]) if (j != k) entry[j].used = 1'b0;
    endfunction

    function void train(bkw_block_t block);
      int k = find(block.start_pc, block.priv, block.asid_hash);
      if (block.taken) begin
        bkw_slot_t slot = block.slot[block.taken_slot];
        logic [1:0] dir = '0;
        bkw_stage_pred_t pred;
        logic [UbtbCtrW-1:0] ctr = 2'd2;
        dir[block.taken_slot] = 1'b1;
        pred = form_pred(block.start_pc, block.slot, block.cut, dir);
        if (k < 0) begin
          k = victim();
          allocations++;
          if (entry[k].valid) evictions++;
        end else if (entry[k].ctr >= 2'd2) begin
          ctr = 2'd3;
        end
        entry[k].valid = 1'b1;
        entry[k].pc = block.start_pc;
        entry[k].priv = block.priv;
        entry[k].asid_hash = block.asid_hash;
        entry[k].taken_slot = block.taken_slot;
        entry[k].end_off = block.end_off;
        entry[k].br_type = slot.br_type;
        entry[k].rvc = slot.rvc;
        entry[k].target = block.target;
        entry[k].imli_clear = pred.imli_clear;
        entry[k].imli_inc = pred.imli_inc;
        entry[k].ctr = ctr;
      end else begin
        if (k < 0) return;
        if (entry[k].ctr != '0) entry[k].ctr--;
      end
      touch(k);
    endfunction

    // End of a cycle: the registered training lands unless a sweep of the BTB group clears
    // the entries in this cycle, and the block written now is registered.
    function void end_cycle(bkw_sweep_t sweep, bit write, bkw_block_t block);
      bit swept = sweep.active[GRP_BTB];
      if (pending) begin
        if (swept && (!sweep.asid_only || pending_block.asid_hash == sweep.asid_hash)) dropped++;
        else train(pending_block);
      end
      if (swept && sweep.asid_only) clear_hash(sweep.asid_hash);
      else if (swept) clear();
      pending = write;
      pending_block = block;
    endfunction
  endclass

  function automatic bkw_stage_pred_t ubtb_pred(vaddr_t pc, ubtb_view_t view, vaddr_t ret_addr);
    bkw_stage_pred_t pred = '0;
    if (!view.hit) begin
      pred.end_off = '1;
      pred.target = next_window(pc);
      pred.imli_clear = view.weak_match && (view.entry.imli_inc || view.entry.imli_clear);
      return pred;
    end
    pred.taken = 1'b1;
    pred.taken_slot = view.entry.taken_slot;
    pred.end_off = view.entry.end_off;
    pred.target = view.entry.br_type == BR_RET ? ret_addr : view.entry.target;
    pred.call = view.entry.br_type inside {BR_CALL, BR_INDCALL};
    pred.ret = view.entry.br_type == BR_RET;
    if (pred.call || pred.ret)
      pred.ret_addr = after_insn(slot_pc(pc, view.entry.end_off), view.entry.rvc);
    pred.imli_clear = view.entry.imli_clear;
    pred.imli_inc = view.entry.imli_inc;
    return pred;
  endfunction

  // S1 DIRECTION TABLE SHADOW
  // Writes land at the end of the cycle after the block's FTQ write, like the micro-BTB's.
  // Each change is kept for a few cycles, so that a read can be replayed once the block's
  // snapshot is known from its write.
  typedef struct packed {
    logic                 valid;
    logic [S1DirTagW-1:0] tag;
    logic [1:0]           dir;
    logic                 stable;  // the last write found the same tag and directions
  } s1_dir_entry_t;

  typedef struct {
    int            cycle;
    int            idx;
    s1_dir_entry_t old;
  } s1_dir_undo_t;

  class bkw_s1_dir_shadow;
    localparam int Keep = 8;  // cycles of changes kept for replay
    s1_dir_entry_t entry[BKW_CFG.s1_dir_entries];
    s1_dir_undo_t undo[$];  // oldest first
    bit pending = 0;
    int pending_idx;
    s1_dir_entry_t pending_entry;
    longint stable_writes = 0;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (entry[k]) entry[k] = '0;
      undo.delete();
      pending = 0;
    endfunction

    function void set(int idx, s1_dir_entry_t value, int cycle);
      if (entry[idx] == value) return;
      undo.push_back('{cycle: cycle, idx: idx, old: entry[idx]});
      entry[idx] = value;
    endfunction

    // Entry as a read in cycle since saw it, before the changes of that cycle
    function s1_dir_entry_t read_at(int idx, int since);
      foreach (undo[k]) if (undo[k].cycle >= since && undo[k].idx == idx) return undo[k].old;
      return entry[idx];
    endfunction

    // The stable bit compares the landing write with the entry as it is when the write lands
    function void end_cycle(bkw_sweep_t sweep, bit write, bkw_ftq_entry_t written, int cycle);
      bit swept = sweep.active[GRP_BTB];
      if (pending && !swept) begin
        s1_dir_entry_t present = entry[pending_idx];
        pending_entry.stable = present.valid && present.tag == pending_entry.tag &&
            present.dir == pending_entry.dir;
        if (pending_entry.stable) stable_writes++;
        set(pending_idx, pending_entry, cycle);
      end
      if (swept) foreach (entry[k]) if (entry[k].valid) set(k, '0, cycle);
      pending = write;
      pending_idx = int'(s1_dir_index(written.block.start_pc, written.ckpt.path,
                                      written.ckpt.imli));
      pending_entry = '0;
      pending_entry.valid = 1'b1;
      pending_entry.tag = s1_dir_tag(written.block.start_pc);
      if (written.block.taken) pending_entry.dir[written.block.taken_slot] = 1'b1;
      while (undo.size() > 0 && undo[0].cycle < cycle - Keep) void'(undo.pop_front());
    endfunction
  endclass

  // BUBBLE CAUSES
  typedef enum int {
    CAUSE_UBTB,      // S0 made the final prediction
    CAUSE_BTB,       // S1 overrode S0 and S2 agreed
    CAUSE_OVERRIDE,  // S2 overrode S1
    CAUSE_STALLED,   // forced write, late-table stall, full FTQ, sweep or back-end redirect
    CAUSE_OTHER      // the block's reads could not be followed
  } cause_e;
  localparam int NumCauses = 5;

  // Source of S1's direction for a conditional slot
  typedef enum int {
    S1_FROM_UBTB,
    S1_FROM_TABLE,
    S1_FROM_BIMODAL
  } s1_source_e;

  // Why S2 overrode S1, from the first slot at which the two differ
  typedef enum int {
    REASON_TAGE_VS_BIMODAL,
    REASON_TAGE_VS_S1_TABLE,
    REASON_TAGE_VS_UBTB_KEEP,
    REASON_TAGE_VS_VETO,
    REASON_CORRECTOR,
    REASON_INDIRECT,
    REASON_OTHER
  } reason_e;
  localparam int NumReasons = 7;

  // What the veto read gave a micro-BTB hit of type BR_COND whose entry holds its taken slot
  // not taken. An unstable entry vetoes nothing, and neither does a stable one while the TAGE
  // group is closed or in the cycle after a back-end redirect.
  typedef enum int {
    VETO_NONE,
    VETO_APPLIED,
    VETO_UNSTABLE,
    VETO_CLOSED,
    VETO_BLIND
  } veto_e;

  typedef struct packed {
    logic        rd_valid;
    bkw_rd_req_t rd;
    ubtb_view_t  ubtb;            // S0's micro-BTB lookup in this cycle
    int          cycle;
    longint      model_cycle;     // the same cycle as the reference model counts it
    logic        s1_redirect;
    logic        s2_redirect;
    logic        disturbed;
    logic        tage_open;
    logic        after_redirect;  // a back-end redirect in the cycle before
  } bkw_cycle_view_t;

  class bkw_bubble_check;
    bit enabled;
    bkw_ubtb_shadow ubtb;
    bkw_s1_dir_shadow s1_dir;
    bkw_ref_pkg::bkw_ref_model model;  // the monitor's model, set by the testbench
    bkw_cycle_view_t history[$];  // newest last
    bit last_be_redirect = 0;
    string test_name;

    // block whose gap is open
    bit open = 0;
    int open_cycle;
    bkw_block_t open_block;
    bit open_disturbed;
    bit open_unknown;
    string open_why;
    int open_gap;
    cause_e open_cause;
    reason_e open_reason;
    int open_expected;
    bit open_s5;
    logic [1:0] open_redirects;  // seen S1 and S2 redirects
    logic [1:0] open_warranted;  // expected S1 and S2 redirects
    bkw_stage_pred_t open_pred[3];  // S0, S1 and S2
    bkw_spec_t open_ckpt;
    veto_e open_veto;
    bit open_hit_right;  // S0 hit the micro-BTB and S2 wrote its prediction

    // last block whose gap closed, for the directed tests
    bit closed_now = 0;
    bkw_block_t closed_block;
    cause_e closed_cause;
    int closed_gap;
    int closed_cycle;
    bkw_spec_t closed_ckpt;
    veto_e closed_veto;
    bit closed_hit_right;

    // results
    longint taken[NumCauses];
    longint bubbles[NumCauses];
    longint bubbles_taken[NumCauses];
    longint overrides[NumReasons];
    longint override_bubbles[NumReasons];
    longint overrides_to_taken = 0;
    longint overrides_to_not_taken = 0;
    longint blocks = 0;
    longint skipped = 0;  // reads not followed, no stall
    longint checked = 0;
    longint checked_not_taken = 0;
    longint failures = 0;
    longint unwarranted[2] = '{0, 0};
    longint missing[2] = '{0, 0};
    longint ubtb_next_pc_mismatches = 0;
    longint ubtb_hits = 0;
    longint ubtb_weak = 0;
    longint s1_table_hits = 0;
    longint s1_table_used = 0;
    longint keep_rule = 0;
    longint vetoes = 0;
    longint vetoes_confirmed = 0;  // S2 wrote the block not taken
    longint vetoes_overturned = 0;  // S2 took the block at the vetoed branch
    longint vetoes_taken_elsewhere = 0;  // S2 took the block at another branch
    longint vetoes_unstable = 0;
    longint vetoes_closed = 0;
    longint vetoes_blind = 0;
    longint s5_blocks = 0;
    longint s5_bubbles = 0;
    int cases_left = 25;
    int others_left = 5;

    function new(string name);
      test_name = name;
      enabled = !$test$plusargs("no_bubble_check");
      ubtb = new();
      s1_dir = new();
      foreach (taken[k]) begin
        taken[k] = 0;
        bubbles[k] = 0;
        bubbles_taken[k] = 0;
      end
      foreach (overrides[k]) begin
        overrides[k] = 0;
        override_bubbles[k] = 0;
      end
    endfunction

    function string cause_name(cause_e cause);
      case (cause)
        CAUSE_UBTB: return "ubtb";
        CAUSE_BTB: return "btb";
        CAUSE_OVERRIDE: return "override";
        CAUSE_STALLED: return "stalled";
        default: return "other";
      endcase
    endfunction

    function string reason_name(reason_e reason);
      case (reason)
        REASON_TAGE_VS_BIMODAL: return "tage_vs_bimodal";
        REASON_TAGE_VS_S1_TABLE: return "tage_vs_s1_table";
        REASON_TAGE_VS_UBTB_KEEP: return "tage_vs_ubtb_keep";
        REASON_TAGE_VS_VETO: return "tage_vs_veto";
        REASON_CORRECTOR: return "corrector";
        REASON_INDIRECT: return "indirect";
        default: return "other";
      endcase
    endfunction

    function void reset();
      if (open) close(CAUSE_OTHER, 0);
      history.delete();
      last_be_redirect = 0;
      ubtb.reset();
      s1_dir.reset();
    endfunction

    function void step(bkw_sample_t seen, bit write, bit full, int cycle);
      bkw_cycle_view_t now;
      closed_now = 0;
      now.rd_valid = seen.early_rd.valid;
      now.rd = seen.early_rd;
      now.ubtb = seen.early_rd.valid ? ubtb.lookup(seen.early_rd) : '0;
      now.cycle = cycle;
      now.model_cycle = model != null ? model.cycle + 1 : -1;
      now.s1_redirect = seen.s1_redirect;
      now.s2_redirect = seen.s2_redirect;
      now.disturbed = seen.stall_early || seen.stall_late || full || seen.sweeping ||
          seen.be_redirect.valid;
      now.tage_open = !group_closed(seen.sweep, GRP_TAGE);
      now.after_redirect = last_be_redirect;
      last_be_redirect = seen.be_redirect.valid;
      history.push_back(now);
      if (history.size() > 3) void'(history.pop_front());
      if (now.ubtb.hit) ubtb_hits++;
      if (now.ubtb.weak_match) ubtb_weak++;

      if (open && now.disturbed) open_disturbed = 1;
      if (seen.be_redirect.valid) begin
        if (open) close(CAUSE_STALLED, 0);
      end else if (write) begin
        if (open) finish();
        start(seen.ftq_wr.entry, cycle);
      end else if (open && !full) begin
        open_gap++;
      end

      // Trainings land after the lookups of this cycle
      ubtb.end_cycle(seen.sweep, write, seen.ftq_wr.entry.block);
      s1_dir.end_cycle(seen.sweep, write, seen.ftq_wr.entry, cycle);
    endfunction

    function void close(cause_e cause, int gap);
      bubbles[cause] += longint'(gap);
      if (open_block.taken) begin
        taken[cause]++;
        bubbles_taken[cause] += longint'(gap);
      end
      open = 0;
      closed_now = 1;
      closed_block = open_block;
      closed_cause = cause;
      closed_gap = gap;
      closed_cycle = open_cycle;
      closed_ckpt = open_ckpt;
      closed_veto = open_veto;
      closed_hit_right = open_hit_right;
    endfunction

    // A block that read the L2 can be cut at a third L2 candidate, which neither the written
    // block nor the ways' metadata show. Take it from the model's snapshot of the early read,
    // which stays in flight until the model takes the write.
    function bit s1_cut(bkw_ftq_entry_t entry, bkw_cycle_view_t read, output bit found);
      found = 1'b1;
      if (!entry.meta.btb.l2_read) return btb_cut(entry.block.start_pc, entry.meta.btb);
      foreach (model.inflight[i])
      if (model.inflight[i].cycle == read.model_cycle &&
          model.inflight[i].rd.pc == entry.block.start_pc)
        return model.s1_resp(model.inflight[i]).cut;
      found = 1'b0;
      return 1'b0;
    endfunction

    // Expected S0, S1 and S2 predictions of a written block. S0 read it in the cycle of read
    // and S1 fired it in the cycle of held. S2's taken target is the written one. The veto
    // read and the S1 read of the direction table share one entry, which S0 read in the cycle
    // of read with the block's snapshot.
    function void expect_preds(bkw_ftq_entry_t entry, bkw_cycle_view_t read, bkw_cycle_view_t held,
                               bit cut, output bkw_stage_pred_t pred[3], output bit keep,
                               output s1_source_e source[2], output veto_e veto);
      bkw_block_t block = entry.block;
      ubtb_view_t view = read.ubtb;
      logic [1:0] dir;
      bkw_ind_meta_t ind;
      s1_dir_entry_t table_entry;
      bit table_match;
      bit table_hit;
      vaddr_t ret_addr = model.targets.ras_addr(entry.ckpt.ras, read.model_cycle);
      table_entry = s1_dir.read_at(int'(s1_dir_index(block.start_pc, entry.ckpt.path,
                                                     entry.ckpt.imli)), read.cycle);
      table_match = table_entry.valid && table_entry.tag == s1_dir_tag(block.start_pc);

      // Veto of a conditional micro-BTB hit, which then predicts as a weak entry does
      veto = VETO_NONE;
      if (view.hit && view.entry.br_type == BR_COND && table_match &&
          !table_entry.dir[view.entry.taken_slot])
        veto = !table_entry.stable ? VETO_UNSTABLE : !read.tage_open ? VETO_CLOSED :
            read.after_redirect ? VETO_BLIND : VETO_APPLIED;
      if (veto == VETO_APPLIED) begin
        view.hit = 1'b0;
        view.weak_match = 1'b1;
      end
      pred[0] = ubtb_pred(block.start_pc, view, ret_addr);

      // S1's return and indirect targets, by the model's rules and its copies of the tables
      block.slot = model.s1_targets(block.start_pc, block.priv, block.asid_hash, entry.ckpt,
                                    block.slot, entry.meta.ind.base_read, read.model_cycle,
                                    held.model_cycle, ind);

      // Keep rule first, then the S1 direction table for blocks that read the tagged tables
      keep = 0;
      for (int i = 0; i < 2; i++)
      if (view.hit && block.slot[i].valid && block.slot[i].off == view.entry.end_off &&
          block.slot[i].br_type == view.entry.br_type && block.slot[i].target == pred[0].target)
        keep = 1;
      table_hit = entry.meta.tage.read && table_match;
      for (int i = 0; i < 2; i++) begin
        if (keep && block.slot[i].off <= view.entry.end_off) begin
          dir[i] = block.slot[i].off == view.entry.end_off;
          source[i] = S1_FROM_UBTB;
        end else if (table_hit) begin
          dir[i] = table_entry.dir[i];
          source[i] = S1_FROM_TABLE;
        end else begin
          dir[i] = bkw_ref_pkg::bim_dir(entry.meta.bim, block.slot[i].off);
          source[i] = S1_FROM_BIMODAL;
        end
      end
      if (table_hit) s1_table_hits++;
      pred[1] = form_pred(block.start_pc, block.slot, cut, dir);

      // S2 is the written block
      dir = '0;
      if (block.taken) dir[block.taken_slot] = 1'b1;
      pred[2] = form_pred(block.start_pc, block.slot, block.cut, dir);
      if (block.taken) pred[2].target = entry.block.target;
    endfunction

    // First slot at which S1 and S2 part, and where S2's direction came from
    function reason_e override_reason(bkw_ftq_entry_t entry, bkw_stage_pred_t pred[3],
                                      s1_source_e source[2], veto_e veto, off_t vetoed_off);
      bkw_block_t block = entry.block;
      for (int i = 0; i < 2; i++) begin
        bkw_slot_t slot = block.slot[i];
        bit s2_dir = block.taken && block.taken_slot == i;
        bit s1_dir = pred[1].taken && pred[1].taken_slot == i && pred[1].end_off == slot.off;
        if (!slot.valid) continue;
        if (slot.br_type != BR_COND) return pred[1].target != pred[2].target ? REASON_INDIRECT :
            REASON_OTHER;
        if (s1_dir != s2_dir) begin
          bkw_sc_slot_meta_t sc = entry.meta.sc.slot[i];
          bit tage_dir = entry.meta.tage.slot[i].tage_taken;
          if (!entry.meta.tage.read) return REASON_OTHER;
          if (sc.used && sc.above && !sc.sum[ScSumW-1] != tage_dir && s2_dir != tage_dir)
            return REASON_CORRECTOR;
          if (veto == VETO_APPLIED && source[i] == S1_FROM_TABLE && slot.off == vetoed_off)
            return REASON_TAGE_VS_VETO;
          case (source[i])
            S1_FROM_UBTB: return REASON_TAGE_VS_UBTB_KEEP;
            S1_FROM_TABLE: return REASON_TAGE_VS_S1_TABLE;
            default: return REASON_TAGE_VS_BIMODAL;
          endcase
        end
        if (s2_dir) return pred[1].target != pred[2].target ? REASON_INDIRECT : REASON_OTHER;
      end
      return REASON_OTHER;
    endfunction

    function int cost(bkw_stage_pred_t pred[3]);
      return pred[2] != pred[1] ? 2 : pred[1] != pred[0] ? 1 : 0;
    endfunction

    // The block written in cycle t was read by S0 in t-2 and held by S1 in t-1. S0 fired its
    // next block in t-1, so S1 fired this one then, and that read shows where the micro-BTB
    // sent it.
    function void start(bkw_ftq_entry_t entry, int cycle);
      bkw_cycle_view_t read = history.size() == 3 ? history[0] : '0;
      bkw_cycle_view_t next = history.size() == 3 ? history[1] : '0;
      bkw_cycle_view_t now = history[history.size()-1];
      bkw_block_t block = entry.block;
      bkw_stage_pred_t pred[3];
      s1_source_e source[2];
      veto_e veto;
      bit keep;
      bit cut;
      bit cut_found;

      blocks++;
      open = 1;
      open_cycle = cycle;
      open_block = block;
      open_ckpt = entry.ckpt;
      open_gap = 0;
      open_disturbed = read.disturbed || next.disturbed || now.disturbed;
      open_unknown = 0;
      open_why = "";
      open_s5 = 0;
      open_veto = VETO_NONE;
      open_hit_right = 0;
      open_redirects = {now.s2_redirect, next.s1_redirect};
      if (model == null) begin
        open_unknown = 1;
        open_why = "the reference model is not connected yet";
        return;
      end
      if (history.size() < 3 || !read.rd_valid || read.rd.pc != block.start_pc ||
          read.rd.priv != block.priv || read.rd.asid_hash != block.asid_hash) begin
        open_unknown = 1;
        open_why = "no early read of the block two cycles before its write";
        return;
      end
      if (!next.rd_valid) begin
        open_unknown = 1;
        open_why = "no early read in the cycle after the block's";
        return;
      end

      cut = s1_cut(entry, read, cut_found);
      if (!cut_found) begin
        open_unknown = 1;
        open_why = "the model holds no read of the block's L2 ways";
        return;
      end

      expect_preds(entry, read, next, cut, pred, keep, source, veto);
      open_veto = veto;
      open_hit_right = read.ubtb.hit && veto != VETO_APPLIED && pred[0] == pred[2];
      if (next.rd.pc != pred[0].target) begin
        ubtb_next_pc_mismatches++;
        open_unknown = 1;
        open_why = $sformatf(
            "S0 continued at %h, the micro-BTB shadow gives %h", next.rd.pc, pred[0].target
        );
        if (enabled) check(0, $sformatf("block %h: %s", block.start_pc, open_why));
        return;
      end
      if (pred[2].taken != block.taken || pred[2].end_off != block.end_off ||
          pred[2].target != block.target) begin
        open_unknown = 1;
        open_why = "the written block does not follow from its own slots";
        return;
      end

      open_pred = pred;
      open_warranted = {pred[2] != pred[1], pred[1] != pred[0]};
      open_expected = cost(pred);
      open_cause = open_expected == 2 ? CAUSE_OVERRIDE : open_expected == 1 ? CAUSE_BTB : CAUSE_UBTB;
      open_reason = REASON_OTHER;
      if (keep) keep_rule++;
      case (veto)
        VETO_APPLIED: begin
          vetoes++;
          if (!block.taken) vetoes_confirmed++;
          else if (block.end_off == read.ubtb.entry.end_off) vetoes_overturned++;
          else vetoes_taken_elsewhere++;
        end
        VETO_UNSTABLE: vetoes_unstable++;
        VETO_CLOSED: vetoes_closed++;
        VETO_BLIND: vetoes_blind++;
        default: ;
      endcase
      foreach (source[i]) if (source[i] == S1_FROM_TABLE && block.slot[i].valid &&
          block.slot[i].br_type == BR_COND) s1_table_used++;
      if (open_expected == 2) begin
        open_reason = override_reason(entry, pred, source, veto, read.ubtb.entry.end_off);
        overrides[open_reason]++;
        if (block.taken) overrides_to_taken++;
        else overrides_to_not_taken++;
      end

      // Second review case S5: a confirmed micro-BTB hit that TAGE keeps taken against bimodal
      for (int i = 0; i < 2; i++)
      if (keep && pred[0] == pred[2] && block.taken && block.taken_slot == i &&
          block.slot[i].br_type == BR_COND && !bkw_ref_pkg::bim_dir(
              entry.meta.bim, block.slot[i].off
          ) && entry.meta.tage.read && entry.meta.tage.slot[i].tage_taken)
        open_s5 = 1;
    endfunction

    function void finish();
      cause_e cause;
      bit good;
      if (open_disturbed) cause = CAUSE_STALLED;
      else if (open_unknown) cause = CAUSE_OTHER;
      else cause = open_cause;
      if (cause == CAUSE_OTHER) skipped++;
      if (cause == CAUSE_OTHER && others_left > 0) begin
        others_left--;
        $display("BUBBLE OTHER cycle %0d pc %h: %s", open_cycle, open_block.start_pc, open_why);
      end
      if (cause != CAUSE_STALLED && cause != CAUSE_OTHER) begin
        good = open_gap == open_expected && open_redirects == open_warranted;
        if (open_block.taken) checked++;
        else checked_not_taken++;
        if (cause == CAUSE_OVERRIDE) override_bubbles[open_reason] += longint'(open_gap);
        if (open_s5) begin
          s5_blocks++;
          s5_bubbles += longint'(open_gap);
        end
        for (int stage = 0; stage < 2; stage++) begin
          if (open_redirects[stage] && !open_warranted[stage]) unwarranted[stage]++;
          if (!open_redirects[stage] && open_warranted[stage]) missing[stage]++;
        end
        if (!good) report_case();
        if (enabled)
          check(good, $sformatf(
                "block %h written in cycle %0d: %0d bubbles, its cause %s gives %0d",
                open_block.start_pc,
                open_cycle,
                open_gap,
                cause_name(
                    open_cause
                ),
                open_expected
                ));
      end
      close(cause, open_gap);
    endfunction

    function void report_case();
      failures++;
      if (cases_left == 0) return;
      cases_left--;
      $display(
          "BUBBLE CASE test %s cycle %0d pc %h end %0d taken %0b: cause %s, expected %0d bubbles, seen %0d, S1/S2 redirect expected %0b%0b seen %0b%0b",
          test_name, open_cycle, open_block.start_pc, open_block.end_off, open_block.taken,
          cause_name(open_cause), open_expected, open_gap, open_warranted[0], open_warranted[1],
          open_redirects[0], open_redirects[1]);
      for (int stage = 0; stage < 3; stage++)
      $display("BUBBLE CASE   S%0d %p", stage, open_pred[stage]);
    endfunction

    function void final_report();
      longint total_taken = 0;
      longint total_bubbles = 0;
      longint total_overrides = 0;
      if (open) close(CAUSE_OTHER, 0);
      for (int k = 0; k < NumCauses; k++) begin
        string name = cause_name(cause_e'(k));
        total_taken += taken[k];
        total_bubbles += bubbles[k];
        $display("METRIC taken_blocks_%s %0d", name, taken[k]);
        $display("METRIC bubbles_%s %0d", name, bubbles[k]);
        $display("METRIC bubbles_taken_%s %0d", name, bubbles_taken[k]);
      end
      $display("METRIC bubble_split_taken_blocks %0d", total_taken);
      $display("METRIC bubble_split_bubbles %0d", total_bubbles);
      for (int k = 0; k < NumReasons; k++) begin
        string name = reason_name(reason_e'(k));
        total_overrides += overrides[k];
        $display("METRIC s2_override_%s %0d", name, overrides[k]);
        $display("METRIC bubbles_s2_override_%s %0d", name, override_bubbles[k]);
      end
      $display("METRIC s2_override_blocks %0d", total_overrides);
      $display("METRIC s2_override_to_taken %0d", overrides_to_taken);
      $display("METRIC s2_override_to_not_taken %0d", overrides_to_not_taken);
      $display("METRIC bubble_check_enabled %0d", enabled);
      $display("METRIC bubble_blocks %0d", blocks);
      $display("METRIC bubble_checked %0d", checked + checked_not_taken);
      $display("METRIC bubble_checked_taken %0d", checked);
      $display("METRIC bubble_checked_not_taken %0d", checked_not_taken);
      $display("METRIC bubble_skipped %0d", skipped);
      $display("METRIC bubble_mismatches %0d", failures);
      $display("METRIC s1_redirect_unwarranted %0d", unwarranted[0]);
      $display("METRIC s1_redirect_missing %0d", missing[0]);
      $display("METRIC s2_redirect_unwarranted %0d", unwarranted[1]);
      $display("METRIC s2_redirect_missing %0d", missing[1]);
      $display("METRIC ubtb_next_pc_mismatches %0d", ubtb_next_pc_mismatches);
      $display("METRIC ubtb_hit_reads %0d", ubtb_hits);
      $display("METRIC ubtb_weak_reads %0d", ubtb_weak);
      $display("METRIC ubtb_allocations %0d", ubtb.allocations);
      $display("METRIC ubtb_evictions %0d", ubtb.evictions);
      $display("METRIC ubtb_trainings_dropped %0d", ubtb.dropped);
      $display("METRIC ubtb_keep_rule %0d", keep_rule);
      $display("METRIC ubtb_vetoes %0d", vetoes);
      $display("METRIC ubtb_vetoes_confirmed %0d", vetoes_confirmed);
      $display("METRIC ubtb_vetoes_overturned %0d", vetoes_overturned);
      $display("METRIC ubtb_vetoes_taken_elsewhere %0d", vetoes_taken_elsewhere);
      $display("METRIC ubtb_vetoes_withheld_unstable %0d", vetoes_unstable);
      $display("METRIC ubtb_vetoes_withheld_group_closed %0d", vetoes_closed);
      $display("METRIC ubtb_vetoes_withheld_after_redirect %0d", vetoes_blind);
      $display("METRIC s1_table_stable_writes %0d", s1_dir.stable_writes);
      $display("METRIC s1_table_hits %0d", s1_table_hits);
      $display("METRIC s1_table_slots_used %0d", s1_table_used);
      $display("METRIC s5_blocks %0d", s5_blocks);
      $display("METRIC s5_bubbles %0d", s5_bubbles);

      // Skip bound
      if (enabled)
        check(skipped * 100 <= blocks, $sformatf(
              "the bubble check skipped %0d of %0d blocks, more than 1%%", skipped, blocks));
    endfunction
  endclass

  typedef int pc_count_t[vaddr_t];

  class bkw_scoreboard;
    bkw_backend      backend;
    bkw_alloc_record alloc             [$];
    int              cycle                  = 0;
    bit              next_idx_known         = 0;
    ftq_idx_t        next_idx;
    bit              next_start_known       = 0;
    vaddr_t          next_start;
    bkw_block_t      trained           [$];
    bit              prev_hold              = 0;
    bkw_fetch_t      prev_fetch;
    bit              restore_pending        = 0;
    vaddr_t          restore_target;
    int              restore_cycle;
    int              idle_cycles            = 0;
    int              hang_limit             = 2000;
    bit              pwr_ever               = 0;
    bit              maint_ever             = 0;
    bit              seen_reset             = 0;
    bit              first_write_seen       = 0;
    bit              first_offer_seen       = 0;
    int              first_write_since      = -1;
    int              first_offer_since      = -1;

    // bubble accounting
    bit              gap_open               = 0;
    bit              gap_valid              = 0;
    bit              gap_taken              = 0;  // the block before the gap is taken
    int              gap                    = 0;
    longint          bubbles                = 0;
    longint          bubbles_taken_only     = 0;
    longint          taken_blocks           = 0;
    longint          restores               = 0;
    longint          restores_late          = 0;
    longint          writes                 = 0;
    longint          trains                 = 0;
    longint          swept_records          = 0;  // records left untrained by the reset sweep
    bit              sweep_train_done       = 0;
    longint          marked_records         = 0;  // records of later entries that the sweep marked
    bit              marked_train_done      = 0;
    longint          full_cycles            = 0;
    longint          stall_cycles           = 0;
    longint          btb_writes             = 0;
    longint          bim_writes             = 0;
    longint          handler_ctx_writes     = 0;
    longint          index_reuse            = 0;
    ftq_idx_t        squashed_idx      [$];

    // causes, and per start PC its writes and those before its first training
    bkw_bubble_check causes;
    bkw_tage_watch   tage;
    bkw_sc_watch     sc;
    pc_count_t       pc_writes;
    pc_count_t       ahead_of_train;

    function new(bkw_backend source, string test_name);
      backend = source;
      causes = new(test_name);
      tage = new();
      sc = new(source.image);
    endfunction

    function void reset_seen(vaddr_t boot_addr);
      alloc.delete();
      trained.delete();
      next_idx_known = 0;
      next_start_known = 1;
      next_start = boot_addr;
      prev_hold = 0;
      restore_pending = 0;
      gap_open = 0;
      causes.reset();
      tage.reset();
      sc.reset();
      idle_cycles = 0;
      seen_reset = 1;
      first_write_seen = 0;
      first_offer_seen = 0;
    endfunction

    function int find_record(ftq_idx_t idx);
      foreach (alloc[k]) if (alloc[k].idx == idx && !alloc[k].committed) return k;
      return -1;
    endfunction

    function void step(bkw_sample_t seen);
      bit redirect = seen.be_redirect.valid;
      bit write = seen.ftq_wr.valid && !redirect;
      bit full = alloc.size() >= FtqEntries;
      cycle++;

      if (!seen.rst_n || seen.since_release < 2) begin
        check(!seen.fetch_valid && !seen.maint_done && !seen.pwr_ack && !seen.maint_ready,
              "an output is high while the unit is in reset");
        return;
      end
      if (!seen_reset) return;

      // Handshakes of the idle partners
      if (seen.pwr_req) pwr_ever = 1;
      if (seen.maint_valid) maint_ever = 1;
      if (!pwr_ever) check(!seen.pwr_ack, "pwr_ack_o is high without a power request");
      if (!maint_ever) check(!seen.maint_done, "maint_done_o pulses without a request");
      if (seen.since_release < 500)
        check(!seen.maint_ready && !seen.pwr_ack,
              "maint_ready_o or pwr_ack_o high during the sweep");

      // First block after reset
      if (seen.fetch_valid && !first_offer_seen) begin
        first_offer_seen  = 1;
        first_offer_since = seen.since_release;
        check(first_write_seen && first_offer_since == first_write_since + 1,
              "the first block is not offered in the cycle after its write");
      end

      // Fetch payload holds until the transfer
      if (prev_hold) begin
        check(seen.fetch_valid, "fetch_valid_o fell without a transfer or a redirect");
        check(!seen.fetch_valid || seen.fetch == prev_fetch,
              "fetch_o changed while waiting for ready");
      end
      prev_hold  = seen.fetch_valid && !seen.fetch_ready && !redirect;
      prev_fetch = seen.fetch;

      // Transfers follow allocation order and form a connected path
      if (seen.fetch_valid && seen.fetch_ready) check_transfer(seen.fetch);

      // Restart after a back-end redirect. The early read is not flagged while the tables are
      // swept, so redirects during a sweep are left out.
      if (seen.sweeping) restore_pending = 0;
      if (restore_pending) begin
        if (seen.early_rd.valid) begin
          check(seen.early_rd.pc == restore_target, $sformatf(
                "first read after the redirect is %h, not %h", seen.early_rd.pc, restore_target));
          if (cycle != restore_cycle + 1) restores_late++;
          restore_pending = 0;
        end
      end

      check_redirect(seen);
      if (seen.train_valid && seen.train_ready)
        check_train(seen.train_entry,
                    seen.sweep.active[GRP_BTB] || seen.sweep.active[GRP_BIM] ||
                    seen.sweep.active[GRP_TAGE]);
      foreach (backend.committed[k]) check_commit(backend.committed[k]);
      if (seen.btb_wr.valid) check_btb_write(seen.btb_wr);
      if (seen.bim_wr.valid) check_bim_write(seen.bim_wr);
      if (seen.stall_early) stall_cycles++;
      if (full) full_cycles++;

      // The first write lands on the fifth rising edge after rst_ni rises, three cycles after the
      // logic leaves reset on the second.
      if (seen.ftq_wr.valid && !first_write_seen && !redirect) begin
        first_write_seen  = 1;
        first_write_since = seen.since_release;
        check(first_write_since + 1 == 5, $sformatf(
              "first FTQ write on rising edge %0d after reset", first_write_since + 1));
        check(seen.ftq_wr.entry.block.start_pc == backend.image.boot_addr, $sformatf(
              "first block at %h, not the boot address", seen.ftq_wr.entry.block.start_pc));
      end
      if (write) check_write(seen, full);
      bubble_step(seen, write, full);
      causes.step(seen, write, full, cycle);
      tage.step(seen.tage_wr, cycle);
      sc.step(seen, write, full);

      // Hang watchdog
      if (write || full || !seen.fetch_ready) idle_cycles = 0;
      else idle_cycles++;
      if (idle_cycles > hang_limit)
        abort($sformatf("no FTQ write for %0d cycles with room and a ready fetch unit", idle_cycles
              ));
    endfunction

    function void check_transfer(bkw_fetch_t fetch);
      int position = -1;
      foreach (alloc[k])
      if (!alloc[k].issued) begin
        position = k;
        break;
      end
      if (position < 0) begin
        check(0, $sformatf("transfer of entry %0d that was never written", fetch.ftq_idx));
        return;
      end
      begin
        bkw_alloc_record record = alloc[position];
        taken_slot_e slot = !record.block.taken ? SLOT_NONE : record.block.taken_slot ? SLOT_1 : SLOT_0;
        check(fetch.ftq_idx == record.idx, $sformatf(
              "transfer of entry %0d, expected %0d", fetch.ftq_idx, record.idx));
        check(
            fetch.start_pc == record.block.start_pc && fetch.end_off == record.block.end_off &&
              fetch.target == record.block.target && fetch.taken_slot == slot,
            $sformatf("fetch payload of entry %0d differs from its write", record.idx));
        check(record.written < cycle, "entry offered in the cycle of its write");
        record.issued = 1;
      end
      if (next_start_known)
        check(fetch.start_pc == next_start, $sformatf(
              "fetch stream broken: block at %h, expected %h", fetch.start_pc, next_start));
      next_start_known = 1;
      next_start = fetch.target;
    endfunction

    function void check_redirect(bkw_sample_t seen);
      bkw_resolve_item winner = backend.winner;
      check(seen.be_redirect.valid == (winner != null), $sformatf(
            "be_redirect %0b while the back end %s",
            seen.be_redirect.valid,
            winner != null ? "sent a mispredict" : "sent none"
            ));
      if (winner == null || !seen.be_redirect.valid) return;
      check(seen.be_redirect.target == winner.resolve.target, $sformatf(
            "redirect to %h, expected %h", seen.be_redirect.target, winner.resolve.target));
      begin
        int position = find_record(winner.resolve.ftq_idx);
        check(position >= 0, $sformatf(
              "redirect names entry %0d that is not live", winner.resolve.ftq_idx));
        if (position >= 0) begin
          while (alloc.size() > position + 1) squashed_idx.push_back(alloc.pop_back().idx);
          while (squashed_idx.size() > 64) void'(squashed_idx.pop_front());
          next_idx_known = 1;
          next_idx = ftq_idx_t'((int'(alloc[position].idx) + 1) % FtqEntries);
          sc.redirect(winner, alloc[position].ckpt);
        end
      end
      next_start_known = 1;
      next_start = winner.resolve.target;
      if (!seen.sweeping) begin
        restore_pending = 1;
        restore_target  = winner.resolve.target;
        restore_cycle   = cycle;
        restores++;
      end
      prev_hold = 0;
      gap_valid = 0;
    endfunction

    function void check_commit(bkw_backend_block block);
      int position = find_record(block.fetch.ftq_idx);
      check(position >= 0, $sformatf("commit of entry %0d that is not live", block.fetch.ftq_idx));
      if (position < 0) return;
      for (int k = 0; k < position; k++)
      check(alloc[k].committed, $sformatf(
            "commit of entry %0d skips an older entry", block.fetch.ftq_idx));
      alloc[position].committed = 1;
      alloc[position].be = block;
    endfunction

    function void check_train(bkw_ftq_entry_t entry, bit swept);
      bkw_alloc_record record;
      trains++;
      if (alloc.size() == 0 || !alloc[0].committed) begin
        check(0, "training took an entry that was not committed");
        return;
      end
      record = alloc.pop_front();

      // Leading entries trained while the tables are swept after reset
      if (!swept) sweep_train_done = 1;
      if (!sweep_train_done) swept_records += record.be.records.size();
      if (sweep_train_done && !entry.meta.btb.swept) marked_train_done = 1;
      if (sweep_train_done && !marked_train_done) marked_records += record.be.records.size();
      check(
          entry.block.start_pc == record.be.fetch.start_pc, $sformatf(
          "trained entry starts at %h, expected %h", entry.block.start_pc, record.be.fetch.start_pc
          ));
      check(entry.block.end_off == record.be.end_off, $sformatf(
            "trained entry %h ends at %0d, expected %0d",
            entry.block.start_pc,
            entry.block.end_off,
            record.be.end_off
            ));
      check(entry.block.taken == record.be.taken && entry.block.target == record.be.target,
            $sformatf(
            "trained entry %h has taken %0b target %h, expected %0b %h",
            entry.block.start_pc,
            entry.block.taken,
            entry.block.target,
            record.be.taken,
            record.be.target
            ));
      check(entry.outcome.trap == record.be.trap, $sformatf(
            "trained entry %h trap flag %0b", entry.block.start_pc, entry.outcome.trap));
      if (!ahead_of_train.exists(entry.block.start_pc))
        ahead_of_train[entry.block.start_pc] = pc_writes[entry.block.start_pc] - 1;
      tage.train(entry, cycle);
      trained.push_back(entry.block);
      if (trained.size() > 64) void'(trained.pop_front());
    endfunction

    function void check_write(bkw_sample_t seen, bit full);
      bkw_alloc_record record = new();
      writes++;
      check(!full, "S2 wrote with 48 entries between the train and allocate pointers");
      if (next_idx_known)
        check(seen.ftq_wr.idx == next_idx, $sformatf(
              "allocation of entry %0d, expected %0d", seen.ftq_wr.idx, next_idx));
      foreach (alloc[k])
      check(alloc[k].idx != seen.ftq_wr.idx, $sformatf("entry %0d allocated twice", seen.ftq_wr.idx
            ));
      foreach (squashed_idx[k])
      if (squashed_idx[k] == seen.ftq_wr.idx) begin
        index_reuse++;
        break;
      end
      check(
          seen.ftq_wr.entry.block.priv == seen.ctx.priv &&
            seen.ftq_wr.entry.block.asid_hash == asid_hash(
          seen.ctx.asid), $sformatf("entry %0d carries a stale privilege or ASID", seen.ftq_wr.idx
          ));
      record.idx = seen.ftq_wr.idx;
      record.block = seen.ftq_wr.entry.block;
      record.ckpt = seen.ftq_wr.entry.ckpt;
      record.written = cycle;
      alloc.push_back(record);
      if (!pc_writes.exists(record.block.start_pc)) pc_writes[record.block.start_pc] = 0;
      pc_writes[record.block.start_pc]++;
      next_idx_known = 1;
      next_idx = ftq_idx_t'((int'(seen.ftq_wr.idx) + 1) % FtqEntries);
    endfunction

    // Every written way holds a branch of a trained entry of the set
    function void check_btb_write(bkw_btb_wr_t write);
      btb_writes++;
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        bkw_btb_entry_t entry = write.entry[w];
        bit found = 0;
        if (!write.way_en[w]) continue;
        foreach (trained[k])
        if (btb_set(trained[k].start_pc) == write.set &&
            btb_tag(trained[k].start_pc) == entry.tag && trained[k].priv == entry.priv &&
            trained[k].asid_hash == entry.asid_hash)
          found = 1;
        if (entry.priv == 2'd3) handler_ctx_writes++;
        check(found, $sformatf(
              "BTB write to set %0d way %0d with tag %h, privilege %0d, ASID hash %h matches no trained entry",
              write.set, w, entry.tag, entry.priv, entry.asid_hash));
      end
    endfunction

    function void check_bim_write(bkw_bim_wr_t write);
      bit found = 0;
      bim_writes++;
      foreach (trained[k]) if (bim_row(trained[k].start_pc) == write.row) found = 1;
      check(found, $sformatf("bimodal write to row %0d matches no trained entry", write.row));
    endfunction

    // Bubbles are the cycles without an FTQ write while the FTQ has room, outside the restart
    // after a back-end redirect.
    function void bubble_step(bkw_sample_t seen, bit write, bit full);
      if (seen.be_redirect.valid) begin
        gap_open = 0;
        return;
      end
      if (write) begin
        if (gap_open && gap_valid) bubbles += longint'(gap);
        if (gap_open && gap_valid && gap_taken) bubbles_taken_only += longint'(gap);
        gap_open = 1;
        gap_valid = 1;
        gap_taken = seen.ftq_wr.entry.block.taken;
        gap = 0;
        if (seen.ftq_wr.entry.block.taken) taken_blocks++;
      end else if (gap_open && !full) begin
        gap++;
      end
    endfunction
  endclass

  // PARTNER MODELS
  class bkw_fetch_model;
    int ready_pct = 100;
    int burst = 0;

    function bit ready();
      if (burst > 0) begin
        burst--;
        return 1'b0;
      end
      if (ready_pct < 100 && $urandom_range(99, 0) >= ready_pct) begin
        burst = $urandom_range(3, 0);
        return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // MAINTENANCE AND REDUCED-MODE PARTNERS
  localparam logic [NumGroups-1:0] PowerGroups = (1 << GRP_TAGE) | (1 << GRP_SC) | (1 << GRP_IND) |
                                                 (1 << GRP_L2);
  localparam int MaintDoneLimit = 1100;

  // The indirect group is judged once the design sweeps or parks it. The indirect predictor is
  // not built yet, and its group then stays idle.
  bit ind_group_seen = 0;

  function automatic logic [NumGroups-1:0] power_groups();
    return ind_group_seen ? PowerGroups : PowerGroups & ~(NumGroups'(1) << GRP_IND);
  endfunction

  // Post-reset sweep as the partners see it. It runs from the first cycle after reset until
  // the BTB group is no longer swept.
  class bkw_reset_sweep;
    bit running = 0;
    bit seen_active = 0;
    int cycle = 0;
    int last_cycle = -1;

    function void step(bkw_sample_t seen);
      cycle++;
      if (!seen.rst_n || seen.since_release < 2) begin
        running = 1;
        seen_active = 0;
        return;
      end
      if (running && seen.sweep.active[GRP_BTB]) begin
        seen_active = 1;
        last_cycle  = cycle;
      end else if (seen_active) begin
        running = 0;
      end
    endfunction
  endclass

  // Four-phase power controller. It raises pwr_req only after it has seen pwr_ack low and
  // lowers it only after it has seen pwr_ack high, and checks the acknowledge rules.
  typedef enum {
    PWR_IDLE,
    PWR_ENTER,
    PWR_REDUCED,
    PWR_WAKE
  } pwr_state_e;

  class bkw_pwr_ctrl;
    bit req = 0;
    pwr_state_e state = PWR_IDLE;
    bkw_reset_sweep reset_sweep = new();

    // Requests from the test, or at random when random_on is set
    int entries_wanted = 0;
    bit random_on = 0;
    int random_pct = 2;  // per mille of cycles in which an idle controller asks
    int hold_low = 100;
    int hold_high = 1500;
    int hold_left = 0;

    // What was seen
    bit ack_prev = 0;
    bit req_prev = 0;
    bit wake_swept = 0;  // the wake sweep ran since pwr_req fell
    int wake_last = -1;  // last cycle of the wake sweep
    int cycle = 0;
    int entries = 0;
    int wakes = 0;
    int reduced_cycles = 0;
    int req_in_sweep = 0;  // raised while a sweep runs
    int req_in_reset_sweep = 0;
    int req_in_maint = 0;  // raised while an operation is pending
    int req_first_cycle = 0;  // high in the first cycle after reset
    int resets_in_handshake = 0;
    int resets_in_wake = 0;
    int reduced_writes = 0;  // FTQ writes while pwr_ack is high
    int req_raised_at = -1;  // first cycle in which the present request is driven
    bit parked_at_reset = 0;  // pwr_req_i high in the last cycle of reset

    function void ask();
      entries_wanted++;
    endfunction

    // Raises pwr_req in the next cycle. Only while pwr_ack is low, as in reset.
    function void raise_now();
      if (state != PWR_IDLE) return;
      req = 1;
      state = PWR_ENTER;
      req_raised_at = cycle + 1;
    endfunction

    function bit drive();
      return req;
    endfunction

    function bit busy();
      return state != PWR_IDLE || entries_wanted > 0;
    endfunction

    // Called once per cycle with the sample of the cycle whose inputs were just driven.
    // maint_pending tells that an operation was pending before this cycle, and
    // maint_waiting_since gives the cycle in which the waiting maintenance request was first
    // driven, or -1.
    function void observe(bkw_sample_t seen, bit maint_pending, int maint_waiting_since);
      bit in_reset = !seen.rst_n || seen.since_release < 2;
      bit ack = seen.pwr_ack;
      logic [NumGroups-1:0] groups;
      logic [NumGroups-1:0] parked;
      logic [NumGroups-1:0] closed;
      if (seen.sweep.active[GRP_IND] || seen.sweep.off[GRP_IND]) ind_group_seen = 1;
      groups = power_groups();
      parked = seen.sweep.off & groups;
      closed = (seen.sweep.off | seen.sweep.active) & groups;
      cycle++;
      reset_sweep.step(seen);

      if (in_reset) begin
        parked_at_reset = seen.pwr_req;
        if (state == PWR_REDUCED || state == PWR_ENTER) resets_in_handshake++;
        if (state == PWR_WAKE) resets_in_wake++;
        state = req ? PWR_ENTER : PWR_IDLE;
        wake_swept = 0;
        ack_prev = 0;
        req_prev = req;
        return;
      end
      if (seen.since_release == 2 && seen.pwr_req) req_first_cycle++;

      // Acknowledge rules
      if (reset_sweep.running)
        check(!ack, "pwr_ack_o is high before the post-reset sweep has ended");
      if (ack && !ack_prev) begin
        int lag = cycle - reset_sweep.last_cycle;
        if (parked_at_reset)
          check(lag == 1, $sformatf("pwr_ack_o rose %0d cycles after the post-reset sweep", lag));
        parked_at_reset = 0;
        check(req_prev, "pwr_ack_o rose without a power request");
        check(!maint_pending, "pwr_ack_o rose while a maintenance operation is pending");
        check(maint_waiting_since < 0 || maint_waiting_since > req_raised_at,
              "pwr_ack_o rose before a maintenance request that waited at least as long");
        check(parked == groups, $sformatf(
              "pwr_ack_o rose with the power-down groups not parked (off %b)", seen.sweep.off));
      end
      if (ack && req_prev)
        check(parked == groups, $sformatf(
              "pwr_ack_o is high with the power-down groups not parked (off %b)", seen.sweep.off));
      if (ack && !req_prev && wake_last != cycle - 1)
        check(closed == groups, $sformatf(
              "pwr_ack_o is high in the wake with a group open (closed %b)", closed));
      if (!ack && ack_prev) begin
        check(!req_prev, "pwr_ack_o fell while pwr_req_i is high");
        check(wake_swept, "pwr_ack_o fell without a wake sweep of the power-down groups");
        check(wake_last == cycle - 1, $sformatf(
              "pwr_ack_o fell %0d cycles after the wake sweep ended", cycle - wake_last));
        wakes++;
      end
      if (!ack && !req_prev && !ack_prev)
        check(parked == '0, $sformatf(
              "groups parked without a power request (off %b)", seen.sweep.off));

      // Wake sweep
      if (!req_prev && ack && (seen.sweep.active & groups) != '0) begin
        check((seen.sweep.active & groups) == groups, $sformatf(
              "the wake sweep leaves out a power-down group (active %b)", seen.sweep.active));
        wake_swept = 1;
        wake_last  = cycle;
      end
      if (ack) reduced_cycles++;
      if (ack && seen.ftq_wr.valid) reduced_writes++;

      // Handshake of the controller
      case (state)
        PWR_IDLE: begin
          bit random_ask = random_on && $urandom_range(999, 0) < random_pct;
          if (!ack && (entries_wanted > 0 || random_ask)) begin
            if (entries_wanted > 0) entries_wanted--;
            req = 1;
            state = PWR_ENTER;
            req_raised_at = cycle + 1;
            if (|seen.sweep.active) req_in_sweep++;
            if (reset_sweep.running) req_in_reset_sweep++;
            if (maint_pending) req_in_maint++;
          end
        end
        PWR_ENTER: begin
          if (ack) begin
            entries++;
            state = PWR_REDUCED;
            hold_left = $urandom_range(hold_high, hold_low);
          end
        end
        PWR_REDUCED: begin
          if (hold_left > 0) hold_left--;
          else begin
            req = 0;
            state = PWR_WAKE;
            wake_swept = 0;
          end
        end
        PWR_WAKE: begin
          if (!ack) state = PWR_IDLE;
        end
      endcase
      ack_prev = ack;
      req_prev = seen.pwr_req;
    endfunction
  endclass

  // Maintenance requester. It holds maint_valid until the transfer and checks ready and done.
  class bkw_maint_requester;
    bit valid = 0;
    bkw_maint_req_t request = '0;
    bkw_maint_req_t queued[$];
    bit random_on = 0;
    int random_pct = 1;  // per mille of cycles in which an idle requester asks
    asid_t random_asids[$];

    bit pending = 0;  // accepted and not finished
    bit pending_before = 0;  // pending before the present sample
    int waiting_before = -1;  // waiting_since before the present sample
    int waiting_since = -1;  // cycle in which the waiting request was first driven
    int accepted_at = 0;
    bkw_maint_req_t running;
    logic [NumGroups-1:0] swept_groups = '0;  // swept since acceptance
    int sweep_last = -1;
    bit req_prev = 0;
    bit req_prev2 = 0;
    bit parked_before = 0;
    bit ready_before = 0;
    int cycle = 0;
    bkw_reset_sweep reset_sweep = new();
    logic [NumGroups-1:0] last_swept[3] = '{'0, '0, '0};  // groups swept by the last of each op
    logic [NumGroups-1:0] reduced_swept = '0;  // swept by operations accepted in reduced mode
    bit accepted_reduced = 0;

    // What was seen
    int accepted[3] = '{0, 0, 0};
    int done[3] = '{0, 0, 0};
    int max_latency = 0;
    int in_reduced = 0;  // accepted with pwr_ack high
    int resets_pending = 0;  // reset while an operation was pending
    int first_cycle_requests = 0;  // valid in the first cycle after reset
    int waited_on_pwr = 0;  // valid while reduced mode was entered or left

    function void issue(maint_op_e op, asid_t asid = '0);
      bkw_maint_req_t req;
      req.op   = op;
      req.asid = asid;
      queued.push_back(req);
    endfunction

    function bit busy();
      return valid || pending || queued.size() > 0;
    endfunction

    function void drive(output logic maint_valid, output bkw_maint_req_t maint);
      if (!valid && queued.size() > 0) begin
        valid = 1;
        request = queued.pop_front();
        waiting_since = cycle + 1;
      end
      maint_valid = valid;
      maint = request;
    endfunction

    function void random_request();
      int pick = $urandom_range(random_asids.size() - 1, 0);
      issue(maint_op_e'($urandom_range(2, 0)), random_asids[pick]);
    endfunction

    // Called once per cycle with the sample of the cycle whose inputs were just driven
    function void observe(bkw_sample_t seen);
      bit in_reset = !seen.rst_n || seen.since_release < 2;
      bit entering = (seen.sweep.off & power_groups()) != '0 && !seen.pwr_ack;
      bit leaving = !req_prev && !req_prev2 && seen.pwr_ack;
      cycle++;
      pending_before = pending;
      waiting_before = waiting_since;
      reset_sweep.step(seen);
      if (in_reset) begin
        if (pending) resets_pending++;
        pending = 0;
        parked_before = 0;
        ready_before = 0;
        req_prev2 = req_prev;
        req_prev = seen.pwr_req;
        return;
      end
      if (seen.since_release == 2 && valid) first_cycle_requests++;

      // Done follows the operation's sweep
      if (pending) begin
        swept_groups |= seen.sweep.active;
        if (|seen.sweep.active) sweep_last = cycle;
      end
      if (seen.maint_done) begin
        check(pending, "maint_done_o pulses without an accepted operation");
        if (pending) begin
          int latency = cycle - accepted_at;
          check(swept_groups[GRP_BTB], "maint_done_o before the operation's sweep");
          check(!(|seen.sweep.active) && sweep_last == cycle - 1, $sformatf(
                "maint_done_o %0d cycles after the sweep ended", cycle - sweep_last));
          check(latency <= MaintDoneLimit, $sformatf(
                "maint_done_o %0d cycles after acceptance", latency));
          if (latency > max_latency) max_latency = latency;
          done[running.op]++;
          last_swept[running.op] = swept_groups;
          if (accepted_reduced) reduced_swept |= swept_groups;
          pending = 0;
        end
      end

      // Ready only while idle, and low in the cycle before parking starts
      if (entering && !parked_before)
        check(!ready_before, "maint_ready_o is high in the cycle before reduced mode is entered");
      parked_before = entering;
      ready_before  = seen.maint_ready;
      if (seen.maint_ready) begin
        check(!reset_sweep.running, "maint_ready_o is high during the post-reset sweep");
        check(!(|seen.sweep.active), "maint_ready_o is high while a sweep runs");
        check(!pending, "maint_ready_o is high while an operation is pending");
        check(!entering, "maint_ready_o is high while reduced mode is entered");
        check(!leaving, "maint_ready_o is high while reduced mode is left");
      end
      if (valid && (entering || leaving)) waited_on_pwr++;
      if (pending && cycle - accepted_at > MaintDoneLimit + 10)
        abort("maint_done_o missing 1,100 cycles after acceptance");

      // Transfer at the next rising edge
      if (valid && seen.maint_ready) begin
        pending = 1;
        running = request;
        accepted_at = cycle;
        swept_groups = '0;
        sweep_last = -1;
        accepted[request.op]++;
        accepted_reduced = seen.pwr_ack;
        if (seen.pwr_ack) in_reduced++;
        valid = 0;
        waiting_since = -1;
      end
      if (random_on && !busy() && $urandom_range(999, 0) < random_pct) random_request();
      req_prev2 = req_prev;
      req_prev  = seen.pwr_req;
    endfunction

    function int total_accepted();
      return accepted[0] + accepted[1] + accepted[2];
    endfunction

    function int total_done();
      return done[0] + done[1] + done[2];
    endfunction
  endclass

  // TESTS
  typedef class bkw_env;

  class bkw_test_knobs;
    rand int unsigned ready_pct;
    rand int unsigned latency_max;
    rand int unsigned commit_delay_max;
    rand int unsigned wrong_resolve_pct;

    constraint ranges_c {
      ready_pct inside {[50 : 100]};
      latency_max inside {[4 : 20]};
      commit_delay_max inside {[0 : 8]};
      wrong_resolve_pct inside {[20 : 80]};
    }
  endclass

  class bkw_test;
    string         name;
    shape_e        shape         = SHAPE_MIX;
    int            cycles        = 20000;
    bit            traps         = 0;
    int            trap_gap_low  = 500;
    int            trap_gap_high = 3000;
    bit            switch_ctx    = 0;
    int            reset_at      = -1;  // cycle of a reset in mid-traffic
    bit            unit_reset    = 0;  // the back end keeps its stale indices
    bit            reset_request = 0;  // set by on_cycle for a reset before the next cycle
    bkw_test_knobs knobs;

    function new(string test_name);
      name  = test_name;
      knobs = new();
    endfunction

    // The program comes from the generator's own sequence only, so that every simulator builds
    // the same program for a seed.
    virtual function void shape_program(bkw_program_generator generator);
      generator.rvc_pct = generator.rng.range(30, 70);
      generator.main_statements = generator.rng.range(5, 10);
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      fetch.ready_pct = knobs.ready_pct;
      backend.latency_max = knobs.latency_max;
      backend.commit_delay_max = knobs.commit_delay_max;
      backend.wrong_resolve_pct = knobs.wrong_resolve_pct;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
    endfunction

    // A test that lays out its own program returns 1
    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      return 0;
    endfunction

    // Called once per cycle after the back end has taken the cycle's transfer
    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
    endfunction

    // Called every cycle after the sample, to schedule requests and resets
    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
    endfunction
  endclass

  class bkw_test_random extends bkw_test;
    function new(string name);
      super.new(name);
      traps = 1;
    endfunction

    virtual function void shape_program(bkw_program_generator generator);
      super.shape_program(generator);
      foreach (generator.weight[k]) generator.weight[k] = generator.rng.range(1, 6);
    endfunction
  endclass

  class bkw_test_ready extends bkw_test;
    function new(string name);
      super.new(name);
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 4;
      backend.commit_delay_max = 1;
    endfunction
  endclass

  class bkw_test_loop_exit extends bkw_test;
    function new(string name);
      super.new(name);
      shape = SHAPE_LOOPS;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(backend.loop_exit_mispredicts > 0, "no loop-closing backward branch was mispredicted");
    endfunction
  endclass

  class bkw_test_first_slot extends bkw_test;
    function new(string name);
      super.new(name);
      shape = SHAPE_PAIRS;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(backend.first_of_two_mispredicts > 0,
            "no block had its first of two slots mispredicted");
    endfunction
  endclass

  class bkw_test_tight extends bkw_test;
    bit need_forced;

    function new(string name, bit forced);
      super.new(name);
      shape = SHAPE_TIGHT;
      need_forced = forced;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 3;
      backend.commit_delay_max = 1;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(scoreboard.bim_writes > 0, "the tight loop caused no bimodal write");
      if (need_forced) check(scoreboard.stall_cycles > 0, "no forced write stalled S0");
    endfunction
  endclass

  class bkw_test_r1 extends bkw_test;
    function new(string name);
      super.new(name);
      shape = SHAPE_PAIRS;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.pair_mode = 3;
      backend.wrong_resolve_pct = 80;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(backend.pairs_same_cycle > 0, "no two mispredicts of one entry met in one cycle");
      check(backend.pairs_younger_first > 0, "no younger mispredict of an entry came first");
    endfunction
  endclass

  class bkw_test_r2 extends bkw_test;
    function new(string name);
      super.new(name);
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 20;
      backend.commit_delay_max = 0;
      backend.wrong_resolve_pct = 100;
      backend.wrong_mispredict_pct = 10;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(backend.cancelled_wrong > 0, "no wrong-path resolve was withheld by a mispredict");
      check(scoreboard.index_reuse > 0, "no squashed index was allocated again");
    endfunction
  endclass

  class bkw_test_r8 extends bkw_test;
    function new(string name);
      super.new(name);
      traps = 1;
      trap_gap_low = 30;
      trap_gap_high = 200;
      switch_ctx = 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.asids.push_back(16'h1234);
      backend.asids.push_back(16'h00a5);
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(backend.ctx_switches > 0, "no context switch took place");
      check(scoreboard.handler_ctx_writes > 0, "no BTB write carried the handler's privilege");
    endfunction
  endclass

  class bkw_test_reset extends bkw_test;
    function new(string name, bit unit_only);
      super.new(name);
      reset_at = 6000;
      unit_reset = unit_only;
      cycles = 14000;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      if (unit_reset) check(backend.stale_sent > 0, "no stale resolve or commit was sent");
    endfunction
  endclass

  class bkw_test_r11 extends bkw_test;
    function new(string name);
      super.new(name);
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.wrong_mispredict_pct = 10;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(scoreboard.restores > 100, "too few back-end redirects");
      check(scoreboard.restores_late == 0, $sformatf(
            "%0d redirects did not restart S0 in the next cycle", scoreboard.restores_late));
    endfunction
  endclass

  class bkw_test_trap extends bkw_test;
    function new(string name);
      super.new(name);
      traps = 1;
      trap_gap_low = 10;
      trap_gap_high = 60;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(backend.traps > 20, "too few traps");
    endfunction
  endclass

  class bkw_test_stress extends bkw_test;
    function new(string name);
      super.new(name);
      traps = 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.bogus_commit_pct = 20;
      backend.same_cycle_commit_pct = 50;
      backend.wrong_mispredict_pct = 8;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(backend.bogus_commits > 0, "no out-of-order commit was sent");
    endfunction
  endclass

  // Runs the committed path of a program trace instead of a generated program
  class bkw_test_trace extends bkw_test;
    string  prefix        = "";
    longint max_insns     = 0;  // 0 runs the whole trace
    bit     cycles_given;

    function new(string name);
      super.new(name);
      cycles = 1_000_000;
      void'($value$plusargs("trace=%s", prefix));
      void'($value$plusargs("max_insns=%d", max_insns));
      cycles_given = $test$plusargs("cycles=");
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      bkw_trace_oracle oracle;
      if (!$cast(oracle, backend.oracle)) begin
        check(0, "the trace test runs without a trace");
        return;
      end
      if (!cycles_given || oracle.finished()) begin
        check(oracle.finished() && !backend.correct_blocks_left(), $sformatf(
              "%0d of %0d trace records were committed", backend.trace.size(), oracle.records.size()
              ));
        check(backend.trace.size() == oracle.records.size(),
              "the committed path does not hold every trace record");
        check(backend.insns == oracle.path_insns, $sformatf(
              "%0d instructions committed, the trace gives %0d", backend.insns, oracle.path_insns));
      end
      check(backend.phantoms == 0, "a block predicted a branch that the program lacks");
    endfunction
  endclass

  // Second review case S5: a micro-BTB hit that the BTB confirms, with the bimodal entry not
  // taken and TAGE taken, must cost no bubble.
  class bkw_test_s5 extends bkw_test;
    function new(string name);
      super.new(name);
      shape = SHAPE_S5;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 6;
      backend.commit_delay_max = 2;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(scoreboard.causes.s5_blocks >= 50, $sformatf(
            "only %0d blocks met the S5 case without a stall", scoreboard.causes.s5_blocks));
      check(scoreboard.causes.s5_bubbles == 0, $sformatf(
            "%0d bubbles after %0d S5 blocks, expected none",
            scoreboard.causes.s5_bubbles,
            scoreboard.causes.s5_blocks
            ));
    endfunction
  endclass

  // Every candidate of an allocation is useful, so allocations fail and age entries
  class bkw_test_alloc_fail extends bkw_test;
    function new(string name);
      super.new(name);
      shape  = SHAPE_ALIAS;
      cycles = 30000;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 4;
      backend.commit_delay_max = 2;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(scoreboard.tage.failures >= 8, $sformatf(
            "%0d failed allocations, expected at least 8", scoreboard.tage.failures));
      check(scoreboard.tage.aging_seen > 0, "no aging write reached the TAGE write port");
    endfunction
  endclass

  // Second review case S4 and its remainder: training from values read long before. The back
  // end commits so late that a new loop runs more than 20 iterations before its first trains.
  class bkw_test_stale extends bkw_test;
    int min_ahead = 20;

    function new(string name);
      super.new(name);
      shape  = SHAPE_STALE;
      cycles = 30000;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 3;
      backend.commit_delay_min = 240;
      backend.commit_delay_max = 0;
      backend.same_cycle_commit_pct = 0;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      int reached = 0;
      int ahead = 0;
      foreach (backend.image.loop_tops[k]) begin
        vaddr_t top = backend.image.loop_tops[k];
        if (!scoreboard.ahead_of_train.exists(top)) continue;
        reached++;
        if (scoreboard.ahead_of_train[top] >= min_ahead) ahead++;
      end
      $display("METRIC stale_loops_reached %0d", reached);
      $display("METRIC stale_loops_ahead_%0d %0d", min_ahead, ahead);
      check(reached >= 10, $sformatf("only %0d new loops were trained", reached));
      check(ahead == reached, $sformatf(
            "%0d of %0d new loops ran fewer than %0d iterations ahead of their first training",
            reached - ahead,
            reached,
            min_ahead
            ));
      check(scoreboard.ahead_of_train.exists(backend.image.pair_top
            ) && scoreboard.ahead_of_train[backend.image.pair_top] >= 1,
            "the loop of two iterations never had both in flight");
    endfunction
  endclass

  // Landed writes under load: late commits train in bursts while tight loops keep the
  // prediction stages on the banks that training writes, and frequent redirects leave gaps
  // between FTQ writes while writes of one table land.
  class bkw_test_log_depth extends bkw_test;
    function new(string name);
      super.new(name);
      shape  = SHAPE_TIGHT;
      cycles = 30000;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 3;
      backend.commit_delay_min = 120;
      backend.commit_delay_max = 0;
      backend.same_cycle_commit_pct = 0;
      backend.wrong_mispredict_pct = 60;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(scoreboard.bim_writes > 0, "the tight loops caused no bimodal write");
      check(scoreboard.stall_cycles > 0, "no forced write stalled a prediction stage");
    endfunction
  endclass

  // First review case R5: an entry's IMLI-OH bit at j is overwritten, by the same branch one
  // outer iteration earlier, between the entry's S0 read and its training. Commits come so late
  // that prediction runs several outer iterations ahead of training. The outcomes repeat every
  // two and every three outer iterations, so most distances leave some bit changed.
  class bkw_test_oh_bits extends bkw_test;
    function new(string name);
      super.new(name);
      shape = SHAPE_NEST;
    endfunction

    virtual function void shape_program(bkw_program_generator generator);
      generator.nest_pad = 0;
      generator.nest_inner_low = 3;
      generator.nest_inner_high = 3;
      generator.nest_outer_low = 6;
      generator.nest_outer_high = 6;
      generator.nest_relations = '{2, 3};
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 3;
      backend.commit_delay_min = 30;
      backend.commit_delay_max = 30;
      backend.same_cycle_commit_pct = 0;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(scoreboard.sc.stale_oh_j_trained > 0, $sformatf(
            "no IMLI-OH training with an overwritten oh_j bit (%0d stale of %0d compared)",
            scoreboard.sc.stale_oh_j,
            scoreboard.sc.oh_j_compared
            ));
    endfunction
  endclass

  // Second review case S3: iteration j-1 of the inner loop trains before iteration j is
  // predicted, so the outcome history at j-1 already holds this outer iteration's outcome and
  // only the j-1 vector keeps the previous one. Plain windows stretch an inner iteration past
  // the time from prediction to training, and the first branch flips every outer iteration.
  class bkw_test_vector extends bkw_test;
    function new(string name);
      super.new(name);
      shape = SHAPE_NEST;
    endfunction

    virtual function void shape_program(bkw_program_generator generator);
      generator.nest_pad = 14;
      generator.nest_inner_low = 4;
      generator.nest_inner_high = 6;
      generator.nest_outer_low = 5;
      generator.nest_outer_high = 5;
      generator.nest_relations = '{2, 5};
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 2;
      backend.commit_delay_min = 0;
      backend.commit_delay_max = 1;
      backend.same_cycle_commit_pct = 50;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(scoreboard.sc.vector_differs > 0, $sformatf(
            "no prediction with oh_j1 unlike the outcome history at j-1 (%0d compared)",
            scoreboard.sc.vector_compared
            ));
    endfunction
  endclass

  // Mispredicted loop exits and back edges inside nested loops whose bodies hold conditional
  // branches, so the redirect restores a non-zero IMLI count and j-1 vector. The model compares
  // the restored state in the checkpoint of the next FTQ write.
  class bkw_test_imli_exit extends bkw_test;
    function new(string name);
      super.new(name);
      shape = SHAPE_NEST;
    endfunction

    virtual function void shape_program(bkw_program_generator generator);
      generator.nest_pad = generator.rng.range(0, 2);
      generator.nest_inner_low = 2;
      generator.nest_inner_high = 7;
      generator.nest_outer_low = 2;
      generator.nest_outer_high = 5;
      generator.nest_relations = '{0, 1};
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(scoreboard.sc.loop_redirects_imli > 0, $sformatf(
            "no loop branch redirect restored a non-zero IMLI count and vector (%0d loop redirects)",
            scoreboard.sc.loop_redirects
            ));
    endfunction
  endclass

  // Branches of a two-dimensional loop that TAGE learns late: one follows the inner iteration,
  // one repeats the outcome of the previous outer iteration at j-1, and one is biased. The
  // corrector must overturn TAGE on some of them.
  class bkw_test_sc_override extends bkw_test;
    function new(string name);
      super.new(name);
      shape = SHAPE_NEST;
    endfunction

    virtual function void shape_program(bkw_program_generator generator);
      generator.nest_pad = 1;
      generator.nest_inner_low = 4;
      generator.nest_inner_high = 7;
      generator.nest_outer_low = 3;
      generator.nest_outer_high = 6;
      generator.nest_relations = '{4, 5};
      generator.nest_bias = 85;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(scoreboard.sc.overrides > 0, $sformatf(
            "the corrector overturned TAGE in none of %0d used slots", scoreboard.sc.used_slots));
    endfunction
  endclass

  // RETURN STACK AND INDIRECT TESTS
  typedef struct {
    longint push;     // calls on the committed path before this one
    int     depth;    // stack depth after the call
    int     deepest;  // deepest depth reached while it was on the stack
    bit     marked;   // on the stack at a marked redirect
  } bkw_frame_t;

  // Follows the committed path as the back end walks it, pairs every return with its call and
  // counts the returns and indirect branches that were predicted right. A return is within the
  // stack's reach when its branch has trained, its window holds no more branches than the BTB
  // keeps for certain, and no call 32 levels above it has overwritten its committed entry.
  class bkw_call_watch;
    bkw_image           image;
    bkw_frame_t         stack               [$];
    int                 trained_at          [vaddr_t];  // first training of an entry ending there
    int                 settle                          = 40;
    int                 crowd_limit                     = 2;
    longint             pushes                          = 0;
    int                 deepest                         = 0;
    int                 messages_left                   = 10;

    longint             returns                         = 0;
    longint             returns_right                   = 0;
    longint             reach                           = 0;
    longint             reach_right                     = 0;
    longint             lapped                          = 0;  // 64 or more calls after their own
    longint             lapped_reach                    = 0;
    longint             lapped_right                    = 0;
    longint             deep                            = 0;  // call deeper than 32
    longint             deep_right                      = 0;
    longint             marked                          = 0;
    longint             marked_reach                    = 0;
    longint             marked_right                    = 0;
    longint             indirect                        = 0;
    longint             indirect_right                  = 0;
    longint             far                             = 0;  // trained, target beyond 1 MiB
    longint             far_right                       = 0;
    bit                 far_regions         [logic [17:0]];

    function new(bkw_image program_image);
      image = program_image;
    endfunction

    // An entry that carries the sweep mark writes no BTB way, so it teaches the BTB nothing
    function void train(bkw_ftq_entry_t entry, int cycle);
      vaddr_t pc;
      if (!entry.block.taken || entry.meta.btb.swept) return;
      pc = slot_pc(entry.block.start_pc, entry.block.end_off);
      if (!trained_at.exists(pc)) trained_at[pc] = cycle;
    endfunction

    function bit settled(vaddr_t pc, int cycle);
      return trained_at.exists(pc) && trained_at[pc] + settle <= cycle;
    endfunction

    // Long targets fit two ways only, so a window with more branches can lose one
    function bit crowded(vaddr_t pc);
      int count = 0;
      vaddr_t window = window_base(pc);
      for (int k = 0; k < 16; k++) begin
        vaddr_t probe = window + vaddr_t'(2 * k);
        if (image.has(probe) && image.insn[probe].br_type != BR_NONE) count++;
      end
      return count > crowd_limit;
    endfunction

    function bit right(bkw_backend_block block, bkw_ref_pkg::bkw_trace_rec_t record);
      bkw_resolve_item item = block.real_mispredict;
      return item == null || item.resolve.br_type == BR_NONE || item.resolve.off != record.pc[4:1];
    endfunction

    function void mark();
      foreach (stack[k]) stack[k].marked = 1;
    endfunction

    function void push();
      bkw_frame_t frame;
      frame.push = pushes;
      frame.depth = stack.size() + 1;
      frame.deepest = frame.depth;
      frame.marked = 0;
      pushes++;
      stack.push_back(frame);
      if (frame.depth > deepest) deepest = frame.depth;
    endfunction

    function void pop(bkw_ref_pkg::bkw_trace_rec_t record, bit good, int cycle);
      bkw_frame_t frame;
      bit in_reach;
      if (stack.size() == 0) return;
      frame = stack.pop_back();
      if (stack.size() != 0 && frame.deepest > stack[$].deepest) stack[$].deepest = frame.deepest;
      in_reach = settled(record.pc, cycle) && !crowded(record.pc) &&
          frame.deepest < frame.depth + 32;
      returns++;
      if (good) returns_right++;
      if (in_reach) begin
        reach++;
        if (good) reach_right++;
        else if (messages_left > 0) begin
          messages_left--;
          $display("RETURN CASE return at %h to %h mispredicted, call depth %0d, deepest above %0d, %0d calls since",
                   record.pc, record.target, frame.depth, frame.deepest, pushes - frame.push - 1);
        end
      end
      if (pushes - frame.push - 1 >= 64) begin
        lapped++;
        if (in_reach) lapped_reach++;
        if (in_reach && good) lapped_right++;
      end
      if (frame.depth > 32) begin
        deep++;
        if (good) deep_right++;
      end
      if (frame.marked) begin
        marked++;
        if (in_reach) marked_reach++;
        if (in_reach && good) marked_right++;
      end
    endfunction

    function void indirect_branch(bkw_ref_pkg::bkw_trace_rec_t record, bit good, int cycle);
      longint distance = longint'(record.target) - longint'(record.pc);
      indirect++;
      if (good) indirect_right++;
      if (distance < 0) distance = -distance;
      if (distance <= 64'sh10_0000) return;
      far_regions[record.target[VaW-1:21]] = 1'b1;
      if (!settled(record.pc, cycle)) return;
      far++;
      if (good) far_right++;
    endfunction

    // cycle is that of the block's FTQ write
    function void transfer(bkw_backend_block block, int cycle);
      foreach (block.records[k]) begin
        bkw_ref_pkg::bkw_trace_rec_t record = block.records[k];
        bit good = right(block, record);
        if (is_indirect(record.br_type)) indirect_branch(record, good, cycle);
        if (record.br_type inside {BR_CALL, BR_INDCALL}) push();
        else if (record.br_type == BR_RET) pop(record, good, cycle);
      end
    endfunction

    function void report();
      $display("METRIC call_depth_max %0d", deepest);
      $display("METRIC calls_committed %0d", pushes);
      $display("METRIC returns_committed %0d", returns);
      $display("METRIC returns_right %0d", returns_right);
      $display("METRIC returns_in_reach %0d", reach);
      $display("METRIC returns_in_reach_right %0d", reach_right);
      $display("METRIC returns_lapped %0d", lapped);
      $display("METRIC returns_lapped_in_reach %0d", lapped_reach);
      $display("METRIC returns_lapped_right %0d", lapped_right);
      $display("METRIC returns_deep %0d", deep);
      $display("METRIC returns_deep_right %0d", deep_right);
      $display("METRIC returns_marked %0d", marked);
      $display("METRIC returns_marked_in_reach %0d", marked_reach);
      $display("METRIC returns_marked_right %0d", marked_right);
      $display("METRIC indirect_committed %0d", indirect);
      $display("METRIC indirect_right %0d", indirect_right);
      $display("METRIC indirect_far_trained %0d", far);
      $display("METRIC indirect_far_right %0d", far_right);
      $display("METRIC indirect_far_regions %0d", far_regions.size());
    endfunction
  endclass

  // Base of the return-stack and indirect tests, with the layout helpers of their programs
  class bkw_test_stack extends bkw_test;
    localparam asid_t UserAsid = 16'h0042;  // the environment's starting context
    bkw_call_watch watch;
    int            written_at[ftq_idx_t];
    longint        last_order = 0;
    bit            base_used[logic [IndIdxW-1:0]];

    function new(string name);
      super.new(name);
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      watch = new(backend.image);
    endfunction

    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      if (!seen.rst_n) return;
      if (seen.ftq_wr.valid && !seen.be_redirect.valid) written_at[seen.ftq_wr.idx] = backend.cycle;
      // Training during a sweep writes nothing to the swept tables
      if (seen.train_valid && seen.train_ready && !seen.sweeping)
        watch.train(seen.train_entry, backend.cycle);
      if (backend.next_order != last_order) begin
        bkw_backend_block block = backend.blocks[$];
        last_order = backend.next_order;
        if (block.correct) begin
          watch.transfer(block, written_at[block.fetch.ftq_idx]);
          new_block(block, backend);
        end
      end
    endfunction

    // A correct-path block just transferred
    virtual function void new_block(bkw_backend_block block, bkw_backend backend);
    endfunction

    function void check_reach();
      check(watch.reach_right == watch.reach, $sformatf(
            "%0d of %0d returns within the stack's reach were mispredicted",
            watch.reach - watch.reach_right,
            watch.reach
            ));
    endfunction

    // LAYOUT HELPERS
    function int one_target(bkw_program_generator generator, vaddr_t target);
      bkw_behaviour behaviour = new();
      behaviour.kind = TARGET_CYCLE;
      behaviour.targets.push_back(target);
      return generator.add_behaviour(behaviour);
    endfunction

    function int rotate_targets(bkw_program_generator generator, vaddr_t targets[$]);
      bkw_behaviour behaviour = new();
      behaviour.kind = TARGET_CYCLE;
      behaviour.targets = targets;
      return generator.add_behaviour(behaviour);
    endfunction

    // Region k lies (k + 1) * 66 MiB above the program, in a 2 MiB region and BTB tag of its own
    function vaddr_t far_base(vaddr_t base, int k);
      return base + vaddr_t'(k + 1) * 39'h420_0000;
    endfunction

    function logic [IndIdxW-1:0] base_index(vaddr_t pc);
      return ind_base_index(pc, 2'd0, asid_hash(UserAsid));
    endfunction

    function void claim_base(vaddr_t block_pc);
      base_used[base_index(block_pc)] = 1'b1;
    endfunction

    // First window from pc on whose indirect base entry no other indirect block uses
    function vaddr_t free_window(vaddr_t pc);
      vaddr_t window = window_base(pc);
      for (int k = 0; k < 64; k++) begin
        if (!base_used.exists(base_index(window))) begin
          claim_base(window);
          return window;
        end
        window = window + 39'h20;
      end
      abort("no free indirect base entry for a far block");
      return window;
    endfunction

    // Windows that share a BTB set and tag would predict each other's branches
    function void check_layout(bkw_image image);
      vaddr_t owner[logic [BtbSetW+BtbTagW-1:0]];
      foreach (image.insn[pc]) begin
        logic [BtbSetW+BtbTagW-1:0] key = {btb_set(pc), btb_tag(pc)};
        if (owner.exists(key) && owner[key] != window_base(pc))
          abort($sformatf("windows %h and %h share a BTB set and tag", owner[key], window_base(pc)));
        owner[key] = window_base(pc);
      end
    endfunction
  endclass

  // First review case R3: a call trains, more than 64 leaf calls inside its callee lap its
  // speculative entry, and the returns below them come from the committed array.
  class bkw_test_r3 extends bkw_test_stack;
    int trips_low = 66;  // leaf calls of one inner call
    int trips_high = 90;

    function new(string name);
      super.new(name);
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t leaf;
      vaddr_t inner;
      vaddr_t outer;
      vaddr_t body;
      vaddr_t top;
      generator.image.base = base;
      generator.cursor = base;

      // Leaf
      leaf = generator.cursor;
      generator.plains(generator.rng.range(1, 3));
      void'(generator.emit(BR_RET, generator.pick_rvc()));

      // Inner function, a loop of 66 to 90 leaf calls
      generator.skip_gap();
      inner = generator.cursor;
      generator.plains(generator.rng.range(1, 2));
      body = generator.cursor;
      generator.plains(generator.rng.range(0, 2));
      generator.maybe_straddle();
      void'(generator.emit(BR_CALL, generator.pick_rvc(), leaf));
      generator.plains(generator.rng.range(0, 2));
      void'(generator.emit(BR_COND, generator.pick_rvc(), body,
                           generator.nest_loop(trips_low, trips_high)));
      generator.plains(generator.rng.range(1, 2));
      void'(generator.emit(BR_RET, generator.pick_rvc()));

      // Outer function
      generator.skip_gap();
      outer = generator.cursor;
      generator.plains(generator.rng.range(1, 3));
      void'(generator.emit(BR_CALL, generator.pick_rvc(), inner));
      generator.plains(generator.rng.range(1, 2));
      void'(generator.emit(BR_RET, generator.pick_rvc()));

      // Main loop
      generator.skip_gap();
      generator.image.boot_addr = generator.cursor;
      generator.plains(2);
      top = generator.cursor;
      generator.plains(generator.rng.range(1, 3));
      void'(generator.emit(BR_CALL, generator.pick_rvc(), outer));
      generator.plains(generator.rng.range(1, 2));
      void'(generator.emit(BR_JUMP, generator.pick_rvc(), top));
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      watch.crowd_limit = 4;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      watch.report();
      check(watch.lapped_reach >= 20, $sformatf(
            "only %0d trained returns had their entry lapped by 64 calls", watch.lapped_reach));
      check(watch.lapped_right == watch.lapped_reach, $sformatf(
            "%0d of %0d returns over a lapped entry were mispredicted",
            watch.lapped_reach - watch.lapped_right,
            watch.lapped_reach
            ));
      check_reach();
    endfunction
  endclass

  // The same program with commits held back and fewer leaf calls, so that the leaf call that
  // lapped the inner call's entry is still in flight when the inner function returns or its loop
  // exit redirects. The depth check then decides those returns.
  class bkw_test_r3_slow extends bkw_test_r3;
    function new(string name);
      super.new(name);
      trips_high = 70;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.commit_delay_min = 30;
    endfunction
  endclass

  // A reset in the middle of the same program, which meets live return-stack entries. The
  // scenario checks of the lapping test are left out, because the reset clears the tables
  // their counts rely on.
  class bkw_test_reset_mid_calls extends bkw_test_r3_slow;
    function new(string name);
      super.new(name);
      reset_at = 6000;
      cycles = 14000;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
    endfunction
  endclass

  // Second review case S2: a branch inside a function mispredicts after the function's call has
  // trained, so the restored top is no longer live and the return reads the committed array.
  class bkw_test_s2 extends bkw_test_stack;
    vaddr_t callee;
    vaddr_t callee_end;
    vaddr_t call_pc;
    vaddr_t ret_pc;
    int     call_trains[$];  // cycles in which training took an entry ending in the call
    bit     armed = 0;
    longint redirects_inside = 0;
    longint redirects_trained = 0;
    longint returns_checked = 0;
    longint returns_right = 0;

    function new(string name);
      super.new(name);
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t branch;
      vaddr_t top;
      bkw_behaviour coin = new();
      coin.kind = OUTCOME_BIAS;
      coin.percent = 50;
      generator.image.base = base;
      generator.cursor = base;

      // The callee runs four windows of plain code before its coin-flip branch
      callee = generator.cursor;
      generator.plains(generator.rng.range(1, 2));
      repeat (4) generator.fill_to(15);
      generator.plains(generator.rng.range(0, 3));
      branch = generator.emit(BR_COND, generator.pick_rvc(), '0, generator.add_behaviour(coin));
      generator.plains(generator.rng.range(1, 3));
      generator.patch(branch, generator.cursor);
      generator.plains(1);
      ret_pc = generator.emit(BR_RET, generator.pick_rvc());
      callee_end = generator.cursor;

      generator.skip_gap();
      generator.image.boot_addr = generator.cursor;
      generator.plains(2);
      top = generator.cursor;
      generator.plains(generator.rng.range(1, 2));
      call_pc = generator.emit(BR_CALL, generator.pick_rvc(), callee);
      generator.plains(generator.rng.range(1, 3));
      void'(generator.emit(BR_JUMP, generator.pick_rvc(), top));
      return 1;
    endfunction

    // Fast resolves and commits let the call train before the branch resolves
    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.latency_max = 4;
      backend.commit_delay_max = 2;
      watch.crowd_limit = 4;
    endfunction

    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      bkw_resolve_item winner = backend.winner;
      super.observe_cycle(seen, backend);
      if (!seen.rst_n) return;
      if (seen.train_valid && seen.train_ready && seen.train_entry.block.taken &&
          slot_pc(seen.train_entry.block.start_pc, seen.train_entry.block.end_off) == call_pc)
        call_trains.push_back(backend.cycle);

      // A conditional redirect inside the callee. The call's rule stage follows its acceptance.
      if (winner != null && !winner.wrong && winner.resolve.br_type == BR_COND) begin
        vaddr_t pc = slot_pc(winner.block.fetch.start_pc, winner.resolve.off);
        if (pc >= callee && pc < callee_end) begin
          int trained = 0;
          foreach (call_trains[k]) if (call_trains[k] + 2 <= backend.cycle) trained++;
          redirects_inside++;
          if (longint'(trained) >= watch.pushes) begin
            redirects_trained++;
            armed = 1;
          end
        end
      end
    endfunction

    virtual function void new_block(bkw_backend_block block, bkw_backend backend);
      foreach (block.records[k]) begin
        if (block.records[k].pc != ret_pc || !armed) continue;
        if (!watch.settled(ret_pc, written_at[block.fetch.ftq_idx])) continue;
        armed = 0;
        returns_checked++;
        if (watch.right(block, block.records[k])) returns_right++;
        else check(0, $sformatf("return at %h after a redirect in its trained frame went wrong",
                                ret_pc));
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      watch.report();
      $display("METRIC s2_redirects_inside %0d", redirects_inside);
      $display("METRIC s2_redirects_after_call_trained %0d", redirects_trained);
      $display("METRIC s2_returns_checked %0d", returns_checked);
      $display("METRIC s2_returns_right %0d", returns_right);
      check(returns_checked >= 30, $sformatf(
            "only %0d returns followed a redirect in a frame whose call had trained",
            returns_checked));
      check_reach();
    endfunction
  endclass

  // Return-stack overflow on the wrong path. The back end holds a mispredict back while the
  // wrong path recurses, then lets it go. Every right-path return over a call from before the
  // redirect must still be predicted right. More than 64 wrong-path calls cannot be in flight,
  // because the FTQ holds at most 48 entries and the pipeline three more blocks, so the held
  // wrong path stops at about 48 calls.
  class bkw_test_ras_wrong extends bkw_test_stack;
    bkw_resolve_item held;
    bkw_resolve_item released;
    bkw_resolve_item to_mark;
    bit              holding = 0;
    int              hold_start;
    int              last_write;
    int              wrong_calls;
    int              most_calls = 0;
    longint          episodes = 0;
    longint          overflows = 0;  // held episodes with more than 32 wrong-path calls
    bkw_scoreboard   board;

    function new(string name);
      super.new(name);
    endfunction

    // A one-window recursive function: every level is one block of a plain instruction, the
    // exit branch and the recursive call.
    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t recursive;
      vaddr_t exit_branch;
      vaddr_t top;
      bkw_behaviour depth = new();
      depth.kind = OUTCOME_RECURSION;
      depth.trip_high = 20;
      depth.trip = generator.rng.range(1, 20);
      generator.image.base = base;
      generator.cursor = window_base(base);

      recursive = generator.cursor;
      void'(generator.emit(BR_NONE, 1'b1));
      exit_branch = generator.emit(BR_COND, 1'b1, '0, generator.add_behaviour(depth));
      void'(generator.emit(BR_CALL, 1'b1, recursive));
      generator.patch(exit_branch, generator.cursor);
      void'(generator.emit(BR_NONE, 1'b1));
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);

      generator.skip_gap();
      generator.image.boot_addr = generator.cursor;
      generator.plains(2);
      top = generator.cursor;
      generator.plains(generator.rng.range(1, 3));
      void'(generator.emit(BR_CALL, generator.pick_rvc(), recursive));
      generator.plains(generator.rng.range(1, 2));
      void'(generator.emit(BR_JUMP, generator.pick_rvc(), top));
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.wrong_mispredict_pct = 0;
      watch.crowd_limit = 4;
    endfunction

    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      super.on_cycle(env_now, seen);
      board = env_now.scoreboard;
    endfunction

    function bit ends_in_call(bkw_block_t block);
      return block.taken && block.slot[block.taken_slot].br_type inside {BR_CALL, BR_INDCALL};
    endfunction

    // Fetch can trail S2 by most of the FTQ, so many wrong-path calls are already written when
    // the mispredicting block reaches the back end. They are counted from the live entries.
    function int calls_behind(ftq_idx_t idx);
      int position = board.find_record(idx);
      int count = 0;
      if (position < 0) return 0;
      for (int k = position + 1; k < board.alloc.size(); k++)
        if (ends_in_call(board.alloc[k].block)) count++;
      return count;
    endfunction

    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      bit started = 0;
      super.observe_cycle(seen, backend);
      if (!seen.rst_n) return;
      if (seen.be_redirect.valid && backend.winner != null && backend.winner == to_mark) begin
        watch.mark();
        to_mark = null;
      end

      // Start holding the architectural mispredict once the wrong path begins
      if (!holding && backend.wrong_path) begin
        foreach (backend.pending[k]) begin
          bkw_resolve_item item = backend.pending[k];
          if (!item.wrong && item.resolve.mispredict && !item.sent && item != released) begin
            held = item;
            holding = 1;
            started = 1;
            hold_start = backend.cycle;
            last_write = backend.cycle;
            wrong_calls = calls_behind(item.block.fetch.ftq_idx);
          end
        end
      end
      if (!holding) return;

      // Later FTQ writes are younger than the held entry. The write of the first cycle is
      // already among the live entries.
      if (seen.ftq_wr.valid && !seen.be_redirect.valid) begin
        last_write = backend.cycle;
        if (!started && ends_in_call(seen.ftq_wr.entry.block)) wrong_calls++;
      end
      if (wrong_calls >= 48 || backend.cycle - last_write > 20 || backend.cycle - hold_start > 400) begin
        holding = 0;
        released = held;
        held.due = backend.cycle;
        episodes++;
        if (wrong_calls > most_calls) most_calls = wrong_calls;
        if (wrong_calls > 32) begin
          overflows++;
          to_mark = held;
        end
      end else begin
        held.due = backend.cycle + 2;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      watch.report();
      $display("METRIC held_mispredicts %0d", episodes);
      $display("METRIC held_overflows %0d", overflows);
      $display("METRIC held_wrong_calls_max %0d", most_calls);
      check(overflows >= 10, $sformatf(
            "only %0d held mispredicts saw more than 32 wrong-path calls", overflows));
      check(watch.marked_reach >= 50, $sformatf(
            "only %0d trained right-path returns followed an overflowing wrong path",
            watch.marked_reach));
      check(watch.marked_right == watch.marked_reach, $sformatf(
            "%0d of %0d right-path returns after a wrong-path overflow were mispredicted",
            watch.marked_reach - watch.marked_right,
            watch.marked_reach
            ));
      check_reach();
    endfunction
  endclass

  // First review case R6: an indirect call that misses the micro-BTB takes its target from the
  // indirect base table in S1, so a trained call costs one bubble and S2 agrees. A slot-1
  // indirect jump behind a conditional slot 0 hits the base table when slot 0 is predicted taken
  // too, and S2 turning slot 0 to not taken takes the jump to its far target. All targets are
  // far, so the BTB cannot rebuild them.
  class bkw_test_r6 extends bkw_test_stack;
    localparam int Sites = 40;  // more taken blocks than the micro-BTB holds
    localparam int Callees = 8;
    vaddr_t          site_target  [vaddr_t];
    vaddr_t          pair_block;
    vaddr_t          landing;
    bkw_cycle_view_t history      [$];
    longint          one_bubble = 0;
    longint          two_bubbles = 0;
    longint          no_bubble = 0;
    longint          site_wrong = 0;
    longint          slot1_taken = 0;
    longint          slot1_override = 0;
    longint          slot1_behind_taken = 0;

    // The pair block comes round about once in 125 blocks, and a slow seed commits only about
    // 5000 blocks in 20000 cycles. The run is four times the default to reach 20 slot-1 jumps.
    function new(string name);
      super.new(name);
      cycles = 80000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t callees[$];
      vaddr_t branch;
      vaddr_t jump;
      vaddr_t back;
      vaddr_t after;
      generator.image.base = base;

      for (int k = 0; k < Callees; k++) begin
        generator.cursor = far_base(base, k) + vaddr_t'(2 * generator.rng.range(0, 15));
        callees.push_back(generator.cursor);
        generator.plains(generator.rng.range(1, 2));
        void'(generator.emit(BR_RET, generator.pick_rvc()));
      end

      // One indirect call per window, from a 2 KiB boundary, so every site has its own base entry
      generator.cursor = {base[VaW-1:11], 11'b0};
      generator.image.boot_addr = generator.cursor;
      for (int k = 0; k < Sites; k++) begin
        vaddr_t site = generator.cursor;
        claim_base(site);
        site_target[site] = callees[k%Callees];
        generator.fill_to(generator.rng.range(0, 6));
        void'(generator.emit(BR_INDCALL, generator.pick_rvc(), '0, one_target(generator, callees[k%Callees])));
        generator.fill_to(15);
      end

      // Conditional slot 0 with a period of three, indirect jump in slot 1
      pair_block = generator.cursor;
      claim_base(pair_block);
      generator.fill_to(1);
      branch = generator.emit(BR_COND, 1'b1, '0, generator.pattern_behaviour(32'b011, 3));
      void'(generator.emit(BR_NONE, 1'b1));
      jump = generator.emit(BR_IND, 1'b1);
      after = generator.cursor;
      generator.patch(branch, after);
      generator.fill_to(15);
      void'(generator.emit(BR_JUMP, 1'b1, generator.image.boot_addr));

      // Far landing that jumps back behind the pair
      landing = free_window(far_base(base, Callees));
      generator.cursor = landing;
      generator.plains(1);
      back = generator.emit(BR_IND, 1'b1, '0, one_target(generator, after));
      begin
        insn_t insn = generator.image.insn[jump];
        insn.behaviour = one_target(generator, landing);
        generator.image.insn[jump] = insn;
      end
      check_layout(generator.image);
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      watch.crowd_limit = 4;
    endfunction

    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      bkw_cycle_view_t now;
      super.observe_cycle(seen, backend);
      if (!seen.rst_n) return;
      now.rd_valid = seen.early_rd.valid;
      now.rd = seen.early_rd;
      now.s1_redirect = seen.s1_redirect;
      now.s2_redirect = seen.s2_redirect;
      now.disturbed = seen.stall_early || seen.stall_late || seen.sweeping || seen.be_redirect.valid;
      history.push_back(now);
      if (history.size() > 3) void'(history.pop_front());
      if (history.size() == 3 && seen.ftq_wr.valid && !seen.be_redirect.valid)
        written(seen.ftq_wr.entry, backend.cycle);
    endfunction

    // The block written now was read by S0 two cycles ago and held by S1 in the cycle between
    function void written(bkw_ftq_entry_t entry, int cycle);
      bkw_block_t block = entry.block;
      bkw_cycle_view_t read = history[0];
      bkw_cycle_view_t held = history[1];
      bkw_cycle_view_t now = history[2];
      if (block.start_pc == pair_block && block.slot[0].valid && block.slot[0].br_type == BR_COND &&
          block.slot[1].valid && block.slot[1].br_type == BR_IND) begin
        if (block.taken && block.taken_slot && block.target == landing) begin
          slot1_taken++;
          if (now.s2_redirect) slot1_override++;
        end
        if (block.taken && !block.taken_slot && entry.meta.ind.base_read && entry.meta.ind.base_hit)
          slot1_behind_taken++;
      end
      if (!site_target.exists(block.start_pc) || !block.taken ||
          block.slot[block.taken_slot].br_type != BR_INDCALL)
        return;
      if (read.disturbed || held.disturbed || now.disturbed || !read.rd_valid ||
          read.rd.pc != block.start_pc)
        return;
      if (!watch.settled(slot_pc(block.start_pc, block.end_off), cycle)) return;
      if (block.target != site_target[block.start_pc]) begin
        site_wrong++;
        return;
      end
      if (now.s2_redirect) begin
        two_bubbles++;
        check(0, $sformatf("trained indirect call block %h needed S2 for its target",
                           block.start_pc));
      end else if (held.s1_redirect) begin
        one_bubble++;
      end else begin
        no_bubble++;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      watch.report();
      $display("METRIC r6_one_bubble %0d", one_bubble);
      $display("METRIC r6_two_bubbles %0d", two_bubbles);
      $display("METRIC r6_ubtb_hits %0d", no_bubble);
      $display("METRIC r6_site_wrong %0d", site_wrong);
      $display("METRIC r6_slot1_taken %0d", slot1_taken);
      $display("METRIC r6_slot1_taken_after_s2 %0d", slot1_override);
      $display("METRIC r6_slot1_behind_taken %0d", slot1_behind_taken);
      check(one_bubble >= 100, $sformatf(
            "only %0d trained indirect calls missed the micro-BTB and took S1's target",
            one_bubble));
      check(slot1_taken >= 20, $sformatf(
            "only %0d blocks took the slot-1 indirect jump to its far target", slot1_taken));
      check(slot1_behind_taken >= 20, $sformatf(
            "only %0d blocks with a taken slot 0 read a base hit for their slot-1 jump",
            slot1_behind_taken));
      check(slot1_override > 0, "S2 never turned a taken slot 0 into the slot-1 indirect jump");
      check_reach();
    endfunction
  endclass

  // Indirect calls and jumps to far targets in more regions than the region table holds. Two
  // phases of 15 regions each alternate, so each phase replaces region entries of the other.
  class bkw_test_far extends bkw_test_stack;
    localparam int Callees = 11;  // per phase
    localparam int Landings = 3;

    function new(string name);
      super.new(name);
      cycles = 25000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t callees[2][$];
      vaddr_t dispatch[2];
      vaddr_t after[2];
      vaddr_t top[2];
      generator.image.base = base;

      for (int phase = 0; phase < 2; phase++) begin
        for (int k = 0; k < Callees; k++) begin
          generator.cursor = far_base(base, phase * Callees + k) + vaddr_t'(2 * generator.rng.range(0, 15));
          callees[phase].push_back(generator.cursor);
          generator.plains(generator.rng.range(1, 2));
          void'(generator.emit(BR_RET, generator.pick_rvc()));
        end
      end

      // Home: a loop of indirect calls and a dispatch jump for each phase
      generator.cursor = {base[VaW-1:11], 11'b0};
      generator.image.boot_addr = generator.cursor;
      for (int phase = 0; phase < 2; phase++) begin
        top[phase] = generator.cursor;
        for (int k = 0; k < Callees; k++) begin
          claim_base(generator.cursor);
          generator.fill_to(generator.rng.range(0, 6));
          void'(generator.emit(BR_INDCALL, generator.pick_rvc(), '0,
                               one_target(generator, callees[phase][k])));
          generator.fill_to(15);
        end
        claim_base(generator.cursor);
        generator.fill_to(generator.rng.range(0, 4));
        dispatch[phase] = generator.emit(BR_IND, 1'b1);
        after[phase] = generator.cursor;
        generator.plains(generator.rng.range(1, 2));
        void'(generator.emit(BR_COND, 1'b1, top[phase], generator.nest_loop(20, 20)));
        generator.fill_to(15);
      end
      void'(generator.emit(BR_JUMP, 1'b1, top[0]));

      // Far landings of the dispatch jumps, each jumping back home
      for (int phase = 0; phase < 2; phase++) begin
        vaddr_t targets[$];
        insn_t insn;
        for (int k = 0; k < Landings; k++) begin
          vaddr_t landing = free_window(far_base(base, 2 * Callees + phase * Landings + k));
          targets.push_back(landing);
          generator.cursor = landing;
          generator.plains(generator.rng.range(1, 2));
          void'(generator.emit(BR_IND, 1'b1, '0, one_target(generator, after[phase])));
        end
        insn = generator.image.insn[dispatch[phase]];
        insn.behaviour = rotate_targets(generator, targets);
        generator.image.insn[dispatch[phase]] = insn;
      end
      check_layout(generator.image);
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      watch.crowd_limit = 4;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      watch.report();
      check(watch.far_regions.size() > 16, $sformatf(
            "far indirect targets reached only %0d regions", watch.far_regions.size()));
      check(watch.far_right >= 300, $sformatf(
            "only %0d trained far indirect branches were predicted right", watch.far_right));
      check_reach();
    endfunction
  endclass

  // Random programs weighted towards calls, returns, indirect calls and dispatch jumps, with
  // recursion deeper than the committed array and the speculative area, and random wrong-path
  // redirects.
  class bkw_test_random_calls extends bkw_test_stack;
    function new(string name);
      super.new(name);
      traps  = 1;
      cycles = 30000;
    endfunction

    virtual function void shape_program(bkw_program_generator generator);
      super.shape_program(generator);
      generator.weight = '{2, 2, 1, 2, 1, 8, 6, 5, 1, 4};
      generator.leaf_functions = 6;
      generator.mid_functions = 5;
      generator.ret_alone = 1;
      generator.recursion_max = 90;
      generator.max_nest = 2;
      generator.main_first = '{STATEMENT_INDCALL, STATEMENT_SWITCH, STATEMENT_INDCALL,
                               STATEMENT_SWITCH};
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.wrong_resolve_pct = 80;
      backend.wrong_mispredict_pct = 30;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      watch.report();
      check(watch.deepest > 64, $sformatf("calls reached depth %0d only", watch.deepest));
      check(watch.deep >= 50, $sformatf("only %0d returns from below depth 32", watch.deep));
      check(watch.lapped >= 20, $sformatf("only %0d returns over a lapped entry", watch.lapped));
      check(watch.reach >= 500, $sformatf("only %0d returns within the stack's reach",
                                          watch.reach));
      check(watch.indirect >= 100, $sformatf("only %0d indirect branches committed",
                                             watch.indirect));
      check(backend.wrong_mispredicts_sent >= 20, $sformatf(
            "only %0d wrong-path redirects", backend.wrong_mispredicts_sent));
      check_reach();
    endfunction
  endclass

  // MAINTENANCE, REDUCED MODE AND RESET
  // Each test schedules its requests from the samples and checks at the end that its
  // scenario took place. A reset of the unit alone is followed by a request on the
  // maintenance and power ports in the first cycle after reset ends.
  class bkw_test_pm extends bkw_test;
    bkw_env    env;
    int        cycle                = 0;
    int        next_at              = 3000;
    int        issued               = 0;
    bit        reset_done           = 0;
    bit        after_reset_asked    = 0;
    maint_op_e after_reset_op       = MAINT_FLUSH_ASID;
    int        done_before_reset    = 0;
    int        entries_before_reset = 0;
    ftq_idx_t  recent_idx[$];  // last entries written before the reset

    function new(string name);
      super.new(name);
      traps = 1;
      switch_ctx = 1;
      trap_gap_low = 300;
      trap_gap_high = 1500;
    endfunction

    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      env = env_now;
      cycle++;
      if (seen.rst_n && seen.ftq_wr.valid && !reset_done) begin
        recent_idx.push_back(seen.ftq_wr.idx);
        if (recent_idx.size() > 8) void'(recent_idx.pop_front());
      end

      // A reset in reduced mode or in a sweep can find the back end empty. The entries
      // written last are just as stale, so they stand in for its blocks.
      if (reset_done && !seen.rst_n && env.backend.stale_idx.size() == 0 && recent_idx.size() != 0)
      begin
        env.backend.stale_idx = recent_idx;
        env.backend.stale_phase = 1;
      end

      if (reset_done && !after_reset_asked && seen.rst_n && seen.since_release == 1) begin
        after_reset_asked = 1;
        env.maint.issue(after_reset_op, env.backend.user_ctx.asid);
        env.pwr.raise_now();
      end
      if (seen.rst_n && seen.since_release >= 2 && env.model != null) step(seen);
    endfunction

    virtual function void step(bkw_sample_t seen);
    endfunction

    function int untrained_committed();
      int count = 0;
      foreach (env.scoreboard.alloc[k]) if (env.scoreboard.alloc[k].committed) count++;
      return count;
    endfunction

    // An operation goes out once committed entries wait for training, or after a while
    function bit maint_due(int count);
      if (issued >= count || env.maint.busy() || cycle < next_at) return 0;
      return untrained_committed() >= 2 || cycle > next_at + 2000;
    endfunction

    function void reset_now();
      reset_request = 1;
      reset_done = 1;
      done_before_reset = env.maint.total_done();
      entries_before_reset = env.pwr.entries;
    endfunction

    function void check_all_done();
      check(
          env.maint.total_accepted() == env.maint.total_done() + env.maint.resets_pending +
                env.maint.pending,
          $sformatf(
          "%0d operations accepted, %0d finished, %0d ended by reset",
          env.maint.total_accepted(),
          env.maint.total_done(),
          env.maint.resets_pending
          ));
    endfunction

    // After the reset, both ports saw a request in the first cycle and both were served
    function void check_after_reset(bkw_backend backend);
      check(reset_done, "the mid-test reset did not happen");
      check(backend.stale_sent > 0, "no stale resolve or commit was sent after the reset");
      check(env.maint.first_cycle_requests > 0,
            "no maintenance request in the first cycle after reset");
      check(env.pwr.req_first_cycle > 0, "no power request in the first cycle after reset");
      check(env.maint.total_done() > done_before_reset,
            "the maintenance request after reset did not finish");
      check(env.pwr.entries > entries_before_reset, "reduced mode was not entered after the reset");
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      check(env != null && env.model != null, "the test never saw the model");
      check_all_done();
    endfunction
  endclass

  class bkw_test_maint_op extends bkw_test_pm;
    maint_op_e op;

    function new(string name, maint_op_e test_op);
      super.new(name);
      op = test_op;
    endfunction

    virtual function void step(bkw_sample_t seen);
      if (maint_due(3)) begin
        env.maint.issue(op, env.backend.user_ctx.asid);
        issued++;
        next_at = cycle + 4000;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      logic [NumGroups-1:0] swept = env.maint.last_swept[op];
      logic [NumGroups-1:0] want = 1 << GRP_BTB;
      if (op == MAINT_FLUSH_ALL) want |= (1 << GRP_BIM) | (1 << GRP_TAGE) | (1 << GRP_SC);

      // The indirect predictor is not built, so its group is not judged
      want[GRP_IND] = swept[GRP_IND];
      super.final_checks(backend, scoreboard);
      check(env.maint.done[op] >= 3, $sformatf("%0d of 3 operations finished", env.maint.done[op]));
      check(swept[GRP_RAS-1:0] == want[GRP_RAS-1:0], $sformatf(
            "the operation swept groups %b, not %b", swept, want));
      check(env.model.maint_untrained > 0,
            "no operation was accepted while committed entries waited for training");
      check(env.model.dropped_by_sweep > 0, "no entry had its writes dropped by a sweep");
      check(env.maint.max_latency > 0 && env.model.maint_sweeps >= 3,
            "the model saw fewer than 3 maintenance sweeps");
      if (op == MAINT_FLUSH_ASID) begin
        check(env.model.maint_untrained_match > 0,
              "no committed entry of the flushed ASID waited for training at acceptance");
        check(env.model.r7_entries > 0,
              "no taken entry of the flushed ASID trained after the flush");
        check(env.model.kept_hits > 0, "no read hit an entry of another ASID kept by the flush");
        check(backend.ctx_switches > 0, "no context switch took place");
      end
    endfunction
  endclass

  // Four always-taken conditional branches fill halfwords 0 to 7 of one window, two to a
  // bimodal lane, and each is reached by a jump to its own offset. During a fence.i or a flush
  // of another ASID the BTB is empty, so every block of the window mispredicts and trains its
  // branch from the row it saved. The branches at halfwords 0 and 4 run in every pass of the
  // main loop, those at 2 and 6 once in 32 passes. A block that saved a stale row would
  // therefore write stale entries over the rare branches, and these would stay wrong well after
  // the sweep. A coin branch adds training traffic of other rows. Once the row predicts all
  // four branches taken, every later read must too, because all their outcomes are taken.
  class bkw_test_bim_keep extends bkw_test;
    localparam int Operations = 3;
    maint_op_e op;
    bkw_env    env;
    vaddr_t    window;
    int        cycle = 0;
    int        next_at = 1500;
    int        issued = 0;
    bit        armed = 0;  // the row has predicted all four branches taken
    bit        swept = 0;  // an operation's BTB sweep has started
    int        blocks[3] = '{0, 0, 0};  // read before, during and after the sweeps
    int        wrong[3] = '{0, 0, 0};

    function new(string name, maint_op_e test_op);
      super.new(name);
      op = test_op;
      cycles = 12000;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.commit_delay_max = 2;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t top = {base[VaW-1:11], 11'b0};
      vaddr_t branch[4];
      vaddr_t coin;
      vaddr_t rare;
      vaddr_t rare_path;
      bkw_behaviour half = new();
      generator.image.base = base;
      window = top + vaddr_t'(39'h400);
      generator.cursor = window;
      foreach (branch[k])
        branch[k] = generator.emit(BR_COND, 1'b0, '0, generator.pattern_behaviour(32'h1, 1));
      generator.fill_to(15);

      // Coin branch, whose both ways reach the next window
      generator.cursor = top;
      generator.image.boot_addr = top;
      half.kind = OUTCOME_BIAS;
      half.percent = 50;
      generator.plains(2);
      coin = generator.emit(BR_COND, 1'b0, '0, generator.add_behaviour(half));
      generator.fill_to(15);
      generator.patch(coin, generator.cursor);

      // Halfwords 0 and 4 in every pass, 2 and 6 in one pass of 32
      generator.plains(1);
      rare = generator.emit(BR_COND, 1'b0, '0, generator.pattern_behaviour(32'h1, 32));
      void'(generator.emit(BR_JUMP, 1'b0, branch[0]));
      generator.fill_to(15);
      generator.patch(branch[0], generator.cursor);
      generator.plains(1);
      void'(generator.emit(BR_JUMP, 1'b0, branch[2]));
      generator.fill_to(15);
      generator.patch(branch[2], generator.cursor);
      generator.plains(1);
      void'(generator.emit(BR_JUMP, 1'b0, top));
      generator.fill_to(15);
      rare_path = generator.cursor;
      generator.patch(rare, rare_path);
      generator.plains(1);
      void'(generator.emit(BR_JUMP, 1'b0, branch[1]));
      generator.fill_to(15);
      generator.patch(branch[1], generator.cursor);
      generator.plains(1);
      void'(generator.emit(BR_JUMP, 1'b0, branch[3]));
      generator.fill_to(15);
      generator.patch(branch[3], generator.cursor);
      generator.plains(1);
      void'(generator.emit(BR_JUMP, 1'b0, top));
      return 1;
    endfunction

    // Entries 0 and 2 of lanes 0 and 1
    function bit all_taken(bkw_bim_row_t row);
      return row[0][0] && row[0][2] && row[1][0] && row[1][2];
    endfunction

    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      bkw_ftq_entry_t written = seen.ftq_wr.entry;
      env = env_now;
      cycle++;
      if (!seen.rst_n || seen.since_release < 2) return;
      if (seen.sweep.active[GRP_BTB] && issued > 0) swept = 1;

      // Rows read by blocks of the window
      if (seen.ftq_wr.valid && !seen.be_redirect.valid &&
          window_base(written.block.start_pc) == window && !seen.sweep.active[GRP_BIM]) begin
        bit taken = all_taken(written.meta.bim);
        int phase = !swept ? 0 : seen.sweep.active[GRP_BTB] ? 1 : 2;
        if (armed) begin
          blocks[phase]++;
          if (!taken) begin
            wrong[phase]++;
            if (wrong[phase] <= 5)
              $display("%0d: block %h of the window read bimodal row %h", cycle,
                       written.block.start_pc, written.meta.bim);
          end
        end
        if (taken) armed = 1;
      end

      // Fence.i, or a flush of another ASID hash than the running code's
      if (armed && issued < Operations && !env.maint.busy() && cycle >= next_at) begin
        env.maint.issue(op, env.backend.user_ctx.asid ^ asid_t'(1));
        issued++;
        next_at = cycle + 3000;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      string phases[3] = '{"before the first sweep", "during a sweep", "after a sweep"};
      $display("METRIC bim_keep_blocks %0d %0d %0d", blocks[0], blocks[1], blocks[2]);
      $display("METRIC bim_keep_wrong %0d %0d %0d", wrong[0], wrong[1], wrong[2]);
      check(armed, "the bimodal row never predicted all four branches taken");
      check(env != null && env.maint.done[op] == Operations, $sformatf(
            "%0d of %0d operations finished", env == null ? 0 : env.maint.done[op], Operations));
      check(blocks[1] >= 12, $sformatf("only %0d blocks of the window were predicted in a sweep",
                                       blocks[1]));
      check(blocks[2] >= 100, $sformatf("only %0d blocks of the window were predicted after a sweep",
                                        blocks[2]));
      foreach (phases[p])
      check(wrong[p] == 0, $sformatf(
            "%0d of %0d blocks of the window %s read a branch trained taken as not taken",
            wrong[p], blocks[p], phases[p]));
    endfunction
  endclass

  class bkw_test_pwr_inflight extends bkw_test_pm;
    int in_flight = 0;

    function new(string name);
      super.new(name);
    endfunction

    virtual function void step(bkw_sample_t seen);
      if (issued < 3 && cycle >= next_at && !env.pwr.busy() && env.scoreboard.alloc.size() > 8)
      begin
        env.pwr.ask();
        env.pwr.hold_low  = 1000;
        env.pwr.hold_high = 2000;
        in_flight += env.scoreboard.alloc.size();
        issued++;
        next_at = cycle + 4500;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(env.pwr.entries >= 3 && env.pwr.wakes >= 3, $sformatf(
            "%0d entries into reduced mode and %0d wakes, not 3", env.pwr.entries, env.pwr.wakes));
      check(in_flight > 0, "reduced mode was requested with no block in flight");
      check(env.pwr.reduced_writes > 200, $sformatf(
            "only %0d blocks predicted in reduced mode", env.pwr.reduced_writes));
      check(env.model.wake_sweeps >= 3 && env.model.parkings >= 3, $sformatf(
            "%0d parkings and %0d wake sweeps", env.model.parkings, env.model.wake_sweeps));
    endfunction
  endclass

  class bkw_test_pwr_during_sweep extends bkw_test_pm;
    bit asked_in_reset_sweep = 0;
    bit asked_in_maint_sweep = 0;

    function new(string name);
      super.new(name);
    endfunction

    virtual function void step(bkw_sample_t seen);
      if (!asked_in_reset_sweep && seen.since_release == 100) begin
        env.pwr.ask();
        env.pwr.hold_low = 300;
        env.pwr.hold_high = 600;
        asked_in_reset_sweep = 1;
      end
      if (maint_due(1)) begin
        env.maint.issue(MAINT_FLUSH_ALL);
        issued++;
      end
      if (!asked_in_maint_sweep && env.maint.pending && seen.sweep.active[GRP_BTB] &&
          seen.sweep.row > 20 && !env.pwr.busy()) begin
        env.pwr.ask();
        asked_in_maint_sweep = 1;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(env.pwr.req_in_reset_sweep > 0, "no power request during the post-reset sweep");
      check(asked_in_maint_sweep && env.pwr.req_in_maint > 0,
            "no power request during a maintenance sweep");
      check(env.pwr.entries >= 2 && env.pwr.wakes >= 2, $sformatf(
            "%0d entries into reduced mode and %0d wakes, not 2", env.pwr.entries, env.pwr.wakes));
      check(env.maint.done[MAINT_FLUSH_ALL] >= 1, "the flush did not finish");
    endfunction
  endclass

  class bkw_test_pwr_during_maint extends bkw_test_pm;
    bit asked_in_drain = 0;
    bit pair_sent = 0;

    function new(string name);
      super.new(name);
    endfunction

    // First a power request while a fence.i drains, then a power and a maintenance request
    // in the same cycle while idle
    virtual function void step(bkw_sample_t seen);
      env.pwr.hold_low  = 300;
      env.pwr.hold_high = 600;
      if (issued == 0 && maint_due(1)) begin
        env.maint.issue(MAINT_FENCE_I);
        issued++;
      end
      if (!asked_in_drain && env.maint.pending && !(|seen.sweep.active) && !env.pwr.busy()) begin
        env.pwr.ask();
        asked_in_drain = 1;
        next_at = cycle + 4000;
      end
      if (asked_in_drain && !pair_sent && cycle >= next_at && seen.maint_ready &&
          !env.maint.busy() && !env.pwr.busy() && !seen.pwr_ack) begin
        env.maint.issue(MAINT_FLUSH_ALL);
        env.pwr.raise_now();
        pair_sent = 1;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(asked_in_drain && env.pwr.req_in_maint > 0,
            "no power request while an operation waited for training");
      check(pair_sent, "the power and maintenance requests of one cycle were not sent");
      check(env.maint.done[MAINT_FLUSH_ALL] >= 1 && env.maint.done[MAINT_FENCE_I] >= 1,
            "an operation did not finish");
      check(env.maint.in_reduced == 0, "an operation was accepted in reduced mode");
      check(env.pwr.entries >= 2 && env.pwr.wakes >= 2, $sformatf(
            "%0d entries into reduced mode and %0d wakes, not 2", env.pwr.entries, env.pwr.wakes));
    endfunction
  endclass

  class bkw_test_maint_in_reduced extends bkw_test_pm;
    maint_op_e ops[3] = '{MAINT_FLUSH_ALL, MAINT_FLUSH_ASID, MAINT_FENCE_I};

    function new(string name);
      super.new(name);
      cycles = 24000;
    endfunction

    virtual function void step(bkw_sample_t seen);
      if (cycle == 2000) begin
        env.pwr.ask();
        env.pwr.hold_low  = 6000;
        env.pwr.hold_high = 6000;
      end
      if (issued < 3 && seen.pwr_ack && env.pwr.state == PWR_REDUCED && !env.maint.busy()) begin
        env.maint.issue(ops[issued], env.backend.user_ctx.asid);
        issued++;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(env.maint.in_reduced >= 3, $sformatf(
            "%0d operations accepted in reduced mode, not 3", env.maint.in_reduced));
      check(env.maint.total_done() >= 3, "an operation in reduced mode did not finish");
      check((env.maint.reduced_swept & PowerGroups) == '0, $sformatf(
            "an operation in reduced mode swept a parked group (%b)", env.maint.reduced_swept));
      check(env.maint.reduced_swept[GRP_BTB] && env.maint.reduced_swept[GRP_BIM],
            "the flush all in reduced mode did not sweep the BTB and bimodal groups");
      check(env.pwr.wakes >= 1 && env.model.wake_sweeps >= 1, "reduced mode was not left");
    endfunction
  endclass

  typedef enum {
    RESET_IN_MAINT,
    RESET_IN_PWR,
    RESET_IN_WAKE
  } reset_point_e;

  class bkw_test_reset_mid_pm extends bkw_test_pm;
    reset_point_e point;
    int           waited = 0;

    function new(string name, reset_point_e reset_point);
      super.new(name);
      point = reset_point;
      unit_reset = 1;
      cycles = 16000;
    endfunction

    virtual function void step(bkw_sample_t seen);
      if (reset_done) return;
      case (point)
        RESET_IN_MAINT: begin
          if (maint_due(1)) begin
            env.maint.issue(MAINT_FLUSH_ALL);
            issued++;
          end
          if (env.maint.pending && seen.sweep.active[GRP_BTB] && seen.sweep.row > 100) reset_now();
        end
        RESET_IN_PWR: begin
          if (cycle >= 3000 && issued == 0) begin
            env.pwr.ask();
            env.pwr.hold_low  = 2000;
            env.pwr.hold_high = 2000;
            issued++;
          end
          if (seen.pwr_ack && env.pwr.state == PWR_REDUCED && ++waited > 50) reset_now();
        end
        default: begin
          if (cycle >= 3000 && issued == 0) begin
            env.pwr.ask();
            env.pwr.hold_low  = 300;
            env.pwr.hold_high = 300;
            issued++;
          end
          if (env.pwr.state == PWR_WAKE && seen.pwr_ack && seen.sweep.active[GRP_TAGE] &&
              seen.sweep.row > 100)
            reset_now();
        end
      endcase
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check_after_reset(backend);
      case (point)
        RESET_IN_MAINT:
        check(env.maint.resets_pending > 0, "the reset did not meet a pending operation");
        RESET_IN_PWR:
        check(env.pwr.resets_in_handshake > 0, "the reset did not meet the power handshake");
        default: check(env.pwr.resets_in_wake > 0, "the reset did not meet the wake sweep");
      endcase
    endfunction
  endclass

  // LIMITS OF THE DRAIN, THE RESTART AND THE S1 READS
  typedef enum {
    HELD_IDLE,
    HELD_FILL,
    HELD_BURST,
    HELD_WAIT
  } held_phase_e;

  // The back end holds its commits until the FTQ is nearly full of resolved entries, lets them
  // go two a cycle and asks for an operation while training trails, so the drain is as long as
  // the FTQ allows. It then holds every commit until maint_done_o, because the operation must
  // not wait for entries committed after its acceptance.
  class bkw_test_maint_held extends bkw_test_pm;
    maint_op_e   ops            [4] = '{MAINT_FLUSH_ASID, MAINT_FLUSH_ALL, MAINT_FENCE_I, MAINT_FLUSH_ASID};
    held_phase_e phase              = HELD_IDLE;
    int          phase_at           = 0;
    bit          holding            = 0;
    int          backlog            = 0;
    int          latencies      [$];
    int          backlogs       [$];
    int          commits_held_back  = 0;  // commits sent while the operation waited

    function new(string name);
      super.new(name);
      cycles = 16000;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.two_commit_pct = 100;
    endfunction

    // Committed-path blocks at the head of the back end with every resolve sent
    function int resolved_ahead();
      int count = 0;
      foreach (env.backend.blocks[k]) begin
        if (!env.backend.blocks[k].correct || env.backend.blocks[k].unsent != 0) break;
        count++;
      end
      return count;
    endfunction

    function void hold_commits(bkw_backend backend);
      foreach (backend.blocks[k]) backend.blocks[k].ready_at = backend.cycle + 1_000_000;
    endfunction

    function void release_commits();
      foreach (env.backend.blocks[k]) env.backend.blocks[k].ready_at = -1;
    endfunction

    virtual function void step(bkw_sample_t seen);
      case (phase)
        HELD_IDLE: begin
          if (issued < $size(ops) && cycle >= next_at && !env.maint.busy()) begin
            phase = HELD_FILL;
            phase_at = cycle;
            holding = 1;
          end
        end
        HELD_FILL: begin
          if (resolved_ahead() >= 40 || cycle - phase_at > 400) begin
            holding = 0;
            release_commits();
            phase = HELD_BURST;
            phase_at = cycle;
          end
        end
        HELD_BURST: begin
          if (resolved_ahead() <= 4 || cycle - phase_at > 100) begin
            env.maint.issue(ops[issued], env.backend.user_ctx.asid);
            issued++;
            phase = HELD_WAIT;
          end
        end
        default: begin
          if (holding) commits_held_back += env.backend.committed.size();

          // Accepted in this cycle. Its commits count as earlier ones.
          if (env.maint.pending && !holding) begin
            holding = 1;
            backlog = untrained_committed();
          end
          if (seen.maint_done && holding) begin
            latencies.push_back(env.maint.cycle - env.maint.accepted_at);
            backlogs.push_back(backlog);
            holding = 0;
            release_commits();
            phase = HELD_IDLE;
            next_at = cycle + 1000;
          end
        end
      endcase
      if (holding) hold_commits(env.backend);
    endfunction

    // Blocks transferred in this cycle are held too
    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      if (holding) hold_commits(backend);
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      int longest = 0;
      int deepest = 0;
      super.final_checks(backend, scoreboard);
      foreach (latencies[k]) begin
        $display("METRIC maint_held_latency %s %0d backlog %0d", ops[k].name(), latencies[k],
                 backlogs[k]);
        check(latencies[k] <= MaintDoneLimit, $sformatf(
              "%s done %0d cycles after acceptance", ops[k].name(), latencies[k]));
        if (latencies[k] > longest) longest = latencies[k];
        if (backlogs[k] > deepest) deepest = backlogs[k];
      end
      $display("METRIC maint_held_latency_max %0d", longest);
      $display("METRIC maint_held_backlog_max %0d", deepest);
      check(latencies.size() == $size(ops), $sformatf(
            "%0d of %0d operations finished with commits held", latencies.size(), $size(ops)));
      check(deepest >= 16, $sformatf(
            "at most %0d committed entries waited for training at acceptance", deepest));
      check(commits_held_back == 0, $sformatf(
            "%0d commits went out while an operation waited", commits_held_back));
    endfunction
  endclass

  // Back-end redirects in three consecutive cycles in the one-window loop, where S0 keeps
  // reading the bank that training writes. The back end holds each architectural mispredict
  // until two wrong-path blocks have been fetched, then redirects at the younger one, at the
  // older one and at the architectural branch in three consecutive cycles. Writes queued
  // before the burst land in its redirect cycles, and none may take S0's bank in the cycle
  // after the third.
  class bkw_test_triple_redirect extends bkw_test;
    bkw_resolve_item held;
    bkw_resolve_item released;  // the held mispredict of the last burst
    int              held_at = 0;
    int              cycle = 0;
    int              streak = 0;
    int              third_at = -1;
    longint          planned = 0;
    longint          triples = 0;
    longint          write_after = 0;
    longint          stall_after = 0;
    longint          burst_writes = 0;  // early writes in the second or third redirect cycle

    function new(string name);
      super.new(name);
      shape = SHAPE_TIGHT;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 3;
      backend.commit_delay_max = 1;
      backend.wrong_resolve_pct = 0;
      backend.wrong_mispredict_pct = 0;
    endfunction

    // A trap-like redirect at the first instruction of a wrong-path block, back to the loop
    function bkw_resolve_item redirect_at(bkw_backend backend, bkw_backend_block block);
      return backend.add_item(block, block.fetch.start_pc[4:1], BR_NONE, 1'b1, 1'b0,
                              backend.image.boot_addr, 1'b1, 1'b1);
    endfunction

    function void plan(bkw_backend backend, bkw_backend_block older, bkw_backend_block younger);
      int first = backend.cycle;
      bkw_resolve_item inner = redirect_at(backend, older);
      bkw_resolve_item outer = redirect_at(backend, younger);
      foreach (backend.pending[k]) if (backend.pending[k].due < first + 3) backend.pending[k].due = first + 3;
      outer.due = first;
      inner.due = first + 1;
      held.due  = first + 2;
      planned++;
    endfunction

    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      bkw_backend_block younger[$];
      cycle++;
      if (!seen.rst_n) return;

      // Redirects in consecutive cycles, and what the cycle after the third one holds
      if (cycle == third_at) begin
        if (seen.btb_wr.valid || seen.bim_wr.valid) write_after++;
        if (seen.stall_early) stall_after++;
      end
      if (seen.be_redirect.valid && streak >= 1 && (seen.btb_wr.valid || seen.bim_wr.valid))
        burst_writes++;
      streak = seen.be_redirect.valid ? streak + 1 : 0;
      if (streak == 3) begin
        triples++;
        third_at = cycle + 1;
      end

      if (held == null)
        foreach (backend.pending[k]) begin
          bkw_resolve_item item = backend.pending[k];
          if (!item.wrong && item.resolve.mispredict && !item.cancelled && item != released) begin
            held = item;
            held_at = cycle;
          end
        end
      if (held == null) return;
      if (held.sent || held.cancelled) begin
        held = null;
        return;
      end

      foreach (backend.blocks[k])
      if (backend.blocks[k].order > held.block.order) younger.push_back(backend.blocks[k]);
      if (younger.size() >= 2) begin
        plan(backend, younger[0], younger[1]);
        released = held;
        held = null;
      end else if (cycle - held_at > 40) begin
        held.due = backend.cycle;
        released = held;
        held = null;
      end else begin
        held.due = backend.cycle + 2;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      $display("METRIC redirect_bursts_planned %0d", planned);
      $display("METRIC redirect_triples %0d", triples);
      $display("METRIC redirect_triples_write_after %0d", write_after);
      $display("METRIC redirect_triples_stall_after %0d", stall_after);
      $display("METRIC redirect_burst_writes %0d", burst_writes);
      check(triples >= 200, $sformatf("only %0d redirects in three consecutive cycles", triples));
      check(burst_writes >= 10, $sformatf(
            "only %0d early writes landed in a burst after its first redirect", burst_writes));
      check(stall_after == 0, $sformatf(
            "S0 stalled in the cycle after %0d of the bursts", stall_after));
    endfunction
  endclass

  // Recursion through three one-window functions, so that calls 32 levels apart have different
  // return addresses. A return whose call has trained reads the committed array. When the call
  // 32 levels below it trains in the cycle in which S1 fires the return, a read one cycle later
  // would give that call's address. Long resolve times keep about 40 entries between training
  // and S1, which puts such returns about 35 levels above the bottom of a recursion.
  class bkw_test_ras_timing extends bkw_test_stack;
    bkw_env env;
    longint returns_seen = 0;  // taken return slots written with their S1 cycle known
    longint read_later_differs = 0;

    function new(string name);
      super.new(name);
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t entry[3];
      vaddr_t exit_branch;
      vaddr_t top;
      int depth;
      bkw_behaviour recursion = new();
      recursion.kind = OUTCOME_RECURSION;
      recursion.trip_low = 40;
      recursion.trip_high = 90;
      recursion.trip = generator.rng.range(40, 90);
      depth = generator.add_behaviour(recursion);
      generator.image.base = base;
      foreach (entry[k]) entry[k] = window_base(base) + vaddr_t'(32 * k);

      // Every level is a block of a plain instruction, the exit branch and the call of the next
      // function, and every return a block of a plain instruction and the return.
      foreach (entry[k]) begin
        generator.cursor = entry[k];
        void'(generator.emit(BR_NONE, 1'b1));
        exit_branch = generator.emit(BR_COND, 1'b1, '0, depth);
        void'(generator.emit(BR_CALL, 1'b1, entry[(k+1)%3]));
        generator.patch(exit_branch, generator.cursor);
        void'(generator.emit(BR_NONE, 1'b1));
        void'(generator.emit(BR_RET, 1'b1));
        generator.fill_to(15);
      end

      generator.skip_gap();
      generator.image.boot_addr = generator.cursor;
      generator.plains(2);
      top = generator.cursor;
      generator.plains(generator.rng.range(1, 3));
      void'(generator.emit(BR_CALL, generator.pick_rvc(), entry[0]));
      generator.plains(generator.rng.range(1, 2));
      void'(generator.emit(BR_JUMP, generator.pick_rvc(), top));
      check_layout(generator.image);
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 40;
      backend.commit_delay_max = 4;
      watch.crowd_limit = 4;
    endfunction

    // Mispredicts go out at once, so that the recursion's exit does not let training catch
    // up with S1 while the wrong path runs
    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      super.observe_cycle(seen, backend);
      foreach (backend.pending[k])
      if (!backend.pending[k].wrong && backend.pending[k].resolve.mispredict)
        backend.pending[k].due = backend.cycle;
    endfunction

    // The model still holds the read of the block that S2 writes in this cycle
    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      bkw_ref_pkg::read_snap_t snap;
      bkw_block_t block = seen.ftq_wr.entry.block;
      bkw_ras_ckpt_t state = seen.ftq_wr.entry.ckpt.ras;
      env = env_now;
      if (!seen.rst_n || env.model == null || !seen.ftq_wr.valid || seen.be_redirect.valid) return;
      if (!block.taken || block.slot[block.taken_slot].br_type != BR_RET) return;
      if (env.model.inflight.size() == 0) return;
      snap = env.model.inflight[0];
      if (snap.rd.pc != block.start_pc || snap.s1_cycle < 0) return;
      returns_seen++;
      if (env.model.targets.ras_addr(state, snap.s1_cycle) !=
          env.model.targets.ras_addr(state, snap.s1_cycle + 1))
        read_later_differs++;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      watch.report();
      $display("METRIC ras_timing_returns %0d", returns_seen);
      $display("METRIC ras_timing_read_later_differs %0d", read_later_differs);
      check(read_later_differs >= 20, $sformatf(
            "only %0d return slots would differ if the stack were read a cycle after S1 fired",
            read_later_differs));
      check_reach();
    endfunction
  endclass


  // The dispatch trace's costliest branch: a conditional branch that shares its window with the
  // returns of four leaf functions, one more taken branch than the BTB set has ways. It is taken
  // at four fixed iterations of a 32-iteration loop, two of them back to back, and the leaf
  // functions run between the loop passes and evict it. Its mispredicts must stay within 4% of
  // the immediate-training model's.
  class bkw_test_full_window extends bkw_test;
    localparam bit [31:0] Pattern = 32'h0402_0018;  // taken at iterations 3, 4, 17 and 26
    vaddr_t branch_pc;

    function new(string name);
      super.new(name);
      cycles = 60000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t window = {base[VaW-1:11], 11'b0} + vaddr_t'(39'h400);
      vaddr_t leaf[4];
      vaddr_t entry;
      vaddr_t taken_exit;
      vaddr_t top;
      vaddr_t loop_top;
      int leaf_off[4] = '{0, 2, 4, 9};
      generator.image.base = base;

      // Leaf returns at halfwords 1, 3, 5 and 10, the branch at 12 and its function entry at 11
      foreach (leaf[k]) begin
        generator.cursor = window + vaddr_t'(2 * leaf_off[k]);
        leaf[k] = generator.cursor;
        void'(generator.emit(BR_NONE, 1'b1));
        void'(generator.emit(BR_RET, 1'b1));
      end
      generator.cursor = window + vaddr_t'(2 * 11);
      entry = generator.cursor;
      void'(generator.emit(BR_NONE, 1'b1));
      branch_pc = generator.emit(BR_COND, 1'b0, '0, generator.pattern_behaviour(Pattern, 32));
      generator.fill_to(15);
      generator.plains(2);
      void'(generator.emit(BR_RET, 1'b1));
      taken_exit = generator.cursor + vaddr_t'(39'h40);
      generator.patch(branch_pc, taken_exit);
      generator.cursor = taken_exit;
      void'(generator.emit(BR_NONE, 1'b1));
      void'(generator.emit(BR_RET, 1'b1));

      // Main loop: 16 passes over the four leaf functions, then 32 calls of the branch's
      // function, each call in a window of its own
      generator.cursor = {base[VaW-1:11], 11'b0};
      generator.image.boot_addr = generator.cursor;
      top = generator.cursor;
      loop_top = generator.cursor;
      foreach (leaf[k]) begin
        generator.plains(1);
        void'(generator.emit(BR_CALL, 1'b0, leaf[k]));
        generator.fill_to(15);
      end
      void'(generator.emit(BR_COND, 1'b1, loop_top, generator.nest_loop(16, 16)));
      generator.fill_to(15);
      loop_top = generator.cursor;
      generator.plains(1);
      void'(generator.emit(BR_CALL, 1'b0, entry));
      generator.fill_to(15);
      void'(generator.emit(BR_COND, 1'b1, loop_top, generator.nest_loop(32, 32)));
      void'(generator.emit(BR_JUMP, 1'b1, top));
      return 1;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      bkw_ref_pkg::bkw_ref_model baseline = new();
      bkw_ref_pkg::bkw_accuracy_t accuracy;
      int executed = 0;
      int unit = 0;
      int immediate = 0;
      accuracy = baseline.run_trace(backend.trace, backend.image.boot_addr,
                                    scoreboard.swept_records, scoreboard.marked_records);
      foreach (backend.trace[i]) begin
        if (backend.trace[i].pc != branch_pc) continue;
        executed++;
        unit += int'(backend.trace_wrong[i]);
        immediate += int'(baseline.trace_wrong[i]);
      end
      $display("METRIC full_window_executed %0d", executed);
      $display("METRIC full_window_mispredicts %0d %0d", unit, immediate);
      check(executed >= 1000, $sformatf("the branch ran only %0d times", executed));
      check(immediate >= 20, $sformatf(
            "the immediate-training model mispredicted the branch only %0d times", immediate));
      check(real'(unit) <= 1.04 * real'(immediate), $sformatf(
            "the unit mispredicted the branch %0d times, the immediate-training model %0d",
            unit, immediate));
    endfunction
  endclass


  // SHORT LOOPS AND A STABLE SWITCH
  // Review case B2: one-block inner loops of three to five iterations, each entered many times
  // from an outer loop that closes with a jump, so that the IMLI count restarts at every entry.
  // Entering a loop costs no bubble, and leaving it at most two. A back-end redirect in a loop
  // can train its micro-BTB entry down twice, so the next entry may miss it. Only entries after
  // a visit without a redirect are checked.
  class bkw_test_short_loops extends bkw_test;
    localparam int WarmUp = 2000;  // cycles before the checks start
    int trips_low[3] = '{3, 4, 3};
    int trips_high[3] = '{3, 4, 5};
    bit head[vaddr_t];
    bit redirected[vaddr_t];  // a back-end redirect since the loop was last entered
    bit entry_open = 0;  // the block written last entered a loop after a visit without one
    vaddr_t previous_start = '0;
    longint entries = 0;
    longint entries_checked = 0;
    longint entry_bubbles = 0;
    longint exits_checked = 0;
    longint exit_bubbles[3] = '{0, 0, 0};  // exits with 0, 1 and 2 bubbles
    longint exits_over = 0;

    function new(string name);
      super.new(name);
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 6;
      backend.commit_delay_max = 2;
    endfunction

    // Every loop fills a window from its head at offset 0, and a window of plain instructions
    // after it takes the fall-through of the exit.
    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t top = {base[VaW-1:5], 5'b0};
      generator.image.base = base;
      generator.cursor = top;
      generator.image.boot_addr = top;
      generator.fill_to(15);
      foreach (trips_low[k]) begin
        vaddr_t loop_head = generator.cursor;
        head[loop_head] = 1'b1;
        redirected[loop_head] = 1'b1;
        generator.fill_to(generator.rng.range(2, 12));
        void'(generator.emit(BR_COND, 1'b1, loop_head,
                             generator.nest_loop(trips_low[k], trips_high[k])));
        generator.fill_to(15);
        generator.fill_to(15);
      end
      void'(generator.emit(BR_JUMP, 1'b1, top));
      return 1;
    endfunction

    // An entry is marked when it is written, and checked once its gap has closed
    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      bkw_bubble_check causes = env_now.scoreboard.causes;
      bkw_block_t block = causes.closed_block;
      bkw_block_t written = seen.ftq_wr.entry.block;
      bit followed = causes.closed_cause != CAUSE_STALLED && causes.closed_cause != CAUSE_OTHER &&
          causes.closed_cycle >= WarmUp;
      if (seen.be_redirect.valid && head.exists(window_base(seen.be_redirect.target)))
        redirected[window_base(seen.be_redirect.target)] = 1'b1;

      if (causes.closed_now && head.exists(block.start_pc)) begin
        if (entry_open && followed) begin
          entries_checked++;
          entry_bubbles += longint'(causes.closed_gap);
          check(causes.closed_gap == 0, $sformatf(
                "entry into the loop at %h written in cycle %0d cost %0d bubbles",
                block.start_pc,
                causes.closed_cycle,
                causes.closed_gap
                ));
        end
        if (!block.taken && followed) begin
          exits_checked++;
          if (causes.closed_gap <= 2) exit_bubbles[causes.closed_gap]++;
          else exits_over++;
          check(causes.closed_gap <= 2, $sformatf(
                "exit from the loop at %h written in cycle %0d cost %0d bubbles",
                block.start_pc,
                causes.closed_cycle,
                causes.closed_gap
                ));
        end
      end

      if (seen.ftq_wr.valid && !seen.be_redirect.valid) begin
        entry_open = 0;
        if (head.exists(written.start_pc) && previous_start != written.start_pc && written.taken)
        begin
          entries++;
          entry_open = !redirected[written.start_pc];
          redirected[written.start_pc] = 1'b0;
        end
        previous_start = written.start_pc;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      $display("METRIC short_loop_entries %0d", entries);
      $display("METRIC short_loop_entries_checked %0d", entries_checked);
      $display("METRIC short_loop_entry_bubbles %0d", entry_bubbles);
      $display("METRIC short_loop_exits_checked %0d", exits_checked);
      $display("METRIC short_loop_exits_by_bubbles %0d %0d %0d", exit_bubbles[0], exit_bubbles[1],
               exit_bubbles[2]);
      check(entries_checked >= 500, $sformatf(
            "only %0d loop entries were followed without a stall", entries_checked));
      check(exits_checked >= 300, $sformatf(
            "only %0d loop exits that S2 predicted were followed without a stall", exits_checked));
    endfunction
  endclass

  // Review case B9: a switch whose indirect jump keeps one target for runs of 40 to 160
  // executions. The tagged and base tables learn each new target, S1 takes it, and S2 never
  // changes it, so after warm-up a taken switch block costs at most one bubble.
  class bkw_test_stable_switch extends bkw_test;
    localparam int WarmUp = 2000;
    localparam int Cases = 4;
    localparam int Runs = 24;
    vaddr_t dispatch_block;
    longint checked = 0;
    longint no_bubble = 0;
    longint one_bubble = 0;
    longint from_tagged = 0;  // taken switch blocks whose target came from a tagged table

    function new(string name);
      super.new(name);
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 6;
      backend.commit_delay_max = 2;
    endfunction

    // The switch window at the top, then one window per case that jumps back to it
    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      bkw_behaviour runs = new();
      vaddr_t cases[$];
      vaddr_t dispatch;
      generator.image.base = base;
      generator.cursor = {base[VaW-1:5], 5'b0};
      dispatch_block = generator.cursor;
      generator.image.boot_addr = dispatch_block;
      generator.fill_to(generator.rng.range(0, 6));
      dispatch = generator.emit(BR_IND, 1'b1);
      generator.fill_to(15);
      for (int k = 0; k < Cases; k++) begin
        generator.fill_to(generator.rng.range(0, 3));
        cases.push_back(generator.cursor);
        generator.plains(generator.rng.range(1, 4));
        void'(generator.emit(BR_JUMP, 1'b1, dispatch_block));
        generator.fill_to(15);
      end

      // Targets in runs, each run on another case than the one before
      runs.kind = TARGET_CYCLE;
      for (int r = 0; r < Runs; r++) begin
        int length = generator.rng.range(40, 160);
        vaddr_t target = cases[(r + generator.rng.range(0, Cases - 2)) % Cases];
        if (r > 0 && target == runs.targets[$]) target = cases[(r + Cases - 1) % Cases];
        repeat (length) runs.targets.push_back(target);
      end
      begin
        insn_t insn = generator.image.insn[dispatch];
        insn.behaviour = generator.add_behaviour(runs);
        generator.image.insn[dispatch] = insn;
      end
      return 1;
    endfunction

    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      bkw_bubble_check causes = env_now.scoreboard.causes;
      bkw_block_t block = causes.closed_block;
      bkw_ftq_entry_t written = seen.ftq_wr.entry;
      if (seen.ftq_wr.valid && !seen.be_redirect.valid && written.block.start_pc == dispatch_block &&
          written.block.taken && written.meta.ind.provider != '0)
        from_tagged++;
      if (!causes.closed_now || block.start_pc != dispatch_block || !block.taken) return;
      if (causes.closed_cause == CAUSE_STALLED || causes.closed_cause == CAUSE_OTHER) return;
      if (causes.closed_cycle < WarmUp) return;
      checked++;
      if (causes.closed_gap == 0) no_bubble++;
      if (causes.closed_gap == 1) one_bubble++;
      check(causes.closed_gap <= 1, $sformatf(
            "switch block written in cycle %0d cost %0d bubbles", causes.closed_cycle,
            causes.closed_gap));
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      $display("METRIC switch_blocks_checked %0d", checked);
      $display("METRIC switch_no_bubble %0d", no_bubble);
      $display("METRIC switch_one_bubble %0d", one_bubble);
      $display("METRIC switch_tagged_targets %0d", from_tagged);
      check(checked >= 1000, $sformatf(
            "only %0d taken switch blocks were followed without a stall", checked));
      check(one_bubble >= 5, $sformatf(
            "only %0d switch blocks took a new target from S1", one_bubble));
      check(from_tagged >= 100, $sformatf(
            "only %0d taken switch blocks took their target from a tagged table", from_tagged));
    endfunction
  endclass

  // LOOP EXITS AND THE VETO
  // A loop of constant trip count and a triangular loop run in turn, from an outer loop that
  // closes with a jump. Every taken branch sits at halfword 0, 5, 10 or 15, whose path bits
  // are zero, so the path history stays zero and the S1 direction table tells the iterations
  // of a loop apart by the IMLI count alone. The triangular loop runs 2 to 7 iterations in
  // turn, so its exits at 2 to 6 iterations are one-offs in their context and the next run
  // takes the same branch in it.
  class bkw_test_loop_veto extends bkw_test;
    localparam int WarmUp = 2000;
    localparam int TripLow = 2;
    localparam int TripHigh = 7;
    vaddr_t fixed_head;
    vaddr_t growing_head;
    int fixed_trip;

    // constant loop
    int clean_runs = 0;  // runs in a row without a back-end redirect into the loop
    bit run_redirected = 0;
    longint fixed_exits = 0;
    longint fixed_checked = 0;
    longint fixed_vetoed = 0;
    longint fixed_bubbles = 0;

    // triangular loop
    longint one_off = 0;
    longint one_off_followed = 0;
    longint one_off_bubbles = 0;
    longint growing_vetoes = 0;
    longint nonzero_path = 0;

    function new(string name);
      super.new(name);
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 6;
      backend.commit_delay_max = 2;
    endfunction

    // Each loop fills one window from its head at halfword 0, and the jump opens a third
    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      bit [31:0] pattern = '0;
      int length = 0;
      int fixed_off = generator.rng.chance(50) ? 5 : 10;
      int growing_off = generator.rng.chance(50) ? 5 : 10;
      vaddr_t top = {base[VaW-1:5], 5'b0};
      generator.image.base = base;
      generator.cursor = top;
      generator.image.boot_addr = top;
      fixed_trip = generator.rng.range(3, 5);

      fixed_head = top;
      generator.fill_to(fixed_off - 1);
      void'(generator.emit(BR_COND, 1'b1, fixed_head,
                           generator.nest_loop(fixed_trip, fixed_trip)));
      generator.fill_to(15);

      for (int trip = TripLow; trip <= TripHigh; trip++) begin
        pattern |= ((32'd1 << (trip - 1)) - 1) << length;
        length += trip;
      end
      growing_head = generator.cursor;
      generator.fill_to(growing_off - 1);
      void'(generator.emit(BR_COND, 1'b1, growing_head,
                           generator.pattern_behaviour(pattern, length)));
      generator.fill_to(15);

      void'(generator.emit(BR_JUMP, 1'b1, top));
      return 1;
    endfunction

    // The exit of the constant loop is checked once the two runs before it and its own run
    // went without a back-end redirect into the loop. Their exits then wrote the exit's entry
    // not taken twice, so the entry is stable, S0's hit is vetoed and S1 takes the table's
    // direction, and neither stage differs from S2. A redirect for a wrong exit can write the
    // entry taken, and one just before the exit's read leaves the veto read blind.
    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      bkw_bubble_check causes = env_now.scoreboard.causes;
      bkw_block_t block = causes.closed_block;
      bit followed = causes.closed_cause != CAUSE_STALLED;

      if (causes.closed_now && (block.start_pc == fixed_head || block.start_pc == growing_head) &&
          causes.closed_ckpt.path != '0)
        nonzero_path++;

      // Constant loop
      if (causes.closed_now && block.start_pc == fixed_head && !block.taken &&
          int'(causes.closed_ckpt.imli) == fixed_trip - 1) begin
        bit clean = !run_redirected;
        fixed_exits++;
        if (followed && clean && clean_runs >= 2 && causes.closed_cycle >= WarmUp) begin
          fixed_checked++;
          fixed_bubbles += longint'(causes.closed_gap);
          if (causes.closed_veto == VETO_APPLIED) fixed_vetoed++;
          check(causes.closed_veto == VETO_APPLIED && causes.closed_gap == 0, $sformatf(
                "exit of the constant loop written in cycle %0d: veto %s, %0d bubbles",
                causes.closed_cycle, causes.closed_veto.name(), causes.closed_gap));
        end
        clean_runs = clean ? clean_runs + 1 : 0;
        run_redirected = 0;
      end
      if (seen.be_redirect.valid && window_base(seen.be_redirect.target) == fixed_head)
        run_redirected = 1;

      // Triangular loop. A hit that S2 takes and whose entry holds the last run's one-off exit
      // must cost nothing, because an unstable entry vetoes nothing and the keep rule then
      // holds S1 to the hit. A design that vetoes it anyway falls through in S0 and pays two
      // bubbles, which the bubble check also reports as a wrong next PC.
      if (causes.closed_now && block.start_pc == growing_head) begin
        if (causes.closed_veto == VETO_APPLIED) growing_vetoes++;
        if (causes.closed_veto == VETO_UNSTABLE && causes.closed_hit_right) begin
          one_off++;
          if (followed) begin
            one_off_followed++;
            one_off_bubbles += longint'(causes.closed_gap);
            check(causes.closed_gap == 0, $sformatf(
                  "taken block of the triangular loop written in cycle %0d at IMLI count %0d cost %0d bubbles after a one-off exit",
                  causes.closed_cycle, causes.closed_ckpt.imli, causes.closed_gap));
          end
        end
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      $display("METRIC loop_veto_fixed_trip %0d", fixed_trip);
      $display("METRIC loop_veto_fixed_exits %0d", fixed_exits);
      $display("METRIC loop_veto_fixed_exits_checked %0d", fixed_checked);
      $display("METRIC loop_veto_fixed_exits_vetoed %0d", fixed_vetoed);
      $display("METRIC loop_veto_fixed_exit_bubbles %0d", fixed_bubbles);
      $display("METRIC loop_veto_one_off_hits %0d", one_off);
      $display("METRIC loop_veto_one_off_hits_followed %0d", one_off_followed);
      $display("METRIC loop_veto_one_off_bubbles %0d", one_off_bubbles);
      $display("METRIC loop_veto_triangular_vetoes %0d", growing_vetoes);
      check(nonzero_path == 0, $sformatf(
            "%0d loop blocks saw a path history other than zero", nonzero_path));
      check(fixed_checked >= 200, $sformatf(
            "only %0d exits of the constant loop followed two clean runs", fixed_checked));
      check(one_off_followed >= 200, $sformatf(
            "only %0d taken blocks of the triangular loop met a one-off exit's entry",
            one_off_followed));
    endfunction
  endclass

  // MICRO-BTB HITS UNDER THE VETO
  // One loop runs four times at three iterations and then four times at five, from an outer
  // loop that closes with a jump. Taken branches sit at halfwords whose path bits are zero, so
  // the S1 direction table tells the iterations apart by the IMLI count alone. The exits of a
  // phase leave a stable not-taken entry at their count, which vetoes the hit there, and the
  // longer phase then takes the branch against that entry. A vetoed hit is a micro-BTB miss,
  // held to the bound of the stage that changes its block, while a hit that no stage changes
  // costs no bubble. Sources come from the redirect nets. In the second shape the jump sits at
  // halfword 15 of the branch's own window, so S1 changes a vetoed fall-through at an exit to
  // taken at the jump, and S2 keeps that unless it takes the branch.
  class bkw_test_ubtb_veto_bound extends bkw_test;
    localparam int ShortTrip = 3;
    localparam int LongTrip = 5;
    localparam int Runs = 4;  // runs of each phase in turn

    bit jump_in_window;

    // block written last, as S0 read it
    bit pending = 0;
    int pending_cycle;
    bit pending_hit;
    veto_e pending_veto;
    bit pending_s1;
    bit pending_s2;
    bit last_s1_redirect = 0;

    longint hits_kept = 0;
    longint hits_changed = 0;
    longint vetoed = 0;
    longint vetoed_kept = 0;
    longint vetoed_btb = 0;
    longint vetoed_override = 0;
    longint vetoed_taken = 0;
    longint vetoed_bubbles = 0;
    longint vetoed_btb_bubbles = 0;

    function new(string name, bit jump_after_branch);
      super.new(name);
      jump_in_window = jump_after_branch;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 6;
      backend.commit_delay_max = 2;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      bit [31:0] pattern = '0;
      int length = 0;
      int branch_off = generator.rng.chance(50) ? 5 : 10;
      vaddr_t top = {base[VaW-1:5], 5'b0};
      generator.image.base = base;
      generator.cursor = top;
      generator.image.boot_addr = top;

      repeat (Runs) begin
        pattern |= ((32'd1 << (ShortTrip - 1)) - 1) << length;
        length += ShortTrip;
      end
      repeat (Runs) begin
        pattern |= ((32'd1 << (LongTrip - 1)) - 1) << length;
        length += LongTrip;
      end
      generator.fill_to(branch_off - 1);
      void'(generator.emit(BR_COND, 1'b1, top, generator.pattern_behaviour(pattern, length)));
      generator.fill_to(jump_in_window ? 14 : 15);
      void'(generator.emit(BR_JUMP, 1'b1, top));
      return 1;
    endfunction

    // A block is judged when its gap closes without a stall
    function void judge(bkw_bubble_check causes);
      bkw_block_t block = causes.closed_block;
      int gap = causes.closed_gap;
      int bound = pending_s2 ? 2 : pending_s1 ? 1 : 0;
      string source = pending_s2 ? "override" : pending_s1 ? "main-BTB" : "micro-BTB";
      if (causes.closed_cause == CAUSE_STALLED || causes.closed_cause == CAUSE_OTHER) return;
      if (!pending_hit) return;

      if (pending_veto == VETO_APPLIED) begin
        vetoed++;
        vetoed_bubbles += longint'(gap);
        if (block.taken) vetoed_taken++;
        if (pending_s2) vetoed_override++;
        else if (pending_s1) begin
          vetoed_btb++;
          vetoed_btb_bubbles += longint'(gap);
        end else vetoed_kept++;
        check(!block.taken || pending_s1 || pending_s2, $sformatf(
              "vetoed hit at %h written taken in cycle %0d without an S1 or S2 redirect",
              block.start_pc, causes.closed_cycle));
        check(!block.taken || causes.closed_cause != CAUSE_UBTB, $sformatf(
              "vetoed hit at %h written taken in cycle %0d is counted as a micro-BTB hit",
              block.start_pc, causes.closed_cycle));
        if (!pending_s1 && !pending_s2) source = "kept fall-through";
      end else begin
        if (pending_s1 || pending_s2) hits_changed++;
        else hits_kept++;
        check(block.taken || pending_s1 || pending_s2, $sformatf(
              "micro-BTB hit at %h written not taken in cycle %0d without an S1 or S2 redirect",
              block.start_pc, causes.closed_cycle));
      end
      check(gap <= bound, $sformatf(
            "block %h written in cycle %0d (veto %s, source %s) cost %0d bubbles, bound %0d",
            block.start_pc, causes.closed_cycle, pending_veto.name(), source, gap, bound));
    endfunction

    // The gap of the block written before closes in the cycle of the next write
    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      bkw_bubble_check causes = env_now.scoreboard.causes;
      if (causes.closed_now && pending && causes.closed_cycle == pending_cycle) judge(causes);
      if (causes.closed_now) pending = 0;

      if (causes.open && causes.open_cycle == env_now.scoreboard.cycle && !causes.open_unknown &&
          causes.history.size() == 3) begin
        pending = 1;
        pending_cycle = causes.open_cycle;
        pending_hit = causes.history[0].ubtb.hit;
        pending_veto = causes.open_veto;
        pending_s1 = last_s1_redirect;
        pending_s2 = seen.s2_redirect;
      end
      last_s1_redirect = seen.s1_redirect;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      $display("METRIC ubtb_veto_bound_hits_kept %0d", hits_kept);
      $display("METRIC ubtb_veto_bound_hits_changed %0d", hits_changed);
      $display("METRIC ubtb_veto_bound_vetoed %0d", vetoed);
      $display("METRIC ubtb_veto_bound_vetoed_kept %0d", vetoed_kept);
      $display("METRIC ubtb_veto_bound_vetoed_btb %0d", vetoed_btb);
      $display("METRIC ubtb_veto_bound_vetoed_btb_bubbles %0d", vetoed_btb_bubbles);
      $display("METRIC ubtb_veto_bound_vetoed_override %0d", vetoed_override);
      $display("METRIC ubtb_veto_bound_vetoed_taken %0d", vetoed_taken);
      $display("METRIC ubtb_veto_bound_vetoed_bubbles %0d", vetoed_bubbles);
      check(hits_kept >= 1000, $sformatf(
            "only %0d micro-BTB hits were followed without a redirect", hits_kept));
      check(vetoed >= 200, $sformatf("only %0d vetoed hits were followed", vetoed));
      check(vetoed_taken >= 50, $sformatf(
            "only %0d vetoed hits were written taken after an S1 or S2 redirect", vetoed_taken));
      if (jump_in_window)
        check(vetoed_btb >= 500, $sformatf(
              "only %0d vetoed hits were changed by S1 alone", vetoed_btb));
    endfunction
  endclass

  // BIMODAL ROW ACROSS A SWEEP OF ITS OWN GROUP
  // Four always-taken conditional branches sit at halfwords 0, 2, 4 and 6 of one window, two to
  // a lane, and each is reached by a jump to its own offset. A pass takes the branches at 0 and
  // 2 in two blocks, so two entries of lane 0 train one after the other. One pass in four takes
  // those at 4 and 6 instead. Commits are held back, so that blocks predicted in the last
  // passes of the post-reset sweep, which read no bimodal row, train after it from the initial
  // row. The second of such a pair must then keep what the first wrote. Resets and flushes of
  // all tables alternate. Every outcome is taken, so a write to the row may set prediction bits
  // of lanes 0 and 1 but never clear one that the row holds since its last sweep.
  class bkw_test_bim_keep_sweep extends bkw_test;
    localparam int Events = 8;
    bkw_env             env;
    vaddr_t             window;
    int                 cycle = 0;
    int                 next_at = 1500;
    int                 events = 0;
    logic [1:0][3:0]    held = '0;  // prediction bits of lanes 0 and 1 in the table
    bit                 blind[FtqEntries];  // written during a bimodal sweep or just after it
    int                 swept_at = -100;  // last cycle of a bimodal sweep or of reset
    bit                 train_known = 0;
    int                 train_idx = 0;
    int                 kept = 0;  // window entries trained with bimodal writes since the sweep
    int                 writes = 0;
    int                 late = 0;
    int                 cleared = 0;

    function new(string name);
      super.new(name);
      cycles = 20000;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 6;
      backend.commit_delay_min = 30;
      backend.commit_delay_max = 30;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t top = {base[VaW-1:11], 11'b0};
      vaddr_t branch[4];
      vaddr_t rare;
      generator.image.base = base;
      window = top + vaddr_t'(39'h400);
      generator.cursor = window;
      foreach (branch[k])
        branch[k] = generator.emit(BR_COND, 1'b0, '0, generator.pattern_behaviour(32'h1, 1));
      generator.fill_to(15);

      // Halfwords 0 and 2 in three passes of four
      generator.cursor = top;
      generator.image.boot_addr = top;
      generator.plains(1);
      rare = generator.emit(BR_COND, 1'b0, '0, generator.pattern_behaviour(32'h1, 4));
      void'(generator.emit(BR_JUMP, 1'b0, branch[0]));
      generator.fill_to(15);
      generator.patch(branch[0], generator.cursor);
      generator.plains(1);
      void'(generator.emit(BR_JUMP, 1'b0, branch[1]));
      generator.fill_to(15);
      generator.patch(branch[1], generator.cursor);
      generator.plains(1);
      void'(generator.emit(BR_JUMP, 1'b0, top));
      generator.fill_to(15);

      // Halfwords 4 and 6 in the fourth
      generator.patch(rare, generator.cursor);
      generator.plains(1);
      void'(generator.emit(BR_JUMP, 1'b0, branch[2]));
      generator.fill_to(15);
      generator.patch(branch[2], generator.cursor);
      generator.plains(1);
      void'(generator.emit(BR_JUMP, 1'b0, branch[3]));
      generator.fill_to(15);
      generator.patch(branch[3], generator.cursor);
      generator.plains(1);
      void'(generator.emit(BR_JUMP, 1'b0, top));
      return 1;
    endfunction

    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      env = env_now;
      cycle++;
      if (!seen.rst_n || seen.sweep.active[GRP_BIM]) begin
        held = '0;
        kept = 0;
        swept_at = cycle;
      end
      if (!seen.rst_n) train_known = 0;
      if (!seen.rst_n || seen.since_release < 2) return;

      // Entries whose block read no bimodal row
      if (seen.ftq_wr.valid && !seen.be_redirect.valid) begin
        if (!train_known) train_idx = int'(seen.ftq_wr.idx);
        train_known = 1;
        blind[seen.ftq_wr.idx] = cycle - swept_at <= 2;
      end

      // Training of the window's blocks after the sweep
      if (seen.train_valid && seen.train_ready) begin
        if (window_base(seen.train_entry.block.start_pc) == window &&
            !seen.sweep.active[GRP_BIM] && !seen.sweep.drop[GRP_BIM]) begin
          if (blind[train_idx] && kept > 0) late++;
          kept++;
        end
        train_idx = (train_idx + 1) % FtqEntries;
      end

      // Writes to the window's row
      if (seen.bim_wr.valid && seen.bim_wr.row == bim_row(window)) begin
        writes++;
        for (int lane = 0; lane < 2; lane++)
        if (seen.bim_wr.lane_en[lane]) begin
          logic [3:0] bits = seen.bim_wr.data[lane][3:0];
          if ((held[lane] & ~bits) != '0) begin
            cleared++;
            if (cleared <= 5)
              $display("%0d: bimodal write to lane %0d of the window's row sets prediction bits %b over %b",
                       cycle, lane, bits, held[lane]);
          end
          held[lane] = bits;
        end
      end

      // Resets and flushes of all tables in turn, each while the unit is idle
      if (events < Events && cycle >= next_at && !env.maint.busy() && !seen.sweeping) begin
        if (events % 2 == 0) reset_request = 1;
        else env.maint.issue(MAINT_FLUSH_ALL);
        events++;
        next_at = cycle + 2000;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      $display("METRIC bim_keep_sweep_writes %0d", writes);
      $display("METRIC bim_keep_sweep_late %0d", late);
      $display("METRIC bim_keep_sweep_cleared %0d", cleared);
      check(events == Events, $sformatf("only %0d of %0d resets and flushes were issued", events,
                                        Events));
      check(env != null && env.maint.done[MAINT_FLUSH_ALL] == Events / 2, $sformatf(
            "%0d of %0d flushes finished", env == null ? 0 : env.maint.done[MAINT_FLUSH_ALL],
            Events / 2));
      check(late >= 4, $sformatf(
            "only %0d blocks predicted in a bimodal sweep trained after another block of the row",
            late));
      check(cleared == 0, $sformatf(
            "%0d bimodal writes cleared a prediction bit of a branch that is always taken",
            cleared));
    endfunction
  endclass

  // BIMODAL ROW OF A BLOCK THAT LEAVES S1 IN THE FIRST SWEEP CYCLE
  // Eight windows form one loop, each ending in an always-taken conditional branch, so every
  // block reads a bimodal row that training has moved off its initial value. In each attempt
  // fetch and commits stop, training drains, and a flush of all tables is requested when a set
  // number of FTQ entries is still free. The number changes from attempt to attempt, so that in
  // some attempts S2 writes the last free entry in the first cycle of the sweep and takes the
  // block that S1 holds. Commits stay held until the operation has finished, so S2 writes that
  // block only after the sweep, and its entry must carry the initial row. The test follows the
  // blocks in flight from the read, redirect and write nets.
  typedef enum {
    FIRST_TRAIN,
    FIRST_FILL,
    FIRST_SWEEP,
    FIRST_HOLD
  } first_phase_e;

  typedef struct {
    int     cycle;  // of the early read
    vaddr_t pc;
    bit     fired;  // passed on to S2
  } flight_block_t;

  class bkw_test_bim_sweep_first extends bkw_test;
    localparam int Windows = 8;
    localparam int Attempts = 21;
    localparam int HoldCycles = 16;  // full FTQ after maint_done_o
    localparam int Margins[7] = '{10, 9, 11, 8, 12, 7, 13};  // free entries at the request
    bkw_env          env;
    vaddr_t          windows  [Windows];
    int              cycle                    = 0;
    int              next_at                  = 1500;
    int              attempts                 = 0;
    first_phase_e    phase                    = FIRST_TRAIN;
    int              phase_at                 = 0;
    int              margin                   = 0;  // index into Margins

    // blocks in flight since the last redirect
    flight_block_t   flight   [$];
    bit              flight_known             = 0;
    bit              fired_now                = 0;
    flight_block_t   fired_block;
    bit              bim_swept_before         = 0;
    bkw_bim_row_t    rows     [logic [BimIdxW-1:0]];  // rows written since the last sweep

    // block that S1 passed to S2 in the first sweep cycle
    bit              held                     = 0;
    vaddr_t          held_pc;
    bit              held_trained             = 0;

    int              requests                 = 0;
    int              first_cycle              = 0;  // S1 fired a block in the first sweep cycle
    int              written_in_sweep         = 0;
    int              reached                  = 0;  // that block written after the sweep
    int              reached_trained          = 0;  // and its row trained before the sweep
    int              initial_rows             = 0;
    int              reached_at      [7]      = '{default: 0};  // per margin

    function new(string name);
      super.new(name);
      cycles = 36000;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 6;
      backend.commit_delay_max = 2;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t top = {base[VaW-1:11], 11'b0};
      vaddr_t branch[Windows];
      generator.image.base = base;
      generator.image.boot_addr = top;
      generator.cursor = top;
      foreach (windows[k]) begin
        windows[k] = generator.cursor;
        generator.fill_to(generator.rng.range(0, 13));
        branch[k] = generator.emit(BR_COND, 1'b1, '0, generator.pattern_behaviour(32'h1, 1));
        generator.fill_to(15);
      end
      foreach (branch[k]) generator.patch(branch[k], windows[(k + 1) % Windows]);
      return 1;
    endfunction

    function bit trained(vaddr_t pc);
      logic [BimIdxW-1:0] row = bim_row(pc);
      return rows.exists(row) && rows[row] != bkw_ref_pkg::bim_row_init();
    endfunction

    function bit all_trained();
      foreach (windows[k]) if (!trained(windows[k])) return 0;
      return 1;
    endfunction

    function int untrained_committed();
      int count = 0;
      foreach (env.scoreboard.alloc[k]) if (env.scoreboard.alloc[k].committed) count++;
      return count;
    endfunction

    function void hold_commits(bkw_backend backend);
      foreach (backend.blocks[k]) backend.blocks[k].ready_at = backend.cycle + 1_000_000;
    endfunction

    function void release_all();
      foreach (env.backend.blocks[k]) env.backend.blocks[k].ready_at = -1;
      env.fetch.ready_pct = 100;
      env.fetch.burst = 0;
    endfunction

    // S1 fires its block when S2 is empty or writes, unless a forced write or a redirect
    // intervenes. A block that S0 fires in a sweep shows no read, so every sweep cycle leaves
    // the queue untrusted until the next redirect empties it.
    function void follow(bkw_sample_t seen);
      bit write = seen.ftq_wr.valid && !seen.be_redirect.valid;
      bit s2_busy = 0;
      int s1 = -1;
      fired_now = 0;
      foreach (flight[k]) if (flight[k].fired) s2_busy = 1;
      foreach (flight[k])
      if (!flight[k].fired && flight[k].cycle < cycle) begin
        s1 = k;
        break;
      end

      if (seen.be_redirect.valid) begin
        flight.delete();
        flight_known = 1;
      end else begin
        if (s1 >= 0 && (write || !s2_busy) && !seen.stall_late && !seen.s2_redirect) begin
          flight[s1].fired = 1;
          fired_now = flight_known;
          fired_block = flight[s1];
        end
        if (write) begin
          if (flight.size() == 0 || !flight[0].fired ||
              flight[0].pc != seen.ftq_wr.entry.block.start_pc)
            flight_known = 0;
          if (flight.size() != 0) void'(flight.pop_front());
        end
        if (seen.s2_redirect) begin
          flight.delete();
          flight_known = 1;
        end else if (seen.early_rd.valid && !seen.s1_redirect) begin
          flight.push_back('{cycle: cycle, pc: seen.early_rd.pc, fired: 0});
        end
      end
      if (seen.sweep.active[GRP_BTB] || seen.sweep.active[GRP_BIM]) flight_known = 0;
    endfunction

    function void judge_write(bkw_sample_t seen);
      bkw_ftq_entry_t written = seen.ftq_wr.entry;
      bit initial_row = written.meta.bim == bkw_ref_pkg::bim_row_init();
      held = 0;
      if (seen.sweep.active[GRP_BIM]) begin
        written_in_sweep++;
        return;
      end
      check(written.block.start_pc == held_pc, $sformatf(
            "first FTQ write after the sweep holds block %h, not %h from S1",
            written.block.start_pc, held_pc));
      reached++;
      reached_at[margin]++;
      if (!held_trained) return;
      reached_trained++;
      if (initial_row) initial_rows++;
      check(initial_row, $sformatf(
            "block %h left S1 in the first sweep cycle and was written in cycle %0d with row %h",
            held_pc, cycle, written.meta.bim));
    endfunction

    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      bit first = seen.sweep.active[GRP_BIM] && !bim_swept_before;
      env = env_now;
      cycle++;
      bim_swept_before = seen.sweep.active[GRP_BIM];
      if (!seen.rst_n || seen.since_release < 2) begin
        flight.delete();
        flight_known = 0;
        rows.delete();
        held = 0;
        return;
      end

      // The block that S1 passes on in the first cycle of the operation's sweep
      follow(seen);
      if (first && phase == FIRST_SWEEP && fired_now) begin
        first_cycle++;
        held = 1;
        held_pc = fired_block.pc;
        held_trained = trained(fired_block.pc);
      end else if (held && seen.be_redirect.valid) begin
        held = 0;
      end else if (held && seen.ftq_wr.valid && !first) begin
        judge_write(seen);
      end

      // Rows as training leaves them
      if (seen.sweep.active[GRP_BIM]) rows.delete();
      if (seen.bim_wr.valid) begin
        bkw_bim_row_t row = rows.exists(seen.bim_wr.row) ? rows[seen.bim_wr.row] :
            bkw_ref_pkg::bim_row_init();
        for (int lane = 0; lane < BimLanes; lane++)
        if (seen.bim_wr.lane_en[lane]) row[lane] = seen.bim_wr.data[lane];
        rows[seen.bim_wr.row] = row;
      end

      case (phase)
        FIRST_TRAIN: begin
          if (attempts < Attempts && cycle >= next_at && !env.maint.busy() && !seen.sweeping &&
              all_trained()) begin
            margin = attempts % $size(Margins);
            env.fetch.ready_pct = 0;
            hold_commits(env.backend);
            phase = FIRST_FILL;
            phase_at = cycle;
          end
        end
        FIRST_FILL: begin
          if (untrained_committed() == 0 &&
              FtqEntries - env.scoreboard.alloc.size() <= Margins[margin]) begin
            env.maint.issue(MAINT_FLUSH_ALL);
            requests++;
            phase = FIRST_SWEEP;
          end
        end
        FIRST_SWEEP: begin
          if (seen.maint_done) begin
            phase = FIRST_HOLD;
            phase_at = cycle;
          end
        end
        default: begin
          if (cycle - phase_at >= HoldCycles) begin
            release_all();
            attempts++;
            next_at = cycle + 1000;
            phase = FIRST_TRAIN;
          end
        end
      endcase
      if (phase != FIRST_TRAIN) hold_commits(env.backend);
    endfunction

    // Blocks transferred in this cycle are held too
    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      if (phase != FIRST_TRAIN) hold_commits(backend);
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      $display("METRIC bim_sweep_first_requests %0d", requests);
      $display("METRIC bim_sweep_first_cycle %0d", first_cycle);
      $display("METRIC bim_sweep_first_written_in_sweep %0d", written_in_sweep);
      $display("METRIC bim_sweep_first_reached %0d", reached);
      $display("METRIC bim_sweep_first_reached_trained %0d", reached_trained);
      $display("METRIC bim_sweep_first_initial_rows %0d", initial_rows);
      foreach (Margins[k])
      $display("METRIC bim_sweep_first_margin %0d reached %0d", Margins[k], reached_at[k]);
      check(attempts == Attempts, $sformatf("only %0d of %0d attempts were made", attempts,
                                            Attempts));
      check(env != null && env.maint.done[MAINT_FLUSH_ALL] == Attempts, $sformatf(
            "%0d of %0d flushes finished", env == null ? 0 : env.maint.done[MAINT_FLUSH_ALL],
            Attempts));
      check(reached_trained > 0, {"no block with a trained bimodal row left S1 in the first ",
                                  "sweep cycle and was written after the sweep"});
      check(initial_rows > 0, "no such block was written with the initial bimodal row");
    endfunction
  endclass

  `include "bkw_tb_l2_tests.svh"
  `include "bkw_tb_l2_closure_tests.svh"
  `include "bkw_tb_l2_move_tests.svh"
  `include "bkw_tb_l2_park_tests.svh"
  `include "bkw_tb_sweep_tests.svh"
  `include "bkw_tb_trap_tests.svh"
  `include "bkw_tb_restart_tests.svh"
  `include "bkw_tb_burst_tests.svh"
  `include "bkw_tb_restart_bound_tests.svh"

  function automatic bkw_test create_test(string name);
    bkw_test test;
    case (name)
      "random": test = bkw_test_random::new(name);
      "ready": test = bkw_test_ready::new(name);
      "loop_exit": test = bkw_test_loop_exit::new(name);
      "first_slot": test = bkw_test_first_slot::new(name);
      "tight_loop": test = bkw_test_tight::new(name, 0);
      "r12_forced_write": test = bkw_test_tight::new(name, 1);
      "r1_two_mispredicts": test = bkw_test_r1::new(name);
      "r2_wrong_path_reuse": test = bkw_test_r2::new(name);
      "r8_ctx_fill": test = bkw_test_r8::new(name);
      "r9_unit_reset": test = bkw_test_reset::new(name, 1);
      "reset_mid": test = bkw_test_reset::new(name, 0);
      "r11_restore": test = bkw_test_r11::new(name);
      "trap": test = bkw_test_trap::new(name);
      "stress": test = bkw_test_stress::new(name);
      "trace": test = bkw_test_trace::new(name);
      "s5_ubtb_keep": test = bkw_test_s5::new(name);
      "tage_alloc_fail": test = bkw_test_alloc_fail::new(name);
      "stale_train": test = bkw_test_stale::new(name);
      "ftq_log_depth": test = bkw_test_log_depth::new(name);
      "r5_oh_bits": test = bkw_test_oh_bits::new(name);
      "s3_vector": test = bkw_test_vector::new(name);
      "imli_loop_exit": test = bkw_test_imli_exit::new(name);
      "sc_override": test = bkw_test_sc_override::new(name);
      "r3_ras_lap": test = bkw_test_r3::new(name);
      "r3_ras_lap_slow": test = bkw_test_r3_slow::new(name);
      "reset_mid_calls": test = bkw_test_reset_mid_calls::new(name);
      "r6_ind_base": test = bkw_test_r6::new(name);
      "s2_ras_commit": test = bkw_test_s2::new(name);
      "ras_wrong_path": test = bkw_test_ras_wrong::new(name);
      "far_target": test = bkw_test_far::new(name);
      "random_calls": test = bkw_test_random_calls::new(name);
      "maint_flush_all": test = bkw_test_maint_op::new(name, MAINT_FLUSH_ALL);
      "maint_flush_asid": test = bkw_test_maint_op::new(name, MAINT_FLUSH_ASID);
      "maint_fence_i": test = bkw_test_maint_op::new(name, MAINT_FENCE_I);
      "bim_keep_fence_i": test = bkw_test_bim_keep::new(name, MAINT_FENCE_I);
      "bim_keep_flush_asid": test = bkw_test_bim_keep::new(name, MAINT_FLUSH_ASID);
      "bim_keep_bim_sweep": test = bkw_test_bim_keep_sweep::new(name);
      "pwr_inflight": test = bkw_test_pwr_inflight::new(name);
      "pwr_during_sweep": test = bkw_test_pwr_during_sweep::new(name);
      "pwr_during_maint": test = bkw_test_pwr_during_maint::new(name);
      "maint_in_reduced": test = bkw_test_maint_in_reduced::new(name);
      "reset_mid_maint": test = bkw_test_reset_mid_pm::new(name, RESET_IN_MAINT);
      "reset_mid_pwr": test = bkw_test_reset_mid_pm::new(name, RESET_IN_PWR);
      "reset_mid_wake": test = bkw_test_reset_mid_pm::new(name, RESET_IN_WAKE);
      "maint_held_commits": test = bkw_test_maint_held::new(name);
      "triple_redirect": test = bkw_test_triple_redirect::new(name);
      "ras_read_timing": test = bkw_test_ras_timing::new(name);
      "full_window": test = bkw_test_full_window::new(name);
      "short_loops": test = bkw_test_short_loops::new(name);
      "stable_switch": test = bkw_test_stable_switch::new(name);
      "loop_veto": test = bkw_test_loop_veto::new(name);
      "ubtb_veto_bound": test = bkw_test_ubtb_veto_bound::new(name, 0);
      "ubtb_veto_bound_s1": test = bkw_test_ubtb_veto_bound::new(name, 1);
      "bim_sweep_first_cycle": test = bkw_test_bim_sweep_first::new(name);
      default: begin
        test = create_l2_test(name);
        if (test == null) test = create_l2_park_test(name);
        if (test == null) test = create_sweep_test(name);
        if (test == null) test = create_trap_test(name);
        if (test == null) test = create_restart_test(name);
        if (test == null) test = create_burst_test(name);
        if (test == null) test = create_restart_bound_test(name);
      end
    endcase
    return test;
  endfunction

  // ENVIRONMENT
  typedef bkw_ref_pkg::bkw_ref_model bkw_model_t;

  class bkw_env;
    bkw_test              test;
    bkw_rng               rng;
    bkw_program_generator generator;
    bkw_image             image;
    bkw_oracle            oracle;
    bkw_trace_oracle      trace_oracle;
    bkw_backend           backend;
    bkw_scoreboard        scoreboard;
    bkw_fetch_model       fetch;
    bkw_pwr_ctrl          pwr;
    bkw_maint_requester   maint;
    bkw_ctx_t             ctx;

    bkw_model_t           model;  // the monitor's model, for the tests' final checks
    bit                   maint_pwr_random;

    function new(bkw_test selected, int seed);
      test = selected;
      rng = new(64'(seed));
      generator = new(rng);
      fetch = new();
      pwr = new();
      maint = new();
      if (test.knobs.randomize() == 0) abort("test knobs could not be randomized");
    endfunction

    function void setup();
      vaddr_t base = vaddr_t'(39'h00_0040_0000) + vaddr_t'(rng.range(0, 63)) * 39'h8000;
      bkw_test_trace trace_test;
      ctx.priv = 2'd0;
      ctx.asid = 16'h0042;
      if ($cast(trace_test, test)) begin
        if (trace_test.prefix == "") abort("the trace test needs +trace=PATH_PREFIX");
        image = new();
        trace_oracle = new(image, rng);
        trace_oracle.load(trace_test.prefix, trace_test.max_insns);
        oracle = trace_oracle;
      end else begin
        test.shape_program(generator);
        if (!test.build_program(generator, base)) generator.build(test.shape, base);
        image  = generator.image;
        oracle = new(image, rng);
      end
      ctx.boot_addr = image.boot_addr;
      oracle.traps_on = test.traps;
      oracle.trap_gap_low = test.trap_gap_low;
      oracle.trap_gap_high = test.trap_gap_high;
      oracle.next_trap = longint'(test.trap_gap_high);
      backend = new(image, oracle, ctx);
      test.configure(backend, fetch);
      backend.switch_ctx = test.switch_ctx;
      if (test.unit_reset) backend.stale_pct = 60;
      scoreboard = new(backend, test.name);

      // Maintenance and power requests at random times
      maint_pwr_random = $test$plusargs("maint_pwr");
      maint.random_on = maint_pwr_random;
      pwr.random_on = maint_pwr_random;
      maint.random_asids.push_back(backend.user_ctx.asid);
      maint.random_asids.push_back(backend.handler_ctx.asid);
    endfunction

    function void final_checks_pm();
      if (!maint_pwr_random) return;
      check(maint.total_done() > 0, "no random maintenance operation finished");
      check(pwr.wakes > 0, "reduced mode was never entered and left");
    endfunction

    function void report_pm();
      string groups[NumGroups] = '{"btb", "bim", "tage", "sc", "ind", "ras", "l2"};
      $display("METRIC maint_accepted %0d %0d %0d", maint.accepted[MAINT_FLUSH_ALL],
               maint.accepted[MAINT_FLUSH_ASID], maint.accepted[MAINT_FENCE_I]);
      $display("METRIC maint_done %0d", maint.total_done());
      $display("METRIC maint_max_latency %0d", maint.max_latency);
      $display("METRIC maint_in_reduced %0d", maint.in_reduced);
      $display("METRIC pwr_entries %0d", pwr.entries);
      $display("METRIC pwr_wakes %0d", pwr.wakes);
      $display("METRIC pwr_reduced_cycles %0d", pwr.reduced_cycles);
      $display("METRIC pwr_reduced_ftq_writes %0d", pwr.reduced_writes);
      $display("METRIC pwr_requests_in_sweep %0d", pwr.req_in_sweep);
      $display("METRIC maint_waits_on_pwr %0d", maint.waited_on_pwr);
      foreach (groups[g])
      $display("METRIC macro_enables_reduced %s %0d", groups[g], macro_enables_reduced[g]);
      if (model != null) begin
        $display("METRIC maint_sweeps %0d", model.maint_sweeps);
        $display("METRIC wake_sweeps %0d", model.wake_sweeps);
        $display("METRIC r7_fills_checked %0d", model.r7_fills_checked);
      end
    endfunction

    function bit trace_consumed();
      return trace_oracle != null && trace_oracle.finished() && !backend.correct_blocks_left();
    endfunction

    function void report_trace();
      string name = trace_oracle.trace_path;
      int    slash = -1;
      for (int k = 0; k < name.len(); k++) if (name[k] == "/") slash = k;
      name = name.substr(slash + 1, name.len() - 7);
      $display("METRIC trace %s", name);
      $display("METRIC trace_records %0d", trace_oracle.file_records);
      $display("METRIC trace_insns %0d", trace_oracle.file_insns);
      $display("METRIC trace_partial %0d", trace_oracle.partial);
      if (trace_oracle.partial) $display("METRIC trace_insns_limit %0d", test_max_insns());
      $display("METRIC trace_records_loaded %0d", trace_oracle.records.size());
      $display("METRIC trace_records_committed %0d", backend.trace.size());
      $display("METRIC trace_consumed %0d", trace_consumed());
      $display("METRIC blocks_beyond_trace %0d", backend.blocks_beyond);
    endfunction

    function longint test_max_insns();
      bkw_test_trace trace_test;
      if ($cast(trace_test, test)) return trace_test.max_insns;
      return 0;
    endfunction

    function void report();
      real kilo_insns = real'(backend.insns) / 1000.0;
      real mpki = kilo_insns > 0 ? real'(backend.cond_mispredicts) / kilo_insns : 0.0;
      real per_taken = scoreboard.taken_blocks > 0 ? real'(scoreboard.bubbles) / real'(scoreboard.taken_blocks) : 0.0;
      real per_taken_only = scoreboard.taken_blocks > 0 ? real'(scoreboard.bubbles_taken_only) / real'(scoreboard.taken_blocks) : 0.0;
      real ratio = 0.0;
      real unknown_removed = 0.0;
      $display("METRIC test %s", test.name);
      if (trace_oracle != null) report_trace();
      $display("METRIC program_insns %0d", image.starts.size());
      $display("METRIC blocks_fetched %0d", backend.blocks_fetched);
      $display("METRIC blocks_wrong_path %0d", backend.blocks_wrong);
      $display("METRIC blocks_committed %0d", backend.blocks_committed);
      $display("METRIC insns_committed %0d", backend.insns);
      $display("METRIC cond_committed %0d", backend.conds);
      $display("METRIC cond_mispredicts %0d", backend.cond_mispredicts);
      $display("METRIC mpki_rtl %0.3f", mpki);
      $display("METRIC ret_mispredicts %0d", backend.ret_mispredicts);
      $display("METRIC ind_mispredicts %0d", backend.ind_mispredicts);
      $display("METRIC ret_mpki_rtl %0.3f", bkw_ref_pkg::per_kilo(backend.ret_mispredicts,
                                                                  backend.insns));
      $display("METRIC ind_mpki_rtl %0.3f", bkw_ref_pkg::per_kilo(backend.ind_mispredicts,
                                                                  backend.insns));
      begin
        bkw_ref_pkg::bkw_ref_model baseline = new();
        bkw_ref_pkg::bkw_accuracy_t accuracy = baseline.run_trace(
            backend.trace, image.boot_addr, scoreboard.swept_records, scoreboard.marked_records
        );
        real model_mpki = accuracy.insns > 0 ? 1000.0 * real'(accuracy.misp) / real'(accuracy.insns) : 0.0;
        $display("METRIC mpki_model %0.3f", model_mpki);
        $display("METRIC cond_mispredicts_model %0d", accuracy.misp);
        $display("METRIC mpki_model_untrained_records %0d", scoreboard.swept_records);
        $display("METRIC mpki_model_marked_records %0d", scoreboard.marked_records);
        ratio = model_mpki > 0.0 ? mpki / model_mpki : 0.0;
        $display("METRIC mpki_ratio %0.3f", ratio);
        $display("METRIC ret_mpki_model %0.3f", bkw_ref_pkg::per_kilo(accuracy.ret_misp,
                                                                      accuracy.insns));
        $display("METRIC ind_mpki_model %0.3f", bkw_ref_pkg::per_kilo(accuracy.ind_misp,
                                                                      accuracy.insns));
        check(accuracy.insns == longint'(backend.insns) - longint'(backend.carry),
              "the baseline trace does not cover the committed instructions");
        if (model != null && model.branch_report) report_branches(baseline);
        if (trace_oracle != null) begin
          bkw_ref_pkg::bkw_ref_model nol2 = new();
          nol2.l2_baseline = 1'b0;
          void'(nol2.run_trace(backend.trace, image.boot_addr, scoreboard.swept_records,
                               scoreboard.marked_records));
          if (model != null) $display("METRIC unknown_mispredicts_rtl %0d", model.unknown_misp);
          $display("METRIC unknown_mispredicts_model %0d", baseline.unknown_misp);
          $display("METRIC unknown_mispredicts_nol2 %0d", nol2.unknown_misp);
          report_unknown("model", baseline.census);
          $display("METRIC unknown_unread_model %0d", baseline.census.unread);
          report_unknown("nol2", nol2.census);
          if (model != null) begin
            unknown_removed = nol2.unknown_misp > 0 ?
                1.0 - real'(model.unknown_misp) / real'(nol2.unknown_misp) : 0.0;
            $display("METRIC unknown_removed_rtl %0.3f", unknown_removed);
            $display("METRIC unknown_removed_model %0.3f", nol2.unknown_misp > 0 ?
                     1.0 - real'(baseline.unknown_misp) / real'(nol2.unknown_misp) : 0.0);
          end
        end
      end

      // L2 BTB as the unit showed it, counts and per 1,000 instructions
      if (model != null) begin
        report_l2("l2_triggers", model.l2_triggers_seen);
        report_l2("l2_loads", model.l2_loads_seen);
        report_l2("l2_reads", model.l2_reads_seen);
        report_l2("l2_yields", model.l2_yields_seen);
        report_l2("l2_slot_blocks", model.l2_slot_blocks);
        report_l2("l2_moves", model.l2_moves);
        report_l2("l2_victims", model.l2_victims_seen);
        report_l2("l2_writes", model.l2_writes_seen);
        report_l2("l2_victims_lost", model.l2_lost_seen);
        report_l2("l2_victims_dropped", model.l2_dropped_seen);
      end

      // Baseline with other allocation choices, for the spread of the trace programs
      if (trace_oracle != null && $test$plusargs("alloc_variants"))
        for (int variant = 0; variant < 8; variant++) begin
          bkw_ref_pkg::bkw_ref_model other = new();
          bkw_ref_pkg::bkw_accuracy_t accuracy;
          other.alloc_variant = variant;
          accuracy = other.run_trace(backend.trace, image.boot_addr, scoreboard.swept_records,
                                     scoreboard.marked_records);
          $display("METRIC mpki_model_variant %0d %0.3f", variant, bkw_ref_pkg::mpki(accuracy));
        end

      // Baseline without IMLI-SIC and IMLI-OH, for the trace programs
      if (trace_oracle != null) begin
        bkw_ref_pkg::bkw_ref_model plain = new();
        bkw_ref_pkg::bkw_accuracy_t accuracy;
        plain.imli_off = 1'b1;
        accuracy = plain.run_trace(backend.trace, image.boot_addr, scoreboard.swept_records,
                                   scoreboard.marked_records);
        $display("METRIC mpki_model_no_imli %0.3f", bkw_ref_pkg::mpki(accuracy));
      end
      $display("METRIC mispredicts %0d", backend.mispredicts);
      $display("METRIC traps %0d", backend.traps);
      $display("METRIC ctx_switches %0d", backend.ctx_switches);
      $display("METRIC max_call_depth %0d", oracle.max_call_depth);
      $display("METRIC wrong_resolves %0d", backend.wrong_resolves_sent);
      $display("METRIC wrong_mispredicts %0d", backend.wrong_mispredicts_sent);
      $display("METRIC pairs_same_cycle %0d", backend.pairs_same_cycle);
      $display("METRIC pairs_younger_first %0d", backend.pairs_younger_first);
      $display("METRIC loop_exit_mispredicts %0d", backend.loop_exit_mispredicts);
      $display("METRIC first_of_two_mispredicts %0d", backend.first_of_two_mispredicts);
      $display("METRIC phantom_branches %0d", backend.phantoms);
      $display("METRIC alias_mispredicts %0d", backend.alias_mispredicts);
      $display("METRIC ftq_writes %0d", scoreboard.writes);
      $display("METRIC trains %0d", scoreboard.trains);
      $display("METRIC ftq_full_cycles %0d", scoreboard.full_cycles);
      $display("METRIC forced_write_stalls %0d", scoreboard.stall_cycles);
      $display("METRIC index_reuse %0d", scoreboard.index_reuse);
      $display("METRIC taken_blocks %0d", scoreboard.taken_blocks);
      $display("METRIC bubbles %0d", scoreboard.bubbles);
      $display("METRIC bubbles_per_taken %0.3f", per_taken);
      $display("METRIC bubbles_taken_only %0d", scoreboard.bubbles_taken_only);
      $display("METRIC bubbles_per_taken_taken_only %0.3f", per_taken_only);
      scoreboard.causes.final_report();
      scoreboard.tage.final_report();
      scoreboard.sc.final_report();
      $display("METRIC restores %0d", scoreboard.restores);
      $display("METRIC restores_late %0d", scoreboard.restores_late);
      $display("METRIC first_write_edge %0d", scoreboard.first_write_since + 1);
      report_pm();

      // Targets are reported and never fail the run. The L2 goal is judged on the two programs
      // that overflow the main BTB.
      if (trace_oracle != null) begin
        $display("METRIC target_mpki_ratio 1.04 %s", verdict(ratio <= 1.04));
        $display("METRIC target_restores_late 0 %s", verdict(scoreboard.restores_late == 0));
        if (model != null && l2_goal_trace())
          $display("METRIC target_unknown_removed 0.333 %s", verdict(unknown_removed >= 1.0 / 3.0));
      end
    endfunction

    function bit l2_goal_trace();
      string name = trace_oracle.trace_path;
      int n = name.len() - 6;  // without ".trace"
      return (n >= 12 && name.substr(n - 12, n - 1) == "large_spread") ||
          (n >= 15 && name.substr(n - 15, n - 1) == "large_footprint");
    endfunction

    // Unknown-branch mispredicts of a baseline by cause
    function void report_unknown(string which, bkw_ref_pkg::bkw_unknown_census census);
      for (int c = 0; c < int'(bkw_ref_pkg::UNKNOWN_CAUSES); c++)
        $display("METRIC unknown_cause_%s_%s %0d", which,
                 bkw_ref_pkg::unknown_cause_name(bkw_ref_pkg::unknown_cause_e'(c)), census.count[c]);
    endfunction

    function void report_l2(string name, longint unsigned count);
      $display("METRIC %s %0d", name, count);
      $display("METRIC %s_pki %0.3f", name, bkw_ref_pkg::per_kilo(count, backend.insns));
    endfunction

    // Mispredicts of every conditional branch by the unit and by the immediate-training model,
    // with the causes of those that only the unit made. The unit's causes come from the
    // monitor's model at training and are matched to the records in commit order.
    typedef int cause_counts_t[bkw_ref_pkg::NumCauses+1];  // the last counts unmatched ones

    function void report_branches(bkw_ref_pkg::bkw_ref_model baseline);
      int executed[vaddr_t];
      int unit[vaddr_t];
      int immediate[vaddr_t];
      int unit_only[vaddr_t];
      int model_only[vaddr_t];
      cause_counts_t causes[vaddr_t];
      cause_counts_t total = '{default: 0};
      int next = 0;

      foreach (backend.trace[i]) begin
        bkw_ref_pkg::bkw_trace_rec_t record = backend.trace[i];
        vaddr_t pc = record.pc;
        int cause = bkw_ref_pkg::NumCauses;
        if (record.br_type != BR_COND) continue;
        if (!executed.exists(pc)) begin
          executed[pc] = 0;
          unit[pc] = 0;
          immediate[pc] = 0;
          unit_only[pc] = 0;
          model_only[pc] = 0;
          causes[pc] = '{default: 0};
        end
        executed[pc]++;
        unit[pc] += int'(backend.trace_wrong[i]);
        immediate[pc] += int'(baseline.trace_wrong[i]);
        if (!backend.trace_wrong[i]) begin
          model_only[pc] += int'(baseline.trace_wrong[i]);
          continue;
        end

        // Causes are listed for the unit's conditional mispredicts in training order
        if (next < model.misp_pc.size() && model.misp_pc[next] == pc) begin
          cause = int'(model.misp_cause[next]);
          if (cause == int'(bkw_ref_pkg::CAUSE_OTHER)) begin
            if (model.misp_provider[next] != baseline.trace_provider[i])
              cause = int'(bkw_ref_pkg::CAUSE_ALLOCATION);
            else if (model.misp_ctr[next] != baseline.trace_ctr[i])
              cause = int'(bkw_ref_pkg::CAUSE_WRITE_RULE);
          end
          next++;
        end
        if (baseline.trace_wrong[i]) continue;
        unit_only[pc]++;
        causes[pc][cause]++;
        total[cause]++;
      end

      $display("METRIC branch_columns pc executed unit model unit_only model_only %s unmatched",
               cause_header());
      foreach (executed[pc])
      $display("METRIC branch %h %0d %0d %0d %0d %0d %s", pc, executed[pc], unit[pc],
               immediate[pc], unit_only[pc], model_only[pc], cause_list(causes[pc]));
      $display("METRIC branch_causes %s", cause_list(total));
    endfunction

    function string cause_header();
      string text = "";
      foreach (bkw_ref_pkg::CauseNames[k])
      text = {text, k == 0 ? "" : " ", bkw_ref_pkg::CauseNames[k]};
      return text;
    endfunction

    function string cause_list(cause_counts_t counts);
      string text = "";
      foreach (counts[k]) text = {text, k == 0 ? "" : " ", $sformatf("%0d", counts[k])};
      return text;
    endfunction

    function string verdict(bit met);
      if (met) return "met";
      return "missed";
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
