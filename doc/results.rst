Results
=======

The trace-suite, bubble and veto tables below are the measured figures of release 1.0. Release 1.1 gave the same suite figures except on dispatch, where the MPKI ratio rose to 1.069 with the L2 (README, Results). The section Faults of the released block gives the figures of the RTL with the fixes that followed release 1.1, before the L2 BTB was reworked. The L2 section gives the cut and full runs of the current RTL. The known issues are those of the current RTL, and the README (After release 1.1) gives its figures against the targets of the requirement. Unless another target is named, figures come from the logs of one ``make test`` run in a clean clone with CI's settings: the ``METRIC`` lines of the top-level tests of ``dv/tests/top.list``, the reference model's summary and the suite figures that ``dv/scripts/suite_metrics.py`` prints at its end. The ``make test`` figures of the L2 section and of the known issues come from one run in a clean clone of commit 6e1cc6f, and the ``make test-full`` figures of the current RTL from one run in a clean clone of the same commit, from the same kinds of lines and the branch report of each run's simulator log.

The trace suite is the five programs of ``dv/tests/cases``. nested_loops, dispatch and random_branches are cut at 60,000 instructions in ``make test``, and ``make test-full`` runs every program to its end. Suite figures pool the five traces.

Trace suite
-----------

.. list-table::
   :header-rows: 1

   * - trace
     - instructions
     - MPKI
     - MPKI, immediate training
     - ratio
     - MPKI, immediate training without IMLI
     - return MPKI (immediate)
     - indirect MPKI (immediate)
     - bubbles per taken branch
     - tagged columns per branch
   * - nested_loops
     - 59,995
     - 41.7
     - 40.7
     - 1.03
     - 54.8
     - 0.00 (0.00)
     - 0.00 (0.00)
     - 0.72
     - 0.32
   * - outer_history
     - 36,817
     - 70.9
     - 72.0
     - 0.99
     - 74.8
     - 0.03 (0.03)
     - 0.00 (0.00)
     - 0.70
     - 0.32
   * - recursion
     - 50,796
     - 10.3
     - 9.9
     - 1.04
     - 10.0
     - 2.05 (2.01)
     - 0.00 (0.00)
     - 0.44
     - 0.12
   * - dispatch
     - 59,996
     - 1.5
     - 1.5
     - 1.03
     - 3.3
     - 4.27 (6.68)
     - 13.3 (13.4)
     - 0.31
     - 0.04
   * - random_branches
     - 59,996
     - 68.1
     - 70.4
     - 0.97
     - 79.9
     - 0.00 (0.00)
     - 0.00 (0.00)
     - 0.61
     - 0.35

The immediate-training model leaves untrained the trace records that the design could not train during its post-reset sweep (prediction note, Accuracy baseline). The column without IMLI comes from the same model with the IMLI-SIC and IMLI-OH counters left out of the sum and out of training. Return and indirect MPKI count mispredicted returns and indirect jumps and calls, with the immediate-training model's figure in parentheses. In that model every call is trained before the next block, so no speculative entry is live and returns come from the committed array alone. The bubble column counts the bubbles after every block against the taken blocks, as the suite figure does.

Bubbles and overrides
---------------------

Bubbles per taken branch by the cause of the block they follow, and S2 overrides by reason (``make test``):

.. list-table::
   :header-rows: 1

   * - trace
     - micro-BTB
     - S1 override
     - S2 override
     - stalled
     - S2 overrides: TAGE against the micro-BTB keep rule
     - TAGE against a vetoed hit
     - TAGE against bimodal
     - TAGE against the S1 table
     - corrector
     - indirect
     - to not taken
   * - nested_loops
     - 0.000
     - 0.060
     - 0.660
     - 0.001
     - 4,717
     - 114
     - 491
     - 323
     - 2,539
     - 0
     - 5,073
   * - outer_history
     - 0.000
     - 0.080
     - 0.619
     - 0.000
     - 3,100
     - 509
     - 338
     - 973
     - 1,509
     - 0
     - 3,837
   * - recursion
     - 0.000
     - 0.170
     - 0.268
     - 0.001
     - 592
     - 13
     - 152
     - 486
     - 111
     - 0
     - 930
   * - dispatch
     - 0.000
     - 0.210
     - 0.081
     - 0.019
     - 320
     - 17
     - 155
     - 493
     - 264
     - 0
     - 978
   * - random_branches
     - 0.000
     - 0.047
     - 0.551
     - 0.006
     - 3,778
     - 397
     - 1,009
     - 791
     - 2,506
     - 0
     - 4,516
   * - suite
     - 0.000
     - 0.112
     - 0.430
     - 0.007
     - 12,507
     - 1,050
     - 2,145
     - 3,066
     - 6,929
     - 0
     - 15,334

The four cause columns of the suite row add up to the 0.549 bubbles per taken branch of ``make test``. S2 never changes a target, so the indirect column is zero.

Micro-BTB veto
--------------

Micro-BTB hits that the veto stopped, by what S2 wrote for the block, and hits that no veto stopped (``make test``):

