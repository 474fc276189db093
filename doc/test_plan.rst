=========
Test plan
=========

The verification of Linarite-DBA rests on one transaction-level
reference model, written from the interface specification and the unit
documents without reference to the RTL. The top-level tests drive the block with the APB,
upstream framer, downstream framer and receiver-wrapper bus-functional
models, and compare every map with the model's prediction descriptor by
descriptor. The hardest units also have testbenches of their own. Every
test is self-checking, runs on a fixed seed, and is registered in the
test table of its area, so that ``make test`` runs it under Verilator
with the bound checkers on and, where the table says so, under Icarus.

A test whose table status is "known" still runs in ``make test``. Its
failure is reported as a known issue and does not fail the run. You can
print every registered test with its status by running
``python3 scripts/run_tests.py --list``.

Each row below names the registered tests that cover a case and their
status. A status is "passes" when the tests pass in ``make test``, "known
issue" when a test fails and is listed as one, "planned" while no test
exists, and "not built yet" while a unit that the test needs is missing.

Registered tests
================

.. list-table::
   :header-rows: 1
   :widths: 14 58 28

   * - Unit
     - Tests
     - Status
   * - lr_arb
     - ``arb_directed_vl``, ``arb_random_s1_vl`` to ``arb_random_s3_vl``,
       ``arb_saturate_s1_vl``, ``arb_saturate_s2_vl``, ``arb_reset_s1_vl``,
       ``arb_reset_s2_vl``, and under Icarus ``arb_directed_iv``,
       ``arb_random_s1_iv``, ``arb_saturate_s1_iv``, ``arb_reset_s1_iv``
     - passes in ``make test``
   * - lr_asg
     - ``asg_directed_vl``, ``asg_random_vl``, ``asg_share_vl``,
       ``asg_remainder_vl``, ``asg_share_mixed_vl``, ``asg_directed_iv``,
       ``asg_random_iv``
     - passes in ``make test``
   * - lr_asg
     - ``asg_share_random_vl``
     - known issue
   * - lr_asg
     - ``asg_ploam_vl``, ``asg_ploam_iv``: PLOAM grants with and without
       assured words, a PLOAM grant that just fits and one that does not,
       one without excess room, a poll that keeps the overhead of a later
       assured-only ONU, a poll from the assured rate, and the descriptor
       and burst limits with windows, each against records worked by hand
     - passes in ``make test``
   * - lr_bpl
     - ``bpl_seed1_vl``, ``bpl_seed2_vl``, ``bpl_seed3_iv``,
       ``bpl_window_placement``, ``bpl_two_windows``
     - passes in ``make test``
   * - lr_spram
     - ``spram_behav_vl``, ``spram_macro_vl``, ``spram_behav_iv``,
       ``spram_macro_iv``
     - passes in ``make test``
   * - lr_csr
     - ``csr_regs_vl``, ``csr_admit_vl``, ``csr_flip_vl``,
       ``csr_random_vl``, and at the small size ``csr_small_regs_vl``,
       ``csr_small_admit_vl``, ``csr_small_flip_vl``,
       ``csr_small_random_vl``, ``csr_small_all_vl``,
       ``csr_small_regs_iv``, ``csr_small_admit_iv``,
       ``csr_small_flip_iv``, ``csr_small_random_iv``
     - passes in ``make test``
   * - lr_map
     - ``map_directed_vl``, ``map_race_vl``, ``map_random_s1_vl`` to
       ``map_random_s3_vl``, ``map_reset_s1_vl``, ``map_reset_s2_vl``
     - passes in ``make test``
   * - lr_rpt
     - ``rpt_random_s1``, ``rpt_random_s2_resets``, ``rpt_b2b``,
       ``rpt_fifo_full``, ``rpt_drop``, ``rpt_wrap``, ``rpt_hold``,
       ``rpt_tag``, ``rpt_first``, ``rpt_full_size``, ``rpt_alias``,
       ``rpt_backpressure``, and under Icarus ``rpt_random_iv``,
       ``rpt_b2b_iv``, ``rpt_fifo_full_iv``, ``rpt_drop_iv``,
       ``rpt_hold_iv``, ``rpt_tag_iv``, ``rpt_alias_iv``, ``rpt_first_iv``,
       ``rpt_backpressure_iv``
     - passes in ``make test``
   * - lr_evq
     - ``evq_random_vl``, ``evq_order_vl``, ``evq_overflow_vl``,
       ``evq_first_vl``, and under Icarus ``evq_random_iv``,
       ``evq_order_iv``, ``evq_overflow_iv``, ``evq_first_iv``
     - passes in ``make test``
   * - lr_tme
     - ``tme_random_vl``, ``tme_step_vl``, and under Icarus
       ``tme_random_iv``, ``tme_step_iv``
     - passes in ``make test``
   * - lr_mon, lr_tln
     - ``mon_directed``, ``mon_random_s1``, ``mon_stall``, ``mon_reset``,
       ``mon_full``, and under Icarus ``mon_directed_iv``,
       ``mon_random_iv``, ``mon_reset_iv``
     - passes in ``make test``
   * - lr_qwn
     - ``qwn_directed_vl``, ``qwn_random_s1_vl``, ``qwn_random_s2_vl``,
       ``qwn_reset_s1_vl``, and under Icarus ``qwn_directed_iv``,
       ``qwn_random_s3_iv``, ``qwn_reset_s2_iv``
     - passes in ``make test``
   * - reference model
     - ``model_selfcheck_vl``, ``model_selfcheck_iv``
     - passes in ``make test``
   * - top
     - ``top_smoke_vl``, ``top_smoke_iv``, ``top_build_time``,
       ``top_no_fallback``, ``top_commit_traffic``,
       ``top_commit_boundary``, ``top_report_during_pass1``,
       ``top_early_cutoff``, ``top_onu_disable``, ``top_reset_traffic``,
       ``top_fair_share``
     - passes in ``make test``
   * - top
     - ``top_fair_share_random``
     - known issue
   * - top
     - ``top_fallback_order``, ``top_onu_skip``, ``top_rreq_last``,
       ``top_polls``
     - passes in ``make test``
   * - top
     - ``top_share_mixed``, ``top_share_mixed_dba4``,
       ``top_share_mixed_dba8``, ``top_share_classes``,
       ``top_share_on_off``, ``top_admission``
     - known issue, the block and the model agree and both miss the
       target or the assured rates
   * - top
     - ``top_windows``, ``top_qwn_discarded_request``,
       ``top_win_ranging``, ``top_win_ploam``
     - passes: every map equal to the model's, no burst or grant in a
       quiet window, and every window and PLOAM event read as the model
       predicts
   * - model
     - ``model_windows_vl``, ``model_ploam_vl``, random quiet windows and
       PLOAM requests in the model self-check, every map checked by the
       framer model
     - passes: 720 random maps each, about 590 of them with windows, and
       716 PLOAM grants in ``model_ploam_vl``, every map within the
       descriptor, burst, capacity and maximum-rate limits
   * - top
     - ``top_no_fallback_2000``, run by ``make longrun``
     - not run on the current tree
   * - top, monitoring and events
     - ``top_mon_frame_tag_match_vl``, ``top_mon_frame_tag_match_iv``,
       ``top_mon_miss_alarm``, ``top_mon_rogue``, ``top_mon_late_records``,
       ``top_mon_counters``, ``top_mon_timeline_full``,
       ``top_evq_overflow``, ``top_evq_irq``, ``top_tme_probe``
     - passes in ``make test``
   * - top, monitoring and events
     - ``top_evq_sources``
     - passes in ``make test``
   * - top, monitoring and events
     - ``top_tme_step``
     - known issue


