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
| 32-entry micro-BTB with direction counters and not-recently-used replacement, 4,096-entry 4-way BTB with short and long target ways and replacement by branch offset | built |
| 1,024-entry S1 direction table that vetoes micro-BTB hits in S0 and gives S1 the final directions S2 gave last in the same context | built |
| 8K-entry bimodal table with shared hysteresis | built |
| 1,024-bit global history ring, path history, folded registers for every planned table, IMLI counter and j-1 vector | built |
| update engine with two training stages, a 16-entry training queue, bank steering and forced writes | built |
| post-reset sweep and clock enables of the table groups | built |
| eight-table TAGE with use-alternate, throttled allocation and paced aging | built |
| statistical corrector with bias, four global-history tables, IMLI-SIC and IMLI-OH, adaptive threshold and S2 override, IMLI outcome history | built |
| indirect predictor with base, four tagged tables and a region table, all read with the early tables, final target in S1 | built |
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
make formal    # SymbiYosys proofs of the FTQ, the update engine, the return stack and the sweep controller
make coverage  # Verilator line and branch coverage, and the cover points
make synth     # full-design synthesis with the units kept as modules, and timing (not run in CI)
make synth-equiv # equivalence of the synthesized netlist and the RTL, unit by unit (not run in CI)
make pnr       # synthesis, then layout at the WC and BC corners and the check of its reports (not run in CI)
make pnr-equiv # equivalence of the routed netlist and the RTL, unit by unit (not run in CI)
make gate-test # top_random_1 on the synthesized (or, with GATE_NETLIST, the routed) netlist, compared with the RTL in every cycle (not run in CI)
make gate-reset # power-up of the synthesized netlist from unknown state (not run in CI)
```

`.ci/run` installs the packages it needs and runs lint, elab, test, coverage, mutants and formal, with one job per core. `make test-full`, `make synth` and the layout and gate-level targets are run by hand, and `make test-full` takes about ten minutes on five jobs. The commands of the simulator, the synthesis tool and the layout and equivalence tools are kept in `tools/`, and `tools/README.rst` says which tool runs each step.

The layout is the stock OpenROAD-flow-scripts flow for ASAP7, run on the synthesized netlist with the settings of `syn/config.mk` and the constraints of `syn/bkw_bpu.sdc`, and timed at the WC and BC corners. The whole design is laid out on one die of 480 by 480 um, because the whole flow finishes in under an hour, so no unit is laid out alone. Synthesis keeps each unit of the top (`SYNTH_UNITS` in `tools/synth.mk`) as a module with the ports of its text, and the layout keeps these modules and their ports, so that the routed netlist can be proved equal to the RTL one unit at a time, with the top proved over the units as black boxes (`make pnr-equiv`). A proof of the whole routed design had ended twice without an answer. `syn/pre_floorplan.tcl` holds the nets at the unit ports while the floorplan removes dead logic, and keeps the hold on those without a load, so about 38,000 cells that drive unit outputs which nothing reads stay in the layout. Recovery and removal checks are cut until placement has buffered the reset net (`syn/pre_floorplan.tcl`, `syn/pre_cts.tcl`). The port delays refer to a virtual clock that follows our own clock tree from clock tree synthesis on, so the budgets hold between registers on like trees. `syn/final_corners.tcl` writes the slack of each corner, the open nets, the area and the cell usage, and `make pnr` fails unless every net is routed, the router reports no DRC violation and no setup or hold slack is negative.

Spike is not packaged for this platform, so the traces come from qemu-user, the nearest instruction-set simulator that is. Its execution log is turned into a branch trace by `dv/scripts/make_trace.py`.

## Results

Figures come from the logs of one `make test` run on the final RTL, in a clean clone with CI's settings, (top-level tests of `dv/tests/top.list`, `METRIC` lines, the reference model's summary and the suite figures that `dv/scripts/suite_metrics.py` prints at its end), except where another target is named. The trace suite is the five programs of `dv/tests/cases`. nested_loops, dispatch and random_branches are cut at 60,000 instructions in `make test`, and `make test-full` runs every program to its end. Suite figures pool the five traces.

| target (requirement) | measured | make target |
|---|---|---|
| predictions and table writes agree with the reference model | 0 mismatches in 59 of the 60 top-level tests that run the model. top_triple_redirect reports its 30 late restarts (known issues) | `make test` |
| bubbles per taken branch, suite average at most 0.6 | met: 0.549 over the trace suite, counting every bubble after any block against the taken blocks (per trace 0.31 to 0.72). The bubbles after taken blocks alone give 0.271. S2 overrides give 0.430 of the 0.549 and S1 overrides 0.112 | `make test` |
| micro-BTB hit 0, main-BTB hit at most 1, override at most 2 bubbles | checked on every block without a stall in all 60 top-level tests (540,235 taken and 232,158 not-taken blocks), with the bounds and the micro-BTB hit as the interface note (Bubbles) defines them, against exact models of the micro-BTB, its veto and the S1 direction table. No block differed from its cause, no S1 or S2 redirect was unwarranted or missing, and S0's next PC always matched the micro-BTB model | `make test` |
| conditional MPKI within 4% of the immediate-training model on every trace, judged on the full runs | missed on recursion (1.042), met on the other four traces (nested_loops 1.005, outer_history 0.985, dispatch 1.034, random_branches 0.969). Suite 38.24 MPKI against 38.86 | `make test-full` |
| the same ratio on the cut runs of CI | recursion 1.042 (a full run there too), nested_loops 1.025, outer_history 0.985, dispatch 1.034, random_branches 0.968 | `make test` |
| first prediction after a mispredict in the next cycle, return stack restored | missed in 30 of 1,547 bursts of redirects in three consecutive cycles (top_triple_redirect, known issues). No late restart in any other test, and the return-stack state compared after every back-end redirect | `make test` |
| tagged reads only for blocks with a conditional branch | 0 tagged reads for other blocks | `make test` |
| tagged writes at most 0.3 per committed conditional branch (macro column enables) | 0.268 over the trace suite (per trace 0.04 to 0.35), 0.275 over the full runs | `make test`, `make test-full` |
| no powered-down macro enabled, maintenance done within 1,100 cycles | no enable of a parked macro in any test, longest acceptance to done 1,057 cycles (flush by ASID with commits held back, top_maint_held) | `make test` |
| formal checks at small sizes | 10 of 10 jobs pass (`dv/formal/README.rst`): FTQ proved by property-directed reachability at 6 entries, update engine by k-induction at 4 records in 5 slots, return stack by k-induction at 16 speculative and 8 committed entries with at most 4 blocks held, sweep controller by k-induction at full size. The indirect predictor has no harness | `make formal` |
| line and branch coverage at least 90%, and the test plan's cover points | 99.7% of lines (1,594 of 1,599) and 99.7% of branches (645 of 647) from the 60 top-level runs, with all 69 cover points reached, in a clean clone of the final RTL, which CI measures. The two known-issue runs (top_full_window, top_triple_redirect) end on a failed check and write no coverage data, so they add nothing to the figures | `make coverage` |
| mutants killed or proved equivalent | 55 killed, 9 proved equivalent and 2 waived (M30, M55) of 66 rows, in a clean clone of the final RTL | `make mutants` |
| 400 MHz at the ASAP7 slow corner | met by synthesis's layout estimate with 21.3 ps to spare, 679,841 cells, 116,679 um2, with the units kept as modules. The worst path runs from the BTB's read register through the S1 prediction into the global history ring | `make synth` |
| layout at both corners, no negative slack | met: every net routed (771,986 nets), 0 router DRC violations. WC setup +28.6 ps (a port path) and hold +47.4 ps, BC setup +446.3 ps and hold +10.0 ps. Die 480 x 480 um, 125,500 um2 of cells and macros (56.8% of the core), 772,645 cells without fillers and taps, 72 macros (8 fakeram7_256x34, 8 fakeram_256x64, 56 fakeram_512x8), 35.7 min for the flow on 8 cores, with the units kept as modules | `make synth`, `make pnr-layout`, `make pnr-check` |
| routed netlist equal to the RTL | failed: 10 of the 15 unit proofs pass (`bkw_pred_pipe`, `bkw_ubtb`, `bkw_s1_dir`, `bkw_hist`, `bkw_ras`, `bkw_btb`, `bkw_bimodal`, `bkw_sc`, `bkw_imli`, `bkw_pm`), four of them without 1 to 9 output bits that have no source and no reader. `bkw_tage` and `bkw_ftq` are refused because the layout gave each a new port, the top proof is refused for the same ports, and `bkw_ind` and `bkw_update` end as not equivalent (known issues). The synthesized netlist passes all 15 proofs | `make pnr-equiv`, `make synth-equiv` |
| synthesized netlist passes a top-level test, and leaves reset from unknown state with every control output known | top_random_1 passes with the netlist driving the testbench and its outputs equal to the RTL's in every cycle, and fetch valid, maintenance ready and done and power acknowledge are known in every cycle of reset and the 1,500 after it, on the synthesized and the routed netlist of the final RTL | `make gate-test`, `make gate-reset` |

| trace | instructions | MPKI | MPKI, immediate training | ratio | MPKI, immediate training without IMLI | return MPKI (immediate) | indirect MPKI (immediate) | bubbles per taken branch | tagged columns per branch |
|---|---|---|---|---|---|---|---|---|---|
| nested_loops | 59,995 | 41.7 | 40.7 | 1.03 | 54.8 | 0.00 (0.00) | 0.00 (0.00) | 0.72 | 0.32 |
| outer_history | 36,817 | 70.9 | 72.0 | 0.99 | 74.8 | 0.03 (0.03) | 0.00 (0.00) | 0.70 | 0.32 |
| recursion | 50,796 | 10.3 | 9.9 | 1.04 | 10.0 | 2.05 (2.01) | 0.00 (0.00) | 0.44 | 0.12 |
| dispatch | 59,996 | 1.5 | 1.5 | 1.03 | 3.3 | 4.27 (6.68) | 13.3 (13.4) | 0.31 | 0.04 |
| random_branches | 59,996 | 68.1 | 70.4 | 0.97 | 79.9 | 0.00 (0.00) | 0.00 (0.00) | 0.61 | 0.35 |

The immediate-training model leaves untrained the trace records that the design could not train during its post-reset sweep (prediction note, Accuracy baseline). The column without IMLI comes from the same model with the IMLI-SIC and IMLI-OH counters left out of the sum and out of training. Return and indirect MPKI count mispredicted returns and indirect jumps and calls, with the immediate-training model's figure in parentheses. In that model every call is trained before the next block, so no speculative entry is live and returns come from the committed array alone. The bubble column counts the bubbles after every block against the taken blocks, as the suite figure does.

Bubbles per taken branch by the cause of the block they follow, and S2 overrides by reason (`make test`):

| trace | micro-BTB | S1 override | S2 override | stalled | S2 overrides: TAGE against the micro-BTB keep rule | TAGE against a vetoed hit | TAGE against bimodal | TAGE against the S1 table | corrector | indirect | to not taken |
|---|---|---|---|---|---|---|---|---|---|---|---|
| nested_loops | 0.000 | 0.060 | 0.660 | 0.001 | 4,717 | 114 | 491 | 323 | 2,539 | 0 | 5,073 |
| outer_history | 0.000 | 0.080 | 0.619 | 0.000 | 3,100 | 509 | 338 | 973 | 1,509 | 0 | 3,837 |
| recursion | 0.000 | 0.170 | 0.268 | 0.001 | 592 | 13 | 152 | 486 | 111 | 0 | 930 |
| dispatch | 0.000 | 0.210 | 0.081 | 0.019 | 320 | 17 | 155 | 493 | 264 | 0 | 978 |
| random_branches | 0.000 | 0.047 | 0.551 | 0.006 | 3,778 | 397 | 1,009 | 791 | 2,506 | 0 | 4,516 |
| suite | 0.000 | 0.112 | 0.430 | 0.007 | 12,507 | 1,050 | 2,145 | 3,066 | 6,929 | 0 | 15,334 |

Before this work the suite figure was 0.74. The micro-BTB's direction counter and replacement, the S1 direction table and the early tagged indirect read brought it to 0.64, and the veto to 0.55. S2 never changes a target now, so the indirect column is zero.

| trace | vetoed hits | confirmed by S2 | overturned by S2 | taken at another branch | not vetoed, entry not stable | not vetoed, after a redirect |
|---|---|---|---|---|---|---|
| nested_loops | 499 | 235 | 177 | 87 | 1,898 | 41 |
| outer_history | 2,529 | 1,459 | 834 | 236 | 2,648 | 103 |
| recursion | 1,153 | 1,110 | 37 | 6 | 310 | 1 |
| dispatch | 329 | 299 | 17 | 13 | 139 | 0 |
| random_branches | 950 | 208 | 488 | 254 | 2,989 | 65 |
| suite | 5,460 | 3,311 | 1,553 | 596 | 7,984 | 210 |

## Known issues

Each line is a missed target or a weakness found by a test, a probe or by reasoning.

- The MPKI ratio misses the 4% target on recursion (1.042 in `make test-full` and in `make test`, 10.30 against 9.88 MPKI). It met the target (1.008) before the bubble changes, which moved the timing of training. `+branch_report` splits the mispredicts that only the unit makes on recursion by cause: allocation 55, training delay 33, write rule 21, writes still queued 6, other 11. The largest class comes from the TAGE allocation LFSR, which steps per attempt, so the unit and the model choose differently once their attempts drift apart. Stepping it once per trained branch met the target on recursion (1.000) but missed it on nested_loops (1.041) and made the suite worse (38.35 against 38.24 MPKI), so it was not kept, and a rule by row-index parity was worse still (direction note, Allocation choice). The baseline itself moves by several percent over LFSR seeds (recursion 9.39 to 10.26 MPKI).
- The MPKI ratio reaches 1.13 on the directed corrector tests, 1.38 on the directed tests that switch context, reset or reuse wrong-path indices, and 8.6 on top_stale_train (39 MPKI, commits delayed on purpose). The baseline does not model those events. The target applies to the trace suite.
- top_full_window, the directed test built from dispatch's costliest branch, fails and is listed as known. Its branch shares a window with four returns, so each pass over them evicts it, and when it is next taken twice in a row the second occurrence is predicted before the fill of the first has landed. The branch report puts these mispredicts under training delay and queued writes. Neither the TAGE nor the BTB choice can remove them, because the unit trains only at commit.
- The offset rule of BTB replacement makes two returns of dispatch's four-function window share a victim way, and they evict each other on every pass. Return MPKI on the full dispatch run rose from 1.68 to 4.33, while its conditional MPKI fell from 2.09 to 1.05 (`make test-full`, direction note, Allocation choice).
- The causes of the branch report are judged in the monitor's model when the unit trains the entry. `allocation` and `write_rule` name the first difference found, not a proven cause, and its re-prediction reads the use-alternate counter as it stands, without the rule for the first cycle of a TAGE sweep.
- Bubbles per taken branch meet the 0.6 target over the suite (0.549), but nested_loops (0.72), outer_history (0.70) and random_branches (0.61) miss it alone. Of the 25,697 S2 overrides of the suite, 12,507 turn a block whose micro-BTB hit the BTB confirmed and that no veto stopped, mostly to not taken at a loop exit or a data-dependent branch. Where S2 takes the vetoed branch, the block pays an override that the kept hit would not have paid. This happened to 1,553 of the 5,460 vetoes on the traces, which the bubble bounds count as overrides of a micro-BTB miss (prediction note, Micro-BTB).
- The veto is checked through S0's next PC and the S1 and S2 redirects of each block, not through the veto read itself, which the testbench does not watch. Copies of the bubble check that veto on an unstable entry, in the cycle after a back-end redirect, or while the TAGE group is closed each failed against the design. top_loop_veto depends on TAGE predicting its triangular loop's exits, because the S1 direction table learns only the directions that S2 writes.
- The S1 direction table's write timing is hardly observable. A copy of the bubble check in which a read in the cycle after a block's FTQ write already sees that block's entry passed top_random_1, top_tight_loop and top_short_loops.
- Timing meets 2.5 ns by synthesis's layout estimate with only 21.3 ps to spare (`make synth`), on the path from the BTB's read register through the S1 prediction into the history ring. Paths from the FTQ's repair port into the back-end repair follow at 127 ps and more.
- Synthesis and layout keep the units as modules so that the routed netlist can be proved unit by unit. Synthesis then optimizes no logic across unit ports, and the layout keeps about 38,000 cells that drive unit outputs which nothing reads (`syn/pre_floorplan.tcl`). The hierarchical netlist has 679,841 cells after synthesis, against 636,781 for the flat one of the same RTL before the bimodal change, and its estimate leaves 21.3 ps of slack.
- The routed netlist is not proved equal to the RTL (`make pnr-equiv`). The layout gave `bkw_tage` and `bkw_ftq` one new port each although laypnr's setting to keep module ports was stored before placement, so those two proofs and the top proof are refused (exit 3). `bkw_ind` ends as not equivalent on an output bit of its table writes, which nothing outside the unit reads, and `bkw_update` ends as not equivalent with 528 registers of the reference without a partner and its bimodal writes among the differing points. These two have not been analysed further. top_random_1 and the power-up test pass on the same routed netlist (`make gate-test`, `make gate-reset`), which compares the netlist's outputs with the RTL's in every cycle, so no functional fault of the routed netlist has been seen, but none is excluded. A whole-design proof of an earlier flat layout ended twice without an answer.
- The new unit ports come from the repair of the clock-tree stage, whose log warns that three new module ports could not be avoided (`u_ftq/net102310` and two more). `make pnr-check` does not read that warning, so a layout with new unit ports passes it, and only `make pnr-equiv` refuses it.
- The unit proofs compare each unit at its default parameters, which are those the top gives it, so a change of the top's parameters needs new proofs. The top proof runs with the rule on clock and reset pulses off, because the reset synchronizer's flops have no partner in the reference, so glitches on clock and reset are not checked there. Five proofs take an unknown value of the RTL as any value (`golden_x: dont_care`), as the reference's findings ask.
- A top-level run that fails ends on `$fatal` and writes no coverage data. The two known-issue runs therefore add nothing to the coverage figures, and the coverage summary does not say so.
- A BTB or bimodal write is forced two cycles before its eight-cycle bound, and in the cycle after a back-end redirect it waits for the bound. Redirects in three or more consecutive cycles, or a pair soon after a restart has held a write back, can still meet a write at its bound. The prediction note (Update engine) lets the write win there and S0 stall, so the restart is a cycle late and misses the target of a first prediction in the next cycle. top_triple_redirect meets a write at its bound in 30 of 1,544 bursts and is listed as known.
- Tagged writes meet the 0.3 target over the trace suite (0.268), but not on nested_loops (0.32), outer_history (0.32) and random_branches (0.35) alone, nor on the allocation-failure and tight-loop tests. The three write-rate rules of TAGE training (direction note, TAGE, Training) cost accuracy: measured against the same design without them, before the corrector was added, conditional MPKI was 1.9% higher over the suite, 5.2% higher on nested_loops and 6.6% higher on dispatch.
- Maintenance and reduced mode run at random times only on the three random lines with `+maint_pwr`. The other random lines leave both ports idle, so that their figures stay comparable, and the directed tests run one seed each.
- The longest time from acceptance to `maint_done_o` was 1,057 cycles, for a flush by ASID with commits held back (top_maint_held), against the limit of 1,100. The sweep controller's proof reaches the limit only with training reaching the recorded commit position within 68 cycles of acceptance.
- A power controller that lowers its request during the post-reset sweep gets no acknowledge, and the groups parked at reset are swept from the idle state (interface note, Reset). `unit-pm` checks this case, but no top-level test produces it, and the sweep controller's proof assumes that a request high during reset stays high until the acknowledge, so the proof does not reach the case.
- An entry committed after an operation was accepted and trained before its sweep starts is not dropped, so for a flush by ASID its BTB fill of another hash survives the flush. Fills of the flushed hash from such entries are swept.
- The prediction note does not say which BTB writes a block takes into its saved ways when S0 fired it without a BTB read, during a sweep of the BTB group. The reference model applies those that land from two cycles before the block's FTQ write, and no run disagreed with the design. Such entries drop their BTB writes when they train, so training does not depend on it.
- The testbench assigns each macro to its table group by the instance path (`tage`, `btb`, `bim` in the name), for the check that no powered-down macro is enabled and for the enable counts of reduced mode.
- The corrector and indirect tables are flops. Their simulation model turns the contents to X at the first clock edge after parking starts, which is the first cycle of the wake sweep because the groups' clocks are stopped while parked. A read in a parked cycle before it would still see the old contents, but it would register nothing with the clock stopped.
- The corrector's threshold is read in the cycle S1 fires, but no test tells that timing apart, because at most two threshold flags per test would change if it were read a cycle later. top_ras_read_timing checks the same timing for the return stack.
- The monitor reads `ras_s0_addr`, `spec` and `rule_valid`, which the interface note does not list as observation nets.
- No directed test makes a block that read the tagged tables reach S2 in the first cycle of a TAGE sweep. The case was reached by chance in top_maint_flush_all, where it showed a reference-model error that is fixed.
- The return-stack proof holds at most 4 blocks where the design allows 51, and takes the address that training computes as given. The sweep controller's cover points reach only the early post-reset sweep, and nothing bounds the time from a power request to its acknowledge.
- The IMLI components gain little on outer_history (72.0 MPKI against 74.8 without them in the immediate-training model). The compiler placed a conditional branch of the inner loop body above the loop head, so it is backward and clears the IMLI counter whenever it is not taken. A model-only study of a loop-aware counter cut outer_history to about 10 MPKI. It needs about 49 more bits of speculative state per checkpoint and is not built.
- The outcome history and the j-1 vector are indexed by address bits and the IMLI count only, so branches of different windows share entries at some counts (direction note, IMLI state).
- Training sees every earlier write to the values an entry saved, with three exceptions stated in the prediction note (Training). The corrector and the indirect predictor read their tables at training and have no such exception.
- The early-correction buffer of the plan is left out. Built and measured with the whole suite, it changed trace MPKI by -2.4% to +2.0% and made training form writes that change nothing (direction note, Early correction).
- The update engine's unit testbench drives stand-in training rules. The real rules are checked by their own unit tests and, inside the engine, only by the top-level tests.
- `bkw_tb_cover` reads nets inside `bkw_ras`, `bkw_ind`, `bkw_ftq` and `bkw_pm` by their hierarchical names, so renaming one of them breaks the build of the top-level testbench.
- The S1 direction table (`bkw_s1_dir`) has two mutant rows, both in control logic. Its only data line drew a row that does not build, and no other data line is left to draw.
- Mutants M30 and M55 are waived (`dv/mutants/README.rst`). M72 is proved equivalent only for the entries the FTQ can record.
- The shared rule for the entry's final taken branch is a function of `bkw_pkg`, which has no mutant rows. It is exercised through the tests of the BTB, indirect and return-stack training.
- Two scripts summarize trace runs: `dv/scripts/suite_metrics.py` for `make test` and `dv/scripts/trace_summary.py` for `make test-full`, which adds the spread over allocation seeds. One script could serve both.
- The layout meets setup at WC with 28.6 ps to spare, on a port path, and hold at BC with 10.0 ps. The flat layout of an earlier RTL moved by about 10 ps between runs of the same netlist, so the margins are thin.
- The macros' supply connections were not checked beyond the router's own checks, and no IR-drop analysis, KLayout DRC or LVS was run on the layout. The antenna check after routing found nothing.
- The virtual clock of the ports takes one latency for both corners, while the tree differs by corner, so port paths are timed somewhat pessimistically at one of them.
- The gate-level test compares the netlist's outputs with the RTL's in every cycle, while the monitor and the reference model read the RTL's internal nets. A fault inside the netlist is therefore seen only once it reaches an output. The macro watch counts the enables of both designs' macros, so the reduced-mode figures of a gate-level run are doubled. The simulation has no delays (`-nospecify`), so the clock tree of the routed netlist runs without skew.
