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

## Release 1.0

This is release 1.0 of Bakewell-BPU. Every feature of the requirement is built and runs in the top-level tests. The release misses the MPKI target on one trace and the next-cycle restart in one directed test, and two top-level tests fail and are listed as known. The layout meets timing at both corners, and the routed netlist is proved equal to the RTL unit by unit. Each miss, and every limit of the verification, is described under Known issues.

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
| reduced mode with power-down of the tagged TAGE macros, clock gating and wake sweep, and the four-phase power handshake. The corrector and indirect tables are flops, so their clocks are stopped but they are not powered down | built |

Software does not address the unit. It is controlled through the maintenance port, driven by the back end on fence.i and address-space flushes, so the block has no software-visible register and no register header.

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

The tagged indirect entries carry a valid bit, so that a swept entry with tag 0 does not hit, which adds 256 bits (target note). The corrector, the outcome history, the indirect tables and the return stack are below the macro threshold and are built from flops. The S1 direction table is above it and is built from flops too, because S0 reads it twice in the cycle of the lookup. The FTQ, with 48 entries of 1,118 bits (`bkw_ftq_entry_t`, 53,664 flops), is not counted with the tables. Of each entry, the corrector's metadata takes 33 bits, the indirect metadata 6 bits, and the checkpoint 16 bits of j-1 vector and 18 bits of return-stack pointers.

## Build and test

