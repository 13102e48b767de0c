# Bakewell-BPU

Bakewell-BPU is a decoupled branch prediction unit for an RV64GC out-of-order core. It predicts one 32-byte fetch block per cycle and hands the blocks to the fetch unit through a 48-entry fetch target queue (FTQ). The back end resolves and commits blocks by FTQ index, and committed blocks train the tables in order. The RTL is SystemVerilog, runs on one clock at 400 MHz (2.5 ns) and targets ASAP7 with its fake SRAM macros.

```
             ctx, boot address                 maintenance, power
                   |                                  |
          +--------v-------------------------+   +----v----+
          | S0  PC, micro-BTB, next PC       |   | bkw_pm  |  sweeps, clock enables
          |     early-table addresses,       |   +----+----+
          |     IMLI outcome history read    |        |
          +--------+-------------------------+        |
                   | read                             |
          +--------v---------+   +-------------+      |
          | S1  BTB slots,   |<--| BTB 4K      |<-----+
          |     bimodal dirs,|<--| bimodal 8K  |<--------------+
          |     corrector    |<--| corrector   |<--------------+
          |     sums, return |<--| indirect    |<--------------+
          |     and base     |   | base,tagged |               |
          |     targets      |   +-------------+               |
          +--------+---------+   +-------------+               |
                   | read        | TAGE 8 x 2K |<--------------+
          +--------v---------+   | two banks   |               |
          | S2  provider,    |<--+-------------+               |
          |     corrector    |                                 |
          |     override,    |   +-------------+   +-------------+---+
          |     FTQ write    |-->| FTQ 48      |-->| update engine   |
          +--------+---------+   | fetch port  |   | training rules  |
                   |             | resolve x2  |   | 16-entry queue  |
          +--------v---------+   | commit x2   |   | bank steering   |
          | history manager  |   +------+------+   +-----------------+
          | ring, path, folds|<---------+  back-end redirect, checkpoint
          | IMLI count and   |          |
          | j-1 vector       |   +------v-------------------+
          +------------------+   | return stack, 64 linked  |
                                 | speculative, 32 committed|
                                 +--------------------------+
```
The specification is in `doc/`: `interface.rst` (ports, timing, ordering rules, reset), `prediction.rst` (pipeline, tables, histories, FTQ and training), `direction.rst` and `targets.rst` (TAGE, corrector, IMLI, indirect predictor and return stack), `units.rst` (unit boundaries) and `design_review.rst` (review findings).

## Features

| feature | state |
|---|---|
| three-stage prediction pipeline, S1 and S2 overrides, back-end redirect with restore in the next cycle | built |
| 48-entry FTQ with two resolve ports, two commit ports, truncation and trap rules, saved table values kept current with landed writes | built |
| 32-entry micro-BTB, 4,096-entry 4-way BTB with short and long target ways | built |
| 8K-entry bimodal table with shared hysteresis | built |
| 1,024-bit global history ring, path history, folded registers for every planned table, IMLI counter and j-1 vector | built |
| update engine with two training stages, a 16-entry training queue, bank steering and forced writes | built |
| post-reset sweep and clock enables of the table groups | built |
| eight-table TAGE with use-alternate, throttled allocation and paced aging | built |
| statistical corrector with bias, four global-history tables, IMLI-SIC and IMLI-OH, adaptive threshold and S2 override, IMLI outcome history | built |
| indirect predictor with base, four tagged tables and a region table, base target in S1 and tagged target in S2 | built |
| repairing return stack, 64 linked speculative entries with depth check, 32 committed entries, checkpointed in every FTQ entry | built |
| maintenance operations (flush all, flush by ASID with an ASID-selective BTB sweep, fence.i) with the drain of committed entries | built |
| reduced mode with TAGE macro power-down, clock gating and wake sweep, and the four-phase power handshake | built |
| early-correction buffer | left out after measurement (direction note, Early correction) |

Software does not address the unit. It is controlled through the maintenance port, driven by the back end on fence.i and address-space flushes, so the block has no software-visible register and no register header.

## Storage