.. list-table::
   :header-rows: 1

   * - trace
     - vetoed hits
     - confirmed by S2
     - overturned by S2
     - taken at another branch
     - not vetoed, entry not stable
     - not vetoed, after a redirect
   * - nested_loops
     - 499
     - 235
     - 177
     - 87
     - 1,898
     - 41
   * - outer_history
     - 2,529
     - 1,459
     - 834
     - 236
     - 2,648
     - 103
   * - recursion
     - 1,153
     - 1,110
     - 37
     - 6
     - 310
     - 1
   * - dispatch
     - 329
     - 299
     - 17
     - 13
     - 139
     - 0
   * - random_branches
     - 950
     - 208
     - 488
     - 254
     - 2,989
     - 65
   * - suite
     - 5,460
     - 3,311
     - 1,553
     - 596
     - 7,984
     - 210

Synthesis and layout
--------------------

The layout is the stock OpenROAD-flow-scripts flow for ASAP7, run on the synthesized netlist with the settings of ``syn/config.mk`` and the constraints of ``syn/bkw_bpu.sdc``, and timed at the WC and BC corners. The whole design, the L2's 16 macros included, is laid out on the die of 480 by 480 um of release 1.0, which needed no growth, and no unit is laid out alone, because the whole flow finishes in under an hour (``make pnr-layout``, 31.6 min on 6 cores). Cells and macros take 146,551 um2, 66.4% of the core.

Synthesis keeps each unit of the top (``SYNTH_UNITS`` in ``tools/synth.mk``) as a module with the ports of its text, and the layout keeps these modules and their ports, so that the routed netlist can be proved equal to the RTL one unit at a time, with the top proved over the units as black boxes (``make pnr-equiv``). A proof of the whole routed design of an earlier RTL ended twice without an answer, so it is not attempted.

``syn/pre_floorplan.tcl`` holds the nets at the unit ports while the floorplan removes dead logic, and keeps the hold on those without a load, so the drivers of 6,000 unit port nets that nothing reads stay in the layout (the floorplan log of ``make pnr-layout``). Recovery and removal checks are cut until placement has buffered the reset net (``syn/pre_floorplan.tcl``, ``syn/pre_cts.tcl``). The port delays refer to a virtual clock that follows our own clock tree from clock tree synthesis on, so the budgets hold between registers on like trees. ``syn/final_corners.tcl`` writes the slack of each corner, the open nets, the area and the cell usage, and ``make pnr-check``, the last step of ``make pnr``, fails unless every net is routed, the router reports no DRC violation, no setup or hold slack is negative, every macro of the netlist is placed and no stage log reports a new port of a kept unit.

L2 BTB
------

The L2 BTB was reworked after release 1.1. It is now read beside the main BTB while its activity window is open, S1 picks the block's slots from the main and L2 ways together, and training moves resolved L2 slots back into the main BTB. The figures below are those of the current RTL. trace_large_spread runs the large-footprint call graph with each of its six parts in a 32 MiB region of its own, and trace_large_footprint runs the same code in one piece. ``make test`` cuts both at 105,000 instructions.

.. list-table:: Mispredicts of branches unknown to the main BTB, per 1,000 instructions (``make test``)
   :header-rows: 1

   * - trace
     - unit
     - model with the L2
     - model without the L2
     - share removed
   * - large_footprint
     - 110.69
     - 98.79
     - 134.27
     - 0.176
   * - large_spread
     - 131.55
     - 119.89
     - 157.89
     - 0.167

.. list-table:: Mispredicts of branches unknown to the main BTB, per 1,000 instructions (``make test-full``)
   :header-rows: 1

   * - trace
     - unit
     - model with the L2
     - model without the L2
     - share removed
   * - large_footprint
     - 92.02
     - 82.05
     - 128.29
     - 0.283
   * - large_spread
     - 118.70
     - 110.34
     - 157.18
     - 0.245

The share removed is one minus the unit's figure over that of the model without the L2. The goal of one third is missed on both traces, in ``make test`` and in ``make test-full`` (0.245 on trace_large_spread and 0.283 on trace_large_footprint). The model with the L2 is the unit's best case, with immediate training and no victim lost, and it removes 0.241 and 0.264 (0.298 and 0.360 in ``make test-full``).

The model sorts every remaining mispredict of an unknown branch by cause (``METRIC unknown_cause_model_*``, ``make test``):

.. list-table:: Causes of the mispredicts of unknown branches in the model with the L2 (``make test``)
   :header-rows: 1

   * - cause
     - large_spread
     - large_footprint
   * - first execution of the branch in the trace
     - 6,629
     - 6,629
   * - executed before but never taken, so never in the BTB
     - 657
     - 657
   * - trained while the post-reset sweep ran
     - 36
     - 40
   * - an L2 slot with the wrong direction
     - 790
     - 585
   * - an L2 slot with the wrong target
     - 240
     - 176
   * - its L2 way was taken by a victim of another window
     - 2,343
     - 1,095
   * - its L2 way was taken by a victim of its own window
     - 1,893
     - 1,191

First executions and branches never taken before are 44% (large_spread) and 52% (large_footprint) of the mispredicts of the model without the L2, and no BTB can remove them, so no L2 can remove more than 0.558 and 0.480 at this cut. The window closed for only one block of either trace, the slot rule lost no branch, and a mispredict at an L2 slot counts as one of an unknown branch by the prediction note's definition. What remains is L2 capacity. Every victim of one window goes to one L2 set of four ways, and the six parts of trace_large_spread compete for the same sets.

