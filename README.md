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
| maintenance operations (flush all, flush by ASID, fence.i) and reduced mode with TAGE power-down | built |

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
| predictions and table writes agree with the reference model | 0 mismatches in all 30 top-level tests | `make test` |
| bubbles per taken branch, suite average at most 0.6 | 0.57 over the trace suite (per trace 0.31 to 0.94) | `make test` |
| micro-BTB hit 0, main-BTB hit at most 1, override at most 2 bubbles | checked on every taken block without a stall in all 30 top-level tests, no block over its bound | `make test` |
| conditional MPKI within 4% of the immediate-training model on every trace | missed on recursion (1.07), met on the other four traces (0.94 to 1.02) | `make test` |
| first prediction after a mispredict in the next cycle | no late restart in any test, without exception | `make test` |
| tagged reads only for blocks with a conditional branch | 0 tagged reads for other blocks | `make test` |
| tagged writes at most 0.3 per committed conditional branch (macro column enables) | 0.27 over the trace suite (per trace 0.03 to 0.34) | `make test` |
| mutants killed or proved equivalent | 29 killed, 3 proved equivalent, 2 waived of 34 | `make mutants` |
| formal checks at small sizes | 6 of 6 jobs pass: update engine proved by k-induction at 4 records in 5 slots, FTQ bounded to 20 cycles at 6 entries (`dv/formal/README.rst`) | `make formal` |
| line and branch coverage at least 90% | 99.0% of lines and 99.2% of branches from the top-level tests, 99.3% and 99.8% with the unit tests merged, every cover point reached, the corrector's and IMLI's included | `make coverage` |
| 400 MHz at the ASAP7 slow corner | met by synthesis's layout estimate with 98 ps to spare, 476,800 cells, 87,100 um2. No layout was run on this netlist | `make synth` |
| synthesized netlist equal to the RTL | proved, macros compared at their pins | `make synth-equiv` |

| trace | instructions | MPKI | MPKI, immediate training | ratio | MPKI, immediate training without IMLI | bubbles per taken branch | tagged columns per branch |
|---|---|---|---|---|---|---|---|
| nested_loops | 59,995 | 40.8 | 40.4 | 1.01 | 54.8 | 0.74 | 0.33 |
| outer_history | 36,817 | 70.7 | 72.0 | 0.98 | 74.7 | 0.94 | 0.34 |
| recursion | 50,796 | 10.6 | 9.9 | 1.07 | 10.0 | 0.71 | 0.16 |
| dispatch | 59,996 | 2.3 | 2.3 | 1.02 | 3.6 | 0.31 | 0.03 |
| random_branches | 59,996 | 73.0 | 77.8 | 0.94 | 85.1 | 0.65 | 0.31 |

The immediate-training model leaves untrained the trace records that the design could not train during its post-reset sweep (prediction note, Accuracy baseline). The column without IMLI comes from the same model with the IMLI-SIC and IMLI-OH counters left out of the sum and out of training. Over the suite the design gives 37.8 conditional MPKI, against 41.9 with TAGE alone and the earlier TAGE training rules. The bubble figures count the bubbles after every block against the taken blocks.

## Known issues

Each line is a missed target, a feature not yet built, or a weakness found by a test, a probe or by reasoning.