| structure | organization | bits |
|---|---|---|
| main BTB | 4,096 entries, tag 8, privilege 2, ASID hash 4, offset 4, type 3, compressed 1, target bits 12:1 (ways 0 and 1) or 20:1 (ways 2 and 3) | 155,648 |
| tagged TAGE | 8 tables of 2,048 entries, counter 3, useful 1, tags 7 to 10 | 204,800 |
| bimodal | 8,192 prediction bits and 2,048 hysteresis bits | 10,240 |
| corrector | 2,560 counters of 5 bits | 10,240 |
| IMLI outcome history | 256 entries of 1 bit | 256 |
| indirect | base 64 entries of 27 bits, four tagged tables of 64 entries of 37 bits, region table 16 entries of 18 bits | 11,488 |
| return stack | 64 speculative entries of 50 bits, 32 committed entries of 38 bits (path state, outside the plan's table budget) | 4,416 |
| total of the tables | | 392,672 (47.9 KB) |

The tagged indirect entries carry a valid bit that the plan did not have, which adds 256 bits (target note). The corrector, the outcome history, the indirect tables and the return stack are below the macro threshold and are built from flops. The FTQ, with 48 entries of 1,118 bits (53,664 flops), is not part of the table budget. Of each entry, the corrector's metadata takes 33 bits, the indirect metadata 6 bits, and the checkpoint 16 bits of j-1 vector and 18 bits of return-stack pointers.

## Build and test

```
make lint      # Verilator -Wall and slang on the shipped file list
make elab      # elaboration check: no latch outside the clock gates, no loop, undriven or multiply driven net
make test      # unit and top-level tests, then the summary line
make traces    # branch traces of dv/tests/cases (gcc-riscv64-unknown-elf, qemu-user)
make mutants   # deliberate one-line faults in copies of the RTL, each against its test
make formal    # SymbiYosys checks of the FTQ and the update engine
make coverage  # Verilator line and branch coverage, and the cover points
make synth     # full-design synthesis and timing (not run in CI)
```

`.ci/run` installs the packages it needs and runs lint, elab, test, coverage, mutants and formal, with one job per core. `make synth` is run by hand. The commands of the simulator, the synthesis tool and the layout and equivalence tools are kept in `tools/`, and `tools/README.rst` says which tool runs each step.

Spike is not packaged for this platform, so the traces come from qemu-user, the nearest instruction-set simulator that is. Its execution log is turned into a branch trace by `dv/scripts/make_trace.py`.

## Results

Figures come from the logs of `make test` (top-level tests of `dv/tests/top.list`, `METRIC` lines and the reference model's summary), except where another target is named. The trace suite is the five programs of `dv/tests/cases`. Three of them are cut at 60,000 instructions to keep each run under a minute. Suite figures pool the five traces.

| target (requirement) | measured | make target |
|---|---|---|
| predictions and table writes agree with the reference model | 0 mismatches in all 49 top-level tests | `make test` |
| bubbles per taken branch, suite average at most 0.6 | missed: 0.74 over the trace suite, counting every bubble after any block against the taken blocks (per trace 0.64 to 0.89). The bubbles after taken blocks alone give 0.38 (per trace 0.27 to 0.45) | `make test` |
| micro-BTB hit 0, main-BTB hit at most 1, override at most 2 bubbles | checked on every taken block without a stall in all 49 top-level tests, no block over its bound | `make test` |
| conditional MPKI within 4% of the immediate-training model on every trace | missed on dispatch (1.18), met on the other four traces (0.94 to 1.01) | `make test` |
| first prediction after a mispredict in the next cycle, return stack restored | no late restart in any test, and the return-stack state compared after every back-end redirect | `make test` |
| tagged reads only for blocks with a conditional branch | 0 tagged reads for other blocks | `make test` |
| tagged writes at most 0.3 per committed conditional branch (macro column enables) | 0.26 over the trace suite (per trace 0.03 to 0.33) | `make test` |
| no powered-down macro enabled, maintenance done within 1,100 cycles | no enable of a parked macro in any test, longest acceptance to done 1,039 cycles (flush by ASID) | `make test` |
| mutants killed or proved equivalent | 55 killed, 9 proved equivalent, 2 waived of 66. Of the 20 rows drawn for the corrector, the IMLI history, the indirect predictor, the return stack and the sweep controller, 15 are killed and 5, each an extra pass of a loop, are proved equivalent | `make mutants` |
| formal checks at small sizes | 6 of 6 jobs pass: update engine proved by k-induction at 4 records in 5 slots, FTQ bounded to 20 cycles at 6 entries (`dv/formal/README.rst`). The return stack, the indirect predictor and the sweep controller have no formal harness | `make formal` |
| line and branch coverage at least 90% | 99.7% of lines and 99.5% of branches from the 51 top-level runs, which CI measures, and all 67 cover points of `dv/coverage/cover_points.txt` reached, among them those of the return stack, the indirect predictor, maintenance, reduced mode, resets in their middle and the five corner cases. All 51 runs pass in the coverage build (commit d0c2e48). With the unit tests merged, 99.9% and 100% (commit 96ce8c0, the same RTL, 50 top-level runs) | `make coverage` |
| 400 MHz at the ASAP7 slow corner | met by synthesis's layout estimate with 19 ps to spare, 578,600 cells, 102,400 um2. No layout was run on this netlist | `make synth` |
| synthesized netlist equal to the RTL | proved, macros compared at their pins | `make synth-equiv` |

| trace | instructions | MPKI | MPKI, immediate training | ratio | MPKI, immediate training without IMLI | return MPKI (immediate) | indirect MPKI (immediate) | bubbles per taken branch | tagged columns per branch |
|---|---|---|---|---|---|---|---|---|---|
| nested_loops | 59,995 | 40.8 | 40.7 | 1.00 | 54.8 | 0.00 (0.00) | 0.00 (0.00) | 0.79 | 0.29 |
| outer_history | 36,817 | 69.9 | 72.0 | 0.97 | 74.8 | 0.03 (0.03) | 0.00 (0.00) | 0.89 | 0.32 |
| recursion | 50,796 | 10.0 | 9.9 | 1.01 | 10.0 | 2.07 (2.03) | 0.00 (0.00) | 0.68 | 0.15 |
| dispatch | 59,996 | 2.5 | 2.1 | 1.18 | 3.5 | 1.68 (2.95) | 13.3 (13.4) | 0.64 | 0.03 |
| random_branches | 59,996 | 73.5 | 78.6 | 0.94 | 85.7 | 0.00 (0.00) | 0.00 (0.00) | 0.73 | 0.33 |

The immediate-training model leaves untrained the trace records that the design could not train during its post-reset sweep (prediction note, Accuracy baseline). The column without IMLI comes from the same model with the IMLI-SIC and IMLI-OH counters left out of the sum and out of training. Over the suite the design gives 37.7 conditional MPKI. Return and indirect MPKI count mispredicted returns and indirect jumps and calls, with the immediate-training model's figure in parentheses. In that model every call is trained before the next block, so no speculative entry is live and returns come from the committed array alone. The bubble column counts the bubbles after every block against the taken blocks, as the suite figure above does.

## Known issues

Each line is a missed target or a weakness found by a test, a probe or by reasoning.

- Bubbles per taken branch miss the 0.6 target over the suite (0.74) when every bubble after any block is counted against the taken blocks. Most of them follow S2 overrides, by TAGE, the corrector or the tagged indirect target, which cost two bubbles, and many follow overrides that turn a block to not taken. Counted after taken blocks only the figure is 0.38. The testbench's partner models draw their random numbers differently since the maintenance and power partners were added, and the same traces now run with fewer wrong-path blocks and more cycles with a full FTQ, so the figure cannot be compared with earlier runs.
- The tagged indirect tables are read as late tables, so a correct tagged target that differs from the base target costs two bubbles (dispatch: 3,668 taken blocks overridden in S2). Reading them with the early tables would let S1 take the tagged target for one bubble. It is not built.
- The MPKI ratio to the immediate-training model misses the 4% target on dispatch (1.18, 147 against 125 mispredicted conditional branches in 60,000 instructions). The few conditional branches of dispatch make the ratio sensitive. The same trace gave 1.06 in a run before the maintenance changes, with other back-end timing. The differences are training delay and allocation randomness, and earlier runs showed that the allocation LFSR seed alone moves the immediate-training model's MPKI on recursion between 9.0 and 11.0.
- The MPKI ratio reaches 1.13 on the directed corrector tests, 1.38 on the directed tests that switch context, reset or reuse wrong-path indices, and 8.6 on top_stale_train (39 MPKI, commits delayed on purpose). The baseline does not model those events. The target applies to the trace suite.
- Tagged writes meet the 0.3 target over the trace suite, but not on outer_history (0.32) and random_branches (0.33) alone, nor on the allocation-failure and tight-loop tests. The three write-rate rules of TAGE training (direction note, TAGE, Training) cost accuracy: measured against the same design without them, before the corrector was added, conditional MPKI was 1.9% higher over the suite, 5.2% higher on nested_loops and 6.6% higher on dispatch.
- Maintenance and reduced mode run at random times only on the three random lines with `+maint_pwr`. The other random lines leave both ports idle, so that their figures stay comparable, and the ten directed tests run one seed each.
- The longest time from acceptance to `maint_done_o` was 1,039 cycles, for a flush by ASID, against the limit of 1,100. No test holds commits back to approach the limit.
- An entry committed after an operation was accepted and trained before its sweep starts is not dropped, so for a flush by ASID its BTB fill of another hash survives the flush. Fills of the flushed hash from such entries are swept.
- During a sweep of the BTB group alone (fence.i, or the 1,024 cycles of a flush by ASID) S0 issues no early read, so blocks read no bimodal row although that group is open and see initial lanes. Their bimodal training starts from those lanes and can rewrite trained counters. `top_maint_flush_asid` shows 11 writes that change nothing on contents training could not see over three flushes. Writes that do change a counter this way are not counted.
- The testbench assigns each macro to its table group by the instance path (`tage`, `btb`, `bim` in the name), for the check that no powered-down macro is enabled and for the enable counts of reduced mode.
- The corrector and indirect tables are flops. In reduced mode their clocks are gated and their contents kept in simulation, and the wake sweep overwrites them. No test removes their contents while they are parked.
- The return stack is read by S1 in the cycle it fires. No test produced a return slot whose address would differ if the stack were read after the S2 write, so that timing is not checked. The corrector's threshold is likewise read in the cycle S1 fires, and at most two threshold flags per test would change if it were read a cycle later.
- The bubble check takes S1's return and indirect targets from the design's `ras_s1_addr` and `ind_base` nets, and the model takes the cycle in which S1 fires from `s1_fire`. A wrong S1 fire cycle in the design would not be seen by these checks.
- The IMLI components gain little on outer_history (72.0 MPKI against 74.8 without them in the immediate-training model). The compiler placed a conditional branch of the inner loop body above the loop head, so it is backward and clears the IMLI counter whenever it is not taken. A model-only study of a loop-aware counter, which keeps counting through such branches, cut outer_history to about 10 MPKI. It needs about 49 more bits of speculative state per checkpoint and is not built.
- The outcome history and the j-1 vector are indexed by address bits and the IMLI count only, so branches of different windows share entries at some counts (direction note, IMLI state).
- The reference model clears the corrector and indirect tables in the first cycle of a sweep, while the design clears them row by row. No stage reads them during a sweep of their group, so the two cannot differ.
- Training sees every earlier write to the values an entry saved, with three exceptions stated in the prediction note (Training). The BTB rule keeps an in-place update of a way that no predicted slot or queued record describes, even when it changes nothing. The TAGE rule sees counters of tables other than the provider and alternate only through queued records. A bimodal alternate direction misses the writes that land from the cycle before the entry is first offered for training. No trace test has produced a write that changes nothing. The corrector and the indirect predictor read their tables at training and have no such exception.
- The early-correction buffer of the plan is left out. Built and measured with the whole suite, it changed trace MPKI by -2.4% to +2.0% and made training form writes that change nothing (direction note, Early correction).
- Timing meets 2.5 ns by synthesis's layout estimate with only 19 ps to spare (`make synth` on the final RTL). The worst paths run from the registered winning resolve port through the back-end repair and S0's own update into the history registers (19 to 42 ps), and from the resolve port into the registered back-end repair (34 ps). The run before the last change, which moved only training logic that is not on these paths, gave 89 ps with the resolve port first and the BTB macro output through the S1 prediction into the history ring next (105 ps), so the margin moves by tens of picoseconds between runs of nearly the same RTL. The return stack computes its update for every candidate base ahead of the late source select, and its paths are no longer among the worst. Before repair the estimate shows negative slack on paths from the S2 payload into the history ring and the return-stack arrays. A unit synthesized alone (`make synth-unit`) fails on its port budgets, because the top's input and output delays then apply to ports that are inside the design. No layout has been run.
- A BTB or bimodal write is forced two cycles before its eight-cycle bound, and in the cycle after a back-end redirect it waits for the bound. This keeps the first block after one redirect, or after redirects in two consecutive cycles, from stalling. Redirects in three or more consecutive cycles, or a pair soon after a restart has held a write back, can still meet a write at its bound. The write then lands and S0 restarts a cycle late, which the top-level tests report as a failure. The update engine's unit test produces this case on purpose. The top-level tests have not.
- The FTQ's formal check is bounded to 20 cycles. k-induction stopped converging when the training port gained its staging register.
- The update engine's unit testbench drives stand-in training rules. The real rules are checked by their own unit tests and, inside the engine, only by the top-level tests.
- The bubble check cannot tell a micro-BTB miss from a hit whose stored target is the start of the next window, so such blocks are counted as "other" and not checked (0 to about 800 blocks per test).
- `bkw_tb_cover` reads nets inside `bkw_ras`, `bkw_ind`, `bkw_ftq` and `bkw_pm` by their hierarchical names, so renaming one of them breaks the build of the top-level testbench.
- top_random_calls passes on its list seed, but five of eight other seeds fail its own return-stack scenario checks (too few returns within the stack's reach or over a lapped entry, or a recursion not deeper than 64), because the random program's shape decides those counts. The model reported no mismatch on any of them.
- Mutants M30 and M55 are waived (`dv/mutants/README.rst`). M30 changes a reset value that is never read, which the equivalence proof cannot use. The proof of M55 runs over every word of the corrector's tables and takes 14 minutes, so it was run by hand. The proofs of M75 and M76 are as large and do run in every `make mutants`, with two workers each in CI, so M55 keeps its waiver only to save that time. M72 is proved equivalent only for the entries the FTQ can record, through a harness that drops an entry whose final branch has no type.
- The shared rule for the entry's final taken branch is a function of `bkw_pkg`, which has no mutant rows. It is exercised through the tests of the BTB, indirect and return-stack training.