Two attempts were made on the goal, each measured by ``make test``.

1. Victim reads serve every queued record of the set, and the record in the rule stage goes first on the side port (prediction note, Victims). Lost victims on trace_large_spread fell from 5,071 to 4,864 and the share removed moved from 0.072 to 0.074.
2. The L2 set map was changed from ``s ^ {t, 2'b00}``, which left about half of the L2's rows unused on trace_large_spread because its parts differ only in tag bits that landed on the same set bits, to ``s ^ {t, 2'b00} ^ {t[1:0], 2'b00, t[7:2]}``. Twenty-four maps of this kind were compared first in the model alone, outside the repository, and none did better on both traces (a multiplicative hash, as an upper bound for any map, gave 0.234 and 0.252 at the cut). On the RTL of that time the share removed by the unit rose to 0.168 and 0.181, and by the model with the L2 to 0.241 and 0.264.

The same model study found that only more capacity reaches one third: an L2 of 8,192 entries with each window's victims split over two sets by ``off[3]``, read as two rows per block, gave 0.363 and 0.352 at the cut. That doubles the L2's storage, beyond the plan's figure (review row L12), and puts twelve candidates in S1, so it was not built.

The unit stays below its model because victims are lost (about a third of the replaced ways, 46.9 per 1,000 instructions on trace_large_spread) and because training moves a branch only after its entry commits. A fill is never held back for its victim, and a record whose write lands in the cycle after its rule stage has had one cycle for a read. Keeping each FTQ entry's way contents current with landed writes, as its way metadata already is, would give every victim at training, at the cost of about 160 bits per entry. It was not built.

.. list-table:: L2 events per 1,000 instructions (``make test``, ``make suite-metrics``)
   :header-rows: 1

   * - trace
     - triggers
     - window loads by an L2 slot
     - L2 reads
     - reads given up to a victim
     - blocks with L2 slots
     - moves
     - victims written
     - victims lost
     - victims dropped
   * - nested_loops
     - 0.82
     - 0.00
     - 9.03
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - outer_history
     - 1.25
     - 0.00
     - 12.49
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - recursion
     - 1.32
     - 0.00
     - 15.28
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - dispatch
     - 1.63
     - 27.42
     - 231.33
     - 1.80
     - 15.20
     - 3.17
     - 6.47
     - 0.03
     - 0.00
   * - random_branches
     - 0.87
     - 209.68
     - 1135.76
     - 0.45
     - 112.41
     - 8.58
     - 13.53
     - 0.08
     - 0.00
   * - large_footprint
     - 109.35
     - 402.03
     - 1918.46
     - 2.38
     - 236.00
     - 36.18
     - 70.62
     - 29.24
     - 0.00
   * - large_spread
     - 124.53
     - 689.85
     - 2281.60
     - 3.38
     - 441.39
     - 44.70
     - 96.77
     - 46.90
     - 0.00

The three release traces that fit the main BTB read the L2 only after a trigger and take no L2 slot. random_branches triggers as rarely as nested_loops, but once its window is open its L2 slots keep loading it (210 loads per 1,000 instructions, with 112 blocks taking an L2 slot), so the window stays open and the L2 is read for most blocks.

Faults of the released block
----------------------------

After release 1.1 the main-BTB tag took in ``pc[22:15]``, an entry whose BTB read a sweep voided stopped training the BTB, and the testbench got its own rules and hashes (design review, Faults of the released block). The table compares one ``make test`` run of commit 6cb1570, the release 1.1 RTL, with one of the fixed RTL, and adds ``make test-full`` of the fixed RTL. The five-trace suite figures pool nested_loops, outer_history, recursion, dispatch and random_branches as the README's do.

.. list-table:: MPKI ratio and bubbles per taken branch
   :header-rows: 1

   * - trace
     - ratio, release 1.1 (``make test``)
     - ratio (``make test``)
     - ratio (``make test-full``)
     - bubbles (``make test``)
     - bubbles (``make test-full``)
   * - nested_loops
     - 1.025
     - 1.011
     - 1.002
     - 0.699
     - 0.757
   * - outer_history
     - 0.985
     - 1.009
     - 1.009
     - 0.685
     - 0.685
   * - recursion
     - 1.042
     - 1.042
     - 1.042
     - 0.439
     - 0.439
   * - dispatch
     - 1.069
     - 0.989
     - 0.989
     - 0.317
     - 0.320
   * - random_branches
     - 0.982
     - 0.994
     - 0.975
     - 0.646
     - 0.647
   * - large_footprint
     - 1.033
     - 1.034
     - 1.032
     - 0.356
     - 0.363
   * - large_spread
     - 1.037
     - 1.039
     - 1.042
     - 0.351
     - 0.372
   * - five-trace suite
     - 0.997
     - 1.005
     - 0.990
     - 0.555
     - 0.583

Release 1.1 gave 0.545 bubbles per taken branch over the five traces in the same ``make test`` setting, and tagged writes per trained conditional branch move from 0.264 to 0.259 (``make test``, 0.266 in ``make test-full``). The fixes brought dispatch back within the 4% target (0.989 against 1.068 in release 1.1's ``make test-full``). The reworked L2 took it to 1.034 before the restart rule, and the current RTL gives 1.046 (Known issues). The baseline changed too, because it now leaves the BTB untrained for the records of the entries that the post-reset sweep marks (prediction note, Accuracy baseline), one to three records per trace (``METRIC mpki_model_marked_records``). The tag change shows on the full run of trace_large_footprint, where the aliasing starts after the cut of ``make test``. Release 1.1 gave an MPKI ratio of 1.101 there, with 27,037 redirects of aliased ways (``METRIC alias_mispredicts``) and 53,491 mispredicts of branches unknown to the main BTB against 22,941 of the model. The fixed RTL gives 1.032, no aliased redirect and 26,262 such mispredicts against 26,413 of the model without the L2 (``make test-full`` of both, the release 1.1 run of the two large-footprint traces only). The README of release 1.1 gives 1.098 for trace_large_footprint under ``make test``, which the rerun of commit 6cb1570 does not reproduce (1.033). The fixes did not change the share of the mispredicts of branches unknown to the main BTB that the L2 of release 1.1 removed, 0.011 on trace_large_spread (16,390 against 16,578 without the L2, ``make test``) and 0.022 on its full run (31,648 against 32,368, ``make test-full``).

The new directed tests were each run once on a copy with the fault they target (deliberate test bugs, outside the repository):

- ``top_btb_tag_alias`` runs two pairs of windows W and W ^ 0x8020, which shared set and tag under the old hash, and requires that no redirect hits them in the second half of the run. On a copy with the old tag it failed on its own count (133 redirects at one window). The reference model followed the copy there, because it still used the package's hash at the time.
- ``top_sweep_end_flush_asid`` and ``top_sweep_end_fence_i`` fire a block in each of the last three cycles of a flush-by-ASID and a fence.i sweep, three times each, with a kept branch in its set. Without the mark the flush-by-ASID test failed on the model's check that no set holds a branch twice (a fill into a second way at cycle 2554) and on its own check that the kept jump stays. The fence.i test failed only on its check of the mark, because after a fence.i no branch can land in the set before the marked block trains.
- ``top_random_high`` places the random program above 8 GiB, so that ``pc[38:33]`` reaches the tag. ``top_trap_after_resolve`` takes an interrupt at a conditional branch after its resolve, so a trapped entry holds an outcome at its trap offset.

One-line faults in copies of the package's functions were run against the tests that use the testbench's own rules:

.. list-table::
   :header-rows: 1

   * - function
     - fault
     - caught by
     - first message
   * - ``btb_tag``
     - ``{2'b00, pc[38:33]}`` left out
     - ``top_random_high`` (no other top-level test places code above 8 GiB)
     - BTB write whose tag matches no trained entry, then ``btb_wr.tag`` mismatch
   * - ``rebuild_target``
     - short form, borrow case takes the branch's upper bits unchanged
     - trace_large_footprint, trace_large_spread (top_random_1 and trace_recursion pass)
     - ``pf_rec`` target mismatch
   * - ``trained_off``
     - trap offset trained
     - ``top_trap_after_resolve``, ``unit-bimodal``, ``unit-tage``, ``unit-sc`` (every other top-level test passes)
     - ``sc_wr`` enable mismatch
   * - ``imli_vec_apply``
     - second write left out
     - top_random_1, trace_recursion
     - ``ftq_wr.meta.sc`` and ``ftq_wr.ckpt.imli_vec`` mismatches

Known issues
------------

Each item is a missed target, a failing test or a weakness found by a test, a probe or by reasoning.

Missed targets and failing tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The L2 BTB misses its goal of removing a third of the mispredicts of branches unknown to the main BTB. After two attempts (L2 BTB above) the unit removes 0.245 on trace_large_spread and 0.283 on trace_large_footprint in ``make test-full``, and 0.167 and 0.176 in ``make test``. The model with the L2, the unit's best case, removes 0.298 and 0.360 in ``make test-full`` (0.241 and 0.264 at the cut). The measured cause is the L2's capacity. At the cut, 53% and 64% of the mispredicts that the model with the L2 still makes are first executions, and most of the rest lost their L2 way to another victim, of another window or of their own. The unit loses further victims, because fills are never held back for their reads.
- The MPKI ratio misses the 4% target on dispatch, 1.046 in ``make test-full`` (1.074 against 1.027 MPKI) and 1.047 in ``make test``. The full run commits 9,244 conditional branches, of which the unit mispredicts 91 and the model 87. The branch report of ``make test-full`` finds 12 mispredicts that only the unit makes, at five branches, and 8 that only the model makes. It puts the unit's 12 under allocation (7), other (4) and training delay (1), and none under queued writes, the BTB way, the write rule or a sweep. ``allocation`` names the first difference found, not a proven cause (Accuracy, bubbles and write rate). Over the allocation seeds of the testbench the baseline itself spans 0.98 to 1.09 MPKI on dispatch, and the unit's 1.074 lies inside that span (``make test-full``). The other four traces meet the target, recursion among them (0.986 in both runs), which missed it on the earlier RTL with 1.042. In ``make test-full`` runs of an earlier RTL, stepping the allocation LFSR once per trained branch instead of once per attempt took dispatch from 1.034 to 0.989 and recursion from 1.042 to 1.000, but nested_loops from 1.005 to 1.041, and made the suite worse (38.35 against 38.24 MPKI), so it was not kept (direction note, Allocation choice).
- The first block after a back-end redirect issues late from the third restart within one unbroken backlog of early-table writes in S0's bank, whatever the spacing of the redirects (prediction note, Update engine). A restart cycle lands no early write that meets S0's bank below its bound, so every restart puts the backlog one cycle further behind, and from the third restart on a write at its bound wins the restart cycle. S0 then stalls one cycle for each record of the backlog at its bound, up to 54 cycles, 7 for the records formed before the redirect and at most 47 after it. In ``make test``, top_alternate_redirects (redirects two cycles apart) restarts late 209 times out of 5,499, by up to 9 cycles, and top_redirect_bursts_1 6 times out of 2,073, by up to 3. top_spaced_redirects, groups of three redirects three to seven cycles apart in a loop that writes S0's BTB set in nearly every cycle, restarts late at the third redirect of 117 of its 1,037 groups, by up to 27 cycles, and its checks find every stall cycle spent on an early write of the restart bank formed eight cycles before, and every late restart after two restarts within its backlog. top_spaced_bursts_1 and _2, random bursts with redirects 3 to 12 cycles apart, restart late 42 times out of 1,651 and 11 out of 1,513, by up to 29 and 21 cycles. top_restart_longest releases a full FTQ into training before three redirects two cycles apart and reaches 49 cycles, with 42 entries trained from the redirect on. In ``make test-full``, whose burst runs last 150,000 cycles, full_redirect_bursts_1 and _2 restart late 2 times out of 16,289 and 7 out of 17,622, by up to 7 and 6 cycles, and full_spaced_bursts_1 and _2 126 times out of 8,393 and 258 out of 12,037, by up to 26 and 27 cycles. Every late restart of the burst runs came at the third or a later redirect of its burst. top_redirect_bursts_2 restarts every block in time in ``make test`` but restarts one late in the Verilator build of ``make coverage``, whose random draws give other bursts. All of these runs are listed as known. Redirects in consecutive cycles do not delay a restart: top_triple_redirect (1,544 bursts) and top_restart_burst (573 bursts, 502 with writes of the restart's set queued) restart every block in the next cycle.
- top_full_window, the directed test built from dispatch's costliest branch, fails and is listed as known. Its branch shares a window with four returns, so each pass over them evicts it, and when it is next taken twice in a row the second occurrence is predicted before the fill of the first has landed. The branch report puts these mispredicts under training delay and queued writes. Neither the TAGE nor the BTB choice can remove them, because the unit trains only at commit.
- Reduced mode powers no memory down, so the requirement's shutdown of the tagged, corrector and indirect SRAMs is not met. ``bkw_sram_1rw`` reads its power-down input only in its simulation model, so the power-down outputs of ``bkw_pm`` drive no cell of the netlist. The macros that the wrapper places (``fakeram_512x8`` for the tagged tables, ``fakeram_256x64`` for the L2) have no power-down pin, the layout uses the platform's power grid with every VDD pin on one net in one domain, and the PDK has no power switch cell, so the block has no switched supply and no isolation. The corrector and indirect tables are flops whose clocks are gated. In the netlist, reduced mode therefore parks the groups (no enable reaches a parked macro, their clocks are gated and their writes are dropped) and nothing else. In silicon the contents survive, although the unit treats them as lost and sweeps them at wake, and the groups keep their leakage. A power controller has no rail of these groups to switch off, and macros without supply would float their outputs into the read multiplexers, so the supply must stay on (interface note, Reduced mode).
- The routed netlist is proved unit by unit, not as a whole. A unit's proof leaves out its output bits that nothing outside the unit reads, and the top proof ties every unit input bit that its unit does not read to its synthesized source, through buffers and inverters (``tools/equiv.mk``). 113 such bits of ``u_ras.upd_i`` whose synthesized source is other logic stay compared. Both rest on the top proof, which sees the units as black boxes, and on the unit proofs, which keep those inputs free. A whole-design proof of an earlier flat layout ended twice without an answer.

Accuracy, bubbles and write rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The MPKI ratio reaches 1.13 on the directed corrector tests, 1.38 on the directed tests that switch context, reset or reuse wrong-path indices, and 8.6 on top_stale_train (39 MPKI, commits delayed on purpose) in ``make test``. The baseline does not model those events. The target applies to the trace suite.
- The offset rule of BTB replacement makes two returns of dispatch's four-function window share a victim way, and they evict each other on every pass. Between ``make test-full`` runs without and with the rule, return MPKI on the full dispatch run rose from 1.68 to 4.33, while its conditional MPKI fell from 2.09 to 1.05 (direction note, Allocation choice). Those runs came before the L2 BTB. The full dispatch run of the current RTL gives 0.91 return MPKI against 0.86 of the immediate-training model (``make test-full``).
- The causes of the branch report are judged in the monitor's model when the unit trains the entry. ``allocation`` and ``write_rule`` name the first difference found, not a proven cause, and its re-prediction reads the use-alternate counter as it stands, without the rule for the first cycle of a TAGE sweep.
- Bubbles per taken branch meet the 0.6 target over the suite (0.529 in ``make test``), but the full runs of nested_loops (0.757), outer_history (0.608) and random_branches (0.602) miss it alone (``make test-full``). Of the 64,282 S2 overrides of the seven full runs, 30,626 turn a block whose micro-BTB hit the BTB confirmed and that no veto stopped. Where S2 takes the vetoed branch, the block pays an override that the kept hit would not have paid. This happened to 2,746 of the 7,523 vetoes of the full runs, which the bubble bounds count as overrides of a micro-BTB miss (prediction note, Micro-BTB).
- Tagged writes meet the 0.3 target over the seven traces (0.225 in ``make test``, 0.223 in ``make test-full``), but not on the full runs of nested_loops (0.327) and outer_history (0.323) alone, nor on the allocation-failure and tight-loop tests. The three write-rate rules of TAGE training (direction note, TAGE, Training) cost accuracy. In earlier ``make test`` runs, before the corrector was added, conditional MPKI with the rules was 1.9% higher over the suite than without them, 5.2% higher on nested_loops and 6.6% higher on dispatch.
- The IMLI components gain little on outer_history (72.0 MPKI against 74.8 without them in the immediate-training model, ``make test``). The compiler placed a conditional branch of the inner loop body above the loop head, so it is backward and clears the IMLI counter whenever it is not taken. A loop-aware counter that keeps counting through such branches removed most of outer_history's mispredicts in a study of the reference model alone. It needs about 49 more bits of speculative state per checkpoint and is not built.
- The outcome history and the j-1 vector are indexed by address bits and the IMLI count only, so branches of different windows share entries at some counts (direction note, IMLI state).
- The early-correction buffer is left out. Built with its reference model and run through the whole top-level suite in an earlier ``make test``, it changed trace MPKI by -2.4% to +2.0% and made training form writes that change nothing (direction note, Early correction).

Specification gaps
~~~~~~~~~~~~~~~~~~

- The prediction note does not say which BTB writes a block takes into its saved ways when S0 fired it without a BTB read, during a sweep of the BTB group. The reference model applies those that land from two cycles before the block's FTQ write, and no run disagreed with the design. Such entries carry the sweep mark and form no BTB write, so training does not depend on it.
- Training sees every earlier write to the values an entry saved, with three exceptions stated in the prediction note (Training). The corrector and the indirect predictor read their tables at training and have no such exception.
- An entry committed after an operation was accepted and trained before its sweep starts is not dropped, so for a flush by ASID its BTB fill of another hash survives the flush. Fills of the flushed hash from such entries are swept.
- A power controller that lowers its request during the post-reset sweep gets no acknowledge, and the groups parked at reset are swept from the idle state (interface note, Reset). ``unit-pm`` checks this case, but no top-level test produces it, and the sweep controller's proof assumes that a request high during reset stays high until the acknowledge, so the proof does not reach the case.

Verification limits
~~~~~~~~~~~~~~~~~~~

- The veto is checked through S0's next PC and the S1 and S2 redirects of each block, not through the veto read itself, which the testbench does not watch. Copies of the bubble check that veto on an unstable entry, in the cycle after a back-end redirect, or while the TAGE group is closed each failed against the design. top_loop_veto depends on TAGE predicting its triangular loop's exits, because the S1 direction table learns only the directions that S2 writes.
- top_ubtb_veto_bound never reaches a vetoed hit that S1 alone changes, which the interface note (Bubbles) holds to the main-BTB bound. Each vetoed hit that it follows is either kept as a fall-through or overridden by S2.
- The bubble check skips every block whose reads it cannot follow, for example a block without an early read two cycles before its FTQ write, and counts it under the cause ``other``. Each run prints the checked and skipped blocks (``METRIC bubble_checked``, ``METRIC bubble_skipped``) and fails when it skips more than 1% of its blocks, so up to 1% of a run's blocks may go unchecked.
- The suite figure ``bubbles_ubtb`` (the micro-BTB column of the cause table) counts vetoed blocks that S1 and S2 keep as fall-throughs under the micro-BTB cause, although the interface note (Bubbles) makes a vetoed hit a micro-BTB miss.
- The S1 direction table's write timing is hardly observable. A copy of the bubble check in which a read in the cycle after a block's FTQ write already sees that block's entry passed top_random_1, top_tight_loop and top_short_loops.
- Maintenance and reduced mode run at random times only on the three random lines with ``+maint_pwr``. The other random lines leave both ports idle, so that their figures stay comparable, and the directed tests run one seed each.
- The longest time from acceptance to ``maint_done_o`` was 1,057 cycles, for a flush by ASID with commits held back (top_maint_held, ``make test``), against the limit of 1,100. The sweep controller's proof (``make formal``) reaches the limit only with training reaching the recorded commit position within 68 cycles of acceptance.
- The return-stack proof (``make formal``) holds at most 4 blocks where the design allows 51, and takes the address that training computes as given. The sweep controller's cover points reach only the early post-reset sweep, and nothing bounds the time from a power request to its acknowledge.
- No directed test makes a block that read the tagged tables reach S2 in the first cycle of a TAGE sweep. The case was reached by chance in top_maint_flush_all, where it showed a reference-model error that is fixed.
- The corrector's threshold is read in the cycle S1 fires, but no test tells that timing apart, because at most two threshold flags per test would change if it were read a cycle later. top_ras_read_timing checks the same timing for the return stack.
- The corrector and indirect tables are flops. Their simulation model turns the contents to X at the first clock edge after parking starts, which is the first cycle of the wake sweep because the groups' clocks are stopped while parked. A read in a parked cycle before it would still see the old contents, but it would register nothing with the clock stopped.
- The testbench assigns each macro to its table group by the instance path (``tage``, ``btb``, ``bim`` in the name), for the check that no parked macro is enabled and for the enable counts of reduced mode.
- The monitor reads ``ras_s0_addr``, ``spec`` and ``rule_valid``, which the interface note does not list as observation nets.
- ``bkw_tb_cover`` reads nets inside ``bkw_ras``, ``bkw_ind``, ``bkw_ftq`` and ``bkw_pm`` by their hierarchical names, so renaming one of them breaks the build of the top-level testbench.
- The update engine's unit testbench drives stand-in training rules. The real rules are checked by their own unit tests and, inside the engine, only by the top-level tests.
- A top-level run that fails ends on ``$fatal`` and writes no coverage data. The known-issue runs that fail therefore add nothing to the coverage figures. The coverage summary names every run without data and the reason.
- The S1 direction table (``bkw_s1_dir``) has two mutant rows, both in control logic. Its only data line drew a row that does not build, and no other data line is left to draw.
- The model's BTB, return-stack and indirect training take the final taken branch from the note's rule in the testbench's rules package. Their earlier searches let a slot win over the extra outcome and took the predicted taken slot of an entry that was not truncated. In one ``make test`` run no trained entry reached a case in which the rules differ, and the check counts of ``make test`` did not change when the BTB training moved to the note's rule.
- Every top-level test draws its knobs (fetch-ready share, resolve latency, commit delay, wrong-path resolves) with ``randomize()``, whose solver picks other values in the Verilator build than in the simulator for the same seed. The coverage runs therefore drive other stimulus than ``make test`` does, for example fetch ready 58% against 90% and resolve latency up to 17 against 6 cycles in ``top_ras_wrong_path``. That test counted only the wrong-path calls written after its hold started, so under the slower fetch of the Verilator build it saw 8 overflowing wrong paths where the design repaired 78, and failed its bound of 10. It now also counts the calls already live when the hold starts (151 in the simulator, 78 in the Verilator build). top_l2_phantom fixes its knobs at the simulator's values, because those of the Verilator build evicted no alias copy into the L2 and left the test without a phantom to follow.
- Mutants M30 and M117 are waived (``dv/mutants/README.rst``), both reset values that no read sees, which is the limit of two. M72 is proved equivalent only for the entries the FTQ can record.
- The package's functions carry six mutant rows (M110 to M115), two of them in the rule for the entry's final taken branch. Faults in ``btb_tag``'s upper term and in ``trained_off`` were caught only once ``top_random_high`` and ``top_trap_after_resolve`` were added (Faults of the released block), so other package functions may hold terms that no test reaches.
- No rule removes a BTB way that predicts a branch at a plain instruction. Since the tag folds in ``pc[22:15]``, two windows alias only when they lie in different aligned 8 MiB regions, or in two contexts of equal privilege and ASID hash, and no trace of the suite shows an aliased redirect (``METRIC alias_mispredicts`` 0 on both large-footprint traces, ``make test`` and ``make test-full``, where release 1.1 gave 27,037 on the full run of trace_large_footprint). Where windows still alias, the alias is resolved as a redirect that is not a branch, which truncates its entry as a trap, so the entry does not train the BTB and the alias predicts again. Each such redirect costs a restart that the MPKI figures do not count.
- The reference model's immediate-training baseline resynchronizes to the next trace record when that record lies more than 1 MiB ahead, which only the directed L2 programs, whose copies sit 32 MiB apart, reach without a branch record.

- Each new directed L2 test was run once on a copy of the design with a matching fault (deliberate test bugs, outside the repository). top_l2_move_two, top_l2_move_back_to_back, top_l2_window_expiry, top_l2_yield, top_l2_inflight_flush_asid and top_l2_inflight_pwr failed on their own checks. top_l2_mixed_window (an L2 way winning a tie with a main way) failed only on the scoreboard and the assertion ``a_main_wins``, top_l2_reset (the count not cleared by a reset) and top_l2_inflight_fence_i (the count not cleared by the hold) only on the assertion ``a_count_clear``, because the sweep that follows clears the count before any read shows it. top_l2_update_collide (a read that misses the write of the cycle before) and top_l2_phantom (moves without the recorded-outcome test) passed their faults. Their stimulus was then changed, so that collisions write a new entry and a phantom branch is predicted not taken (top_l2_phantom_not_taken), and top_l2_mixed_window gained its own check of the tie, but these three were not run again on the faulty copies.
- The scoreboard checks that every offered victim equals the entry that the way held, but it counts a lost victim as an error only when one of the six newest queued records would have given it, so a victim lost although a read reached it goes unnoticed. The unit test of the update engine checks the captures from reads exactly. The scoreboard's victim queue allows one place more than the note, and its bound check accepts both readings of whether the victim being written still counts, because the note does not say whether the entry in the read-modify-write is still queued.
- The scoreboard does not check ``l2_load`` for a block squashed in its read cycle, nor ``meta.btb.l2_read`` for a block written while the BTB group is swept.
- top_l2_victim_held reaches the full victim queue with one drop, so a small change of timing can leave it below its own check.
- The reference model judges the L2 victim bound and the landing bound of the BTB, bimodal and tagged writes in the cycle after the bound, and skips a cycle in which the group is closed. A write that misses its bound is therefore not reported by the model when its group closes in the next cycle. The design's assertions ``a_vic_bound`` and ``a_bound_btb``, ``a_bound_bim`` and ``a_bound_tage`` judge the bound cycle itself. The L2 unit testbench reports a missed victim bound one cycle late in the same way, and there such a miss is seen only by its comparison of every write and its check of forced steps.
- The L2 watch of the top-level tests judges the latency of each written victim but reports no victim that is never written, which is left to the reference model. Of the tests that use the watch, only top_l2_park_victim_bound checks every queued victim in its bound cycle.
- The reference model takes the closed cycles of each group from the design's sweep net, not from ``pwr_req_i``. Only top_l2_park_victim_bound checks that the L2 parks three cycles after the request rises.
- The update engine's unit testbench sweeps its table groups but never parks one, so the engine's handling of a park is checked by the top-level tests alone.
- In the Verilator build of ``make coverage`` a failed design assertion prints its message but neither ends the run nor changes its exit status, so the coverage step counts such a run as passed. The assertions fail a run in ``make test``.

Implementation and layout
~~~~~~~~~~~~~~~~~~~~~~~~~

- Timing meets 2.5 ns by synthesis's layout estimate with only 5.3 ps to spare in release 1.1 and 5.8 ps with the sweep mark (``make synth``), on the path from the FTQ's repair-port register into S1's block register, and the path from the BTB's read register into the history ring follows at 32.6 ps. The RTL before the victim wait rule gave 12.2 ps, so the estimate moves by more than the margin between runs. The layout meets setup at WC with 18.5 ps, on a port path (``make pnr-check``).
- The design meets 2.5 ns by synthesis's layout estimate with 18.1 ps to spare, on the path from the FTQ's repair-port register into S1's block register (``make synth``), and the layout meets it with 37.0 ps at WC (``make pnr-check``). The estimate moved by tens of picoseconds with changes that touch no logic on its worst path.
- Synthesis and layout keep the units as modules so that the routed netlist can be proved unit by unit. Synthesis then optimizes no logic across unit ports, and the layout keeps the drivers of 6,307 unit port nets that nothing reads (``syn/pre_floorplan.tcl``, floorplan log of ``make pnr-layout``). The hierarchical netlist has 750,834 cells after synthesis (``make synth``).
- Repairs copy no gates (``syn/config.mk``), because a copy beside a unit port gave units new ports in an earlier layout, which the unit proofs refuse. ``make pnr-check`` fails on any stage log that reports a new port of a kept unit, and the last layout reported none. The repair of clock tree synthesis rebuilds no logic, because a rebuild there crossed the ports between ``bkw_tage`` and ``bkw_pred_pipe`` without such a report (design review, F9). Only ``make pnr-equiv`` can see a rebuild across a port.
- The unit proofs compare each unit at its default parameters, which are those the top gives it, so a change of the top's parameters needs new proofs. The top proof runs with the rule on clock and reset pulses off, because the reset synchronizer's flops have no partner in the reference, so glitches on clock and reset are not checked there. Five proofs of the routed netlist (``bkw_bpu``, ``bkw_ind``, ``bkw_pred_pipe``, ``bkw_sc``, ``bkw_tage``) take an unknown value of the RTL as any value, as the reference's findings ask.
- The layout margins are thin, hold at BC with 19.4 ps and at WC with 22.3 ps (``make pnr-check``). A first layout of the release netlist repaired hold to zero and ended with -3.1 ps at BC after detailed routing, so hold is now repaired to a margin of 20 ps (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), which cost setup at WC 7.9 ps (26.4 ps before). The flat layout of an earlier RTL moved by about 10 ps between runs of the same netlist.
- ``make pnr`` runs no LVS and no DRC other than the router's own, and the supply connections of the macros were not checked beyond the checks of the layout flow. The antenna repair after global routing found no violation (``make pnr-layout`` route log).
- The gate-level test compares the netlist's outputs with the RTL's in every cycle, while the monitor and the reference model read the RTL's internal nets, so a fault inside the netlist is seen only once it reaches an output. The macro watch is bound into every macro model, so it counts the macros of both designs and the reduced-mode enable counts of a gate-level run are doubled. The gate-level simulation has no delays, so the clock tree of the routed netlist runs without skew.

