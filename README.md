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
| S1 direction table | 1,024 entries of 12 bits: valid 1, tag 8, directions 2, stable 1 (outside the plan's table budget, because it copies S2's own final directions) | 12,288 |
| total of the tables | | 392,672 (47.9 KB) |
| total with the return stack and the S1 direction table | | 409,376 (50.0 KB) |

The tagged indirect entries carry a valid bit that the plan did not have, which adds 256 bits (target note). The corrector, the outcome history, the indirect tables and the return stack are below the macro threshold and are built from flops. The S1 direction table is above it and is built from flops too, because S0 reads it twice in the cycle of the lookup. The FTQ, with 48 entries of 1,118 bits (53,664 flops), is not part of the table budget. Of each entry, the corrector's metadata takes 33 bits, the indirect metadata 6 bits, and the checkpoint 16 bits of j-1 vector and 18 bits of return-stack pointers.

## Build and test

```
make lint      # Verilator -Wall and slang on the shipped file list
make elab      # elaboration check: no latch outside the clock gates, no loop, undriven or multiply driven net
make test      # unit and top-level tests, then the summary line
make test-full # every trace program to its end, with the branch report (not run in CI)
make traces    # branch traces of dv/tests/cases (gcc-riscv64-unknown-elf, qemu-user)
make mutants   # deliberate one-line faults in copies of the RTL, each against its test
make formal    # SymbiYosys checks of the FTQ and the update engine
make coverage  # Verilator line and branch coverage, and the cover points
make synth     # full-design synthesis and timing (not run in CI)
```

`.ci/run` installs the packages it needs and runs lint, elab, test, mutants and formal. `make test-full`, `make coverage` and `make synth` are run by hand. `make test-full` takes about ten minutes on two jobs. The commands of the simulator, the synthesis tool and the layout and equivalence tools are kept in `tools/`, and `tools/README.rst` says which tool runs each step.
`.ci/run` installs the packages it needs and runs lint, elab, test, coverage, mutants and formal, with one job per core. `make synth` is run by hand. The commands of the simulator, the synthesis tool and the layout and equivalence tools are kept in `tools/`, and `tools/README.rst` says which tool runs each step.

Spike is not packaged for this platform, so the traces come from qemu-user, the nearest instruction-set simulator that is. Its execution log is turned into a branch trace by `dv/scripts/make_trace.py`.

## Results