Corner cases
============

The requirements name these cases, and the interface specification gives
the expected outcome of each under "Concurrent requests".

.. list-table::
   :header-rows: 1
   :widths: 42 24 14 20

   * - Case
     - Test
     - Unit
     - Status
   * - A commit requested in the cycle of a DBA-cycle boundary, at a
       one-frame and a multi-frame DBA cycle. The flip must come at a
       later boundary and the job of the flip frame must use the new bank.
     - ``csr_flip_vl``, ``top_commit_boundary``
     - lr_csr, top
     - passes
   * - A report written to an allocation while pass 1 of its port reads
       it, in the cycles just before, at and after the read. The report
       must apply to the next job only.
     - ``top_report_during_pass1``, unit case ``rpt_read_collision``
       planned
     - lr_rpt, top
     - passes at top level, unit case planned
   * - A ranging window landing where interval-one fixed grants must fit,
       at mid-frame, at the frame end and overlapping a cluster span.
     - ``bpl_window_placement``, ``top_win_ranging``, ``top_windows``
     - lr_bpl, lr_qwn
     - passes at unit level and at top level
   * - An early cut-off while the job is queued and while it is in
       pass 1. The barrier must be released and the following frames must
       match the model.
     - ``top_early_cutoff``, ``arb_directed_vl``, ``rpt_drop``
     - lr_arb, lr_rpt, top
     - passes
   * - An early cut-off while the job is in passes 2 and 3, in pass 4,
       while lr_bpl plans, while the map is emitted, and with the
       end-of-map at the edge that samples the cut-off. The fallback map
       must follow, and the discarded map must leave no trace in the
       timeline, counters or reports.
     - ``top_early_cutoff``, ``map_directed_vl``, ``map_race_vl``
     - lr_map, top
     - passes
   * - An ONU deactivated with grants in a built map, in a map being
       emitted, and as the only ONU of a fallback map.
     - ``top_onu_disable``, ``map_directed_vl``
     - lr_map, top
     - passes
   * - Reset asserted in mid-traffic on every stream, with the framers
       reset with the block.
     - ``top_reset_traffic``, ``arb_reset_s1_vl``, ``map_reset_s1_vl``,
       ``rpt_random_s2_resets``
     - lr_arb, lr_map, lr_rpt, top
     - passes
   * - An APB register access, an APB table access and a status record
       offered in the first cycle after reset ends. The register access
       must complete, and the others must wait for initialization.
     - ``top_reset_traffic``, ``csr_regs_vl``, ``rpt_first``
     - lr_csr, lr_rpt, top
     - passes

