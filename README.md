# Bakewell-BPU

Bakewell-BPU is a decoupled branch prediction unit for an RV64GC out-of-order core. It predicts one 32-byte fetch block per cycle and hands the blocks to the fetch unit through a 48-entry fetch target queue (FTQ). The back end resolves and commits blocks by FTQ index, and committed blocks train the tables in order. The RTL is SystemVerilog, runs on one clock at 400 MHz (2.5 ns) and targets ASAP7 with its fake SRAM macros.

```
             ctx, boot address                 maintenance, power
                   |                                  |
          +--------v-------------------------+   +----v----+
          | S0  PC, micro-BTB, next PC       |   | bkw_pm  |  sweeps, clock enables
          |     early-table addresses        |   +----+----+
          +--------+-------------------------+        |
                   | read                             |
          +--------v---------+   +-------------+      |
          | S1  BTB slots,   |<--| BTB 4K      |<-----+
          |     bimodal dirs |<--| bimodal 8K  |<--------------+
          +--------+---------+   +-------------+               |
                   |                                            |
          +--------v---------+   +-------------+   +------------+----+
          | S2  final block, |-->| FTQ 48      |-->| update engine   |
          |     FTQ write    |   | fetch port  |   | 16-entry queue  |
          +--------+---------+   | resolve x2  |   | bank steering   |
                   |             | commit x2   |   +-----------------+
          +--------v---------+   +------+------+
          | history manager  |<---------+  back-end redirect, checkpoint
          | ring, path, folds|
          | IMLI counter     |
          +------------------+
```

The specification is in `doc/`: `interface.rst` (ports, timing, ordering rules, reset), `prediction.rst` (pipeline, tables, histories, FTQ and training), `direction.rst` and `targets.rst` (TAGE, corrector, IMLI, indirect predictor and return stack), `units.rst` (unit boundaries) and `design_review.rst` (review findings).

## Features

| feature | state |
|---|---|
| three-stage prediction pipeline, S1 and S2 overrides, back-end redirect with restore in the next cycle | built |
| 48-entry FTQ with two resolve ports, two commit ports, truncation and trap rules | built |
| 32-entry micro-BTB, 4,096-entry 4-way BTB with short and long target ways | built |
| 8K-entry bimodal table with shared hysteresis | built |
| 1,024-bit global history ring, path history, folded registers for every planned table, IMLI counter | built |
| update engine with a 16-entry training queue, bank steering and forced writes | built |
| post-reset sweep and clock enables of the table groups | built |
| eight-table TAGE with use-alternate, throttled allocation and paced aging | built |
| statistical corrector with IMLI-SIC and IMLI-OH | not built |
| indirect predictor | not built |
| repairing return stack | not built |
| early-correction buffer | not built |
| maintenance operations (the port stays not ready) and reduced mode (the acknowledge stays low) | not built |

Software does not address the unit. It is controlled through the maintenance port, driven by the back end on fence.i and address-space flushes, so the block has no software-visible register and no register header.

## Storage

| structure | organization | bits |
|---|---|---|
| main BTB | 4,096 entries, tag 8, privilege 2, ASID hash 4, offset 4, type 3, compressed 1, target bits 12:1 (ways 0 and 1) or 20:1 (ways 2 and 3) | 155,648 |
| tagged TAGE | 8 tables of 2,048 entries, counter 3, useful 1, tags 7 to 10 | 204,800 |
| bimodal | 8,192 prediction bits and 2,048 hysteresis bits | 10,240 |
| corrector | 2,560 counters of 5 bits | 10,240 |
| IMLI outcome history | 256 entries of 1 bit | 256 |
| indirect | base 64, four tagged tables of 64, region table 16 | 11,168 |
| total | | 392,352 (47.9 KB) |

The built tables (BTB and bimodal) hold 165,888 of these bits. The FTQ, with 48 entries in flops, is not part of the table budget.

## Build and test

```
make lint      # Verilator -Wall and slang on the shipped file list
make elab      # elaboration check: no latch, loop, undriven or multiply driven net
make test      # unit and top-level tests, then the summary line
make traces    # branch traces of dv/tests/cases (gcc-riscv64-unknown-elf, qemu-user)
make mutants   # deliberate one-line faults in copies of the RTL, each against its test
make formal    # SymbiYosys checks of the FTQ and the update engine
make coverage  # Verilator line and branch coverage (not run in CI)
make synth     # full-design synthesis and timing (not run in CI)
```

`.ci/run` installs the packages it needs and runs lint, elab, test, mutants and formal. `make coverage` and `make synth` are run by hand. The commands of the simulator, the synthesis tool and the layout and equivalence tools are kept in `tools/`, and `tools/README.rst` says which tool runs each step.

Spike is not packaged for this platform, so the traces come from qemu-user, the nearest instruction-set simulator that is. Its execution log is turned into a branch trace by `dv/scripts/make_trace.py`.

## Results

