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
with assertions on and, where the table says so, under Icarus.

Each row below names the planned test, the unit it exercises, and its
status. A status is "planned" until the test exists and "not built yet"
while a unit that it needs is missing. The tests are listed here before
they are written, and the status column is brought up to date as they
land.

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
     - ``csr_commit_boundary``, ``top_commit_boundary``
     - lr_csr, top
     - planned
   * - A report written to an allocation while pass 1 of its port reads
       it, in the cycles just before, at and after the read. The report
       must apply to the next job only.
     - ``rpt_read_collision``, ``top_report_during_pass1``
     - lr_rpt, top
     - planned
   * - A ranging window landing where interval-one fixed grants must fit,
       at mid-frame, at the frame end and overlapping a cluster span.
     - ``bpl_window_placement``
     - lr_bpl, lr_qwn
     - not built yet (lr_qwn)
   * - An early cut-off while the job is queued and while it is in
       pass 1. The barrier must be released and the following frames must
       match the model.
     - ``top_barrier_release``
     - lr_arb, top
     - planned
   * - An early cut-off while the job is in passes 2 and 3, in pass 4,
       while lr_bpl plans, while the map is emitted, and with the
       end-of-map at the edge that samples the cut-off. The fallback map
       must follow, and the discarded map must leave no trace in the
       timeline, counters or reports.
     - ``top_early_cutoff``
     - lr_map, top
     - planned
   * - An ONU deactivated with grants in a built map, in a map being
       emitted, and as the only ONU of a fallback map.
     - ``top_onu_disable``
     - lr_map, top
     - planned
   * - Reset asserted in mid-traffic on every stream, with the framers
       reset with the block.
     - ``top_reset_traffic``
     - top
     - planned
   * - An APB register access, an APB table access and a status record
       offered in the first cycle after reset ends. The register access
       must complete, and the others must wait for initialization.
     - ``top_reset_first_access``
     - top
     - planned

Design review rows
==================

Every row of the design review has a test or run.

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
     - ``top_early_cutoff``
     - lr_map, top
     - planned
   * - 2
     - every frame-start barrier released within a bound, normal frames
       after a dropped job
     - ``top_barrier_release``
     - lr_arb, top
     - planned
   * - 3
     - a fallback build that follows another port's pass 4, both maps
       equal to the model
     - ``top_fallback_order``
     - lr_arb, top
     - planned
   * - 4
     - windows at mid-frame, at the frame end and over a cluster span
     - ``bpl_window_placement``
     - lr_bpl, lr_qwn
     - not built yet (lr_qwn)
   * - 5, 10
     - full table with the grant limit binding, equal and unequal
       weights, deficit saturation
     - ``asg_resume_fairness``
     - lr_asg
     - planned
   * - 6
     - class weight sum far above the class words
     - ``asg_remainder_carry``
     - lr_asg
     - planned
   * - 7
     - event storm under traffic that overflows the queue, overflow
       interrupt seen, no fallback map
     - ``top_evq_storm``
     - lr_evq, lr_mon, top
     - not built yet (lr_evq, lr_mon)
   * - 8, 16
     - ONU disabled before the frame start, in a built map, in an
       emitting map and as the only ONU of a fallback map
     - ``top_onu_disable``
     - lr_map, top
     - planned
   * - 9
     - cell count against the limit
     - synth cell count by ``make synth``
     - whole design
     - planned
   * - 11, 18
     - reports tagged 0 to 5 frames behind the newest used frame, and
       reports of spread and split allocations
     - ``rpt_frame_tag_subtract``
     - lr_rpt
     - planned
   * - 12
     - a lost burst followed by records of the next frame
     - ``mon_frame_tag_match``
     - lr_mon
     - not built yet (lr_mon)
   * - 13
     - a window and a PLOAM request taken by a job whose map is
       discarded, then carried by a used map
     - ``qwn_discarded_request``
     - lr_qwn
     - not built yet (lr_qwn)
   * - 14
     - two windows in one frame with a cluster between them
     - ``bpl_two_windows``
     - lr_bpl, lr_qwn
     - not built yet (lr_qwn)
   * - 15
     - a flip while the old fallback map is still emitted to a stalled
       framer, followed at once by another commit
     - ``top_standby_busy``
     - lr_map, lr_arb, top
     - planned
   * - 17
     - status records and APB writes at the edge that samples a strobe
     - ``top_strobe_edge``
     - lr_rpt, top
     - planned
   * - 19
     - two bursts of one ONU with a zero-overhead profile
     - ``top_zero_overhead``
     - lr_csr, top
     - planned
   * - 20
     - burst records of frame f accepted just before FS(f+2) while the
       frame-start barrier is held by a long job backlog
     - ``mon_frame_tag_match``
     - lr_mon, lr_rpt
     - not built yet (lr_mon)
   * - 21
     - maximum rate over DBA cycles of 1, 3 and 8 frames, across a flip
       that changes the cycle length
     - ``top_max_rate_cycle``
     - lr_asg, top
     - planned
   * - 22
     - the map entry, replay record and timeline events of a quiet window
     - ``bpl_two_windows``
     - lr_bpl, lr_tln
     - not built yet (lr_qwn, lr_tln)