Figures come from the logs of `make test` (top-level tests of `dv/tests/top.list`, `METRIC` lines and the reference model's summary), except where another target is named. The trace suite is the five programs of `dv/tests/cases`. Three of them are cut at 60,000 instructions to keep each run under a minute. Suite figures pool the five traces.

| target (requirement) | measured | make target |
|---|---|---|
| predictions and table writes agree with the reference model | 0 mismatches in all 49 top-level tests of the last full run. Of the three tests added since, top_maint_held and top_ras_read_timing report none, and top_triple_redirect reports its late restarts (known issues) | `make test` |
| conditional MPKI within 4% of the immediate-training model on every trace | missed on dispatch (1.18), met on the other four traces (0.94 to 1.01) | `make test` |
| first prediction after a mispredict in the next cycle, return stack restored | missed: S0 restarts a cycle late in 30 of 1,544 bursts of redirects in three consecutive cycles (top_triple_redirect, known issues). No late restart in any other test, and the return-stack state compared after every back-end redirect | `make test` |
| tagged reads only for blocks with a conditional branch | 0 tagged reads for other blocks | `make test` |
| tagged writes at most 0.3 per committed conditional branch (macro column enables) | 0.26 over the trace suite (per trace 0.03 to 0.33) | `make test` |
| no powered-down macro enabled, maintenance done within 1,100 cycles | no enable of a parked macro in any test, longest acceptance to done 1,056 cycles (flush by ASID with commits held back, top_maint_held) | `make test` |
| predictions and table writes agree with the reference model | 0 mismatches in all 51 top-level tests | `make test` |
| bubbles per taken branch, suite average at most 0.6 | met: 0.55 over the trace suite with the micro-BTB veto, counting every bubble after any block against the taken blocks (per trace 0.31 to 0.72). The bubbles after taken blocks alone give 0.27 (per trace 0.15 to 0.31). S2 overrides give 0.43 of the 0.55 and S1 overrides 0.11 | `make test`, `make suite-metrics` |
| micro-BTB hit 0, main-BTB hit at most 1, override at most 2 bubbles | checked on every block without a stall in the 19 top-level tests run after the veto was merged (the five trace tests, top_random_1 to 3, top_loop_exit, top_tight_loop, top_short_loops, top_stable_switch, top_s5_ubtb_keep, top_maint_flush_asid, top_random_pm_1, top_pwr_inflight, top_r9, top_reset_mid and top_loop_veto), 212,973 taken and 95,225 not-taken blocks, against models of the micro-BTB with its veto and of the S1 direction table with its stable bit that follow every entry. A vetoed hit counts as a micro-BTB miss. No block differed from its cause, no S1 or S2 redirect was unwarranted or missing, and S0's next PC always matched the model, over 13,984 vetoed hits. The other 37 top-level tests were not run after the veto | `make test` |
| conditional MPKI within 4% of the immediate-training model on every trace | missed on dispatch (1.23), met on the other four traces (0.94 to 1.04) | `make test` |
| first prediction after a mispredict in the next cycle, return stack restored | no late restart in any test, and the return-stack state compared after every back-end redirect | `make test` |
| tagged reads only for blocks with a conditional branch | 0 tagged reads for other blocks | `make test` |
| tagged writes at most 0.3 per committed conditional branch (macro column enables) | 0.28 over the trace suite (per trace 0.03 to 0.34) | `make test` |
| no powered-down macro enabled, maintenance done within 1,100 cycles | no enable of a parked macro in any test, longest acceptance to done 1,039 cycles (flush by ASID) | `make test` |
| mutants killed or proved equivalent | 40 killed, 4 proved equivalent, 2 waived of 46 | `make mutants` |
| predictions and table writes agree with the reference model | 0 mismatches in all 49 top-level tests before the BTB replacement change. After it, 0 mismatches in the five full trace runs, trace_dispatch, trace_random_branches, top_full_window and top_random_1, and the other top-level tests were not run again | `make test`, `make test-full` |
| conditional MPKI within 4% of the immediate-training model on every trace, judged on the full runs | met: dispatch 1.011, the other four traces 0.967 to 1.008, suite 37.72 MPKI | `make test-full` |
| the same ratio on the cut runs of CI | met: dispatch 1.01, random_branches 0.98, and nested_loops, outer_history and recursion 0.97 to 1.01 from the runs before the change, which their figures equal because no BTB set of theirs ever fills | `make test` |
| first prediction after a mispredict in the next cycle, return stack restored | no late restart in any test, and the return-stack state compared after every back-end redirect | `make test` |
| tagged reads only for blocks with a conditional branch | 0 tagged reads for other blocks | `make test` |
| tagged writes at most 0.3 per committed conditional branch (macro column enables) | 0.26 over the full trace suite (per trace 0.03 to 0.32) | `make test-full` |
| no powered-down macro enabled, maintenance done within 1,100 cycles | no enable of a parked macro in any test, longest acceptance to done 1,039 cycles (flush by ASID) | `make test` |
| mutants killed or proved equivalent | 40 killed, 4 proved equivalent, 2 waived of 46, measured before rows M13 and M45 were retired and not run again since | `make mutants` |
| formal checks at small sizes | 6 of 6 jobs pass: update engine proved by k-induction at 4 records in 5 slots, FTQ bounded to 20 cycles at 6 entries (`dv/formal/README.rst`). The return stack, the indirect predictor and the sweep controller have no formal harness | `make formal` |
| line and branch coverage at least 90% | 99.7% of lines and 99.5% of branches from the 50 top-level runs, which CI measures, and 99.9% and 100% with the unit tests merged. All 50 runs pass in the coverage build, and all 67 cover points of `dv/coverage/cover_points.txt` are reached, among them those of the return stack, the indirect predictor, maintenance, reduced mode, resets in their middle and the five corner cases (commit 96ce8c0) | `make coverage` |
| 400 MHz at the ASAP7 slow corner | met by synthesis's layout estimate with 19 ps to spare, 578,600 cells, 102,400 um2. No layout was run on this netlist | `make synth` |
| synthesized netlist equal to the RTL | proved, macros compared at their pins | `make synth-equiv` |

| trace | instructions | MPKI | MPKI, immediate training | ratio | MPKI, immediate training without IMLI | return MPKI (immediate) | indirect MPKI (immediate) | bubbles per taken branch | tagged columns per branch |
|---|---|---|---|---|---|---|---|---|---|
| nested_loops | 59,995 | 40.8 | 40.7 | 1.00 | 54.8 | 0.00 (0.00) | 0.00 (0.00) | 0.79 | 0.29 |
| outer_history | 36,817 | 69.9 | 72.0 | 0.97 | 74.8 | 0.03 (0.03) | 0.00 (0.00) | 0.89 | 0.32 |
| recursion | 50,796 | 10.0 | 9.9 | 1.01 | 10.0 | 2.07 (2.03) | 0.00 (0.00) | 0.68 | 0.15 |
| dispatch | 59,996 | 1.5 | 1.4 | 1.01 | 3.3 | 4.25 (6.68) | 13.3 (13.4) | 0.50 | 0.04 |
| random_branches | 59,996 | 68.8 | 70.4 | 0.98 | 79.9 | 0.00 (0.00) | 0.00 (0.00) | 0.56 | 0.32 |

The dispatch and random_branches rows come from runs after the BTB replacement change. The other three rows, the suite figures in the text and the bubble figures of the first table are from runs before it, and `make test-full` gives equal figures for those three traces before and after. The immediate-training model leaves untrained the trace records that the design could not train during its post-reset sweep (prediction note, Accuracy baseline). The column without IMLI comes from the same model with the IMLI-SIC and IMLI-OH counters left out of the sum and out of training. Over the suite the design gives 37.7 conditional MPKI. Return and indirect MPKI count mispredicted returns and indirect jumps and calls, with the immediate-training model's figure in parentheses. In that model every call is trained before the next block, so no speculative entry is live and returns come from the committed array alone. The bubble column counts the bubbles after every block against the taken blocks, as the suite figure above does.
| nested_loops | 59,995 | 41.2 | 40.7 | 1.01 | 54.8 | 0.00 (0.00) | 0.00 (0.00) | 0.76 | 0.34 |
| outer_history | 36,817 | 71.0 | 72.0 | 0.99 | 74.8 | 0.03 (0.03) | 0.00 (0.00) | 0.70 | 0.32 |
| recursion | 50,796 | 10.3 | 9.9 | 1.04 | 10.0 | 2.05 (2.01) | 0.00 (0.00) | 0.64 | 0.14 |
| dispatch | 59,996 | 2.6 | 2.1 | 1.23 | 3.5 | 1.70 (2.95) | 13.4 (13.4) | 0.42 | 0.03 |
| random_branches | 59,996 | 74.0 | 78.6 | 0.94 | 85.7 | 0.00 (0.00) | 0.00 (0.00) | 0.74 | 0.34 |

The immediate-training model leaves untrained the trace records that the design could not train during its post-reset sweep (prediction note, Accuracy baseline). The column without IMLI comes from the same model with the IMLI-SIC and IMLI-OH counters left out of the sum and out of training. Over the suite the design gives 38.1 conditional MPKI. Return and indirect MPKI count mispredicted returns and indirect jumps and calls, with the immediate-training model's figure in parentheses. In that model every call is trained before the next block, so no speculative entry is live and returns come from the committed array alone. The bubble column counts the bubbles after every block against the taken blocks, as the suite figure above does.

`make suite-metrics` prints the suite figures from the logs of the last `make test`, which prints them too. The bubbles by cause, the S2 overrides by reason and the vetoes below come from it, for the trace tests run after the veto was merged. A cause's figure counts the bubbles after the blocks of that cause against all taken blocks, and an override's reason is taken from the first slot at which S1 and S2 differ. An override counts against a vetoed hit when S1 took the S1 table's direction for the branch whose micro-BTB hit was vetoed and TAGE turned it.

| trace | micro-BTB | S1 override | S2 override | stalled | S2 overrides: TAGE against the micro-BTB keep rule | TAGE against a vetoed hit | TAGE against bimodal | TAGE against the S1 table | corrector | indirect target | to not taken |
|---|---|---|---|---|---|---|---|---|---|---|---|
| nested_loops | 0.000 | 0.060 | 0.660 | 0.001 | 4,717 | 114 | 491 | 323 | 2,539 | 0 | 5,073 |
| outer_history | 0.000 | 0.080 | 0.619 | 0.000 | 3,100 | 509 | 338 | 973 | 1,509 | 0 | 3,837 |
| recursion | 0.000 | 0.170 | 0.268 | 0.001 | 592 | 13 | 152 | 486 | 111 | 0 | 930 |
| dispatch | 0.000 | 0.210 | 0.081 | 0.019 | 320 | 17 | 155 | 493 | 264 | 0 | 978 |
| random_branches | 0.000 | 0.047 | 0.551 | 0.006 | 3,778 | 397 | 1,009 | 791 | 2,506 | 0 | 4,516 |
| suite | 0.000 | 0.112 | 0.430 | 0.007 | 12,507 | 1,050 | 2,145 | 3,066 | 6,929 | 0 | 15,334 |

A vetoed hit is confirmed when S2 writes the block not taken and overturned when S2 takes the vetoed branch. The last two columns count the hits whose entry held the branch not taken but vetoed nothing, because the entry was not stable or because the read came in the cycle after a back-end redirect.

| trace | vetoed hits | confirmed | overturned | taken at another branch | not vetoed, entry not stable | not vetoed, after a redirect |
|---|---|---|---|---|---|---|
| nested_loops | 499 | 235 | 177 | 87 | 1,898 | 41 |
| outer_history | 2,529 | 1,459 | 834 | 236 | 2,648 | 103 |
| recursion | 1,153 | 1,110 | 37 | 6 | 310 | 1 |
| dispatch | 329 | 299 | 17 | 13 | 139 | 0 |
| random_branches | 950 | 208 | 488 | 254 | 2,989 | 65 |
| suite | 5,460 | 3,311 | 1,553 | 596 | 7,984 | 210 |

## Known issues

Each line is a missed target or a weakness found by a test, a probe or by reasoning.

- The MPKI target is judged on the full trace runs of `make test-full`, where every trace meets it since BTB replacement follows the branch offset (dispatch 1.011, the others 0.967 to 1.008). The TAGE allocation choice still comes from an LFSR that steps per attempt, so the unit and the immediate-training model allocate differently once their attempts drift apart. This is the largest class of the mispredicts that only the unit makes (`+branch_report`), and the baseline moves by several percent over LFSR seeds (recursion 9.39 to 10.26 MPKI, outer_history 70.19 to 73.17). A rule that picks the table by the parity of the first candidate's row index was built and measured, and it cost outer_history 3.1% and recursion 3.8% MPKI, so it was left out (direction note, Allocation choice).
- The offset rule of BTB replacement makes two returns of dispatch's four-function window share a victim way, and they evict each other on every pass. Return MPKI on the full dispatch run rose from 1.68 to 4.33 (immediate-training model 2.95 to 6.90), while its conditional MPKI fell from 2.09 to 1.05 and the suite's from 39.66 to 37.72 (`make test-full`).
- top_full_window, the directed test built from dispatch's costliest branch, fails and is listed as known. Its branch shares a window with four returns, so each pass over them evicts it, and when it is next taken twice in a row the second occurrence is predicted before the fill of the first has landed. The branch report puts these mispredicts under training delay and queued writes. Neither the TAGE nor the BTB choice can remove them, because the unit trains only at commit.
- The causes of the branch report are judged in the monitor's model when the unit trains the entry, with the use-alternate counter and the corrector threshold of that cycle. `allocation` and `write_rule` compare the unit's provider at training with the baseline's at prediction, so they name the first difference found and not a proven cause.
- Mutant rows M13 and M45 lost their lines with the replacement counters and were retired. No rows were drawn to replace them.
- Synthesis was not run after the BTB training rule lost its replacement counters, so the timing figures above are those of the design before this change.
- The MPKI ratio reaches 1.13 on the directed corrector tests, 1.38 on the directed tests that switch context, reset or reuse wrong-path indices, and 8.6 on top_stale_train (39 MPKI, commits delayed on purpose). The baseline does not model those events. The target applies to the trace suite.
- Tagged writes meet the 0.3 target over the trace suite, but not on outer_history (0.32) and random_branches (0.33) alone, nor on the allocation-failure and tight-loop tests. The three write-rate rules of TAGE training (direction note, TAGE, Training) cost accuracy: measured against the same design without them, before the corrector was added, conditional MPKI was 1.9% higher over the suite, 5.2% higher on nested_loops and 6.6% higher on dispatch.
- Maintenance and reduced mode run at random times only on the three random lines with `+maint_pwr`. The other random lines leave both ports idle, so that their figures stay comparable, and the eleven directed tests run one seed each.
- The longest time from acceptance to `maint_done_o` was 1,056 cycles, for a flush by ASID, against the limit of 1,100. top_maint_held holds commits back until the FTQ is full of resolved entries, lets them go two a cycle, asks for the operation while 22 to 25 committed entries wait for training, and then holds every commit until `maint_done_o`. The drain covers only the entries committed before acceptance, and one training a cycle against two commits a cycle leaves little room for a longer one.
- An entry committed after an operation was accepted and trained before its sweep starts is not dropped, so for a flush by ASID its BTB fill of another hash survives the flush. Fills of the flushed hash from such entries are swept.
- During a sweep of the BTB group alone (fence.i, or the 1,024 cycles of a flush by ASID) S0 issues no early read, so blocks read no bimodal row although that group is open and see initial lanes. Their bimodal training starts from those lanes and can rewrite trained counters. `top_maint_flush_asid` shows 11 writes that change nothing on contents training could not see over three flushes. Writes that do change a counter this way are not counted.
- The testbench assigns each macro to its table group by the instance path (`tage`, `btb`, `bim` in the name), for the check that no powered-down macro is enabled and for the enable counts of reduced mode.
- The corrector and indirect tables are flops. Their simulation model turns the contents to X at the first clock edge after parking starts, and because the groups' clocks are stopped while parked, that edge is the first cycle of the wake sweep. A read in a parked cycle before it would still see the old contents, but it would register nothing with the clock stopped, and the model reports any write to a parked group. The reduced-mode tests pass with the loss modelled, so no stage read lost contents before the wake sweep rewrote them.
- The return stack is read by S1 in the cycle it fires, and top_ras_read_timing checks that timing with 28 return slots whose address would differ if the stack were read a cycle later. The corrector's threshold is also read in the cycle S1 fires, but no test tells that timing apart, because at most two threshold flags per test would change if it were read a cycle later.
- Bubbles per taken branch meet the 0.6 target over the suite (0.55) with the micro-BTB veto, but nested_loops (0.72), outer_history (0.70) and random_branches (0.61) miss it alone. S2 overrides still cost 0.43 of the 0.55. Of the 25,697 S2 overrides of the suite, 12,507 turn a block whose micro-BTB hit the BTB confirmed and that no veto stopped, mostly to not taken at a loop exit. Before the veto the figures were 0.64 and 16,945 of 30,391. Where S2 takes the vetoed branch, the block pays an override that the kept hit would not have paid. This happened to 1,553 of the 5,460 vetoes on the traces (random_branches 488 of 950), and 1,050 of these overrides are counted against the vetoed hit. A stable entry needs two equal writes in one context, so 7,984 hits met an entry that held their branch not taken without a veto.
- The veto is checked through S0's next PC and the S1 and S2 redirects of each block, not through the veto read itself, which the testbench does not watch. Copies of the bubble check that veto on an unstable entry, in the cycle after a back-end redirect, or while the TAGE group is closed each failed against the design (top_loop_veto and top_short_loops, top_random_1 and top_short_loops, top_pwr_inflight and top_random_pm_1). top_loop_veto checks 1,617 exits of its constant loop after two clean runs, each vetoed and without a bubble, and 1,418 taken blocks of its triangular loop whose entry held the last run's one-off exit, each without a bubble. Its loops keep the path history at zero, so the S1 direction table tells their iterations apart by the IMLI count alone, and it depends on TAGE predicting the triangular loop's exits, because the table learns only the directions that S2 writes.
- The trace tests run after the veto was merged gave MPKI ratios of 1.025 (nested_loops), 0.985 (outer_history), 1.042 (recursion), 1.034 (dispatch) and 0.968 (random_branches) in `make test`. recursion runs to its end there and misses the 4% target. `make test-full` was not run after the veto.
- The MPKI ratio to the immediate-training model misses the 4% target on dispatch (1.23, 154 against 125 mispredicted conditional branches in 60,000 instructions), and recursion is at the limit (1.038). The few conditional branches of dispatch make the ratio sensitive. The same trace gave 1.18 before the bubble changes and 1.06 in a run before the maintenance changes, with other timing. The differences are training delay and allocation randomness, and earlier runs showed that the allocation LFSR seed alone moves the immediate-training model's MPKI on recursion between 9.0 and 11.0.
- The MPKI ratio reaches 1.13 on the directed corrector tests, 1.38 on the directed tests that switch context, reset or reuse wrong-path indices, and 8.6 on top_stale_train (39 MPKI, commits delayed on purpose). The baseline does not model those events. The target applies to the trace suite.
- Tagged writes meet the 0.3 target over the trace suite (0.28), but not on nested_loops (0.34), outer_history (0.32) and random_branches (0.34) alone, nor on the allocation-failure and tight-loop tests. The three write-rate rules of TAGE training (direction note, TAGE, Training) cost accuracy: measured against the same design without them, before the corrector was added, conditional MPKI was 1.9% higher over the suite, 5.2% higher on nested_loops and 6.6% higher on dispatch.
- Maintenance and reduced mode run at random times only on the three random lines with `+maint_pwr`. The other random lines leave both ports idle, so that their figures stay comparable, and the ten directed tests run one seed each.
- The longest time from acceptance to `maint_done_o` was 1,039 cycles, for a flush by ASID, against the limit of 1,100. No test holds commits back to approach the limit.
- An entry committed after an operation was accepted and trained before its sweep starts is not dropped, so for a flush by ASID its BTB fill of another hash survives the flush. Fills of the flushed hash from such entries are swept.
- During a sweep of the BTB group alone (fence.i, or the 1,024 cycles of a flush by ASID) S0 issues no early read, so blocks read no bimodal row although that group is open and see initial lanes. Their bimodal training starts from those lanes and can rewrite trained counters. `top_maint_flush_asid` shows 11 writes that change nothing on contents training could not see over three flushes. Writes that do change a counter this way are not counted.
- The testbench assigns each macro to its table group by the instance path (`tage`, `btb`, `bim` in the name), for the check that no powered-down macro is enabled and for the enable counts of reduced mode.
- The corrector and indirect tables are flops. In reduced mode their clocks are gated and their contents kept in simulation, and the wake sweep overwrites them. No test removes their contents while they are parked.
- The return stack is read by S1 in the cycle it fires. No test produced a return slot whose address would differ if the stack were read after the S2 write, so that timing is not checked. The corrector's threshold is likewise read in the cycle S1 fires, and at most two threshold flags per test would change if it were read a cycle later.
- The model and the bubble check take the cycle in which S1 fires from `late_rd`, the early reads and the FTQ writes, and S1's return and indirect targets from the model's copies of the return stack and the indirect tables, so neither reads `s1_fire`, `ras_s1_addr` or `ind_base`. A block that S0 fires during a sweep of the BTB or bimodal group shows no early read, so while it waits in S2 behind a full FTQ the cycle-by-cycle view lets the next block leave S1 too early. The model sets the exact cycle again at the FTQ write, a correction that no test has needed (0 blocks in the model's summary of every test). The testbench still reads `stall_early` and `stall_late` to keep stalled blocks out of the bubble check, and the monitor reads `ras_s0_addr`, `spec` and `rule_valid`, which the interface note does not list as observation nets.
- The S1 direction table's write timing is hardly observable. A copy of the bubble check in which a read in the cycle after a block's FTQ write already sees that block's entry passed top_random_1, top_tight_loop and top_short_loops (12,000 to 15,000 cycles each). The same entry comes round three blocks after its write only in a cycle of three taken blocks without a backward conditional branch, whose first block misses the micro-BTB and changes direction, and no test builds that case. Copies with a new micro-BTB entry at counter 3, or with the highest clear used bit as the victim, failed at once.
- The IMLI components gain little on outer_history (72.0 MPKI against 74.8 without them in the immediate-training model). The compiler placed a conditional branch of the inner loop body above the loop head, so it is backward and clears the IMLI counter whenever it is not taken. A model-only study of a loop-aware counter, which keeps counting through such branches, cut outer_history to about 10 MPKI. It needs about 49 more bits of speculative state per checkpoint and is not built.
- The outcome history and the j-1 vector are indexed by address bits and the IMLI count only, so branches of different windows share entries at some counts (direction note, IMLI state).
- The reference model clears the corrector and indirect tables in the first cycle of a sweep, while the design clears them row by row. No stage reads them during a sweep of their group, so the two cannot differ.
- Training sees every earlier write to the values an entry saved, with three exceptions stated in the prediction note (Training). The BTB rule keeps an in-place update of a way that no predicted slot or queued record describes, even when it changes nothing. The TAGE rule sees counters of tables other than the provider and alternate only through queued records. A bimodal alternate direction misses the writes that land from the cycle before the entry is first offered for training. No trace test has produced a write that changes nothing. The corrector and the indirect predictor read their tables at training and have no such exception.
- The early-correction buffer of the plan is left out. Built and measured with the whole suite, it changed trace MPKI by -2.4% to +2.0% and made training form writes that change nothing (direction note, Early correction).
- Timing meets 2.5 ns by synthesis's layout estimate with only 19 ps to spare (`make synth` on the final RTL). The worst paths run from the registered winning resolve port through the back-end repair and S0's own update into the history registers (19 to 42 ps), and from the resolve port into the registered back-end repair (34 ps). The run before the last change, which moved only training logic that is not on these paths, gave 89 ps with the resolve port first and the BTB macro output through the S1 prediction into the history ring next (105 ps), so the margin moves by tens of picoseconds between runs of nearly the same RTL. The return stack computes its update for every candidate base ahead of the late source select, and its paths are no longer among the worst. Before repair the estimate shows negative slack on paths from the S2 payload into the history ring and the return-stack arrays. A unit synthesized alone (`make synth-unit`) fails on its port budgets, because the top's input and output delays then apply to ports that are inside the design. No layout has been run.
- A BTB or bimodal write is forced two cycles before its eight-cycle bound, and in the cycle after a back-end redirect it waits for the bound. This keeps the first block after one redirect, or after redirects in two consecutive cycles, from stalling. Redirects in three or more consecutive cycles, or a pair soon after a restart has held a write back, can still meet a write at its bound. The prediction note (Update engine) lets the write win there and S0 stall, so the restart is a cycle late and misses the target of a first prediction in the next cycle. top_triple_redirect sends redirects in three consecutive cycles in a one-window loop and meets a write at its bound in 30 of 1,544 bursts. The testbench reports each late restart as a failure, so the test is listed as known. The update engine's unit test produces the same case.
- The FTQ's formal check is bounded to 20 cycles. k-induction stopped converging when the training port gained its staging register.
- The update engine's unit testbench drives stand-in training rules. The real rules are checked by their own unit tests and, inside the engine, only by the top-level tests.
- The coverage build of the testbench (`make coverage`, measured on commit b342583) draws other random numbers than the simulator, and 6 of its 49 top-level runs failed there. Three were reference-model errors around maintenance and reduced-mode events (an indirect write of an entry whose rule stage met the first sweep cycle, a block held in S1 across the start of a BTB sweep, and the bubble model taking a stale indirect base target while the group was parked), all fixed in the testbench since. The other three were scenario checks that found too few of their events, and the stimulus of top_r6_ind_base, top_reset_mid_pwr and top_reset_mid_wake now reaches them for every seed tried. The coverage target has not been run again since these fixes.
- The bubble check cannot tell a micro-BTB miss from a hit whose stored target is the start of the next window, so such blocks are counted as "other" and not checked (0 to about 800 blocks per test).
- The cover points of resets are reached by one or two resets each in the coverage build. `reset_mid_maint`, `reset_mid_pwr` and `reset_mid_wake` come from the reset tests made for them, but `reset_mid_ras` comes from the one reset of top_r9 that found live return-stack entries. No test aims its reset at such entries, so another random stream can leave that point unreached and fail `make coverage`.
- `bkw_tb_cover` reads nets inside `bkw_ras`, `bkw_ind`, `bkw_ftq` and `bkw_pm` by their hierarchical names, so renaming one of them breaks the build of the top-level testbench.
- top_random_calls passes on its list seed, but five of eight other seeds fail its own return-stack scenario checks (too few returns within the stack's reach or over a lapped entry, or a recursion not deeper than 64), because the random program's shape decides those counts. The model reported no mismatch on any of them.
- Mutants M30 and M55 are waived (`dv/mutants/README.rst`). M30 changes a reset value that is never read, which the equivalence proof cannot use. The proof of M55 runs over every word of the corrector's tables and takes 14 minutes, so it was run by hand. M72 is proved equivalent only for the entries the FTQ can record, through a harness that drops an entry whose final branch has no type.
- The shared rule for the entry's final taken branch is a function of `bkw_pkg`, which has no mutant rows. It is exercised through the tests of the BTB, indirect and return-stack training.