- Not built: indirect predictor and return stack. Returns and indirect branches are predicted from the BTB's last target.
- Maintenance and reduced mode run at random times only on the three random lines with `+maint_pwr`. The other random lines leave both ports idle, so that their figures stay comparable, and the ten directed tests run one seed each.
- The longest time from acceptance to `maint_done_o` was 1,035 cycles, for a flush by ASID, against the limit of 1,100. No test holds commits back to approach the limit.
- The drop of late training writes (R7) is checked by the model in every run. The flush by ASID test trains taken entries of the flushed hash after the sweep (4 in `top_maint_flush_asid`) and sees none of their fills. An entry committed after an operation was accepted and trained before its sweep starts is not dropped, so for a flush by ASID its BTB fill of another hash survives the flush.
- A BTB-only sweep (fence.i, or the 1,024 cycles of a flush by ASID) keeps the bimodal group open, but blocks fired during it read no bimodal row and see initial lanes. Their bimodal training then starts from those lanes and can rewrite trained counters. `top_maint_flush_asid` shows 11 writes that change nothing on contents training could not see over three flushes. Writes that do change a counter this way are not counted.
- The testbench assigns each macro to its table group by the instance path (`tage`, `btb`, `bim` in the name), for the check that no powered-down macro is enabled and for the enable counts of reduced mode.
- During a sweep of the BTB group alone (fence.i, flush by ASID) the pipeline skips the early read of the bimodal table as well, although that group is open. The notes do not settle whether the bimodal table should still be read then.
- The early-correction buffer of the plan is left out. Built and measured with the whole suite, it changed trace MPKI by -2.4% to +2.0% and made training form writes that change nothing (direction note, Early correction).
- The MPKI ratio to the immediate-training model misses the 4% target on recursion (1.07). The differences are training delay and allocation randomness. Changing only the seed of the allocation LFSR moved the immediate-training model's MPKI on recursion between 9.0 and 11.0 (20 seeds, scratch runs of the model before the present index hashes and TAGE training rules), so one seed can meet or miss the target by chance.
- The MPKI ratio reaches 1.13 on the directed corrector tests, 1.38 on the directed tests that switch context, reset or reuse wrong-path indices, and 8.6 on top_stale_train (39 MPKI, commits delayed on purpose). The baseline does not model those events. The target applies to the trace suite.
- Tagged writes meet the 0.3 target over the trace suite, but not on nested_loops (0.33), outer_history (0.34) and random_branches (0.31) alone, nor on the allocation-failure and tight-loop tests (0.46). The three write-rate rules of TAGE training (direction note, TAGE, Training) cost accuracy: measured against the same design without them, before the corrector was added, conditional MPKI was 1.9% higher over the suite, 5.2% higher on nested_loops and 6.6% higher on dispatch.
- Per-trace bubbles exceed 0.6 on outer_history (0.94), nested_loops (0.74), recursion (0.71) and random_branches (0.65), although the suite average meets the target. An S2 override, by TAGE or by the corrector, costs two bubbles.
- The IMLI components gain little on outer_history (72.0 MPKI against 74.7 without them in the immediate-training model). The compiler placed a conditional branch of the inner loop body above the loop head, so it is backward and clears the IMLI counter whenever it is not taken. A model-only study of a loop-aware counter, which keeps counting through such branches, cut outer_history to about 10 MPKI. It needs about 49 more bits of speculative state per checkpoint and is not built.
- The outcome history and the j-1 vector are indexed by address bits and the IMLI count only, so branches of different windows share entries at some counts (direction note, IMLI state).
- The corrector's threshold is read in the cycle S1 fires. Taking it one cycle later would change at most two threshold flags per top-level test, so the tests barely check that timing.
- The reference model clears the corrector tables in the first cycle of a sweep, while the design clears them row by row. The two would differ only for a read during a sweep of the corrector group, and the model reads nothing from the group then.
- Training sees every earlier write to the values an entry saved, with three exceptions stated in the prediction note (Training). The BTB rule keeps an in-place update of a way that no predicted slot or queued record describes, even when it changes nothing. The TAGE rule sees counters of tables other than the provider and alternate only through queued records. A bimodal alternate direction misses the writes that land from the cycle before the entry is first offered for training. No test has produced a write that changes nothing. The corrector reads its tables at training and has no such exception.
- A target farther than 1 MiB keeps its low 20 bits in a long BTB way and is rebuilt wrongly until the indirect predictor exists.
- Timing meets 2.5 ns by synthesis's layout estimate with 98 ps to spare (`make synth`), and edits have moved that margin by up to 70 ps between runs. The worst paths run from the resolve port into the registered back-end repair (98 ps, which the j-1 vector writes of the repair joined), from the BTB macro output through slot selection and the S1 prediction into the history registers (98 ps) and into the tagged read address (107 ps), from the resolve port into the history registers (114 ps), and from the FTQ entries to the fetch port (122 ps). A unit synthesized alone (`make synth-unit`) fails on its port budgets, because the top's input and output delays then apply to ports that are inside the design. No layout has been run.
- A BTB or bimodal write is forced two cycles before its eight-cycle bound, and in the cycle after a back-end redirect it waits for the bound. This keeps the first block after one redirect, or after redirects in two consecutive cycles, from stalling. Redirects in three or more consecutive cycles, or a pair soon after a restart has held a write back, can still meet a write at its bound. The write then lands and S0 restarts a cycle late, which the top-level tests report as a failure. The update engine's unit test produces this case on purpose. The top-level tests have not (up to 256 pairs and 2 runs of three redirects per test).
- The FTQ's formal check is bounded to 20 cycles. k-induction stopped converging when the training port gained its staging register.
- The update engine's unit testbench drives stand-in training rules. The real rules are checked by their own unit tests and, inside the engine, only by the top-level tests.
- The bubble check cannot tell a micro-BTB miss from a hit whose stored target is the start of the next window, so such blocks are counted as "other" and not checked (0 to about 800 blocks per test).
- Mutant M55 of the corrector is waived: its equivalence proof runs over every word of the corrector's tables and takes 14 minutes, so it was run by hand once (`dv/mutants/README.rst`).
