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
          |     sums, hashes |   +-------------+               |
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
          | IMLI count and   |
          | j-1 vector       |
          +------------------+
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
| indirect predictor | not built |
| repairing return stack | not built |
| early-correction buffer | left out after measurement (direction note, Early correction) |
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

The built tables (BTB, bimodal, tagged TAGE, corrector and IMLI outcome history) hold 381,184 of these bits. The corrector and the outcome history are below the macro threshold and are built from flops. The FTQ, with 48 entries of 1,125 bits (54,000 flops), is not part of the table budget. Of each entry, the corrector's metadata takes 33 bits and the j-1 vector 16 bits of the checkpoint.

## Build and test

```
make lint      # Verilator -Wall and slang on the shipped file list
make elab      # elaboration check: no latch outside the clock gates, no loop, undriven or multiply driven net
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

Figures come from the logs of `make test` (top-level tests of `dv/tests/top.list`, `METRIC` lines and the reference model's summary), except where another target is named. The trace suite is the five programs of `dv/tests/cases`. Three of them are cut at 60,000 instructions to keep each run under a minute. Suite figures pool the five traces.

| target (requirement) | measured | make target |
|---|---|---|
| predictions and table writes agree with the reference model | 0 mismatches in all 26 top-level tests | `make test` |
| bubbles per taken branch, suite average at most 0.6 | 0.54 over the trace suite (per trace 0.30 to 0.85) | `make test` |
| micro-BTB hit 0, main-BTB hit at most 1, override at most 2 bubbles | checked on every taken block without a stall in all 26 top-level tests, no block over its bound | `make test` |
| conditional MPKI within 4% of the immediate-training model on every trace | missed on dispatch: ratio 0.92 to 1.02 on four traces, 1.09 on dispatch | `make test` |
| first prediction after a mispredict in the next cycle | no late restart in any test | `make test` |
| tagged reads only for blocks with a conditional branch | 0 tagged reads for other blocks | `make test` |
| tagged writes at most 0.3 per committed conditional branch (macro column enables) | 0.28 over the trace suite, 0.03 to 0.37 per trace | `make test` |
| mutants killed or proved equivalent | 26 killed, 3 proved equivalent, 1 waived of 30 | `make mutants` |
| formal checks at small sizes | 6 of 6 jobs pass: update engine proved by k-induction at 4 records in 5 slots, FTQ bounded to 20 cycles at 6 entries (`dv/formal/README.rst`) | `make formal` |
| line and branch coverage at least 90% | 98.8% of lines and 99.6% of branches from the top-level tests, 99.2% and 100% with the unit tests merged, every cover point reached | `make coverage` |
| 400 MHz at the ASAP7 slow corner | met by synthesis's layout estimate with 91 ps to spare, 402,000 cells, 76,700 um2. No layout was run on this netlist | `make synth` |
| synthesized netlist equal to the RTL | proved, macros compared at their pins | `make synth-equiv` |

| trace | instructions | MPKI | MPKI, immediate training | ratio | bubbles per taken branch | tagged columns per branch |
|---|---|---|---|---|---|---|
| nested_loops | 59,995 | 56.2 | 55.1 | 1.02 | 0.68 | 0.33 |
| outer_history | 36,817 | 71.3 | 71.0 | 1.00 | 0.85 | 0.32 |
| recursion | 50,796 | 10.1 | 11.0 | 0.92 | 0.66 | 0.15 |
| dispatch | 59,996 | 3.5 | 3.2 | 1.09 | 0.30 | 0.03 |
| random_branches | 59,996 | 78.3 | 84.2 | 0.93 | 0.62 | 0.37 |

The bubble figures count the bubbles after every block against the taken blocks. On the trace suite, 76% of the bubbles follow an S2 override, and most of these follow blocks that the override made not taken.

## Known issues

Each line is a missed target, a feature not yet built, or a weakness found by a test, a probe or by reasoning.

- Not built: statistical corrector with IMLI-SIC and IMLI-OH, indirect predictor, return stack, early-correction buffer, maintenance operations (the port stays not ready) and reduced mode (the acknowledge stays low). Returns and indirect branches are predicted from the BTB's last target. The power-manager unit test holds two cases for the missing behaviour, which fail and run only with `+probe_pm_maint` and `+probe_pm_pwr_at_reset`.
- Tagged writes per committed conditional branch meet the 0.3 target over the trace suite, but not on random_branches (0.37), nested_loops (0.33) and outer_history (0.32) alone, nor on several random tests (up to 0.52 on the allocation-failure test). Counter updates make 64% of the suite's tagged column enables and allocations the rest.
- The three write-rate rules of TAGE training (Direction prediction, TAGE, Training) cost accuracy. Measured against the same design without them, which writes 0.54 tagged columns per branch, conditional MPKI is 1.9% higher over the trace suite, 5.2% higher on nested_loops and 6.6% higher on dispatch, and on the other top-level tests it moves between 9% lower (top_reset_mid) and 16% higher (top_random_2).
- The MPKI ratio on dispatch misses the 4% target (1.09). The trace starts at reset, and during the 512-cycle post-reset sweep the BTB gives no prediction, so the closing branch of the loop that fills the program array is mispredicted about 30 more times than in the immediate-training model, which has no sweep. On a trace of 3.5 MPKI this alone is about 15%, so the target holds on dispatch only when the design's TAGE happens to beat the model's by as much.
- Per-trace bubbles exceed 0.6 on outer_history, nested_loops, recursion and random_branches, although the suite average meets the target. The S2 override of a bimodal direction by TAGE costs two bubbles.
- The MPKI ratio to the immediate-training model reaches 1.04 on the random tests, up to 1.31 on the directed tests that switch context, trap, reset or reuse wrong-path indices, and 10.3 and 2.8 on top_stale_train (39 MPKI, commits delayed on purpose) and top_s5_ubtb_keep (0.5 MPKI). The baseline does not model those events. The target applies to the trace suite.
- Training sees every earlier write to the values an entry saved, with three exceptions stated in the prediction note (Training). The BTB rule keeps an in-place update of a way that no predicted slot or queued record describes, even when it changes nothing. The TAGE rule sees counters of tables other than the provider and alternate only through queued records. A bimodal alternate direction misses the writes that land from the cycle before the entry is first offered for training. No test has produced a write that changes nothing.
- A target farther than 1 MiB keeps its low 20 bits in a long BTB way and is rebuilt wrongly until the indirect predictor exists.
- Timing meets 2.5 ns by synthesis's layout estimate with 91 ps to spare (`make synth`), and small unrelated edits have moved that margin by tens of picoseconds. The worst paths run from the rule stage of training into the BTB replacement counter and from the BTB macro output through slot selection into the TAGE read. A unit synthesized alone (`make synth-unit`) fails on its port budgets, because the top's input and output delays then apply to ports that are inside the design. The synthesized netlist is proved equal to the RTL (`make synth-equiv`), but no layout has been run on it.
- A BTB or bimodal write is forced two cycles before its eight-cycle bound, and in the cycle after a back-end redirect it waits for the bound. This keeps the first block after one redirect, or after redirects in two consecutive cycles, from stalling. Redirects in three or more consecutive cycles, or a pair soon after a restart has held a write back, can still meet a write at its bound. The write then lands and S0 restarts a cycle late, which the top-level tests report as a failure. The update engine's unit test produces this case on purpose. The top-level tests have not (up to 256 pairs and 2 runs of three redirects per test).
- The FTQ's formal check is bounded to 20 cycles. k-induction stopped converging when the training port gained its staging register.
- The update engine's unit testbench drives stand-in training rules. The real rules are checked by their own unit tests and, inside the engine, only by the top-level tests.
- The bubble check cannot tell a micro-BTB miss from a hit whose stored target is the start of the next window, so such blocks are counted as "other" and not checked (0 to about 800 blocks per test).
- Flush by ASID has no ASID operand in the sweep, so the BTB group would be cleared entirely. This matters once maintenance is built.