``top_reset_traffic`` makes the register access after its first reset
and the table access after its second, each with a status record, so the
two accesses are never offered in the same cycle.

Design review rows
==================

Every row of the design review has a test or run, or names the planned
one.

.. list-table::
   :header-rows: 1
   :widths: 8 30 22 18 22

   * - Row
     - What the test checks
     - Test or run
     - Unit
     - Status
   * - 1
     - every used map complete before its cut-off, no trace of a
       discarded map
     - ``top_early_cutoff``, ``map_race_vl``
     - lr_map, top
     - passes
   * - 2
     - every frame-start barrier released by two cycles after its
       cut-off and never more often than set, normal frames after a
       dropped job
     - ``top_early_cutoff``, ``rpt_drop``, assertions
       ``a_release_once`` and ``a_release_by_co`` of the lr_arb checker
     - lr_arb, lr_rpt, top
     - passes
   * - 3
     - a fallback-build job that waits for ``bpl_busy``
     - ``arb_directed_vl``
     - lr_arb
     - passes
   * - 3
     - a fallback build that follows another port's pass 4, both maps
       equal to the model
     - ``top_fallback_order``
     - lr_arb, top
     - passes
   * - 4
     - windows at mid-frame, at the frame end and over a cluster span
     - ``bpl_window_placement``
     - lr_bpl, lr_qwn
     - passes at unit level, the window check of lr_qwn is not built yet
   * - 5, 10
     - full table with the grant limit binding, weights 10 and 1 and
       weights 1 to 8, deficit saturation
     - ``asg_share_vl``, ``top_fair_share``, ``asg_directed_vl``
     - lr_asg, top
     - passes
   * - 10
     - full table with random weights from 1 to 255, alone and with a
       third idle and a third fed below its share
     - ``asg_share_random_vl``, ``asg_share_mixed_vl``,
       ``top_fair_share_random``
     - lr_asg, top
     - known issue
   * - 10
     - random weights with a third of the allocations idle and a third
       demand-limited, with DBA cycles of 1, 4 and 8 frames, with mixed
       classes and with on-off traffic, against the exact ideal
     - ``top_share_mixed``, ``top_share_mixed_dba4``,
       ``top_share_mixed_dba8``, ``top_share_classes``,
       ``top_share_on_off``
     - lr_asg, top
     - known issue, worst errors of 0.58% to 71.3% (block and model agree)
   * - 16
     - an ONU disabled after a frame start is skipped by the next job and
       its words go to the enabled ONUs, an enable write at the frame-start
       edge is not seen by that job
     - ``top_onu_skip``
     - lr_asg, top
     - passes
   * - 18
     - a split grant and a spread allocation with regular words, with the
       report request on the last descriptor and every granted word used
     - ``top_rreq_last``
     - lr_bpl, top
     - passes
   * - 19
     - a valid entry naming a zero-overhead profile is rejected, a
       zero-overhead profile named by no entry is not, assured-only ONUs
       reserve their overhead and every assured word is granted
     - ``top_admission``
     - lr_csr, lr_asg, top
     - known issue. Every commit result matches the rules, but 3 of 600
       assured grants fall short, because a poll grant can take the word
       of an overhead that a later assured grant needs
   * - 4, 13, 14
     - windows at the frame start and end and over the clusters of two
       eighths, two in one frame, one rejected, one taken by a job whose
       map is discarded and offered again
     - ``top_windows``, ``top_win_ranging``
     - lr_qwn, lr_bpl, top
     - passes
   * - 6
     - class weight sum far above the class words
     - ``asg_remainder_vl``
     - lr_asg
     - passes
   * - 7
     - event storm under traffic that overflows the queue, overflow
       interrupt seen, the oldest events of each source kept, no fallback
       map
     - ``top_evq_overflow``, ``evq_overflow_vl``
     - lr_evq, lr_mon, top
     - passes
   * - 8, 16
     - ONU disabled after the frame start, in a built map, in an
       emitting map and as the only ONU of a fallback map
     - ``top_onu_disable``, ``map_directed_vl``
     - lr_map, top
     - passes
   * - 9
     - cell count against the limit
     - cell count of ``make synth``
     - whole design
     - known issue
   * - 11
     - reports one frame behind the newest used frame, of the newest
       used frame and four frames behind
     - ``rpt_tag``, ``rpt_tag_iv``
     - lr_rpt
     - passes
   * - 12
     - a lost burst followed by the burst of the next frame from the same
       ONU and start word
     - ``mon_directed``, ``mon_directed_iv`` at unit level,
       ``top_mon_frame_tag_match_vl``, ``top_mon_frame_tag_match_iv``
     - lr_mon, top
     - passes
   * - 13
     - a window and a PLOAM request taken by a job whose map is
       discarded, then carried by a used map
     - ``qwn_directed_vl``, ``qwn_random_s1_vl``,
       ``top_qwn_discarded_request``, ``top_windows``
     - lr_qwn, top
     - passes at unit level and at top level
   * - 14
     - two windows in one frame with a cluster between them
     - ``bpl_two_windows``, ``top_win_ranging``
     - lr_bpl, lr_qwn, top
     - passes at unit level and at top level
   * - 15
     - a fallback-build job that waits for the standby region, and a
       fallback build that waits while the old fallback region is read
     - ``arb_directed_vl``, ``map_directed_vl``
     - lr_arb, lr_map
     - passes
   * - 15
     - a flip while the old fallback map is still emitted to a stalled
       framer, followed at once by another commit
     - ``top_standby_busy`` (planned)
     - lr_map, lr_arb, top
     - planned
   * - 17
     - status records at the edge that samples a strobe, and a COMMIT
       write at the edge that samples a boundary frame start
     - ``top_report_during_pass1``, ``rpt_random_s1``,
       ``rpt_random_s2_resets``, ``top_commit_boundary``
     - lr_rpt, lr_csr, top
     - passes
   * - 17
     - status records and APB writes at the edge that samples a strobe
       in one top-level case
     - ``top_strobe_edge`` (planned)
     - lr_rpt, top
     - planned
   * - 18
     - reports of spread and split allocations
     - ``rpt_frame_tag_subtract`` (planned)
     - lr_rpt, lr_bpl
     - planned, fix open
   * - 20
     - burst records of frame f accepted late in frame f+1 while the
       frame-start barrier is held by a long job backlog
     - the random lr_mon tests, which close frames at the mark, at unit
       level, ``top_mon_late_records`` at top level
     - lr_mon, lr_rpt, top
     - passes
   * - 21
     - maximum rate over DBA cycles of 1 to 3 frames, with the cycle
       length changed at each commit
     - maximum-rate check of the framer model in every top-level test,
       ``top_commit_traffic``
     - lr_asg, top
     - passes
   * - 21
     - maximum rate over a DBA cycle of 8 frames, across a flip that
       changes the cycle length
     - ``top_max_rate_cycle`` (planned)
     - lr_asg, top
     - planned
   * - 22
     - the map entry, replay record and timeline events of a quiet window
     - ``mon_random_s1`` and ``mon_stall`` for the timeline events of
       window records, ``bpl_two_windows`` for the map entry
     - lr_bpl, lr_tln
     - map entry and timeline pass at unit level, the top level waits for
       lr_asg and lr_bpl to take the outputs of lr_qwn