```
make lint         # Verilator -Wall and slang on the shipped file list
make elab         # elaboration check: no latch outside the clock gates, no loop, undriven or multiply driven net
make test         # unit and top-level tests, then the summary line
make test-full    # every trace program to its end, with the branch report (not run in CI)
make traces       # branch traces of dv/tests/cases (gcc-riscv64-unknown-elf, qemu-user)
make mutants      # deliberate one-line faults in copies of the RTL, each against its test
make formal       # SymbiYosys proofs of the FTQ, the update engine, the return stack and the sweep controller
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

`.ci/run` installs the packages it needs and runs lint, elab, test, coverage, mutants and formal, with one job per core. `make test-full`, `make synth` and the layout and gate-level targets are run by hand, and `make test-full` takes about ten minutes on five jobs. The commands of the simulator, the synthesis tool and the layout and equivalence tools are kept in `tools/`, and `tools/README.rst` says which tool runs each step.

The layout is the stock OpenROAD-flow-scripts flow for ASAP7, run on the synthesized netlist with the settings of `syn/config.mk` and the constraints of `syn/bkw_bpu.sdc`, and timed at the WC and BC corners. The whole design is laid out on one die of 480 by 480 um, and no unit is laid out alone, because the whole flow finishes in under an hour (`make pnr-layout`, 34.1 min on 8 cores). Synthesis keeps each unit of the top (`SYNTH_UNITS` in `tools/synth.mk`) as a module with the ports of its text, and the layout keeps these modules and their ports, so that the routed netlist can be proved equal to the RTL one unit at a time, with the top proved over the units as black boxes (`make pnr-equiv`). A proof of the whole routed design of an earlier RTL ended twice without an answer, so it is not attempted. `syn/pre_floorplan.tcl` holds the nets at the unit ports while the floorplan removes dead logic, and keeps the hold on those without a load, so the drivers of 5,856 unit port nets that nothing reads stay in the layout (the floorplan log of `make pnr-layout`). Recovery and removal checks are cut until placement has buffered the reset net (`syn/pre_floorplan.tcl`, `syn/pre_cts.tcl`). The port delays refer to a virtual clock that follows our own clock tree from clock tree synthesis on, so the budgets hold between registers on like trees. `syn/final_corners.tcl` writes the slack of each corner, the open nets, the area and the cell usage, and `make pnr-check`, the last step of `make pnr`, fails unless every net is routed, the router reports no DRC violation, no setup or hold slack is negative, every macro of the netlist is placed and no stage log reports a new port of a kept unit.

Spike is not packaged for this platform, so the traces come from qemu-user, the nearest instruction-set simulator that is. Its execution log is turned into a branch trace by `dv/scripts/make_trace.py`.

## Results

Figures come from the logs of one `make test` run on the final RTL, in a clean clone with CI's settings, (top-level tests of `dv/tests/top.list`, `METRIC` lines, the reference model's summary and the suite figures that `dv/scripts/suite_metrics.py` prints at its end), except where another target is named. The trace suite is the five programs of `dv/tests/cases`. nested_loops, dispatch and random_branches are cut at 60,000 instructions in `make test`, and `make test-full` runs every program to its end. Suite figures pool the five traces.

| target (requirement) | measured | make target |
|---|---|---|
| predictions and table writes agree with the reference model | 0 mismatches in 63 of the 64 top-level tests that run the model. top_triple_redirect reports its 30 late restarts (known issues) | `make test` |
| bubbles per taken branch, suite average at most 0.6 | met: 0.549 over the trace suite, counting every bubble after any block against the taken blocks (per trace 0.31 to 0.72). The bubbles after taken blocks alone give 0.271. S2 overrides give 0.430 of the 0.549 and S1 overrides 0.112 | `make test` |
| micro-BTB hit 0, main-BTB hit at most 1, override at most 2 bubbles | checked on every block without a stall whose reads the check could follow, in all 64 top-level tests (593,505 taken and 237,254 not-taken blocks), with the bounds and the micro-BTB hit as the interface note (Bubbles) defines them, against exact models of the micro-BTB, its veto and the S1 direction table. No block differed from its cause, no S1 or S2 redirect was unwarranted or missing, and S0's next PC always matched the micro-BTB model | `make test` |
| conditional MPKI within 4% of the immediate-training model on every trace, judged on the full runs | missed on recursion (1.042), met on the other four traces (nested_loops 1.005, outer_history 0.985, dispatch 1.034, random_branches 0.969). Suite 38.24 MPKI against 38.86 | `make test-full` |
| the same ratio on the cut runs of CI | recursion 1.042 (a full run there too), nested_loops 1.025, outer_history 0.985, dispatch 1.034, random_branches 0.968 | `make test` |
| first prediction after a mispredict in the next cycle, return stack restored | missed in 30 of 1,547 bursts of redirects in three consecutive cycles (top_triple_redirect, known issues). No late restart in any other test, and the return-stack state compared after every back-end redirect | `make test` |
| tagged reads only for blocks with a conditional branch | 0 tagged reads for other blocks | `make test` |
| tagged writes at most 0.3 per committed conditional branch (macro column enables) | 0.268 over the trace suite (per trace 0.04 to 0.35), 0.275 over the full runs | `make test`, `make test-full` |
| no powered-down macro enabled, maintenance done within 1,100 cycles | no enable of a parked macro in any test, longest acceptance to done 1,057 cycles (flush by ASID with commits held back, top_maint_held) | `make test` |
| formal checks at small sizes | 10 of 10 jobs pass (`dv/formal/README.rst`): FTQ proved by property-directed reachability at 6 entries, update engine by k-induction at 4 records in 5 slots, return stack by k-induction at 16 speculative and 8 committed entries with at most 4 blocks held, sweep controller by k-induction at full size. The indirect predictor has no harness | `make formal` |
| line and branch coverage at least 90%, and every cover point of `dv/coverage/cover_points.txt` reached | 99.7% of lines (1,594 of 1,599) and 99.7% of branches (645 of 647), with all 69 cover points reached, in a clean clone of the final RTL, which CI measures. Of the 64 top-level runs, the two known-issue runs (top_full_window, top_triple_redirect) end on a failed check and write no coverage data, so the line and branch figures come from the other 62 | `make coverage` |
| mutants killed or proved equivalent | 55 killed, 9 proved equivalent and 2 waived (M30, M55) of 66 rows, in a clean clone of the final RTL | `make mutants` |
| 400 MHz at the ASAP7 slow corner | met by synthesis's layout estimate with 4.1 ps to spare, 680,515 cells, 116,793 um2, with the units kept as modules. The worst path runs from the FTQ's repair-port register into S1's block register, and paths from the BTB's read register through the S1 prediction into the global history ring follow at 8.9 ps | `make synth` |
| layout at both corners, no negative slack | met: every net routed (770,308 nets), 0 router DRC violations, no new unit port. WC setup +54.8 ps and hold +41.3 ps, BC setup +446.9 ps and hold +15.3 ps (a port path). Die 480 x 480 um, 125,506 um2 of cells and macros (56.8% of the core), 770,801 cells without fillers and taps, 72 macros (8 fakeram7_256x34, 8 fakeram_256x64, 56 fakeram_512x8), 34.1 min for the layout on 8 cores, with the units kept as modules | `make synth`, then `make pnr-layout` and `make pnr-check`, the steps of `make pnr` |
| routed netlist equal to the RTL | met: all 15 proofs pass, the 14 units against their RTL and the top against the RTL with the units as black boxes (`bkw_pred_pipe` and `bkw_pm` whole). Each unit is proved without the output bits that nothing outside it reads (2,993 bits in all, the same in both netlists, `dropped.txt` of each proof), and the top proof ties 466 unit input bits that the layout left without a source, and that their units do not read, to their sources in the synthesized netlist (`ties.txt`). The synthesized netlist passes the same 15 proofs | `make pnr-equiv`, `make synth-equiv` |
| synthesized netlist passes a top-level test, and leaves reset from unknown state with every control output known | top_random_1 passes with the netlist driving the testbench and its outputs equal to the RTL's in every cycle (467,965 checks), and fetch valid, maintenance ready and done and power acknowledge are known in every cycle of reset and the 1,500 after it, on the synthesized and on the routed netlist of the final RTL | `make gate-test`, `make gate-reset` (with `GATE_NETLIST` for the routed one) |

Per trace, from the same `make test` run:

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

The four cause columns of the suite row add up to the 0.549 bubbles per taken branch of `make test`. S2 never changes a target, so the indirect column is zero.

Micro-BTB hits that the veto stopped, by what S2 wrote for the block, and hits that no veto stopped (`make test`):

| trace | vetoed hits | confirmed by S2 | overturned by S2 | taken at another branch | not vetoed, entry not stable | not vetoed, after a redirect |
|---|---|---|---|---|---|---|
| nested_loops | 499 | 235 | 177 | 87 | 1,898 | 41 |
| outer_history | 2,529 | 1,459 | 834 | 236 | 2,648 | 103 |
| recursion | 1,153 | 1,110 | 37 | 6 | 310 | 1 |
| dispatch | 329 | 299 | 17 | 13 | 139 | 0 |
| random_branches | 950 | 208 | 488 | 254 | 2,989 | 65 |
| suite | 5,460 | 3,311 | 1,553 | 596 | 7,984 | 210 |

## Known issues

Each item is a missed target, a failing test or a weakness found by a test, a probe or by reasoning.

### Missed targets and failing tests

- The MPKI ratio misses the 4% target on recursion (1.042 in `make test-full` and in `make test`, 10.30 against 9.88 MPKI). The branch report of `make test-full` splits the mispredicts that only the unit makes on recursion by cause: allocation 55, training delay 33, write rule 21, writes still queued 6, other 11. The largest class comes from the TAGE allocation LFSR, which steps per attempt, so the unit and the model choose differently once their attempts drift apart. In earlier `make test-full` runs, stepping it once per trained branch met the target on recursion (1.000) but missed it on nested_loops (1.041) and made the suite worse (38.35 against 38.24 MPKI), so it was not kept, and a rule by row-index parity was worse still (direction note, Allocation choice). Over the allocation seeds of the testbench the baseline itself spans 9.39 to 10.26 MPKI on recursion (`make test-full`).
- A BTB or bimodal write is forced two cycles before its eight-cycle bound, and in the cycle after a back-end redirect it waits for the bound. Redirects in three or more consecutive cycles, or a pair soon after a restart has held a write back, can still meet a write at its bound. The prediction note (Update engine) lets the write win there and S0 stall, so the restart is a cycle late and misses the target of a first prediction in the next cycle. top_triple_redirect meets a write at its bound in 30 of 1,547 bursts (`make test`) and is listed as known.
- top_full_window, the directed test built from dispatch's costliest branch, fails and is listed as known. Its branch shares a window with four returns, so each pass over them evicts it, and when it is next taken twice in a row the second occurrence is predicted before the fill of the first has landed. The branch report puts these mispredicts under training delay and queued writes. Neither the TAGE nor the BTB choice can remove them, because the unit trains only at commit.
- The routed netlist is proved unit by unit, not as a whole. A unit's proof leaves out its output bits that nothing outside the unit reads, and the top proof ties unit inputs that the layout disconnected, because their units do not read them, to their synthesized sources, after checking that no unit reads them (`tools/equiv.mk`). Both rest on the top proof, which sees the units as black boxes. top_random_1 and the power-up test also pass on the routed netlist (`make gate-test`, `make gate-reset`). A whole-design proof of an earlier flat layout ended twice without an answer.

### Accuracy, bubbles and write rate

- The MPKI ratio reaches 1.13 on the directed corrector tests, 1.38 on the directed tests that switch context, reset or reuse wrong-path indices, and 8.6 on top_stale_train (39 MPKI, commits delayed on purpose) in `make test`. The baseline does not model those events. The target applies to the trace suite.
- The offset rule of BTB replacement makes two returns of dispatch's four-function window share a victim way, and they evict each other on every pass. Between `make test-full` runs without and with the rule, return MPKI on the full dispatch run rose from 1.68 to 4.33, while its conditional MPKI fell from 2.09 to 1.05 (direction note, Allocation choice).
- The causes of the branch report are judged in the monitor's model when the unit trains the entry. `allocation` and `write_rule` name the first difference found, not a proven cause, and its re-prediction reads the use-alternate counter as it stands, without the rule for the first cycle of a TAGE sweep.
- Bubbles per taken branch meet the 0.6 target over the suite (0.549 in `make test`), but nested_loops (0.72), outer_history (0.70) and random_branches (0.61) miss it alone. Of the 25,697 S2 overrides of the suite, 12,507 turn a block whose micro-BTB hit the BTB confirmed and that no veto stopped, mostly to not taken at a loop exit or a data-dependent branch. Where S2 takes the vetoed branch, the block pays an override that the kept hit would not have paid. This happened to 1,553 of the 5,460 vetoes on the traces, which the bubble bounds count as overrides of a micro-BTB miss (prediction note, Micro-BTB).
- Tagged writes meet the 0.3 target over the trace suite (0.268 in `make test`), but not on nested_loops (0.32), outer_history (0.32) and random_branches (0.35) alone, nor on the allocation-failure and tight-loop tests. The three write-rate rules of TAGE training (direction note, TAGE, Training) cost accuracy. In earlier `make test` runs, before the corrector was added, conditional MPKI with the rules was 1.9% higher over the suite than without them, 5.2% higher on nested_loops and 6.6% higher on dispatch.
- The IMLI components gain little on outer_history (72.0 MPKI against 74.8 without them in the immediate-training model, `make test`). The compiler placed a conditional branch of the inner loop body above the loop head, so it is backward and clears the IMLI counter whenever it is not taken. A loop-aware counter that keeps counting through such branches removed most of outer_history's mispredicts in a study of the reference model alone. It needs about 49 more bits of speculative state per checkpoint and is not built.
- The outcome history and the j-1 vector are indexed by address bits and the IMLI count only, so branches of different windows share entries at some counts (direction note, IMLI state).
- The early-correction buffer is left out. Built with its reference model and run through the whole top-level suite in an earlier `make test`, it changed trace MPKI by -2.4% to +2.0% and made training form writes that change nothing (direction note, Early correction).

### Specification gaps

- The prediction note does not say which BTB writes a block takes into its saved ways when S0 fired it without a BTB read, during a sweep of the BTB group. The reference model applies those that land from two cycles before the block's FTQ write, and no run disagreed with the design. Such entries drop their BTB writes when they train, so training does not depend on it.
- Training sees every earlier write to the values an entry saved, with three exceptions stated in the prediction note (Training). The corrector and the indirect predictor read their tables at training and have no such exception.
- An entry committed after an operation was accepted and trained before its sweep starts is not dropped, so for a flush by ASID its BTB fill of another hash survives the flush. Fills of the flushed hash from such entries are swept.
- A power controller that lowers its request during the post-reset sweep gets no acknowledge, and the groups parked at reset are swept from the idle state (interface note, Reset). `unit-pm` checks this case, but no top-level test produces it, and the sweep controller's proof assumes that a request high during reset stays high until the acknowledge, so the proof does not reach the case.

### Verification limits

- The veto is checked through S0's next PC and the S1 and S2 redirects of each block, not through the veto read itself, which the testbench does not watch. Copies of the bubble check that veto on an unstable entry, in the cycle after a back-end redirect, or while the TAGE group is closed each failed against the design. top_loop_veto depends on TAGE predicting its triangular loop's exits, because the S1 direction table learns only the directions that S2 writes.
- top_ubtb_veto_bound never reaches a vetoed hit that S1 alone changes, which the interface note (Bubbles) holds to the main-BTB bound. Each vetoed hit that it follows is either kept as a fall-through or overridden by S2.
- The bubble check skips every block whose reads it cannot follow, for example a block without an early read two cycles before its FTQ write, and counts it under the cause `other`. Nothing bounds how many blocks a run may skip.
- The suite figure `bubbles_ubtb` (the micro-BTB column of the cause table) counts vetoed blocks that S1 and S2 keep as fall-throughs under the micro-BTB cause, although the interface note (Bubbles) makes a vetoed hit a micro-BTB miss.
- The S1 direction table's write timing is hardly observable. A copy of the bubble check in which a read in the cycle after a block's FTQ write already sees that block's entry passed top_random_1, top_tight_loop and top_short_loops.
- Maintenance and reduced mode run at random times only on the three random lines with `+maint_pwr`. The other random lines leave both ports idle, so that their figures stay comparable, and the directed tests run one seed each.
- The longest time from acceptance to `maint_done_o` was 1,057 cycles, for a flush by ASID with commits held back (top_maint_held, `make test`), against the limit of 1,100. The sweep controller's proof (`make formal`) reaches the limit only with training reaching the recorded commit position within 68 cycles of acceptance.
- The return-stack proof (`make formal`) holds at most 4 blocks where the design allows 51, and takes the address that training computes as given. The sweep controller's cover points reach only the early post-reset sweep, and nothing bounds the time from a power request to its acknowledge.
- No directed test makes a block that read the tagged tables reach S2 in the first cycle of a TAGE sweep. The case was reached by chance in top_maint_flush_all, where it showed a reference-model error that is fixed.
- The corrector's threshold is read in the cycle S1 fires, but no test tells that timing apart, because at most two threshold flags per test would change if it were read a cycle later. top_ras_read_timing checks the same timing for the return stack.
- The corrector and indirect tables are flops. Their simulation model turns the contents to X at the first clock edge after parking starts, which is the first cycle of the wake sweep because the groups' clocks are stopped while parked. A read in a parked cycle before it would still see the old contents, but it would register nothing with the clock stopped.
- The testbench assigns each macro to its table group by the instance path (`tage`, `btb`, `bim` in the name), for the check that no powered-down macro is enabled and for the enable counts of reduced mode.
- The monitor reads `ras_s0_addr`, `spec` and `rule_valid`, which the interface note does not list as observation nets.
- `bkw_tb_cover` reads nets inside `bkw_ras`, `bkw_ind`, `bkw_ftq` and `bkw_pm` by their hierarchical names, so renaming one of them breaks the build of the top-level testbench.
- The update engine's unit testbench drives stand-in training rules. The real rules are checked by their own unit tests and, inside the engine, only by the top-level tests.
- A top-level run that fails ends on `$fatal` and writes no coverage data. The two known-issue runs therefore add nothing to the coverage figures, and the coverage summary does not say so.
- The S1 direction table (`bkw_s1_dir`) has two mutant rows, both in control logic. Its only data line drew a row that does not build, and no other data line is left to draw.
- Mutants M30 and M55 are waived (`dv/mutants/README.rst`). M72 is proved equivalent only for the entries the FTQ can record.
- The shared rule for the entry's final taken branch is a function of `bkw_pkg`, which has no mutant rows. It is exercised through the tests of the BTB, indirect and return-stack training.
- Two scripts summarize trace runs: `dv/scripts/suite_metrics.py` for `make test` and `dv/scripts/trace_summary.py` for `make test-full`, which adds the spread over allocation seeds. One script could serve both.

### Implementation and layout

- Timing meets 2.5 ns by synthesis's layout estimate with only 4.1 ps to spare (`make synth`), on the path from the FTQ's repair-port register into S1's block register, and the path from the BTB's read register through the S1 prediction into the history ring follows at 8.9 ps. The run before the last RTL change, which added one gate at the bimodal table's output, gave 21.3 ps, so the estimate moves by more than the margin between runs. The layout meets setup at WC with 54.8 ps (`make pnr-check`).
- Synthesis and layout keep the units as modules so that the routed netlist can be proved unit by unit. Synthesis then optimizes no logic across unit ports, and the layout keeps the drivers of 5,856 unit port nets that nothing reads (`syn/pre_floorplan.tcl`, floorplan log of `make pnr-layout`). The hierarchical netlist has 680,515 cells after synthesis (`make synth`).
- Repairs copy no gates (`syn/config.mk`), because a copy beside a unit port gave units new ports in an earlier layout, which the unit proofs refuse. `make pnr-check` fails on any stage log that reports a new port of a kept unit, and the last layout reported none.
- The unit proofs compare each unit at its default parameters, which are those the top gives it, so a change of the top's parameters needs new proofs. The top proof runs with the rule on clock and reset pulses off, because the reset synchronizer's flops have no partner in the reference, so glitches on clock and reset are not checked there. Five proofs of the routed netlist (`bkw_bpu`, `bkw_ind`, `bkw_pred_pipe`, `bkw_sc`, `bkw_tage`) take an unknown value of the RTL as any value, as the reference's findings ask.
- The layout margins are thin, hold at BC with 15.3 ps on a port path (`make pnr-check`). The flat layout of an earlier RTL moved by about 10 ps between runs of the same netlist.
- `make pnr` runs no LVS and no DRC other than the router's own, and the supply connections of the macros were not checked beyond the checks of the layout flow. The antenna repair after global routing found no violation (`make pnr-layout` route log).
- The gate-level test compares the netlist's outputs with the RTL's in every cycle, while the monitor and the reference model read the RTL's internal nets, so a fault inside the netlist is seen only once it reaches an output. The macro watch is bound into every macro model, so it counts the macros of both designs and the reduced-mode enable counts of a gate-level run are doubled. The gate-level simulation has no delays, so the clock tree of the routed netlist runs without skew.