Figures come from the logs of `make test` (top-level tests of `dv/tests/top.list`, `METRIC` lines and the reference model's summary), except where another target is named. The trace suite is the five programs of `dv/tests/cases`. Three of them are cut at 60,000 instructions to keep each run under a minute.

| target (requirement) | measured | make target |
|---|---|---|
| predictions and table writes agree with the reference model | 0 mismatches in all 22 top-level tests | `make test` |
| bubbles per taken branch, suite average at most 0.6 | 0.52 over all taken branches of the trace suite (per trace 0.30 to 0.97) | `make test` |
| micro-BTB hit 0, main-BTB hit at most 1, override at most 2 bubbles | exceeded on a few percent of taken blocks, see known issues | `make test` |
| conditional MPKI within 4% of the immediate-training model on every trace | ratio 0.87 to 1.02 on the five traces | `make test` |
| first prediction after a mispredict in the next cycle | no late restart in any test | `make test` |
| tagged reads only for blocks with a conditional branch | 0 tagged reads for other blocks | `make test` |
| tagged writes at most 0.3 per committed conditional branch (macro column enables) | 0.06 to 0.72 on the traces, missed on three of five | `make test` |
| mutants killed or proved equivalent | 26 killed, 3 proved equivalent, 1 waived of 30 | `make mutants` |
| formal checks at small sizes | 6 of 6 jobs pass: update engine proved by k-induction at 4 records, FTQ bounded to 20 cycles at 6 entries (`dv/formal/README.rst`) | `make formal` |
| line and branch coverage at least 90% | 99.5% of lines and 98.1% of branches from the top-level tests, 100% and 100% with the unit tests merged, 23 of 25 cover points reached | `make coverage` |
| 400 MHz at the ASAP7 slow corner | missed: worst setup slack -515 ps by synthesis's layout estimate, 357,000 cells, 69,000 um2 | `make synth` |

| trace | instructions | MPKI | MPKI, immediate training | ratio | bubbles per taken branch |
|---|---|---|---|---|---|
| nested_loops | 59,995 | 51.5 | 54.6 | 0.94 | 0.70 |
| outer_history | 36,817 | 70.6 | 69.4 | 1.02 | 0.97 |
| recursion | 50,796 | 9.7 | 11.2 | 0.87 | 0.60 |
| dispatch | 59,996 | 3.5 | 4.0 | 0.88 | 0.30 |
| random_branches | 59,996 | 81.8 | 82.3 | 0.99 | 0.48 |

## Known issues

Each line is a missed target, a feature not yet built, or a weakness found by a test, a probe or by reasoning.

- Not built: statistical corrector with IMLI-SIC and IMLI-OH, indirect predictor, return stack, early-correction buffer, maintenance operations (the port stays not ready) and reduced mode (the acknowledge stays low). Returns and indirect branches are predicted from the BTB's last target.
- Tagged writes per committed conditional branch miss the 0.3 target on nested_loops, outer_history and random_branches, and on several random tests (up to 0.97 on the tight-loop test). Allocation on every TAGE mispredict dominates.
- The per-branch bubble bounds are exceeded on a few percent of taken blocks. Most of these blocks had no override at all, so forced table writes and late-table stalls are the likely cause, but the count has not been split by cause.
- Per-trace bubbles exceed 0.6 on outer_history (0.97), nested_loops (0.70) and recursion (0.60), although the suite average meets the target. The S2 override of a bimodal direction by TAGE costs two bubbles.
- On random tests the MPKI ratio to the immediate-training model reaches 1.07 (random_2) and more on tests that switch context, trap or reset (up to 1.31), where the baseline does not model those events.
- Training sees the 16 newest training records only. An entry whose prediction is older than that can train from a stale value and, for the BTB, fill a second way for a branch it already holds, which the higher way then shadows.
- A target farther than 1 MiB keeps its low 20 bits in a long BTB way and is rebuilt wrongly until the indirect predictor exists.
- The top-level testbench does not check that an override was warranted. A fault that inverts the return flag of the S2 operation (mutant M25) triples the bubbles without failing a top-level test. It is caught by the smoke test.
- The elaboration check warns (20 warnings) about registers feeding the gated table clocks, because the clock gate is a black box there.
- Timing is not closed at 2.5 ns (`make synth`, slow corner, layout estimate). The worst group, -515 ps, runs from the FTQ's staged training entry through the TAGE and bimodal training rules into the training queue. The fix we plan is a second training stage with a bypass from the record formed in the cycle before, which also moves the use-alternate counter that S2 reads by one cycle. The second group, -280 ps, runs from the resolve ports through the age compare into the FTQ pointers and the truncated entry. A layout and an equivalence proof passed on an earlier, smaller netlist of the same day. They have not been repeated on the current design.
- Two cover points, a TAGE allocation that finds no candidate and the aging write after every fourth such failure, are reached by the TAGE unit test but by no top-level test, so `make coverage` fails. The coverage figures above were measured on an earlier commit of the same day, before the timing changes to the FTQ, the history manager, the update engine and the pipeline. `make coverage` is not part of CI because its Verilator build takes about ten minutes.
- The FTQ's formal check is bounded to 20 cycles. k-induction stopped converging when the training port gained its staging register.
- The update engine's unit testbench drives stand-in training rules. The real rules are checked by their own unit tests and, inside the engine, only by the top-level tests.
- No directed test builds the second review's case S5 exactly (a TAGE-taken, bimodal-not-taken branch on a micro-BTB hit). It is covered only by the bubble measurement.
- Flush by ASID has no ASID operand in the sweep, so the BTB group would be cleared entirely. This matters once maintenance is built.