``asg_share_random_vl`` misses 0.5% for 14 of its 1,024 saturated
allocations, all of weight 12 or less, by up to 2.3 words. Their ideal share
over 64 frames is below 470 words, and an allocation's words over a window
can differ from its credit by up to two words (Assignment, section "Phase
balancing"). Where the ideal share is 1,000 words or more the worst error
is 0.151%. ``asg_share_mixed_vl`` keeps all 338 saturated allocations
within 0.5% (worst 0.490%), and the phases stop moving in frame 15 of a
24-frame warm-up.

``top_fair_share_random`` and the top-level share tests of mixed demand
fail with the block and the model in agreement (see the Targets table). In
``top_fair_share_random`` the service period now stays at 8 once it has
grown, and the phase groups balance to within 0.1%. The period grows from 4
to 8 in the job of frame 22, so phases still move during the first frames
of the 64-frame window that follows the 24-frame warm-up. The worst
allocation (weight 4, ideal 70.4 words) moved in frame 30 and was served 7
times in the window instead of 8. A model trace of the 24-frame run shows
the balance fields of the port state constant from frame 31 to frame 89,
so no phase moved in that stretch. With a 40-frame warm-up (``+warm=40``,
run by hand) 20 allocations still miss 0.5%, the worst by 9.1% (16 words
against an ideal of 17.6), because an allocation's words over a window can
differ from its credit by up to two words.

``top_tme_step`` fails its step-up bound. Block and model agree on every
map, and the estimate reaches 2,000 words 11 frames after a step from
125, where Traffic monitoring, section "Following a step", states 9. The
fold of frame f is used by the map of frame f+2, so the estimate grows by
about 1.28 a frame rather than 1.5. The step-down bound is met.

Targets
=======

The targets are the requirements' figures. Each test or run measures its
figure against the target, and a test fails when it is not met. Two targets are missed: the cell count and
the share outside index-patterned weights.

.. list-table::
   :header-rows: 1
   :widths: 30 18 14 38

   * - Target
     - Test or run
     - Make target
     - Result
   * - Every map written to the map SRAM within 40,000 cycles of its frame
       start, all four ports loaded, arbitrary phases and all frame starts
       in one cycle
     - ``top_build_time``
     - ``make test``
     - met. The worst end-of-map was offered 10,883 cycles after its
       frame start
   * - No fallback map in 2,000 frames with a full table and every port
       oversubscribed 2:1
     - ``top_no_fallback``, ``top_no_fallback_2000``
     - ``make test``, ``make longrun``
     - 40 frames per port pass in ``make test``. ``make longrun``, which
       now runs until every port has completed its frames, was not run on
       this release
   * - Saturated non-assured and best-effort allocations within 0.5% of
       their ideal weighted share over 64 DBA cycles, the share computed
       exactly by the model
     - ``top_fair_share``
     - ``make test``
     - met with weights 10 and 1 by index half (worst error 0.376%) and
       weights 1 to 8 by index (worst error 0.223%), against the exact
       weighted max-min ideal
   * - The same share target with random weights from 1 to 255 on one
       port
     - ``top_fair_share_random``
     - ``make test``
     - missed, known issue. The worst error is 13.4% (an allocation
       whose ideal is 70.4 words), and 21 of the 1,024 allocations are
       outside 0.5%. The service period settles at 8 and the phase groups
       weigh 16,450 to 16,460. The model predicts the same on every map
   * - The same share target with random weights, a third of the
       allocations idle and a third demand-limited or on-off, DBA cycles of
       1, 4 and 8 frames, and mixed classes
     - ``top_share_mixed``, ``top_share_mixed_dba4``,
       ``top_share_mixed_dba8``, ``top_share_classes``,
       ``top_share_on_off``
     - ``make test``
     - missed, known issue, with block and model in agreement on every
       map. Worst errors of the saturated allocations whose ideal is 200
       words or more: 6.66% (4 of 309 outside 0.5%), 0.58% (65 of 309),
       0.65% (2 of 343), 71.3% (406 of 412, mixed classes) and 13.1% (30 of
       349, on-off traffic)
   * - Under 120,000 standard cells after synthesis, macros excluded, no
       per-allocation state in flops
     - cell count of the flat ASAP7 synthesis
     - ``make synth``
     - missed, known issue. 280,841 standard cells and 305 macros with
       every unit present, after a first count of 277,385 in this
       release. No per-allocation flop array was found
   * - 400 MHz with no negative setup or hold slack at the slow and fast
       corners
     - timing report
     - ``make pnr``
     - not measured after layout, because ``make pnr`` was not run to
       completion. Before placement, ``make synth`` gives a worst setup
       slack of +102.2 ps at the slow corner on data pins
   * - 90% of lines and branches, and every cover point below hit
     - coverage run
     - ``make coverage``
     - not measured, because ``make coverage`` does not exist yet

The 2,000-frame run takes 100 million cycles at the full size, far more
than the ten-minute budget of ``make test`` allows. It is registered in
its own table as ``top_no_fallback_2000`` and runs with ``make longrun``.

Formal proofs
=============

SymbiYosys checks these properties with ``make formal``, which fails
unless every task of every proof ends in PASS. The lr_arb proof is
complete. The lr_bpl and lr_map proofs are bounded and say nothing about
traces longer than their depth. ``make formal`` does not run in CI yet.

.. list-table::
   :header-rows: 1
   :widths: 40 24 12 24

   * - Property
     - Proof
     - Unit
     - Status
   * - No burst window overlaps another or crosses the frame end, and a
       plan stays within the grant and burst limits
     - ``lr_bpl_plan_bmc22.sby``, two ports and eight allocations
     - lr_bpl
     - passes to depth 22 only
   * - The same with up to two quiet windows, every window holding its own
       descriptor and nothing else
     - ``lr_bpl_window_bmc24.sby``, two ports and eight allocations, plan
       closed by cycle 3
     - lr_bpl
     - passes to depth 24 only
   * - A used map is emitted whole, with end-of-map on its last
       descriptor and nothing after it
     - ``lr_map_emit_bmc20.sby``, two ports, eight ONUs and regions of
       four entries
     - lr_map
     - passes to depth 20 only
   * - Every slice request is granted within one pass plus the number of
       requesters
     - ``lr_arb_latency.sby`` (``abc pdr``), two ports and eight
       allocations
     - lr_arb
     - passes, full proof

At the full size the lr_arb bound comes to 1,035 cycles. The lr_arb and
lr_bpl properties are also written as concurrent assertions in the bound
checkers and run in simulation. Several lr_map emission properties, such
as the end-of-map on the last descriptor only, are checked only by the
proof, and in simulation by the framer model of the top-level testbench.
The formal proofs README lists each property with its bound-checker
assertion, or says that it has none.

Cover points
============

The cover points are to be collected in the bound checkers and the
top-level testbench, and ``make coverage`` is to report every one that was
not hit. Neither exists yet, so no cover point below is counted. Several
conditions are reached by directed tests named above (for example a job
dropped at the cut-off in ``arb_directed_vl``), but a directed case does
not count as a cover point.

.. list-table::
   :header-rows: 1
   :widths: 24 50 12 14

   * - Cover point
     - Condition
     - Unit
     - Status
   * - ``cp_commit_boundary``
     - a COMMIT write completes at the edge that samples a boundary
       ``frame_start``
     - lr_csr
     - planned
   * - ``cp_shadow_pending``
     - a shadow write completes with PSLVERR while a commit is pending
     - lr_csr
     - planned
   * - ``cp_apb_wait_pass1``
     - an APB table access waits while its port is in pass 1
     - lr_arb
     - planned
   * - ``cp_copy_wait``
     - a shadow read waits for the post-commit copy
     - lr_csr
     - planned
   * - ``cp_report_at_read``
     - a report for allocation i enters the RMW pipeline while pass 1 of
       its port reads i
     - lr_rpt
     - planned
   * - ``cp_rmw_forward``
     - an update takes a forwarded result from an older update of the same
       entry
     - lr_rpt
     - planned
   * - ``cp_tag_subtract``
     - a report is corrected by one, two and three later frames
     - lr_rpt
     - planned
   * - ``cp_tag_stale``
     - a report four or more frames behind is handled as corrupted
     - lr_rpt
     - planned
   * - ``cp_ingest_full``
     - ``status_ready`` is low because the ingest FIFO is full
     - lr_rpt
     - planned
   * - ``cp_fs_same_cycle``
     - all ports see ``frame_start`` in the same cycle
     - lr_arb
     - planned
   * - ``cp_co_queued``
     - a map job is dropped at the cut-off
     - lr_arb
     - planned
   * - ``cp_co_pass``
     - a job is aborted in pass 1, 2 and 3, and a job in pass 4 finishes
       under a cut-off
     - lr_arb
     - planned
   * - ``cp_co_plan``
     - a map-kind plan is aborted
     - lr_bpl
     - planned
   * - ``cp_co_emit``
     - emission is stopped at a cut-off, including a late end-of-map
     - lr_map
     - planned
   * - ``cp_wait_emission``
     - a complete map waits for the previous emission and misses its
       cut-off
     - lr_map
     - planned
   * - ``cp_standby_busy``
     - a fallback-build job waits for ``map_standby_busy``
     - lr_arb
     - planned
   * - ``cp_fallback_after_plan``
     - a fallback-build job waits for ``bpl_busy``
     - lr_arb
     - planned
   * - ``cp_onu_filter_empty``
     - every descriptor of a map is filtered and a zero-size end-of-map
       is sent
     - lr_map
     - planned
   * - ``cp_grant_limit``
     - a sharing pass is cut by the grant limit
     - lr_asg
     - planned
   * - ``cp_burst_limit``
     - a sharing pass is cut by the burst limit
     - lr_asg
     - planned
   * - ``cp_capacity_cut``
     - a sharing pass is cut by the capacity
     - lr_asg
     - planned
   * - ``cp_deficit_saturate``
     - a deficit reaches its saturation bound
     - lr_asg
     - planned
   * - ``cp_max_rate``
     - an allocation is limited by its maximum rate over the DBA cycle
     - lr_asg
     - planned
   * - ``cp_split_burst``
     - a regular burst is split at an obstacle
     - lr_bpl
     - planned
   * - ``cp_move_burst``
     - a regular burst is moved past an obstacle
     - lr_bpl
     - planned
   * - ``cp_cluster_chain``
     - an anchor cluster starts at the end of an earlier cluster
     - lr_bpl
     - planned
   * - ``cp_window_before``
     - a cluster is placed right before a quiet window
     - lr_bpl
     - not built yet (lr_qwn)
   * - ``cp_window_after``
     - a cluster is placed right after a quiet window
     - lr_bpl
     - not built yet (lr_qwn)
   * - ``cp_qw_reject``
     - a quiet-window request fails the space or the position check
     - lr_qwn
     - not built yet
   * - ``cp_qw_reoffered``
     - a request taken by a discarded map is taken again by the next job
     - lr_qwn
     - not built yet
   * - ``cp_burst_missing``
     - an expected burst gets the missing verdict without a record
     - lr_mon
     - reached in ``mon_directed`` and every random lr_mon test, whose
       summary line counts the verdicts, not counted as a cover point
   * - ``cp_burst_protocol``
     - a burst record matches nothing, or repeats a verdict
     - lr_mon
     - reached as above, not counted
   * - ``cp_alarm``
     - an ONU reaches its consecutive-miss alarm
     - lr_mon
     - reached as above, and checked by count in ``mon_directed``, not
       counted
   * - ``cp_timeline_full``
     - the timeline FIFO is full and the replay waits
     - lr_tln
     - reached in ``mon_stall`` and ``mon_full``, whose summary line
       counts the cycles the replay waited, not counted
   * - ``cp_reset_traffic``
     - reset asserted while a descriptor is on offer and a status record
       is waiting
     - top
     - planned
   * - ``cp_reset_first_access``
     - an APB access and a status record offered in the first cycle after
       reset ends
     - top
     - planned
   * - ``cp_evq_overflow``
     - an event is dropped on a full queue and the overflow flag is set
     - lr_evq
     - checked by ``evq_overflow_vl`` and ``evq_random_vl``, not counted

Not yet covered
===============

These planned tests do not exist yet:

* ``top_standby_busy``, a flip while the old fallback map is still emitted
  to a stalled framer (row 15);
* ``top_strobe_edge``, status records and APB writes at a strobe edge in
  one top-level case (row 17);
* ``top_barrier_release``, a dropped job with a full ingest FIFO at top
  level (row 2, whose fix ``top_early_cutoff`` and ``rpt_drop`` already
  check);
* ``rpt_frame_tag_subtract`` for spread and split allocations (row 18) at
  unit level;
* ``top_max_rate_cycle``, a DBA cycle of 8 frames (row 21);
* ``rpt_read_collision``, the report-during-pass-1 case at unit level;
* every cover point of the table above, because no test counts them.

The lr_bpl proofs are bounded to 22 and 24 cycles and the lr_map proof to 20
cycles, and neither ``make formal`` nor coverage runs in CI.