Targets
=======

The targets are the requirements' figures. Each test measures its figure
and fails when it is not met.

.. list-table::
   :header-rows: 1
   :widths: 40 22 18 20

   * - Target
     - Test or run
     - Make target
     - Status
   * - Every map written to the map SRAM within 40,000 cycles of its frame
       start, all four ports loaded, arbitrary phases and all frame starts
       in one cycle
     - ``top_build_time``
     - ``make test``
     - planned
   * - No fallback map in 2,000 frames with a full table and every port
       oversubscribed 2:1
     - ``top_no_fallback``
     - ``make test``
     - planned
   * - Saturated non-assured and best-effort allocations within 0.5% of
       their ideal weighted share over 64 DBA cycles, the share computed
       exactly by the model
     - ``top_fair_share``
     - ``make test``
     - planned
   * - Under 120,000 standard cells after synthesis, macros excluded, no
       per-allocation state in flops
     - synth cell count
     - ``make synth``
     - planned
   * - 400 MHz with no negative setup or hold slack at the slow and fast
       corners
     - timing report
     - ``make synth``, ``make pnr``
     - planned
   * - 90% of lines and branches, and every cover point below hit
     - coverage run
     - ``make coverage``
     - planned

The 2,000-frame run takes 100 million cycles at the full size, far more
than the ten-minute budget of ``make test`` allows. Where it runs is not
yet decided.

Formal proofs
=============

SymbiYosys proves these properties at two ports and eight allocations.
Each is also written as a concurrent assertion in the unit's bound checker
and runs in simulation.

.. list-table::
   :header-rows: 1
   :widths: 46 22 14 18

   * - Property
     - Proof
     - Unit
     - Status
   * - No burst window overlaps another or crosses the frame end, and a
       plan stays within the grant and burst limits
     - ``bpl_plan_formal``
     - lr_bpl
     - planned
   * - A used map is emitted whole, with end-of-map on its last
       descriptor and nothing after it
     - ``map_emission_formal``
     - lr_map
     - planned
   * - Every slice request is granted within one pass plus the number of
       requesters
     - ``arb_latency``
     - lr_arb
     - planned

Cover points
============

The cover points are collected in the bound checkers and the top-level
testbench, and ``make coverage`` reports every one that was not hit.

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
     - not built yet
   * - ``cp_burst_protocol``
     - a burst record matches nothing, or repeats a verdict
     - lr_mon
     - not built yet
   * - ``cp_alarm``
     - an ONU reaches its consecutive-miss alarm
     - lr_mon
     - not built yet
   * - ``cp_timeline_full``
     - the timeline FIFO is full and the replay waits
     - lr_tln
     - not built yet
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
     - not built yet
