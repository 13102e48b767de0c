# Bakewell-BPU

Bakewell-BPU is a decoupled branch prediction unit for an RV64GC out-of-order core. It predicts one 32-byte fetch block per cycle and hands the blocks to the fetch unit through a 48-entry fetch target queue (FTQ). The back end resolves and commits blocks by FTQ index, and committed blocks train the tables in order. The RTL is SystemVerilog, runs on one clock at 400 MHz (2.5 ns) and targets ASAP7 with its fake SRAM macros.

```
             ctx, boot address                 maintenance, power
                   |                                  |
          +--------v-------------------------+   +----v----+
          | S0  PC, micro-BTB, next PC,      |   | bkw_pm  |  sweeps, clock enables
          |     S1 direction table 1K        |   +----+----+
          |     (veto, directions for S1),   |        |
          |     early-table addresses,       |        |
          |     IMLI outcome history read    |        |
          +--------+-------------------------+        |
                   | read                             |
          +--------v---------+   +-------------+      |
          | S1  slots from   |<--| BTB 4K      |<-----+
          |     main and L2  |   +------+------+
          |     ways         |          | victims
          |                  |   +------v------+
          |                  |<--| L2 BTB 4K,  |<------ trigger from the FTQ
          |                  |   | 4 banks,    |
          |                  |   | window 64   |
          |                  |   +-------------+
          |                  |   +-------------+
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
The specification is in `doc/`: `interface.rst` (ports, timing, ordering rules, reset), `prediction.rst` (pipeline, tables, histories, FTQ and training), `direction.rst` and `targets.rst` (TAGE, corrector, IMLI, indirect predictor and return stack), `units.rst` (unit boundaries) and `design_review.rst` (review findings). The measured figures and the known issues are in `doc/results.rst`.

## Release 1.1

This is release 1.1 of Bakewell-BPU. It adds the L2 BTB and its prefetch buffer to release 1.0, with their own tests, proofs, cover points and mutant rows, and the layout of the whole design with the L2's macros. The L2 removes far fewer of the mispredicts of unknown branches than its goal, and, as in release 1.0, the MPKI target is missed on one trace and the next-cycle restart in one directed test. A flush by ASID can leave one branch in two BTB ways, and a directed test shows it. The layout meets timing at both corners, and the routed netlist is proved equal to the RTL unit by unit. Each miss, each failing test and every limit of the verification is described in `doc/results.rst` (Known issues).

### Since release 1.1

Three faults of the released block are fixed. The main-BTB tag folds in `pc[22:15]`, so set and tag name one window of any aligned 8 MiB region and the windows of a program that fits such a region no longer predict each other's branches. An entry whose BTB read a sweep voided carries a mark and trains no BTB way, so a flush by ASID no longer loses or doubles a kept branch. The testbench computes every rule and hash with its own package, written from the specification, so a fault in the design package's functions now shows as a mismatch. The figures that moved are given below (After release 1.1) and in `doc/results.rst` (Faults of the released block).

The L2 BTB was then reworked. Its prefetch buffer, region reads and maintenance epoch are gone. While an activity window of 64 blocks is open, S0 reads the L2 beside the main BTB, S1 takes the block's slots from the four main and four L2 ways, and training moves the resolved L2 slots back into the main BTB. Victims come from older queued records or from reads of the set, and a fill is no longer held back for its victim. On the full runs of the two large-footprint traces the L2 now removes 24.5% and 28.3% of the mispredicts of branches unknown to the main BTB, against its goal of a third (L2 BTB below, and `doc/results.rst`, L2 BTB).

## Features

| feature | state |
|---|---|
| three-stage prediction pipeline, S1 and S2 overrides, back-end redirect with restore in the next cycle | built |
| 48-entry FTQ with two resolve ports, two commit ports, truncation and trap rules, saved table values kept current with landed writes | built |
| 32-entry micro-BTB with direction counters and not-recently-used replacement, 4,096-entry 4-way BTB with short and long target ways and replacement by branch offset | built |
| 1,024-entry S1 direction table that vetoes micro-BTB hits in S0 and gives S1 the final directions S2 gave last in the same context | built |
| 8K-entry bimodal table with shared hysteresis | built |
| 1,024-bit global history ring, path history, folded registers for every table, IMLI counter and j-1 vector | built |
| update engine with two training stages, a 16-entry training queue, bank steering and forced writes | built |
| post-reset sweep and clock enables of the table groups | built |
| eight-table TAGE with use-alternate, throttled allocation and paced aging | built |
| statistical corrector with bias, four global-history tables, IMLI-SIC and IMLI-OH, adaptive threshold and S2 override, IMLI outcome history | built |
| indirect predictor with base, four tagged tables and a region table, all read with the early tables, final target in S1 | built |
| repairing return stack, 64 linked speculative entries with depth check, 32 committed entries, checkpointed in every FTQ entry | built |
| maintenance operations (flush all, flush by ASID with an ASID-selective BTB sweep, fence.i) with the drain of committed entries | built |
| reduced mode that parks the tagged TAGE, corrector, indirect and L2 groups (no enable reaches a parked macro, queued writes dropped), gates their clocks and sweeps them at wake, with the four-phase power handshake | built |
| power-down of the tagged TAGE, corrector, indirect and L2 memories in reduced mode | not built, no memory is powered down (known issues) |


Software does not address the unit. It is controlled through the maintenance port, driven by the back end on fence.i and address-space flushes, so the block has no software-visible register and no register header.

### L2 BTB

| feature | state |
|---|---|
| 4,096-entry L2 BTB in four banks, its set a remap of the main BTB's set and tag, written with the main BTB's victims through an 8-entry queue, each victim within a bound of cycles | built |
| activity window of 64 blocks, loaded by a taken branch the block did not know and by every block with an L2 slot, during which S0 reads the L2 beside the main BTB | built |
| S1 slots chosen from the four main and four L2 ways, a main way winning at the same offset, and the slot's source kept in the FTQ | built |
| moves of resolved L2 slots into the main BTB at training, not-taken conditionals included, in one row write with the final taken branch | built |
| victims taken from older queued records or from row reads after the record was formed, never holding a fill back | built |

## Storage

The bits are counted from the parameters in `rtl/bkw_pkg.sv` and the entry formats of the units.

| structure | organization | bits |
|---|---|---|
| main BTB | 4,096 entries, tag 8, privilege 2, ASID hash 4, offset 4, type 3, compressed 1, target bits 12:1 (ways 0 and 1) or 20:1 (ways 2 and 3) | 155,648 |
| tagged TAGE | 8 tables of 2,048 entries, counter 3, useful 1, tags 7 to 10 | 204,800 |
| bimodal | 8,192 prediction bits and 2,048 hysteresis bits | 10,240 |
| corrector | 2,560 counters of 5 bits | 10,240 |
| IMLI outcome history | 256 entries of 1 bit | 256 |
| indirect | base 64 entries of 27 bits, four tagged tables of 64 entries of 37 bits, region table 16 entries of 18 bits | 11,488 |
| return stack | 64 speculative entries of 50 bits, 32 committed entries of 38 bits (path state, not counted with the tables) | 4,416 |
| S1 direction table | 1,024 entries of 12 bits: valid 1, tag 8, directions 2, stable 1 (not counted with the tables, because it holds copies of S2's final directions) | 12,288 |
| total of the tables | | 392,672 (47.9 KB) |
| total with the return stack and the S1 direction table | | 409,376 (50.0 KB) |

The tagged indirect entries carry a valid bit, so that a swept entry with tag 0 does not hit, which adds 256 bits (target note). The corrector, the outcome history, the indirect tables and the return stack are below the macro threshold and are built from flops. The S1 direction table is above it and is built from flops too, because S0 reads it twice in the cycle of the lookup. The FTQ, with 48 entries of 1,122 bits (`bkw_ftq_entry_t`, 53,856 flops), is not counted with the tables. Of each entry, the corrector's metadata takes 33 bits, the indirect metadata 6 bits, and the checkpoint 16 bits of j-1 vector and 18 bits of return-stack pointers.

### L2 BTB

The L2 BTB is built from macros. The totals above leave it out.

| structure | organization | bits |
|---|---|---|
| L2 BTB | 4,096 entries, 4 ways, tag 8, privilege 2, ASID hash 4, offset 4, type 3, compressed 1, long flag 1, target 20 | 176,128 |
| total of the tables with the L2 BTB | | 568,800 (69.4 KB) |
| total with the return stack, the S1 direction table and the L2 BTB | | 585,504 (71.5 KB) |

## Build and test

```
make lint         # Verilator -Wall and slang on the shipped file list
make elab         # elaboration check: no latch outside the clock gates, no loop, undriven or multiply driven net
make test         # unit and top-level tests, then the summary line
make test-full    # every trace program to its end, with the branch report (not run in CI)
make traces       # branch traces of dv/tests/cases (gcc-riscv64-unknown-elf, qemu-user)
make mutants      # deliberate one-line faults in copies of the RTL, each against its test
make formal       # SymbiYosys proofs of the FTQ, the update engine, the return stack, the sweep controller and the L2 BTB
make coverage     # Verilator line and branch coverage, and the cover points
make synth        # full-design synthesis with the units kept as modules, and timing (not run in CI)
make synth-equiv  # equivalence of the synthesized netlist and the RTL, unit by unit (not run in CI)
make pnr          # make synth, make pnr-layout and make pnr-check in turn, timed as a whole (not run in CI)
make pnr-layout   # layout of the synthesized netlist, every stage redone, timed at the WC and BC corners (not run in CI)
make pnr-check    # check of the layout reports: slack at both corners, open nets, router DRC, macro count, new unit ports (not run in CI)
make pnr-equiv    # equivalence of the routed netlist and the RTL, unit by unit (not run in CI)
make gate-test    # top_random_1 on the synthesized (or, with GATE_NETLIST, the routed) netlist, compared with the RTL in every cycle (not run in CI)
make gate-reset   # power-up of the synthesized (or, with GATE_NETLIST, the routed) netlist from unknown state (not run in CI)
```

`.ci/run` installs the packages it needs and runs lint, elab, test, coverage, mutants and formal, with one job per core. `make test-full`, `make synth` and the layout and gate-level targets are run by hand, and `make test-full` takes about five minutes on two jobs. The commands of the simulator, the synthesis tool and the layout and equivalence tools are kept in `tools/`, and `tools/README.rst` says which tool runs each step.

Spike is not packaged for this platform, so the traces come from qemu-user, the nearest instruction-set simulator that is. Its execution log is turned into a branch trace by `dv/scripts/make_trace.py`.

## Results

Figures come from the logs of one `make test` run of the release 1.1 RTL, in a clean clone with CI's settings (commit eb260af), except where another target is named. The trace suite is the five programs of `dv/tests/cases` that the requirement's targets name, and suite figures pool them. The two large-footprint traces of the L2 have their own table. `doc/results.rst` gives the per-trace figures, the bubble causes, the layout and the known issues.

| target (requirement) | measured | make target |
|---|---|---|
| predictions and table writes agree with the reference model | 0 mismatches in 82 of the 85 top-level runs that run the model. top_triple_redirect reports its 30 late restarts, and top_bim_keep_flush_asid_3 and top_l2_victim_held one mismatch each (known issues) | `make test` |
| bubbles per taken branch, suite average at most 0.6 | met: 0.545 over the trace suite, counting every bubble after any block against the taken blocks (per trace 0.31 to 0.72). The bubbles after taken blocks alone give 0.268. S2 overrides give 0.422 of the 0.545 and S1 overrides 0.112 | `make test` |
| micro-BTB hit 0, main-BTB hit at most 1, override at most 2 bubbles | checked on every block without a stall whose reads the check could follow, in all 85 top-level runs that run it (827,539 taken and 505,177 not-taken blocks, none skipped), with the bounds and the micro-BTB hit as the interface note (Bubbles) defines them, against exact models of the micro-BTB, its veto and the S1 direction table. No block differed from its cause, no S1 or S2 redirect was unwarranted or missing | `make test` |
| conditional MPKI within 4% of the immediate-training model on every trace, judged on the full runs | missed on recursion (1.042) and dispatch (1.068), met on the other three traces (nested_loops 1.005, outer_history 0.985, random_branches 0.977) | `make test-full` |
| the same ratio on the cut runs of CI | recursion 1.042 (a full run there too), nested_loops 1.025, outer_history 0.985, dispatch 1.069, random_branches 0.982 | `make test` |
| first prediction after a mispredict in the next cycle, return stack restored | missed in 30 of 1,547 bursts of redirects in three consecutive cycles (top_triple_redirect, known issues). No late restart in any other test that passes, and the return-stack state compared after every back-end redirect | `make test` |
| tagged reads only for blocks with a conditional branch | 0 tagged reads for other blocks | `make test` |
| tagged writes at most 0.3 per committed conditional branch (macro column enables) | 0.264 over the trace suite (per trace 0.04 to 0.33) | `make test` |
| no powered-down macro enabled, maintenance done within 1,100 cycles | no enable of a parked macro in any test (the macros are parked, not powered down), longest acceptance to done 1,057 cycles (flush by ASID with commits held back, top_maint_held) | `make test` |
| formal checks at small sizes | 15 of 15 jobs pass (`dv/formal/README.rst`): FTQ proved by property-directed reachability at 6 entries, update engine by k-induction at 4 records in 5 slots, return stack by k-induction at 16 speculative and 8 committed entries with at most 4 blocks held, sweep controller by k-induction at full size, L2 BTB (epoch rule, victim queue order and bound) by k-induction at full size and prefetch buffer (epoch rule) by k-induction at 32 records. The indirect predictor has no harness | `make formal` |
| line and branch coverage at least 90%, and every cover point of `dv/coverage/cover_points.txt` reached | 99.8% of lines (1,848 of 1,852) and 99.3% of branches (807 of 813), with all 87 cover points reached, in the clean clone. Of the 85 top-level runs, five known-issue runs end on a failed check and write no coverage data, so the line and branch figures come from the other 80 | `make coverage` |
| mutants killed or proved equivalent | 62 killed, 12 proved equivalent and 1 waived (M30) of 75 rows. M31 was missing from the table of the clean clone, so its row was run alone on the same commit, and the other 74 rows come from the clean clone | `make mutants` |
| 400 MHz at the ASAP7 slow corner | met by synthesis's layout estimate with 5.3 ps to spare, 739,574 cells, 135,614 um2, with the units and the L2 BTB kept as modules. The worst path runs from the FTQ's repair-port register into S1's block register | `make synth` |
| layout at both corners, no negative slack | met: every net routed (831,327 nets), 0 router DRC violations, no new unit port. WC setup +18.5 ps and hold +12.7 ps, BC setup +427.9 ps and hold +8.4 ps. Die 480 x 480 um as in release 1.0, 144,145 um2 of cells and macros (65.3% of the core), 831,201 cells without fillers and taps, 88 macros (8 fakeram7_256x34, 24 fakeram_256x64 of which 16 are the L2's, 56 fakeram_512x8), 35.6 min for the layout on 6 cores | `make synth`, then `make pnr-layout` and `make pnr-check`, the steps of `make pnr` |
| routed netlist equal to the RTL | met: all 16 proofs pass, the 15 units (the L2 BTB among them) against their RTL and the top against the RTL with the units as black boxes (`bkw_pred_pipe` and `bkw_pm` whole). Each unit is proved without the output bits that nothing outside it reads (3,115 bits in all, the same in both netlists, `dropped.txt` of each proof), and the top proof ties 369 unit input bits that the layout left without a source, and that their units do not read, to their sources in the synthesized netlist (`ties.txt`). The synthesized netlist passes the same 16 proofs | `make pnr-equiv`, `make synth-equiv` |
| synthesized netlist passes a top-level test, and leaves reset from unknown state with every control output known | top_random_1 passes with the netlist driving the testbench and its outputs equal to the RTL's in every cycle (467,479 checks), and fetch valid, maintenance ready and done and power acknowledge are known in every cycle of reset and the 1,500 after it, on the synthesized and on the routed netlist | `make gate-test`, `make gate-reset` (with `GATE_NETLIST` for the routed one) |

### After release 1.1

Measured on the current RTL: the three fixes of the released block, the reworked L2 BTB, the restart rule of the update engine and the changes of structure below. The test figures, those of the L2 BTB table below included, come from one `make test` run and the full-run figures from one `make test-full` run, both in a clean clone of commit 6e1cc6f. The coverage, mutant and formal figures come from `.ci/run` in a clean clone of commit ba3c230 with CI's settings, whose `make test` gave the same suite and trace figures, and the synthesis, layout, equivalence and gate-level figures from `make pnr`, `make synth-equiv`, `make pnr-equiv`, `make gate-test` and `make gate-reset` in a clean clone of commit 5cf253a. The RTL of 6e1cc6f differs from that of the two later commits only in a bound check that synthesis does not read, and `make synth` gives the same netlist, byte for byte, for both.

The update engine lands the oldest BTB and bimodal write in every back-end redirect cycle, and holds early writes below their bound from the redirect until S0 fires, so that a run of redirects in consecutive cycles counts as one restart. Two changes of structure, with the same behaviour in every cycle, give synthesis margin: the history forms the step of an S1 redirect beside the other update and picks between them last, and the FTQ compares a resolved target with the window of every entry in parallel for the IMLI increment. The update engine reads its queue by slot number through decoded multiplexers, which give zeros past the 17 slots where an indexed read gave an unknown value, so that its netlist can be proved equal to the RTL (design review, F8). The layout keeps the netlist's inverters during global placement and lets only the repair after global routing rebuild logic, so that every unit keeps the signals of its ports (F7, F9).

| target (requirement) | measured | make target |
|---|---|---|
| conditional MPKI within 4% of the immediate-training model on every trace, judged on the full runs | missed on dispatch (1.046, 1.074 against 1.027 MPKI), met on the other four traces (nested_loops 1.002, outer_history 1.004, recursion 0.986, random_branches 0.988). Pooled over the seven full runs, the two large-footprint traces among them, the ratio is 1.015 | `make test-full` |
| the same ratio on the cut runs of CI | nested_loops 1.011, outer_history 1.004, recursion 0.986, dispatch 1.047, random_branches 0.989 | `make test` |
| bubbles per taken branch, suite average at most 0.6 | met: 0.529 over the five traces (0.430 over the seven traces with the two large-footprint ones, and 0.438 over the seven full runs). The bubble check found every block within the bound of its cause, in the full runs too (813,697 blocks, none skipped) | `make test`, `make test-full` |
| tagged writes at most 0.3 per committed conditional branch | 0.225 over the seven traces (per trace 0.03 to 0.33), and 0.223 over the seven full runs (per trace 0.026 to 0.327) | `make test`, `make test-full` |
| tagged reads only for blocks with a conditional branch, L2 slots included | 0 tagged reads for other blocks | `make test` |
| first prediction after a mispredict in the next cycle | a run of redirects in consecutive cycles counts as one restart, and top_triple_redirect (1,544 bursts) and top_restart_burst (573 bursts) restart every block in the next cycle. Missed from the third restart within one unbroken backlog of early writes in S0's bank, whatever the spacing of the redirects, by one cycle for each record of the backlog at its bound, up to 54 cycles by the update engine's rule (known issues). Late restarts: 209 of 5,499 by up to 9 cycles in top_alternate_redirects (redirects two cycles apart), 6 of 2,073 by up to 3 in top_redirect_bursts_1, 117 of 3,118 by up to 27 in top_spaced_redirects (3 to 7 apart), 42 of 1,651 and 11 of 1,513 by up to 29 and 21 in top_spaced_bursts_1 and _2 (3 to 12 apart), and 128 of the 129 third restarts by up to 49 in top_restart_longest, which aims at the limit. The full burst runs restart late 2 of 16,289 and 7 of 17,622 times by up to 7 and 6 cycles (full_redirect_bursts_1 and _2), and 126 of 8,393 and 258 of 12,037 times by up to 26 and 27 cycles (full_spaced_bursts_1 and _2). Every late restart of these runs came at the third or a later redirect of its burst | `make test`, `make test-full` |
| predictions and table writes agree with the reference model | 0 mismatches in every top-level run that runs the model but the six that report their late restarts as mismatches, top_alternate_redirects, top_redirect_bursts_1, top_spaced_redirects, top_spaced_bursts_1 and _2 and top_restart_longest (known issues). The seven full trace runs give 0 mismatches, and the four full burst runs report only their late restarts | `make test`, `make test-full` |
| line and branch coverage at least 90%, and every cover point reached | 99.8% of lines (1,912 of 1,916) and 99.5% of branches (753 of 757), with all 83 cover points reached | `make coverage` |
| mutants killed or proved equivalent | 71 killed, 11 proved equivalent and 2 waived (M30, M117) of 84 rows | `make mutants` |
| formal checks at small sizes | 13 of 13 jobs pass | `make formal` |
| 400 MHz at the ASAP7 slow corner | met by synthesis's layout estimate with 18.1 ps to spare, 750,834 cells, 137,110 um2. The worst path runs from the FTQ's repair-port register into S1's block register | `make synth` |
| layout at both corners, no negative slack | met: every net routed (846,994 nets), 0 router DRC violations, no new unit port. WC setup +37.0 ps and hold +22.3 ps, BC setup +407.2 ps and hold +19.4 ps. Die 480 x 480 um, 146,551 um2 of cells and macros (66.4% of the core), 846,949 cells without fillers and taps, 88 macros, 31.6 min for the layout on 6 cores | `make synth`, `make pnr-layout`, `make pnr-check` |
| routed netlist equal to the RTL | met: all 16 proofs of the routed netlist pass, and all 16 of the synthesized one, the 15 units against their RTL and the top against the RTL with the units as black boxes (`bkw_pred_pipe` and `bkw_pm` whole). The top proof ties the 6,981 unit input bits that their units do not read to their synthesized sources (316 on nets without a source and 6,665 detached from driven nets) and keeps 113 behind other logic compared | `make pnr-equiv`, `make synth-equiv` |
| routed and synthesized netlists pass a top-level test, and leave reset from unknown state with every control output known | met on both netlists: top_random_1 passes with the netlist driving the testbench and its outputs equal to the RTL's in every cycle (472,076 checks), and fetch valid, maintenance ready and done and power acknowledge are known in every cycle of reset and the 1,500 after it (3,010 checks). On the routed netlist top_random_2, top_random_3 and top_stress pass as well | `make gate-test`, `make gate-reset`, each also with `GATE_NETLIST` set to the routed netlist, and `GATE_TESTS` for the three further runs |

### L2 BTB

| target | measured | make target |
|---|---|---|
| the L2 removes at least a third of the mispredicts of branches unknown to the main BTB on both large-footprint traces, against the model without the L2 | missed after two attempts: 0.245 on trace_large_spread and 0.283 on trace_large_footprint on the full runs, where the model with the L2 removes 0.298 and 0.360. The cut runs give 0.167 and 0.176 (0.241 and 0.264 in the model). At the cut, 53% and 64% of the mispredicts that the model with the L2 still makes are first executions, and most of the rest lost their L2 way to another victim (known issues) | `make test-full`, `make test` |
| MPKI ratio on the two L2 traces | trace_large_spread 1.026, trace_large_footprint 1.032 on the full runs (1.032 and 1.036 on the cut runs) | `make test-full`, `make test` |
| L2 activity per 1,000 instructions on the full run of trace_large_spread | 106.7 triggers, 879.0 window loads by an L2 slot, 2,143.9 L2 reads, 3.8 reads given up to a victim, 558.1 blocks with L2 slots, 62.9 moves, 104.9 victims written, 50.5 lost, none dropped. `doc/results.rst` (L2 BTB) gives every trace's figures from the cut runs | `make test-full` |
| every queued victim written within its bound | proved for the shipped queue with several victims taken in a cycle and the read-yield rule (l2btb_bound), and checked in every simulation by an assertion, which counts no cycle in which the L2 group is closed. top_l2_park_victim_bound parks the L2 in the bound cycle of 37 unwritten head victims, and each is cleared, not written | `make formal`, `make test` |

## Known issues

Each is described, with its cause and figures, in the results note (Known issues).

- The L2 BTB removes 24.5% and 28.3% of the mispredicts of branches unknown to the main BTB on the full runs of trace_large_spread and trace_large_footprint (16.7% and 17.6% on the cut runs) against the goal of a third. Its capacity limits it, and the unit loses about a third of its victims because fills are never held back for their reads.
- The MPKI ratio misses 4% on dispatch (1.046 on the full run, 1.047 on the cut run). The branch report of the full run puts 7 of the 12 mispredicts that only the unit makes in its allocation class, and the model makes 8 that the unit does not.
- The first block after a back-end redirect issues late from the third restart within one unbroken backlog of early-table writes in S0's bank, whatever the spacing of the redirects, by one cycle for each record of the backlog at its bound and up to 54 cycles (prediction note, Update engine). Seven known tests of `make test` and four full runs of `make test-full` measure it (After release 1.1).
- top_full_window, the directed test built from dispatch's costliest branch, fails on training delay after each eviction from its full BTB set.
- No rule removes a BTB way that predicts a branch at a plain instruction. With the folded tag, windows alias only across aligned 8 MiB regions or across contexts of equal privilege and ASID hash, and no trace of the suite shows an aliased redirect.
- Reduced mode powers no memory down. The block has no switched supply and no isolation, the PDK has no power switch cell, and the ASAP7 macros have no power-down pin, so the RAM wrapper's power-down input reaches no cell of the netlist. Reduced mode saves the clock and access power of the parked groups but not their leakage, and the power controller must keep the block powered.
- Three of the new L2 tests missed their matching fault on a copy of the design and were strengthened, but not run on those copies again, and the scoreboard does not flag a victim that is lost although a read reached it (results note, Verification limits).
