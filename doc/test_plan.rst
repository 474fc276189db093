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

Each row below names the registered tests that cover a case, under their
names in the test tables, and their status. A status is "passes" when the
tests pass in ``make test`` and "known issue" when a test fails and is
listed as one. Where no test covers a case, the row says so. The rules of
Sharing in rounds are measured on the engine by the top-level share tests
and the ``asg_*`` unit tests, and on the reference model alone by the
``model_share_*`` tests.

Registered tests
================

The tables below name every registered test of ``dv/*/tests.tsv`` and of
the long-run table ``dv/top/long.tsv``. A name ending in ``_iv`` runs under
Icarus, and the other names run under Verilator. Tests that share a row run
the same testbench and differ in seed, length or size, as their test table
gives. A known issue runs in ``make test`` like any other test, and the row
says why it fails.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 30 48 22

   * - Tests
     - What they check
     - Status
   * - ``arb_directed_vl``, ``arb_directed_iv``
     - job queue and slice arbiters of lr_arb against a cycle model of the
       queue: frame starts together and staggered, an early cut-off while
       a job is queued, in pass 1 and in pass 3, a cut-off in pass 4, and
       a fallback-build job that waits for ``bpl_busy`` and for the standby
       region
     - passes
   * - ``arb_random_s1_vl``, ``arb_random_s2_vl``, ``arb_random_s3_vl``,
       ``arb_random_s1_iv``
     - random frames, early cut-offs, fallback-build requests and standby
       flags on every port, every start, abort, release and grant against
       the model, and the longest grant wait against the bound
     - passes
   * - ``arb_saturate_s1_vl``, ``arb_saturate_s2_vl``,
       ``arb_saturate_s1_iv``
     - the same with every slice requester asking in every cycle
     - passes
   * - ``arb_reset_s1_vl``, ``arb_reset_s2_vl``, ``arb_reset_s1_iv``
     - reset in mid-traffic, then frame starts and a fallback-build request
       in the first cycle after it, whose jobs must run
     - passes
   * - ``arb_rr_random_vl``, ``arb_rr_random_iv``
     - the round-robin slice arbiter built with one, two and three
       requesters, under random requests and blocks, every grant against a
       reference arbiter that searches from the requester after the last
       winner
     - passes
   * - ``asg_directed_vl``, ``asg_directed_iv``
     - map jobs and fallback-build jobs of lr_asg against the model in
       rounds and against hand results worked from Sharing in rounds: mixed
       classes in rounds of one frame, deficit carry and a discarded map,
       the descriptor, burst and capacity limits, one allocation that takes
       the frame less the split reserve, a starved deficit that stays below
       its bound, polls, aborts in passes 1 to 3, the fallback build and
       disabled ONUs. It prints the cycles of a full-table job
     - passes
   * - ``asg_random_vl``, ``asg_random_iv``
     - random jobs on random tables, with fallback builds on the other bank
       and aborted map jobs, every grant record against the model. Half of
       the tables poll nobody, so that the period can rise above one frame,
       and the test prints the largest period exponent it reached. After
       the reset at the start and a reset applied before job 8, three used
       jobs run on bank 1 with a small table whose lap fits in one frame,
       and the model must ask for ``P`` = 1 in the first of them, so that
       a period walk that does not start from zero after reset doubles
       ``P`` at the next even frame. The block is reset again before the
       random jobs go on
     - passes
   * - ``asg_random_commit_vl``
     - seed 3 of the random test without the reset after each small-table
       opening, so that the random jobs on bank 0 follow a commit from the
       small table with its deficits and lap position
     - passes
   * - ``asg_share_vl``
     - 1,024 saturated best-effort allocations of weights 10 and 1 with the
       grant limit binding, judged by the verdict of the rounds over a
       window of 64 frames that opens on a round boundary after 128 frames
       of warm-up, with under 1% of the class words unused
     - passes, worst 0.046%, 0.200% of the class words unused
   * - ``asg_share_mixed_vl``
     - random weights from 1 to 255 with a third idle and a third
       rate-limited, every saturated allocation within 0.5% of its exact
       share after a 24-frame warm-up
     - passes, worst 0.269%
   * - ``asg_share_random_vl``
     - the same with every allocation saturated
     - passes, every saturated allocation within its bound (worst 0.384%)
   * - ``asg_remainder_vl``
     - 400 allocations of weight 255 sharing 390 words, the words of every
       frame against the rounding bound over 40 frames
     - known issue: the class receives 7,590 of the 15,600 words of the
       40 frames, 18 or 19 words for every allocation, but frames 1 to 3
       grant no word and every odd frame from frame 5 grants only 10
   * - ``asg_lap_cut_vl``
     - fixed grants leave 0 to 4 descriptors for an ONU with two
       non-assured and two best-effort allocations, so the scan cuts it at
       every position, records against the model
     - passes
   * - ``asg_spread_vl``
     - assured demand of 12,000 words that appears in the second frame of
       rounds of two, a shortfall spread in at least one frame, records
       against the model
     - passes
   * - ``asg_period_vl``
     - 700 saturated allocations on 200 ONUs raise ``P`` to 2, and ``P``
       falls to 1 when 500 of them and 140 ONUs go idle
     - passes
   * - ``asg_late_vl``
     - a late round after a bank change and one after a discarded map of
       a round's first frame, records against the model
     - passes
   * - ``asg_every_vl``
     - a capped and a large non-assured allocation in the every-frame set
       beside a lap at ``P`` = 2, records against the model
     - passes
   * - ``asg_burst_cut_vl``
     - 30 fixed allocations anchored in all eight eighths leave 8 bursts
       after pass 1 for 16 saturated non-assured allocations capped at 40
       words, each on an ONU of its own. They are ``CAP`` entries while
       ``P`` is 2 or 4, and pass 3 must grant exactly 8 of their ONUs and
       cut the rest for want of a burst, with the model's count-cut flag
       set. Records against the model over 24 frames
     - passes, 18 frames cut
   * - ``asg_bound_vl``
     - a best-effort allocation alone in its class, on an ONU that never
       gets a burst, is credited the pool of two rounds, which takes its
       deficit past half the bound (10,265,025). It must reach 2^22, pass
       half the bound by frame 16, get no credit there and stay below the
       bound, with the checker's bound assertion on. These are deliberate
       test bugs, each applied to a copy of the RTL and never to the
       product: with the bound lowered to 2^23 - 1 the assertion fires at
       20.5 us; with the pass-3 credit ignoring the stop at half the bound
       it fires at 87.1 us, and under Icarus the deficit reaches 16,777,215
       after two credits past half the bound. A copy without the
       saturation at the bound passes, because no credit of the rules
       reaches the bound while the stop at half of it works
     - passes
   * - ``asg_want_forward_vl``
     - four allocations per ONU at consecutive indexes add to one want row
       in consecutive cycles of pass 3, the lap wants and descriptors
       against the model
     - passes
   * - ``asg_split_vl``, ``asg_split_iv``
     - one saturated best-effort allocation on each of 256 ONUs, which
       needs one burst more than a frame leaves and raises ``P`` to 2, on
       3,000 words where ``H`` is over 1% of the frame, so that the frames
       of a longer round add their words less their split cost to ``RA``.
       Records and the new ``RA`` of every frame against the model over
       32 frames, with at least one frame that made a split
     - passes, 31 frames took their split cost instead of ``H``, 16 of
       them a split above zero
   * - ``asg_ploam_vl``, ``asg_ploam_iv``
     - PLOAM grants with and without assured words, a PLOAM grant that
       just fits and one that does not, one without excess room, a poll
       that keeps the overhead of a later assured-only ONU, a poll from the
       assured rate, the descriptor and burst limits with windows, and the
       PLOAM requests dropped for an invalid entry, a disabled ONU and too
       little excess room, each against records and drops worked by hand
     - passes
   * - ``asg_win_late_vl``
     - the reduced build (64 allocations, 16 ONUs, 64 grants, 32 bursts)
       with window counts that arrive 143 and 120 cycles after the job
       start, after pass 1 has read every entry, at the descriptor limit
       with two windows and the burst limit with one, and once inside
       pass 1, records against the model and worked by hand
     - passes
   * - ``asg_starve_vl``, ``asg_starve_small_vl``
     - CAPACITY 3,000 in the default and the reduced build. A best-effort
       allocation of weight 1 drains a 30,000-word report alone for three
       frames, then two allocations of weight 100 on one ONU report 60,000
       and 20,000 words, the second again after every frame. Records
       against the model over 32 frames, both heavy allocations paid and
       no deficit at its bound
     - passes
   * - ``asg_stale_vl``, ``asg_stale_small_vl``
     - 80 (reduced build 30) non-assured allocations on CAPACITY 2,000
       (600) with maxima of 10 to 60 words and weights of 1 to 255, one of
       them alone with a full queue for three frames, then all of them.
       Records against the model, and the words of frames 32 to 95 against
       the capped weighted share: 0.5% at 200 words of ideal or more, one
       word below, and a mean error below 200 words within a tenth of a word
     - known issue: every allocation lies within its bound (worst 0.211%,
       reduced build 0.105%), but the mean error of the allocations below
       200 words is +0.144 words over 7 allocations (reduced build -0.253
       words over 4)
   * - ``bpl_seed1_vl``, ``bpl_seed2_vl``, ``bpl_seed3_iv``
     - directed cases, then 1,000 (Icarus 60) random plans of lr_bpl, every
       map against the planner model and the map invariants, with resets
       and aborts inside plans
     - passes
   * - ``bpl_window_placement``
     - quiet windows at mid-frame, at the frame end and over a cluster span
     - passes
   * - ``bpl_two_windows``
     - two windows in one frame with a cluster between them, and the
       WINDOW bit of the map entry
     - passes
   * - ``spram_behav_vl``, ``spram_macro_vl``, ``spram_behav_iv``,
       ``spram_macro_iv``
     - the single-port RAM wrapper in every configuration of the design,
       behavioural and macro branch, random reads and writes against a
       reference array, and the macro chosen for each large array
     - passes
   * - ``tpram_behav_vl``, ``tpram_macro_vl``, ``tpram_behav_iv``,
       ``tpram_macro_iv``
     - the same for the one-read one-write wrapper
     - passes
   * - ``csr_regs_vl``, ``csr_small_regs_vl``, ``csr_small_regs_iv``
     - registers, reset values and the PSLVERR cases of lr_csr against its
       model, at full size and at the small size
     - passes
   * - ``csr_admit_vl``, ``csr_small_admit_vl``, ``csr_small_admit_iv``
     - every admission rule, each commit against the rule, index and total
       worked from the Configuration document, with every one of 256 ONUs
       served and with spread allocations
     - passes
   * - ``csr_flip_vl``, ``csr_small_flip_vl``, ``csr_small_flip_iv``
     - flip timing, a commit in the cycle of a boundary, refused writes
       while a commit is pending, and the post-commit copy, which waits for
       the old bank
     - passes
   * - ``csr_waits_vl``, ``csr_small_waits_iv``
     - a read of one register of every read group (global, configuration
       RAM, flop fields, commit state, cluster lengths, ONU enables) of
       every port, each with exactly one wait state, and register writes
       with none
     - passes
   * - ``csr_copywrite_vl``, ``csr_small_copywrite_iv``
     - register writes of another port's shadow bank set up in the cycle
       after the post-commit copy of a port is queued and continued through
       it, so that they take the configuration RAM from the row copy; both
       ports' registers, job rows and unit fields compared with the model
       afterwards
     - passes
   * - ``csr_random_vl``, ``csr_small_random_vl``,
       ``csr_small_random_iv``, ``csr_small_all_vl``
     - random APB traffic with commits, flips, fallback builds and pass 1
       reads against the model, and (``csr_small_all_vl``) the four cases
       above in one run
     - passes
   * - ``csr_reduced_limits_vl``, ``csr_reduced_limits_iv``
     - lr_csr built with 64 descriptors and 32 bursts per map: the GRANTS
       and BURSTS rules at each limit and one past it, 9 spread-8
       allocations on 9 ONUs rejected by GRANTS and 4 by BURSTS, and the
       room after reset and after each admitted commit, one burst with 15
       assured ONUs and a spread-8 allocation
     - passes
   * - ``evq_random_vl``, ``evq_random_iv``
     - random offers of every source and reads, with resets, against the
       queue model of the Event queue document
     - passes
   * - ``evq_order_vl``, ``evq_order_iv``
     - one record per source in one cycle, read back in source order
     - passes
   * - ``evq_overflow_vl``, ``evq_overflow_iv``
     - a full queue, the overflow flag, the interrupt, its enable and the
       clear
     - passes
   * - ``evq_first_vl``, ``evq_first_iv``
     - offers and an access in the first cycle after reset
     - passes
   * - ``evq_aligned_vl``, ``evq_aligned_iv``
     - every source of every port offering in the same cycle, in runs and
       with short gaps, with ``a_no_loss`` of the bound checker
     - passes
   * - ``map_directed_vl``
     - normal frames with backpressure, empty and 512-entry maps, a
       fallback after a map that was never built, a new fallback map and
       its flip, early cut-offs before the map is complete and in
       emission, ONUs disabled before and during emission and the only ONU
       of a fallback map, and a fallback build that waits while the old
       fallback region is read
     - passes
   * - ``map_race_vl``
     - cut-offs from 2 cycles before to 3 cycles after the accepted
       end-of-map, with the end-of-map held 0 to 2 cycles: used only when
       accepted before the cut-off
     - passes
   * - ``map_random_s1_vl``, ``map_random_s2_vl``, ``map_random_s3_vl``
     - random plans and strobes on both ports, every descriptor, replay
       record, verdict and busy flag against the scoreboard
     - passes
   * - ``map_random_win_s1_vl``, ``map_random_win_s2_vl``,
       ``map_random_win_s3_vl``, ``map_random_win_s4_vl``,
       ``map_random_win_s5_vl``, ``map_random_win_s6_vl``,
       ``map_random_win_s7_vl``, ``map_random_win_s8_vl``
     - the same with quiet-window entries, kept whatever the enables
     - passes
   * - ``map_random_stall_s1_vl``, ``map_random_stall_s2_vl``,
       ``map_random_stall_s3_vl``
     - the same with framers that stall for 50 to 1,500 cycles
     - passes
   * - ``map_reset_s1_vl``, ``map_reset_s2_vl``
     - reset in mid-traffic, then a frame start and plans in the first
       cycle after it
     - passes
   * - ``map_full_rate_vl``
     - a lone port at one descriptor and one replay record per cycle, two
       ports together, and one port beside a stalled framer, each rate
       printed
     - passes
   * - ``map_stall_vl``
     - a fallback map held by a stalled framer around the next cut-off,
       and the old fallback region held in emission across a flip
     - passes
   * - ``mon_directed``, ``mon_directed_iv``
     - frame-tag matching, alarm thresholds, the counter snapshot across a
       carry, and records for a closed frame, repeated, without a map and
       with rogue energy
     - passes
   * - ``mon_random_s1``, ``mon_random_iv``, ``mon_stall``, ``mon_full``,
       ``mon_reset``, ``mon_reset_iv``
     - random replays, marks and records against the model of the
       monitoring specification, with long timeline stalls in
       ``mon_stall``, ``mon_full`` and ``mon_random_iv``, the full-size
       build in ``mon_full``, and resets in mid-traffic in ``mon_reset``
       and ``mon_reset_iv``
     - passes
   * - ``mon_lone``, ``mon_lone_ready``, ``mon_lone_iv``
     - one port alone with no replay gaps, its timeline events per cycle
       counted over the cycles in which at least 12 events are owed and
       ``timeline_ready`` is high. The test fails below 0.9 or with fewer
       than 100 such cycles. In ``mon_lone_ready`` and ``mon_lone_iv`` the
       receiver holds ``timeline_ready`` low until 30 events are owed, so
       the rate is measured on a full timeline
     - passes
   * - ``mon_full_busy``
     - the four ports of the full build with no gaps, failing with fewer
       than 500 cycles in which every port offers a burst record
     - passes
   * - ``mon_hot``, ``mon_hot_full``
     - three records in four naming one of two or three allocations, so
       that updates of one counter and of one allocation on several ports
       follow each other in the counting pipelines
     - passes
   * - ``qwn_directed_vl``, ``qwn_directed_iv``
     - register rules and an access in the first cycle after reset, push
       errors, rejection by space, overlap and cluster position, requests
       offered again after a discarded map and removed by a used one, a
       second window measured from the first, and cut-offs that abandon
       the window check
     - passes
   * - ``qwn_random_s1_vl``, ``qwn_random_s2_vl``, ``qwn_random_s3_iv``
     - random window and PLOAM requests, jobs and cut-offs against the
       request model, with PLOAM drops and windows rejected for room
     - passes
   * - ``qwn_reset_s1_vl``, ``qwn_reset_s2_iv``
     - the same with resets in mid-traffic
     - passes
   * - ``rpt_random_s1``, ``rpt_random_iv``, ``rpt_full_size``,
       ``rpt_random_s2_resets``, ``rpt_backpressure``,
       ``rpt_backpressure_iv``
     - random records, barriers, grant updates and pass 1 reads against the
       model of the Reports document, with resets in mid-traffic
       (``rpt_random_s2_resets``, ``rpt_random_iv``, ``rpt_full_size`` at
       full size, ``rpt_backpressure``), and with the used-word and burst
       outputs ready 55% of the time and lr_tme busy 20% of the time
       (``rpt_backpressure``, ``rpt_backpressure_iv``)
     - passes
   * - ``rpt_b2b``, ``rpt_b2b_iv``
     - heavy traffic on two entries, every order of updates back to back
     - passes
   * - ``rpt_fifo_full``, ``rpt_fifo_full_iv``
     - a frame-start barrier held until the ingest FIFO is full, then
       released
     - passes
   * - ``rpt_drop``, ``rpt_drop_iv``
     - a backlog ahead of a frame-start barrier that a dropped job releases
       early
     - passes
   * - ``rpt_wrap``
     - short frames until the 16-bit stamp wraps
     - passes
   * - ``rpt_hold``, ``rpt_hold_iv``
     - the holdover count against its limit
     - passes
   * - ``rpt_tag``, ``rpt_tag_iv``
     - reports one frame behind the newest used frame, of the newest used
       frame and four frames behind
     - passes
   * - ``rpt_alias``, ``rpt_alias_iv``
     - a history slot 16 frames old that must not count for a new frame of
       its tag
     - passes
   * - ``rpt_first``, ``rpt_first_iv``
     - a record offered from the first cycle after reset
     - passes
   * - ``rpt_rate``, ``rpt_rate_2``
     - one port offering a record in every cycle while the others are idle,
       then every port, behind a held barrier and while the records drain
     - passes
   * - ``rpt_rearm``
     - INGEST_FULL raised when the FIFO fills and armed again only at half
       its depth
     - passes
   * - ``rpt_sweep_flood``, ``rpt_sweep_flood_hot``
     - one port offering a report in every cycle through 14 frames of
       50,000 cycles with its jobs, at least one report in two cycles
       taken between the barriers, and the longest sweep round against
       its bound, with reports of every allocation, and of 16 of them
       beside up to 500 grants per cut-off
     - passes
   * - ``rpt_req_hold``
     - reports on both ports while fallback-build jobs hold a port's slice
       with its updates in flight, so that refused writes fill the park,
       and every refused slice request raised again on its line until it
       is granted
     - passes
   * - ``rpt_barrier_rate``
     - every port offering a used-word record in every cycle through frames
       with their jobs and replays, at least 1,000 records taken in every
       window of 4,000 cycles in which the port's FIFO did not fill, the
       windows with its FS and CO barriers included
     - passes
   * - ``tme_random_vl``, ``tme_random_iv``
     - random traffic on both ports with resets, every estimate against the
       traffic-monitor model
     - passes
   * - ``tme_step_vl``, ``tme_step_iv``
     - the estimate after a step up and a step down against the bounds of
       Traffic monitoring
     - passes
   * - ``tme_table_vl``, ``tme_table_iv``
     - the averages and estimates of a worked table, frame by frame
     - passes
   * - ``tme_flood_vl``, ``tme_flood_iv``
     - update rates of a lone port on one entry, on entries in turn and of
       four ports, and updates parked during pass 1
     - passes

Reference model
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 48 22

   * - Tests
     - What they check
     - Status
   * - ``model_selfcheck_vl``, ``model_selfcheck_iv``
     - the model alone: service phases worked by hand, the window examples
       of Planning, then random admitted tables under random demand with
       discarded maps, every planned map through the invariant checker of
       the framer model
     - passes
   * - ``model_windows_vl``, ``model_ploam_vl``, ``model_ploam_drop_vl``,
       ``model_window_split_vl``
     - the same with random quiet windows and PLOAM requests.
       ``model_ploam_drop_vl`` also pushes requests for invalid
       allocations and checks that a dropped request gets no grant and
       that every taken request of an invalid or disabled allocation is
       dropped with its reason. ``model_window_split_vl`` shifts the random
       sequence of ``model_ploam_vl`` by one spare draw per window request
       and must find a map above CAPACITY within the window reserve
     - passes
   * - ``model_rounds_vl``, ``model_rounds_iv``
     - the rounds mode (Sharing in rounds) on random sharing tables over
       96 frames each, with one map in 16 discarded: the divider against
       the division operator, the worked examples value by value, two
       rounds worked by hand, a late round after a flip, the lap order, no
       cut of a passed ONU, the sharing grants within the class words, no
       deficit at its bound, and every saturated allocation of an ended lap
       paid exactly its deficit plus ``WT x Q``. The Icarus test runs the
       reduced build, one-frame rounds only
     - passes

The 48 ``model_share_*`` tests run the share tables of the share harness
(reference model guide, section "Share harness") on the rounds mode of the
model alone, with the share verdict of the Sharing in rounds document.
Fixed, poll and PLOAM words are taken out of the words before the ideal.
Every saturated allocation whose ideal is 200 words or more must lie within
0.5% of it, one below 200 words within one word, and the mean signed error
of those below within a tenth of a word over the table. A best-effort
class beside a saturated non-assured allocation below its cap has an ideal
of zero and may take at most 0.5% of the sharing words, and its reports are
exempt from the 2P bound. Each test also bounds the words left unused after
the laps (below), requires every lap to end in a static
table, allows no deficit at its bound, and requires every other
demand-limited report to be served within 2P frames.

The unused words U of a window are the words of CAPACITY that no grant or
overhead takes once the map is built, and the class words C are the class
words of the same jobs, both summed over the window. Unused words are
charged only as far as the saturated allocations could still have taken
them. The headroom HR is the sum, over every saturated non-assured and
best-effort allocation of weight above 0 that the verdict judges, of its cap
less its words where that is positive. The cap is the one that the exact
weighted max-min ideal gives the allocation (its maximum less fixed words
over the window's frames, less its poll words), and its words are those
that the verdict counts. An allocation without a cap has unlimited headroom,
which makes HR unbounded, as in the harness tables that judge every member
uncapped. The charge UC is the smaller of U and HR, and 100 x UC must be
below C. A table whose maxima all bind is therefore not charged for the
words that it cannot grant. When the verdict judges no allocation, HR cannot
be formed, the test prints so, and UC is U. Every judged port prints U, HR,
UC and C. The top-level share tests apply the same charge, with HR taken
from the block's words. The tables of a few thousand words (``starve``,
``stale_quantum`` and ``cap_dba4``) only print the charge, because the split
reserve alone takes about 1% of their class words.

The figures below come from a run of ``make test TESTS='model_share_*'``
on commit 833b522, whose reference model is final for this release, except
those of the ``binding_max`` and ``random_class`` rows, which are those
of ``make test TESTS='model_share_binding_max*'`` and ``make test
TESTS='model_share_random_class*'``. In the run on commit 833b522 HR was
larger than U in every table except ``model_share_binding_max_8000``,
``model_share_binding_max_10000`` and ``model_share_binding_max_13000``,
whose allocations all reach their maxima, so that HR is 0 and no unused word
is charged. In the other
tables UC equals the unused figure given below. On the final RTL,
``top_share_fail_limits`` and ``top_share_fail_limits_dba4`` were run with
the charge, and HR was larger than U in both (section "Share audit"). The
other top-level share figures of this release, except those of the
``binding_max`` rows, come from runs of ``make test`` on the final RTL with a
testbench that did not yet charge up to the headroom. They print U, which
the charge can only lower, so a test that passes there passes with the
charge too. Whether the charge changes the verdict of a known issue that
fails only on its unused words (``top_share_stale_quantum``,
``top_share_stale_quantum_small``, ``top_share_capped_dba4_small``,
``top_share_heavy_weights``, ``top_share_full_credit`` and
``top_share_full_credit_dba4``) was not measured on the final RTL. Runs
with the charge on the RTL before this release's change of the rounds
found HR above U in each of them.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Test
     - Table
     - Status
   * - ``model_share_fair_share``
     - ``top_fair_share``
     - passes, worst 0.275% over 2048 allocations of 200 words or more, 0
       below with worst 0.000 words and a mean signed error of 0.0000 words,
       0.169% unused
   * - ``model_share_fair_share_random``
     - ``top_fair_share_random`` (design review row 69)
     - passes, worst 0.263% over 982 allocations of 200 words or more, 42
       below with worst 0.750 words and a mean signed error of -0.0489 words,
       0.366% unused
   * - ``model_share_mixed``
     - ``top_share_mixed``
     - passes, worst 0.122% over 309 allocations of 200 words or more, 7 below
       with worst 0.907 words and a mean signed error of 0.0678 words, 0.159%
       unused
   * - ``model_share_mixed_dba4``
     - ``top_share_mixed_dba4``
     - known issue: worst 0.073% over 309 allocations of 200 words or more, 3
       below with worst 0.125 words and a mean signed error of -0.1249 words,
       0.407% unused
   * - ``model_share_mixed_dba8``
     - ``top_share_mixed_dba8``
     - passes, worst 0.224% over 343 allocations of 200 words or more, 0 below
       with worst 0.000 words and a mean signed error of 0.0000 words, 0.153%
       unused
   * - ``model_share_max_rate``
     - ``top_share_max_rate``
     - known issue: worst 0.166% over 321 allocations of 200 words or more,
       17 below with worst 0.867 words and a mean signed error of -0.1550
       words, 0.235% unused
   * - ``model_share_classes``
     - ``top_share_classes``
     - known issue: worst 0.320% over 412 allocations of 200 words or more, 6
       below with worst 0.578 words and a mean signed error of -0.2460 words,
       0.198% unused
   * - ``model_share_on_off``
     - ``top_share_on_off``
     - known issue: worst 0.288% over 349 allocations of 200 words or more, 9
       below with worst 0.669 words and a mean signed error of 0.2636 words,
       0.464% unused, 21 reports served later than 2P
   * - ``model_share_asg_share``
     - ``asg_share_vl``
     - passes, worst 0.046% over 1024 allocations of 200 words or more, 0
       below with worst 0.000 words and a mean signed error of 0.0000 words,
       0.200% unused
   * - ``model_share_asg_share_random``
     - ``asg_share_random_vl``
     - passes, worst 0.121% over 985 allocations of 200 words or more, 39
       below with worst 0.859 words and a mean signed error of -0.0956 words,
       0.052% unused
   * - ``model_share_asg_share_mixed``
     - ``asg_share_mixed_vl``
     - known issue: worst 0.156% over 334 allocations of 200 words or more, 4
       below with worst 0.499 words and a mean signed error of -0.4057 words,
       0.090% unused
   * - ``model_share_capped_limited``
     - capped and demand-limited non-assured allocations (design review
       row 50)
     - known issue: worst 0.134% over 231 allocations of 200 words or more, 8
       below with worst 0.750 words and a mean signed error of 0.2501 words,
       0.181% unused
   * - ``model_share_max_above``
     - a 200-word maximum above every share (row 51)
     - known issue: worst 64.109% over 926 allocations of 200 words or more,
       98 below with worst 111.664 words and a mean signed error of 50.5052
       words, 56.555% unused, 3 laps not ended, 1012 allocations outside their
       bound
   * - ``model_share_max_above_dba3``
     - the same at a DBA cycle of 3 frames (row 51)
     - passes, worst 0.224% over 1013 allocations of 200 words or more, 11
       below with worst 0.875 words and a mean signed error of -0.0570 words,
       0.129% unused
   * - ``model_share_max_above_dba4``
     - the same at 4 frames (row 51)
     - passes, worst 0.000% over 1019 allocations of 200 words or more, 5
       below with worst 0.000 words and a mean signed error of 0.0000 words,
       0.329% unused
   * - ``model_share_max_above_dba5``
     - the same at 5 frames (row 51)
     - passes, worst 0.146% over 1016 allocations of 200 words or more, 8
       below with worst 0.125 words and a mean signed error of -0.0702 words,
       0.293% unused
   * - ``model_share_weight_one_dba8``
     - weight 1 on every odd index, DBA cycle 8 (row 52)
     - passes, worst 0.266% over 1024 allocations of 200 words or more, 0
       below with worst 0.000 words and a mean signed error of 0.0000 words,
       0.260% unused
   * - ``model_share_heavy``
     - 448 fixed grants and a weight raised to 255 by a commit (row 53)
     - passes, worst 0.088% over 576 allocations of 200 words or more, 0 below
       with worst 0.000 words and a mean signed error of 0.0000 words, 0.115%
       unused
   * - ``model_share_heavy_poll8``
     - the same with polls every 8 frames (row 53)
     - known issue: worst 0.000% over 0 allocations of 200 words or more, 576
       below with worst 329.540 words and a mean signed error of 0.0000 words,
       99.978% unused, 8 laps not ended, 4 allocations outside their bound
   * - ``model_share_mixed_onu``
     - capped, demand-limited and saturated allocations on each of 128
       ONUs
     - passes, worst 0.235% over 756 allocations of 200 words or more, 12
       below with worst 0.156 words and a mean signed error of -0.0986 words,
       0.328% unused
   * - ``model_share_mixed_onu256``
     - the same on each of 256 ONUs
     - known issue: worst 0.223% over 751 allocations of 200 words or more, 17
       below with worst 0.723 words and a mean signed error of 0.2776 words,
       0.357% unused
   * - ``model_share_cap_between``
     - maxima between the share of a frame and the round credit (row 70)
     - known issue: worst 3.688% over 985 allocations of 200 words or more, 39
       below with worst 8.391 words and a mean signed error of -5.3274 words,
       0.411% unused, 166 allocations outside their bound
   * - ``model_share_cap_between_dba3``
     - the same at a DBA cycle of 3 frames (row 70)
     - known issue: worst 0.180% over 1012 allocations of 200 words or more,
       12 below with worst 0.500 words and a mean signed error of -0.1251
       words, 0.305% unused
   * - ``model_share_heavy_na``
     - four demand-limited non-assured allocations with large credits
       (row 71)
     - known issue: worst 3.099% over 922 allocations of 200 words or more, 98
       below with worst 8.686 words and a mean signed error of -7.1751 words,
       1.131% unused, 300 allocations outside their bound
   * - ``model_share_ranging``
     - a 10,000-word ranging window every 16 frames (row 72)
     - known issue: worst 0.372% over 322 allocations of 200 words or more, 20
       below with worst 0.972 words and a mean signed error of 0.3467 words,
       0.266% unused
   * - ``model_share_period_swing``
     - three quarters of the ONUs disabled and enabled every 32 frames
       (row 72)
     - known issue: worst 1.332% over 249 allocations of 200 words or more, 7
       below with worst 3.430 words and a mean signed error of -2.9347 words,
       3.191% unused, 3 laps not ended, 12 allocations outside their bound
   * - ``model_share_assured_on_off``
     - assured allocations with on-off traffic (row 72)
     - known issue: worst 0.614% over 852 allocations of 200 words or more, 44
       below with worst 5.949 words and a mean signed error of -0.7274 words,
       1.599% unused, 12 allocations outside their bound
   * - ``model_share_small_weight``
     - one non-assured allocation of weight 1 beside 1,023 best-effort
       ones (row 73)
     - passes, worst 0.000% over 1 allocation of 200 words or more, 0 below
       with worst 0.000 words and a mean signed error of 0.0000 words, 0.000%
       unused. The best-effort class has an ideal of zero beside the saturated
       non-assured allocation and takes none of the sharing words
   * - ``model_share_starve``
     - three best-effort allocations at 3,000 words, of which the one of
       weight 1 reports alone for three frames before two of weight 100 on
       one ONU take over
     - passes, worst 0.000% over 1 allocation of 200 words or more, 0 below
       with worst 0.000 words and a mean signed error of 0.0000 words, 1.069%
       unused
   * - ``model_share_stale_quantum``
     - 80 saturated non-assured allocations with maxima of 10 to 60 words
       at 2,000 words, of which one of weight 1 reports alone for three
       frames
     - passes, worst 0.000% over 69 allocations of 200 words or more, 11 below
       with worst 0.000 words and a mean signed error of 0.0000 words, 2.514%
       unused
   * - ``model_share_cap_dba4``
     - 100 saturated non-assured allocations with maxima of 1 to 120
       words whose sum exceeds the capacity, DBA cycle 4
     - passes, worst 0.000% over 100 allocations of 200 words or more, 0 below
       with worst 0.000 words and a mean signed error of 0.0000 words, 0.534%
       unused
   * - ``model_share_unfit``
     - 10 fixed, 100 saturated non-assured allocations whose
       maxima add up to 3,130 words and 100 saturated best-effort ones, at
       5,513 words and a DBA cycle of one frame (rows 88 and 94)
     - known issue: the rounds run at two frames, every non-assured
       allocation at its cap, worst 0.360% over 133 allocations of 200 words
       or more, 67 below with worst 0.758 words and a mean signed error of
       0.0035 words, but 1.098% unused
   * - ``model_share_unfit_dba4``
     - the same table at 4,933 words and a DBA cycle of four frames
     - passes, rounds of eight frames, worst 0.000% over 100 allocations of
       200 words or more, 100 below with worst 0.763 words and a mean signed
       error of 0.0000 words, 0.865% unused
   * - ``model_share_full_credit``, ``model_share_full_credit_dba1``
     - 10 fixed, 100 saturated non-assured allocations that
       reach their maxima and 100 saturated best-effort ones, some of
       weight 2 to 6, at 5,924 words and a DBA cycle of four frames or one
     - known issue: every allocation within its bound (worst 0.000% and
       0.285% over 193 and 169 allocations of 200 words or more, below 200
       words worst 0.000 and 0.754 words), but 1.833% of the class words
       unused
   * - ``model_share_remainder``
     - 400 saturated best-effort allocations of weight 255,
       four to an ONU of profile 3, at 430 words, so the weights exceed 256
       times the words of a frame
     - known issue: every allocation within one word of the equal split
       (worst 0.000 words, 0 outside), but 6.512% of the class words
       unused, because the remainder of each division is dropped
   * - ``model_share_remainder_small``
     - the same table in the reduced build, 64 allocations at 80 words
     - passes, every allocation within one word of the equal split (worst
       0.000 words), 0.000% unused
   * - ``model_share_binding_max_3000``
     - 100 saturated non-assured allocations at drawn indexes, each on an
       ONU of its own with profile ONU mod 4, weights of 1 to 255 and
       maxima of 1 to 120 words adding up to 5,331 words, no poll, at 3,000
       words and a DBA cycle of four frames. The seed gives the table of
       ``top_share_binding_max_3000``
     - known issue: worst 0.000% over 97 allocations of 200 words or more, 3
       below with worst 0.000 words and a mean signed error of 0.0000 words,
       P = 1 throughout, but 2.533% unused
   * - ``model_share_binding_max_6000``
     - the same generator at 6,000 words, maxima adding up to 5,920 words
     - passes, worst 0.000% over 100 allocations of 200 words or more, 0
       below, P = 1 throughout, 0.663% unused
   * - ``model_share_binding_max_8000``,
       ``model_share_binding_max_10000``,
       ``model_share_binding_max_13000``
     - the same at 8,000, 10,000 and 13,000 words, maxima adding up to
       6,138, 6,289 and 6,021 words, so that the class receives exactly the
       maxima
     - pass: worst 0.000% over 100 allocations of 200 words or more, P = 1
       throughout, 5.463%, 22.860% and 42.723% unused, the words that no
       maximum lets the class take, and none of them charged, because no
       saturated allocation has headroom below its cap
   * - ``model_share_binding_max_small_1000``,
       ``model_share_binding_max_small_1750``,
       ``model_share_binding_max_small_2500``
     - the generator in the reduced build, 40 allocations on its 16 ONUs,
       two or three to an ONU, at 1,000, 1,750 and 2,500 words, maxima
       adding up to 2,361, 2,464 and 2,780 words
     - known issue: worst 0.000% over 38, 39 and 40 allocations of 200
       words or more (2, 1 and 0 below, worst 0.000 words), P = 1
       throughout, but 3.637%, 2.332% and 1.287% unused
   * - ``model_share_random_class_300``
     - four fixed allocations and 300 saturated best-effort allocations,
       each on a drawn ONU with profile ONU mod 4, weights of 1 to 255 and
       maxima of 1,000 to 38,880 words that no share reaches, no poll, at
       10,000 words and a DBA cycle of one frame. The seed gives the table
       of ``top_share_random_class_300``
     - known issue: worst 0.123% over 282 allocations of 200 words or more,
       18 below with worst 0.498 words and a mean signed error of -0.0755
       words, P = 1 throughout, but 1.409% unused
   * - ``model_share_random_class_700``
     - the same generator with 700 allocations at 6,000 words, the table of
       ``top_share_random_class_700``
     - known issue: worst 0.000% over 506 allocations of 200 words or more,
       194 below with worst 0.000 words, P = 2 throughout, but 1.322% unused
   * - ``model_share_random_class_small_40``
     - the generator in the reduced build, 40 allocations at 2,000 words,
       the table of ``top_share_random_class_small_40``
     - known issue: worst 0.000% over 37 allocations of 200 words or more,
       3 below with worst 0.000 words, P = 1 throughout, but 2.328% unused

Top-level tests
---------------

Every top-level test compares every used map with the model descriptor
by descriptor, checks it against the invariants of the framer model, and
checks the timeline and the events of every configured port (section
"Monitoring in every top-level test"). Unless a row names its own run,
the share figures below come from runs of ``make test
TESTS='top_share_*,top_fair*'`` on the final RTL, and section "Reference
model" says which of them charge unused words up to the headroom.

.. list-table::
   :header-rows: 1
   :widths: 30 48 22

   * - Tests
     - What they check
     - Status
   * - ``top_smoke_vl``, ``top_smoke_iv``
     - reset, initialization, register reads and writes, a small table
       committed on port 0, then ten frames on every port
     - passes
   * - ``top_reset_state_iv``
     - every control output known from reset through the initialization
       sweep, the ID and STATUS registers, and no output active without a
       strobe
     - passes
   * - ``top_build_time``
     - a full table on each port, every port oversubscribed 2:1, frame
       starts in one cycle and then drifting apart, every end-of-map
       within 40,000 cycles of its frame start
     - passes
   * - ``top_no_fallback``
     - the same load with random phases and corrupted reports over 40
       frames per port, failing on any fallback map
     - passes
   * - ``top_no_fallback_2000`` (``dv/top/long.tsv``, ``make longrun``)
     - the same over 2,000 frames on every port
     - passes on the final RTL, with no fallback map in 2,000 to 2,061
       frames per port and no mismatched map
   * - ``top_commit_traffic``
     - three commits with new tables, DBA cycles of 1 to 3 frames and
       capacities on two ports under traffic and backpressure
     - passes
   * - ``top_commit_boundary``
     - a COMMIT write completing at the edge that samples a DBA-cycle
       boundary frame start, at a one-frame and a three-frame DBA cycle
     - passes
   * - ``top_report_during_pass1``
     - reports for all 1,024 allocations streamed across each frame start,
       at least one transferred at the edge that samples a strobe
     - passes
   * - ``top_early_cutoff``
     - cut-offs while a job is queued, in passes 1 to 3, in pass 4 or
       planning, and during a slow emission, each followed by normal frames
     - passes
   * - ``top_onu_disable``
     - an ONU disabled with grants in the map being built, one disabled
       while its map is emitted, and the only ONU of a fallback map
       disabled before an early cut-off
     - passes
   * - ``top_onu_skip``
     - four of sixteen ONUs disabled in mid-frame and skipped by the next
       job, and enabled again at the frame-start edge, which that frame's
       job must not see
     - passes
   * - ``top_reset_traffic``
     - reset twice while a map is sent, then a register access or a table
       access and a status record in the first cycle after reset
     - passes
   * - ``top_fair_share``
     - weights 10 and 1 by index half on port 0 and weights 1 to 8 on
       port 1, with the share verdict over a window of 64 DBA cycles
     - passes: worst 0.125% over 2,048 allocations, none below 200 words,
       0.177% and 0.157% of the class words unused on ports 0 and 1, every
       lap ended
   * - ``top_fair_share_random``
     - random weights from 1 to 255 on port 2
     - known issue, block and model in agreement: worst 0.343% over 982
       allocations, 42 below 200 words with worst 0.874 words and a mean
       signed error of 0.140 words, 0.365% unused
   * - ``top_share_mixed``
     - random weights with a third idle and a third demand-limited
     - known issue, block and model in agreement: worst 0.225% over 309
       allocations, 7 below 200 words with worst 0.684 words and a mean
       signed error of -0.113 words, 0.761% unused
   * - ``top_share_mixed_dba4``, ``top_share_mixed_dba8``
     - the same at DBA cycles of 4 and 8 frames
     - pass: worst 0.050% and 0.008%, 3 and 0 allocations below 200 words
       (mean -0.004 words), 0.212% and 0.215% unused
   * - ``top_share_max_rate``
     - the same with about 30% of the saturated allocations held to a
       maximum rate
     - passes: worst 0.059%, 17 below 200 words with worst 0.062 words and
       a mean of 0.024 words, 0.747% unused
   * - ``top_share_classes``
     - non-assured and best-effort allocations mixed on ports 0 and 1
     - known issue, block and model in agreement: worst 0.274%, 6 below
       200 words with worst 0.288 words and a mean signed error of -0.235
       words, 0.701% and 0.020% unused on ports 0 and 1. The best-effort
       class of port 1 has an ideal of zero and takes none of its 2,391,446
       sharing words
   * - ``top_share_on_off``
     - on-off traffic in place of the demand-limited allocations
     - passes, block and model in agreement: worst 0.341%, 9 below 200
       words with worst 0.564 words and a mean of 0.015 words, 0.479%
       unused
   * - ``top_share_starve``, ``top_share_starve_small``
     - three best-effort allocations on a capacity of 3,000 words, in the
       default and the reduced build: allocation 0 of weight 1 alone on
       ONU 0 reports 30,000 words, and three frames later allocations 1 and
       2 of weight 100 on ONU 1 take over, allocation 2 reporting 20,000
       words after every frame. Allocation 2 must receive words within 2P
       maps of each report, and no deficit may reach its bound
     - passes in both builds: block and model equal on every map,
       allocation 2 served within 2P maps of every report (longest run
       without a grant one map), no deficit at its bound
   * - ``top_share_stale_quantum``, ``top_share_stale_quantum_small``
     - 80 (default build) or 30 (reduced build) non-assured allocations on
       a capacity of 2,000 or 600 words, maxima of 10 to 60 words and
       random weights, allocation 0 of weight 1 alone with a full queue for
       three frames before every queue is full, with the share verdict
       over 64 frames
     - known issue: block and model equal on every map. In the default
       build every allocation is within its bound (worst 0.283%), but 2.727%
       of the class words stay unused. In the reduced build the worst
       allocation of 200 words or more is 0.365% off, but the one
       allocation below 200 words is 8.029 words off and 6.461% of the
       class words stay unused
   * - ``top_share_capped_dba4``
     - 100 non-assured allocations with full queues, random weights,
       maxima of 1 to 120 words whose sum exceeds a capacity drawn from
       3,000 to 13,000 words, and a DBA cycle of four frames, with the
       share verdict over 64 DBA cycles
     - passes: block and model equal on every map, every allocation within
       its bound (worst 0.000%), 0.893% of the class words unused
   * - ``top_share_capped_dba4_small``
     - the same table in the reduced build, 40 allocations on a capacity
       drawn from 1,000 to 2,500 words
     - known issue: block and model equal on every map and every
       allocation within its bound (worst 0.000%), but 3.056% of the class
       words stay unused, against 1%
   * - ``top_share_fail_limits``
     - a formula table of 10 fixed, 100 non-assured and 100 best-effort
       allocations whose non-assured maxima add up to 3,130 words a frame,
       on a capacity of 5,513 words at a DBA cycle of one frame, every
       sharing allocation saturated, with the share verdict over 64 DBA
       cycles after 48 frames of warm-up
     - known issue: block and model equal on every map. The rounds run at
       two frames, every non-assured allocation reaches its cap and every
       allocation is within its bound (worst 0.341%, 67 below 200 words with
       worst 0.753 words and a mean of 0.028 words), but 1.088% of the class
       words stay unused
   * - ``top_share_fail_limits_dba4``
     - the same table on a capacity of 4,933 words at a DBA cycle of four
       frames
     - passes: block and model equal on every map, rounds of eight frames,
       every non-assured allocation at its cap, worst 0.000%, 100 below 200
       words with worst 0.803 words and a mean of 0.000 words, 0.862% of the
       class words unused
   * - ``top_share_fail_limits_4933``
     - the same table on 4,933 words at a DBA cycle of one frame. In this
       row and the four below, the window opens at the first DBA-cycle
       boundary after the warm-up, whatever the phase and period of the
       rounds (``+dba_window=1``), and the test prints the words of the
       best-effort allocations of small maxima
     - known issue, figures of ``make test
       TESTS='top_share_fail_limits_[45]*'`` for this row and the four
       below: block and model equal on every map. The period climbs
       to 16 frames and best effort receives 915 words. Allocations 157, 170
       and 191 (maxima of 2, 1 and 4 words a frame) receive 6, 3 and 13
       words against ideals of 13.7, 7.3 and 16.1, 3 allocations lie
       outside their bounds, and 2.630% of the class words stay unused
   * - ``top_share_fail_limits_4822_dba4``
     - the same table on 4,822 words at a DBA cycle of four frames
     - known issue: block and model equal on every map. The period climbs
       to 32 frames and best effort receives 570 words. Every allocation is
       within its bound (below 200 words worst 0.871 words), but 1.091% of
       the class words stay unused
   * - ``top_share_fail_limits_5215``
     - the same table on 5,215 words at a DBA cycle of one frame
     - known issue: block and model equal on every map. The rounds run at
       four frames, and allocations 131, 165 and 199 receive 67, 89 and 120
       words against ideals of 83.4, 105.7 and 128.0, so 3 allocations lie
       outside their bounds (0.892% unused)
   * - ``top_share_fail_limits_5307_dba3``
     - the same table on 5,307 words at a DBA cycle of three frames
     - known issue: block and model equal on every map. The rounds run at
       two frames, and allocations 157 and 170 receive 291 and 149 words
       against ideals of 296.8 and 158.9 (1.939% and 9.868 words off). The
       mean signed error below 200 words is -0.134 words, and 1.717% of the
       class words stay unused
   * - ``top_share_fail_limits_5135_dba3``
     - the same table on 5,135 words at a DBA cycle of three frames, with a
       warm-up one DBA cycle shorter (``+warm=44``), so that the window
       opens on a DBA-cycle boundary that is not a round boundary
     - known issue: block and model equal on every map. The rounds run at
       four frames, and allocation 143 (weight 199) receives 329 words
       against an ideal of 335.7 (2.001%). 1.046% of the class words stay
       unused
   * - ``top_share_heavy_weights``
     - 400 best-effort allocations of weight 255 on a capacity of 430
       words, four to an ONU, so that the weight sum passes 256 times the
       words of a round
     - known issue: block and model equal on every map. Every allocation
       receives its equal share within a word (worst 0.000 words), but the
       dropped division remainders leave 6.512% of the class words unused
   * - ``top_share_heavy_weights_small``
     - the same table in the reduced build, 64 allocations on 80 words
     - passes: block and model equal on every map, every allocation within
       a word of its equal share (worst 0.000 words), 0.000% of the class
       words unused
   * - ``top_share_full_credit_dba4``, ``top_share_full_credit``
     - a listed table of 10 fixed, 100 non-assured and 100 best-effort
       allocations on a capacity of 5,924 words at DBA cycles of four
       frames and one, in which every non-assured allocation reaches its
       maximum and best effort shares the rest
     - known issue: block and model equal on every map. Every allocation
       is within its bound (worst 0.000% at four frames and 0.313% at one,
       below 200 words 0.000 and 0.761 words), but 1.833% of the class
       words stay unused at both
   * - ``top_share_binding_max_3000``
     - 100 non-assured allocations with full queues at drawn indexes, each
       on an ONU of its own with profile ONU mod 4, weights of 1 to 255 and
       maxima of 1 to 120 words (5,331 words in all), no poll, on a
       capacity of 3,000 words (``+capacity``) at a DBA cycle of four
       frames, with the set-up and window of ``top_share_fail_limits``. The
       test also prints how far the allocations stay below their maxima
       over the window
     - known issue, figures of ``make test
       TESTS='top_share_binding_max*'``: block and model equal on every
       map, P = 1 throughout, every allocation within its bound (worst
       0.000%, 3 below 200 words with worst 0.000 words), but 2.533% of the
       class words stay unused while 82 allocations stay below their
       maxima, by 976,960 words in all
   * - ``top_share_binding_max_6000``
     - the same generator on 6,000 words, maxima of 5,920 words in all
     - passes: block and model equal on every map, P = 1, worst 0.000%,
       0.663% unused, 33 allocations below their maxima
   * - ``top_share_binding_max_8000``, ``top_share_binding_max_10000``,
       ``top_share_binding_max_13000``
     - the same on 8,000, 10,000 and 13,000 words, maxima of 6,138, 6,289
       and 6,021 words in all, so that every maximum binds
     - pass: block and model equal on every map, P = 1, every allocation at
       its maximum (worst 0.000%), and 5.463%, 22.860% and 42.723% of the
       class words unused, because the maxima leave them to no allocation,
       none of them charged for want of headroom
   * - ``top_share_binding_max_small_1000``,
       ``top_share_binding_max_small_1750``,
       ``top_share_binding_max_small_2500``
     - the generator in the reduced build, 40 allocations on its 16 ONUs,
       two or three to an ONU, on 1,000, 1,750 and 2,500 words, with the
       frame and cut-off of ``top_share_heavy_weights_small``
     - known issue: block and model equal on every map, P = 1, every
       allocation within its bound (worst 0.000%), but 3.637%, 2.332% and
       1.287% of the class words stay unused while 36, 29 and 10
       allocations stay below their maxima
   * - ``top_share_random_class_300``
     - four fixed allocations and 300 best-effort allocations with full
       queues, each on a drawn ONU with profile ONU mod 4, weights of 1 to
       255 and maxima of 1,000 to 38,880 words that no share reaches, no
       poll, on a capacity of 10,000 words (``+count``, ``+capacity``) at a
       DBA cycle of one frame, with the set-up of ``top_share_fail_limits``
       and the window of ``top_share_fail_limits_4933``
     - known issue, figures of ``make test
       TESTS='top_share_random_class*'`` for this row and the two below:
       block and model equal on every map, P = 1, every
       allocation within its bound (worst 0.258%, 18 below 200 words with
       worst 0.753 words and a mean of -0.081 words), but 1.408% of the
       class words stay unused
   * - ``top_share_random_class_700``
     - the same generator with 700 best-effort allocations on 6,000 words,
       whose lap needs more descriptors than one frame holds
     - known issue: block and model equal on every map, P = 2, every
       allocation within its bound (worst 0.000%, 194 below 200 words with
       worst 0.000 words), but 1.322% of the class words stay unused
   * - ``top_share_random_class_small_40``
     - the generator in the reduced build, 40 best-effort allocations on
       2,000 words, with the frame and cut-off of
       ``top_share_heavy_weights_small``
     - known issue: block and model equal on every map, P = 1, every
       allocation within its bound (worst 0.000%), but 2.328% of the class
       words stay unused
   * - ``top_rounds_p_change``
     - P rising, falling and rising again on four loaded ports with
       drifting phases, as three quarters of the ONUs leave and return,
       with a commit on port 1 and on port 2 landing while P changes
     - passes
   * - ``top_rounds_window_hold``
     - a quiet window pushed in each frame of a round, taken by the next
       round start, at most P frames after the next job, and seen in that
       job's map
     - passes
   * - ``top_rounds_engine_reset``
     - reset 1,500 cycles into the second frame of a round on two loaded
       ports, then the same traffic, with a first job that starts a round
       of P = 1 and P rising again
     - passes
   * - ``top_fallback_order``
     - nine commits on port 1 whose fallback builds follow port 0's pass 3
       to the end of its plan, and an early cut-off after each flip
     - passes
   * - ``top_rreq_last``
     - split bursts and spread allocations with regular words, the report
       request on each allocation's last descriptor and every granted word
       used
     - passes
   * - ``top_admission``
     - one hundred assured-only ONUs filling a capacity of 30,000 words,
       every assured word granted, then commits rejected by the capacity,
       overhead and burst rules against worked values
     - passes
   * - ``top_zero_overhead``
     - zero-overhead profiles named and not named by valid, invalid and
       spread entries, each commit against its worked rule and total
     - passes
   * - ``top_polls``
     - idle allocations with poll intervals of 1 to 13 frames and two
       assured allocations without excess room, each polled exactly every
       interval
     - passes
   * - ``top_windows``
     - windows at the frame start and end, over the clusters of two
       eighths, two in one frame, one rejected, one taken by a job whose
       map is discarded and offered again
     - passes
   * - ``top_qwn_discarded_request``
     - a window and a PLOAM request taken by jobs whose maps are
       discarded at three points, then carried by the next used map with
       their done events
     - passes
   * - ``top_win_ranging``
     - 2,000-word ranging windows over interval-one fixed grants and a
       spread-8 allocation: clusters moved before and after a window,
       windows at the frame start and end, and one rejected because its
       cluster would pass the frame end
     - passes
   * - ``top_win_ploam``
     - PLOAM grants in regular bursts and in a window, a request for a
       disabled ONU dropped with PLOAM_DROPPED, and a window sent while
       ONU 0 is disabled
     - passes
   * - ``top_mon_frame_tag_match_vl``, ``top_mon_frame_tag_match_iv``
     - lost bursts whose next-frame records carry the same ONU and start
       word, verdicts and one alarm through the events
     - passes
   * - ``top_mon_miss_alarm``
     - runs of two to five lost bursts on three ONUs with an alarm
       threshold of 3
     - passes
   * - ``top_mon_rogue``
     - rogue energy, records that match nothing, a record of a closed
       frame, a repeated record and a record with an empty queue
     - passes
   * - ``top_mon_counters``
     - granted and used counters read right after every cut-off and
       exactly after the traffic stops, and the accesses that end with
       PSLVERR
     - passes
   * - ``top_mon_timeline_full``
     - maps of ``NBURST`` - 4 bursts with the timeline held by the
       receiver
     - passes
   * - ``top_mon_late_records``
     - records of the last port delayed by 1.75 frames behind a held
       frame-start barrier
     - passes
   * - ``top_mon_out_of_order_vl``, ``top_mon_out_of_order_iv``
     - the first two burst records of a frame swapped, in two frames
     - passes
   * - ``top_evq_sources``
     - every event source, with an ingest FIFO flooded while the
       frame-start barrier of the last port is held. The flood raises one
       INGEST_FULL, in the first cycle in which the FIFO refuses records,
       and the test predicts it in that cycle
     - passes
   * - ``top_evq_overflow``
     - lost bursts and rogue energy that overflow the queue with the reader
       stopped: LEVEL, OVERFLOW, ``irq``, the 16 oldest events kept, the
       clear, and no fallback map
     - passes
   * - ``top_evq_irq``
     - IRQ_EN, reads of the empty queue and of an unmapped offset, and a
       disabled code
     - passes
   * - ``top_tme_step``
     - a traffic-monitored allocation after a step up and a step down,
       against the bounds of Traffic monitoring
     - passes
   * - ``top_tme_probe``
     - an idle traffic-monitored allocation that must receive exactly four
       probe grants in 16 frames, each in its frame, then new traffic that
       the estimate takes over from the probes
     - passes
   * - ``top_cl_full_onus``
     - one assured allocation on each of 256 ONUs, polled every 4 frames
       and held against min(demand, assured rate), and a window rejected
       for want of room and accepted after a commit that frees it
     - passes
   * - ``top_cl_ploam_drop``
     - PLOAM requests dropped with their reasons, and a dropped request
       kept through a discarded map
     - passes
   * - ``top_cl_timeline_full256``
     - the timeline filled with maps of ``NBURST`` bursts
     - passes
   * - ``top_cl_profile_replay``
     - a profile change that flips while the replays of all four ports
       run, with timeline, verdicts, events and a sample of counters
     - passes
   * - ``top_cl_status_rate``
     - four status streams held valid for two frames
     - passes
   * - ``top_cl_slow_framer``
     - four framers that take one descriptor in four cycles, every map
       complete before its cut-off
     - passes
   * - ``top_cl_reset_offer``
     - reset with a descriptor and a status record on offer, no transfer
       during reset, and accesses on every port in the first cycle after
       it
     - passes
   * - ``top_cl_apb_strobe_edge``
     - ONU enable writes and PLOAM pushes aimed from 3 cycles before to 3
       cycles after a frame-start edge, completing on both sides of it,
       and ONU enable writes around an early cut-off
     - passes
   * - ``top_cl_barrier_release``
     - the last port's queued job dropped by an early cut-off while its
       ingest FIFO is full behind its barrier
     - passes
   * - ``top_cl_standby_stall``
     - the old fallback map held in emission across a flip, the commit
       held in its copy phase, then a second commit
     - passes
   * - ``top_cl_wait_emission``
     - a fallback map held past the next cut-off, the waiting map
       discarded and the fallback sent again, then one held into the next
       frame
     - passes
   * - ``top_cl_status_all``
     - all four ports offering a status record in every cycle, at least
       one record in four cycles per port
     - passes
   * - ``top_cl_status_lone``
     - port 0 alone offering a status record in every cycle, one record a
       cycle required
     - passes
   * - ``top_cl_status_windows``
     - four loaded ports with random phases drifting apart, each offering
       a used-word record in every cycle for six frames, every window of
       4,000 cycles in which the port's queue had room counted, at least
       1,000 records required in each
     - passes, fewest 1,000 records in a window on every port
   * - ``top_rd_admission_limits``, ``top_rd_admission_limits_iv``
     - reduced build: 9 spread-8 allocations (G + C = 89) rejected with
       RULE 8, 4 (B + C = 40) with RULE 9, then 15 assured ONUs and a
       spread-8 allocation leaving a room of one burst, where a window of
       100 words must get QW_REJECT
     - passes
   * - ``top_rd_window_budget``, ``top_rd_window_budget_iv``
     - reduced build: two spread-8 and four fixed allocations leaving a
       room of exactly four bursts, best-effort allocations with full
       queues, and two windows pushed whenever the queue has room
     - passes
   * - ``top_rd_commit_slices_s1``, ``top_rd_commit_slices_s2``,
       ``top_rd_commit_slices_s3``, ``top_rd_commit_slices_s4``,
       ``top_cl_commit_slices_s1``, ``top_cl_commit_slices_s2``,
       ``top_cl_commit_slices_s3``, ``top_cl_commit_slices_s4``
     - a random table and a report offered in every free cycle on port 0,
       and 16 commits written 0 to 180 cycles after a frame start, in the
       reduced and the default build, with the slice checker on
     - passes
   * - ``top_cap_window_split``
     - a full table with quiet windows and PLOAM requests, every used map
       within CAPACITY for grant words and within CAPACITY plus the split
       overheads for grant and overhead words
     - passes
   * - ``top_apb_read_wait``, ``top_apb_read_wait_iv``
     - reads of every register group, the table windows and the counters,
       back to back with PSEL held and after idle cycles, at points of the
       frame where the jobs read the tables and where they do not, and
       reads of the tables and counters in the first cycles after reset.
       Each read is checked against what the test wrote or the model
       predicts, and its wait states against the bound of its group. The
       tally of wait states per group is printed, and every count allowed
       for the register groups, a free table slice and a busy one must
       occur
     - passes
   * - ``top_apb_copy_write``, ``top_apb_copy_write_iv``
     - writes to the shadow bank of a port while its commit is pending, a
       few cycles before the flip, in the cycle after COMMIT_STATUS first
       reads COPY and just after the copy, each read back, then a commit
       of the last write with the maps of the following frames compared
     - passes
   * - ``top_ports_apb_waits``
     - four loaded ports with their jobs running while ports 1 and 2
       commit again and again, and rounds of 60 APB accesses of every kind,
       each judged by the wait states of its kind (section "Port timing
       tests"), its PSLVERR and, where the test knows it, its read data.
       The cases that end with PSLVERR are all taken: unmapped global and
       port offsets, a port the build lacks, read-only registers, values
       out of range, active-window and column 3 writes, shadow and COMMIT
       writes while the commit is pending, and the unit offsets that their
       units refuse
     - passes
   * - ``top_ports_status_accept``
     - status records offered in every cycle for 1,500 cycles across frame
       starts and cut-offs, first on four aligned loaded ports, each of
       which must take at least one record in four cycles, then on port 0
       alone, which must take one in every cycle. A flood of port 0 alone
       from the middle of the frame must take every record for 2,000
       cycles and then one in two cycles or faster
     - passes
   * - ``top_ports_reset_init``
     - a power-up reset and two resets in mid-traffic, with every output
       low and no transfer in every cycle of reset, every register read
       against its reset value from the first cycle after reset with its
       usual wait states, INIT_DONE within 1,100 cycles, ``status_ready``
       low until then, a table read started in the first cycle that waits
       for the sweep and reads zero, tables and counters read as zero, and
       FRAME read back to back across frame starts
     - passes
   * - ``top_ports_irq``
     - ``irq`` of port 0 checked in every cycle against rogue events
       queued by the test: equal to the IRQ bit of every EVQ_STATUS read
       in the cycle the unit takes the read, high while events are queued
       with IRQ_EN set, low while IRQ_EN is clear, and low from the cycle
       after the pop of the last event and after OVF_CLR, with an overflow
       of 20 events read back
     - passes

Monitoring in every top-level test
----------------------------------

Every top-level test checks the verdicts and the timeline of every port
that it configures, not only the monitoring tests. Configuring a port also
enables the event codes that the model predicts (COMMIT_DONE,
COMMIT_REJECT, FALLBACK, MISSING, ROGUE, PROTOCOL and ALARM), sets an
alarm threshold of 3 and starts the event reader of the port, which reads
the queue every 400 cycles and compares each event with the model. The
block shows a missing verdict as a MISSING event and a received one only by
the absence of MISSING and PROTOCOL events and by the alarm counts, so
comparing every event checks that each expected burst receives exactly
one verdict. At the end of every test the queue of each monitored port is
read empty in a quiet part of a frame, every predicted event must have
been read, and ``irq`` must be low. When the upstream framer model lost no
burst, sent no record late and queued none by hand, the model itself must
have given every closed burst the received verdict. The upstream framer
model checks the reception order of every burst record that it sends for a
played map. The receiver wrapper compares every timeline event with the
model in every test, as it did before.

The window and PLOAM events and INGEST_FULL stay disabled in the tests
that do not enable them. The model does not predict QW_REJECT, QW_DONE and
PLOAM_DONE, and the cycle in which the ingest FIFO fills, which decides
INGEST_FULL, is not fixed at the pins. ``top_evq_sources`` enables them
and checks each one where its test can tell that it must come. No
top-level test leaves its configured ports unmonitored. A port that a test
never configures has an empty table, so it expects no burst and sends no
timeline event, and that is checked as well.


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
     - ``top_report_during_pass1``
     - lr_rpt, top
     - passes at top level. No directed unit test of lr_rpt covers the
       case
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
   * - A fallback map held by a stalled framer: the next map complete and
       waiting at the next cut-off, which stops the fallback and sends it
       again from its first descriptor with a fallback event, the same
       fallback released before that cut-off so that the next map is sent
       and used, and the old fallback region held in emission across a
       flip while a fallback build waits for it. The random tests stall
       each framer for 50 to 1,500 cycles at random.
     - ``map_stall_vl``, ``map_random_stall_s1_vl`` to
       ``map_random_stall_s3_vl``
     - lr_map
     - passes at unit level
   * - A lone port sends and replays a 512-entry map at one record per
       cycle, two ports sending together share one descriptor per cycle,
       and a port beside a stalled framer keeps one descriptor per cycle.
       The test prints each rate.
     - ``map_full_rate_vl``
     - lr_map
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

The table gives the tests of the first 22 rows of the design review, with
what each test checks of its row. The later rows name their tests in the
design review itself, and rows 10, 30 to 34, 36, 37, 40 to 42, 44, 49 to
53, 68 to 73, 80 to 82 and 88 to 94 also give the ``model_share_*`` tests
that measure the rules of Sharing in rounds on the model.

.. list-table::
   :header-rows: 1
   :widths: 8 30 22 18 22

   * - Row
     - What the test checks
     - Test or run
     - Unit
     - Status
   * - 1
     - every used map complete before its cut-off, and no trace of a
       discarded map in the later maps or the timeline
     - ``top_early_cutoff``, ``map_race_vl``
     - lr_map, top
     - passes. No top-level test reads the word counters after an early
       cut-off
   * - 2
     - every frame-start barrier released by two cycles after its
       cut-off and never more often than set, normal frames after a
       dropped job, a dropped job with a full ingest FIFO, and the release
       of a barrier in the cycle in which it is owed
     - ``top_early_cutoff``, ``top_cl_barrier_release``, ``rpt_drop``,
       ``rpt_fifo_full``, assertions ``a_release_once`` and
       ``a_release_by_co`` of the lr_arb checker, proof
       ``lr_rpt_release.sby``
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
     - windows at mid-frame, at the frame end and over a cluster span,
       a window rejected because the cluster it moves would pass the
       frame end, and the space check at its exact boundary
     - ``bpl_window_placement``, ``top_win_ranging``, ``qwn_directed_vl``
     - lr_bpl, lr_qwn, top
     - passes
   * - 4, 13, 14
     - windows at the frame start and end and over the clusters of two
       eighths, two in one frame, one rejected, one taken by a job whose
       map is discarded and offered again
     - ``top_windows``, ``top_win_ranging``
     - lr_qwn, lr_bpl, top
     - passes
   * - 5, 10
     - full table with the grant limit binding, weights 10 and 1 and
       weights 1 to 8, deficit saturation
     - ``asg_share_vl``, ``top_fair_share``, ``asg_directed_vl``
     - lr_asg, top
     - passes
   * - 6
     - class weight sum far above the class words
     - ``asg_remainder_vl``
     - lr_asg
     - known issue, given with the test under Registered tests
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
   * - 10
     - full table with random weights from 1 to 255, alone and with a
       third idle and a third fed below its share
     - ``asg_share_random_vl``, ``asg_share_mixed_vl``,
       ``top_fair_share_random``
     - lr_asg, top
     - ``asg_share_random_vl`` and ``asg_share_mixed_vl`` pass,
       ``top_fair_share_random`` is a known issue
   * - 10
     - random weights with a third of the allocations idle and a third
       demand-limited, with DBA cycles of 1, 4 and 8 frames, with mixed
       classes and with on-off traffic, against the exact ideal
     - ``top_share_mixed``, ``top_share_mixed_dba4``,
       ``top_share_mixed_dba8``, ``top_share_classes``,
       ``top_share_on_off``
     - lr_asg, top
     - ``top_share_mixed`` and ``top_share_classes`` are known issues and
       the others pass, block and model in agreement (see Targets)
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
     - passes
   * - 14
     - two windows in one frame with a cluster between them
     - ``bpl_two_windows``, ``top_win_ranging``
     - lr_bpl, lr_qwn, top
     - passes
   * - 15
     - a fallback-build job that waits for the standby region, and a
       fallback build that waits while the old fallback region is read
     - ``arb_directed_vl``, ``map_directed_vl``
     - lr_arb, lr_map
     - passes
   * - 15
     - the old fallback map held in emission across a flip by a stalled
       framer, followed by another commit
     - ``map_stall_vl``, ``top_cl_standby_stall``
     - lr_map, lr_arb, top
     - passes. At top level the commit waits in its copy phase while the
       region is held, so the wait on ``map_standby_busy`` is reached by
       the unit tests only (section "Strobe edges, resets and the standby
       region")
   * - 16
     - an ONU disabled after a frame start is skipped by the next job and
       its words go to the enabled ONUs, an enable write at the frame-start
       edge is not seen by that job
     - ``top_onu_skip``, ``asg_directed_vl``
     - lr_asg, top
     - passes
   * - 17
     - status records at the edge that samples a strobe, and a COMMIT
       write at the edge that samples a boundary frame start
     - ``top_report_during_pass1``, ``rpt_random_s1``,
       ``rpt_random_s2_resets``, ``top_commit_boundary``
     - lr_rpt, lr_csr, top
     - passes
   * - 17
     - ONU enable writes and PLOAM pushes around the edge that samples a
       frame start, completing on both sides of it, and ONU enable writes
       around an early cut-off
     - ``top_cl_apb_strobe_edge``
     - lr_csr, top
     - passes
   * - 18
     - a split grant and a spread allocation with regular words, with the
       report request on the last descriptor and every granted word used
     - ``top_rreq_last``
     - lr_bpl, top
     - passes. No unit test covers the case
   * - 19
     - a valid entry naming a zero-overhead profile is rejected, a
       zero-overhead profile named by no entry is not, assured-only ONUs
       reserve their overhead and every assured word is granted
     - ``top_zero_overhead``, ``top_admission``, ``csr_admit_vl``
     - lr_csr, lr_asg, top
     - passes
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
     - passes. A DBA cycle of 4 frames with binding maxima runs in
       ``top_share_capped_dba4``, ``top_share_fail_limits_dba4``,
       ``top_share_full_credit_dba4`` and the ``top_share_binding_max*``
       tests. A DBA cycle of 8 frames runs only in
       ``top_share_mixed_dba8``, whose maxima never bind, and no test
       changes the cycle length to 8 frames at a flip
   * - 22
     - the map entry, replay record and timeline events of a quiet window
     - ``bpl_two_windows`` for the map entry, ``mon_random_s1`` and
       ``mon_stall`` for the timeline events of window records,
       ``top_windows`` at top level
     - lr_bpl, lr_tln, top
     - passes

The share figures of this release, measured against the engine in rounds
with block and model in agreement on every map, are in the Targets table
below and in the README. ``top_fair_share_random``, ``top_share_mixed`` and
``top_share_classes`` hold every allocation within its bound and miss only
the mean signed error of the allocations below 200 words. An allocation is paid
whole words from a deficit that keeps its fraction, so its words over a
window can differ from its credits by up to one word at each end of the
window (Sharing in rounds).

``top_tme_step`` checks the bounds of Traffic monitoring, section
"Following a step", with a probe of 50 words in every frame. The grant
less the probe reaches 2,000 words in the eighth frame after a step from
100 to 2,000 words per frame (bound 9), and comes within one eighth of 125
words in the tenth frame after the step down (bound 11). Block and model
agree on every map.

Targets
=======

The targets are the requirements' figures. Each test or run measures its
figure against the target, and a test fails when it is not met. Three
targets are missed: the cell count, the share outside index-patterned
weights and the timing at 400 MHz.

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
     - met. The worst end-of-map was offered 13,107 cycles after its
       frame start
   * - No fallback map in 2,000 frames with a full table and every port
       oversubscribed 2:1
     - ``top_no_fallback``, ``top_no_fallback_2000``
     - ``make test``, ``make longrun``
     - met. 40 frames per port pass in ``make test``. ``make longrun`` on
       commit 281a8ea, whose RTL is final, gives no fallback map in 2,000
       to 2,061 frames per port, 2,001 to 2,063 maps compared on each port
       and none mismatched, with the worst end-of-map 14,369 cycles after
       frame start
   * - Saturated non-assured and best-effort allocations within 0.5% of
       their ideal weighted share over 64 DBA cycles, the share computed
       exactly by the model
     - ``top_fair_share``
     - ``make test``
     - met against the engine in rounds, worst error 0.125% with
       index-patterned weights, against the exact weighted max-min ideal
   * - The same share target with random weights from 1 to 255 on one
       port
     - ``top_fair_share_random``
     - ``make test``
     - missed, known issue. Every allocation is within its bound (worst
       0.343% from 200 words of ideal, 0.874 words below), but the mean
       signed error of the 42 allocations below 200 words is 0.140 words
       against 0.1. The model predicts the same on every map
   * - The same share target with random weights, a third of the
       allocations idle and a third demand-limited or on-off, DBA cycles of
       1, 4 and 8 frames, and mixed classes
     - ``top_share_mixed``, ``top_share_mixed_dba4``,
       ``top_share_mixed_dba8``, ``top_share_classes``,
       ``top_share_on_off``
     - ``make test``
     - with block and model in agreement on every map, the DBA-cycle 4
       and 8 tables (0.050% and 0.008%), ``top_share_on_off`` (0.341%) and
       ``top_share_max_rate`` (0.059%) meet the target;
       ``top_share_mixed`` and ``top_share_classes`` miss only the mean
       signed error below 200 words (-0.113 and -0.235 words), known
       issues; in ``top_share_classes`` the best-effort class of port 1
       takes no sharing word by the zero-ideal rule
   * - The same share targets under the rules of Sharing in rounds, on the
       reference model alone
     - the 48 ``model_share_*`` tests
     - ``make test``
     - 22 pass and 26 fail as known issues under the verdict of the
       rounds, with the figures of the table in section "Reference
       model"
   * - Under 120,000 standard cells after synthesis, macros excluded, no
       per-allocation state in flops
     - cell count of the flat ASAP7 synthesis
     - ``make synth``
     - missed, known issue. 133,286 standard cells and 277 macros on
       commit f38f6bf, whose RTL is final. No per-allocation flop array
       was found
   * - 400 MHz with no negative setup or hold slack at the slow and fast
       corners
     - timing reports of the synthesized netlist and of the unit layouts
     - ``make synth``, ``make pnr``
     - met before placement, missed in layout (known issue). ``make
       synth`` on commit f38f6bf, whose RTL is final, gives a flat worst
       setup slack of +179.1 ps at the slow corner, and every unit of its
       hierarchical netlist meets its port budgets (lr_rpt the closest at
       +9.7 ps). Not every unit has a layout of its final RTL; the README,
       section "Known issues", lists them
   * - 90% of lines and branches, and every cover point below hit
     - ``make test COVERAGE=1`` over every test
     - ``make coverage``
     - met. In the CI run on commit f38f6bf lines are at 100.0% (4,771 of
       4,773), branches at 99.3% (2,246 of 2,261), and all 43 cover points
       are hit

The 2,000-frame run takes 100 million cycles at the full size, far more
than the ten-minute budget of ``make test`` allows. It is registered in
its own table as ``top_no_fallback_2000`` and runs with ``make longrun``.

Formal proofs
=============

SymbiYosys checks these properties with ``make formal``, which runs in CI,
and ``make formal-long``, which does not. Each fails unless every task of
every proof it runs ends in PASS. The lr_arb, lr_evq, lr_tln, lr_qwn and
lr_rpt proofs are complete. The lr_bpl and lr_map proofs are bounded and say
nothing about traces longer than their depth.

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
   * - Each SRAM slice has at most one owner per cycle, and none beside
       the engine in its pass 1
     - ``lr_arb_latency.sby`` (``abc pdr``), two ports and eight
       allocations
     - lr_arb
     - passes, full proof
   * - Enabled events are queued in source order, leave in that order, none
       is lost or repeated, a full queue drops and sets the sticky overflow
       flag, and ``irq`` follows the queue
     - ``lr_evq_queue.sby`` (k-induction), one port at full size
     - lr_evq
     - passes, full proof
   * - Every replayed burst leaves as its reset and enable events in replay
       order under any backpressure, and an owed event is offered within 8
       cycles
     - ``lr_tln_timeline.sby`` (k-induction), ``NBURST`` 2
     - lr_tln
     - passes, full proof
   * - Quiet-window and PLOAM requests keep push order, data and state, and
       none is lost or repeated
     - ``lr_qwn_queue.sby`` (``abc pdr``), one four-slot queue
     - lr_qwn
     - passes, full proof
   * - Records and FS and CO barriers leave the ingest FIFO in the order they
       entered, none lost
     - ``lr_rpt_ingest.sby`` (k-induction), the shared FIFO at two ports and
       full depth, assuming that no strobe finds two staged entries without
       a record
     - lr_rpt
     - passes, full proof under that assumption
   * - A released FS barrier at the head of its port's FIFO is removed in
       the cycle in which it is owed
     - ``lr_rpt_release.sby`` (k-induction), lr_rpt at two ports and eight
       allocations
     - lr_rpt
     - passes, full proof

At the full size the lr_arb bound comes to 1,035 cycles. The lr_arb,
lr_bpl, lr_evq, lr_tln, lr_qwn and lr_rpt properties are also written as
concurrent assertions in the bound checkers and run in simulation, where
the queue checkers compare every entry with a reference queue instead of
following one. The lr_tln checker states the progress bound as 2 x
``NBURST`` + 4 cycles, which is 8 at the proof's size, and it is proved at
that size only. Several lr_map emission properties, such
as the end-of-map on the last descriptor only, are checked only by the
proof, and in simulation by the framer model of the top-level testbench.
The formal proofs README lists each property with its bound-checker
assertion, or says that it has none.

Cover points
============

Each cover point is a ``cover property`` in the bound checker of its unit
in ``dv/sva``, labelled with the name in the first column, and
``lr_top_sva`` holds the two top-level points. A row with several names
is met when every one of them is hit. ``make coverage`` counts them over
every Verilator test of a ``make test COVERAGE=1`` run, reports each one
that was not hit as a missed target, and cannot run when a name below is
in no checker. A directed test that reaches a condition does not count
until the cover point is hit.

The counts below are the hits of each point over the coverage data that
``make test COVERAGE=1`` wrote for the 237 Verilator tests in the CI run
(``bash .ci/run``) on a clean clone of commit 281a8ea, as ``make coverage``
reports them.

.. list-table::
   :header-rows: 1
   :widths: 24 46 12 18

   * - Cover point
     - Condition
     - Unit
     - Status
   * - ``cp_commit_boundary``
     - a COMMIT write completes at the edge that samples a boundary
       ``frame_start`` of its port
     - lr_csr
     - hit in 5 cycles
   * - ``cp_shadow_pending``
     - a shadow register or shadow table write is refused with PSLVERR
       because its port has a commit pending
     - lr_csr
     - hit in 6,797 cycles
   * - ``cp_apb_wait_pass1``
     - an APB table access waits while its port is in pass 1
     - lr_arb
     - hit in 123,786 cycles
   * - ``cp_copy_wait``
     - a shadow table read waits for the post-commit copy
     - lr_csr
     - hit in 42,495 cycles
   * - ``cp_report_at_read``
     - a report for allocation i is accepted on the status stream in the
       cycle that pass 1 of its port reads i
     - lr_rpt
     - hit in 1,045 cycles
   * - ``cp_rmw_back_to_back``
     - an update takes a report table entry from the result of the update
       of the same port and entry issued one cycle earlier
     - lr_rpt
     - hit in 8,146 cycles
   * - ``cp_rmw_forward_two``
     - an update takes a report table entry from the result of the update
       of the same port and entry issued two cycles earlier
     - lr_rpt
     - hit in 55,857 cycles
   * - ``cp_tag_subtract1``, ``cp_tag_subtract2``, ``cp_tag_subtract3``
     - a report is applied one, two and three used frames behind the newest
       used frame, so the grants of that many frames are taken off
     - lr_rpt
     - hit, cycles: ``cp_tag_subtract1`` 707,879, ``cp_tag_subtract2``
       7,492, ``cp_tag_subtract3`` 7,693
   * - ``cp_tag_stale``
     - a report four or more used frames behind is handled as corrupted
     - lr_rpt
     - hit in 25,908 cycles
   * - ``cp_ingest_full``
     - ``status_ready`` is low while a record is offered and the ingest FIFO
       is full
     - lr_rpt
     - hit in 5,733,823 cycles
   * - ``cp_fs_same_cycle``
     - all ports see ``frame_start`` in the same cycle
     - lr_arb
     - hit in 173 cycles
   * - ``cp_co_queued``
     - a queued map job is dropped at its cut-off
     - lr_arb
     - hit in 52 cycles
   * - ``cp_co_pass1``, ``cp_co_pass2``, ``cp_co_pass3``, ``cp_co_pass4``
     - a map job is aborted by its cut-off in pass 1, 2 and 3, and a map job
       in pass 4 meets its cut-off and finishes
     - lr_arb
     - hit, cycles: ``cp_co_pass1`` 46, ``cp_co_pass2`` 42, ``cp_co_pass3``
       41, ``cp_co_pass4`` 35
   * - ``cp_co_plan``
     - a map-kind plan ends aborted
     - lr_bpl
     - hit in 6 cycles
   * - ``cp_co_emit``, ``cp_co_emit_eom``
     - emission is stopped by a cut-off, and a cut-off comes in the cycle
       after the framer refused the end-of-map
     - lr_map
     - hit, cycles: ``cp_co_emit`` 580, ``cp_co_emit_eom`` 52
   * - ``cp_wait_emission``
     - a complete map still waits for the previous emission at its cut-off
     - lr_map
     - hit in 106 cycles: once in ``map_stall_vl``, 36, 42 and 25 times in
       ``map_random_stall_s1_vl``, ``map_random_stall_s2_vl`` and
       ``map_random_stall_s3_vl``, and once each in
       ``top_cl_standby_stall`` and ``top_cl_wait_emission``. The pins
       show it in ``top_cl_wait_emission`` as the FALLBACK event with
       AUX 1 at the held map's cut-off
   * - ``cp_standby_busy``
     - a fallback-build job waits while ``map_standby_busy`` is set
     - lr_arb
     - hit in 105,730 cycles
   * - ``cp_fallback_after_plan``
     - a fallback-build job waits for ``bpl_busy`` while the engine is idle
     - lr_arb
     - hit in 37,008 cycles
   * - ``cp_onu_filter_empty``
     - every entry of a non-empty region is filtered and a zero-size
       end-of-map is sent, in emission or replay
     - lr_map
     - hit in 67 cycles
   * - ``cp_grant_limit``
     - a grant in pass 3 or 4 is cut because no descriptor is left
     - lr_asg
     - hit in 13 cycles
   * - ``cp_burst_limit``
     - a grant in pass 3 or 4 is cut because no burst is left
     - lr_asg
     - hit in 144 cycles, all of them in ``asg_burst_cut_vl``
   * - ``cp_capacity_cut``
     - a grant in pass 3 or 4 is cut by the capacity left
     - lr_asg
     - hit in 2 cycles
   * - ``cp_max_rate``
     - the demand of an allocation exceeds what its maximum rate leaves in
       the DBA cycle after words granted earlier in the cycle
     - lr_asg
     - hit in 114,713 cycles
   * - ``cp_split_burst``
     - a regular burst is split at an obstacle
     - lr_bpl
     - hit in 10,430 cycles
   * - ``cp_move_burst``
     - a regular burst is moved past an obstacle
     - lr_bpl
     - hit in 2,202 cycles
   * - ``cp_cluster_chain``
     - an anchor cluster starts at the end of an earlier cluster that runs
       past its eighth's start
     - lr_bpl
     - hit in 671 cycles
   * - ``cp_window_before``
     - a cluster is placed right before a quiet window that overlaps its
       span
     - lr_bpl
     - hit in 185 cycles
   * - ``cp_window_after``
     - a cluster is placed right after a quiet window that overlaps its span
     - lr_bpl
     - hit in 304 cycles
   * - ``cp_qw_reject``
     - a quiet-window request fails the space or the position check
     - lr_qwn
     - hit in 537 cycles
   * - ``cp_qw_reoffered``
     - a job takes requests from a queue that still holds a request released
       by a discarded map
     - lr_qwn
     - hit in 1,056 cycles
   * - ``cp_burst_missing``
     - an expected burst gets the missing verdict
     - lr_mon
     - hit in 8,288 cycles
   * - ``cp_burst_protocol``
     - a burst record matches nothing or repeats a verdict
     - lr_mon
     - hit in 1,722 cycles
   * - ``cp_alarm``
     - an ONU reaches its consecutive-miss alarm
     - lr_mon
     - hit in 1,305 cycles
   * - ``cp_timeline_full``
     - the timeline FIFO is full and the replay waits
     - lr_tln
     - hit in 340,162 cycles
   * - ``cp_reset_traffic``
     - the block enters reset while a descriptor is on offer and a status
       record is offered
     - top
     - hit once, by ``top_cl_reset_offer``
   * - ``cp_reset_first_access``
     - an APB access and a status record are offered in the first cycle
       after the block leaves reset
     - top
     - hit in 3 cycles
   * - ``cp_evq_overflow``
     - an event is dropped on a full queue, which sets the overflow flag
     - lr_evq
     - hit in 197,181 cycles

Coverage figures
----------------

The figures below come from ``make coverage`` over the data of the 237
Verilator tests of ``make test COVERAGE=1`` in the CI run on commit 281a8ea.
Both totals are above the target of 90%, and every cover point of the table
above is hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - lr_arb
     - 127
     - 100.0%
     - 46
     - 100.0%
   * - lr_asg
     - 1,148
     - 99.9%
     - 712
     - 99.2%
   * - lr_bpl
     - 518
     - 100.0%
     - 239
     - 99.2%
   * - common
     - 35
     - 100.0%
     - 16
     - 100.0%
   * - lr_csr
     - 821
     - 99.9%
     - 343
     - 98.5%
   * - lr_evq
     - 101
     - 100.0%
     - 36
     - 100.0%
   * - lr_map
     - 216
     - 99.5%
     - 102
     - 99.0%
   * - lr_mon
     - 296
     - 100.0%
     - 145
     - 100.0%
   * - lr_qwn
     - 423
     - 100.0%
     - 178
     - 100.0%
   * - lr_rpt
     - 492
     - 100.0%
     - 207
     - 99.5%
   * - lr_tln
     - 89
     - 100.0%
     - 37
     - 97.3%
   * - lr_tme
     - 197
     - 100.0%
     - 85
     - 100.0%
   * - lr_top
     - 7
     - 100.0%
     - 2
     - 100.0%
   * - total
     - 4,470
     - 99.9%
     - 2,148
     - 99.3%

The exclusions in ``dv/coverage/exclusions.tsv`` remove the constant
functions of the two RAM wrappers, which run only at elaboration, the
default arms of two state cases that name every state of a register that
is never loaded with another value, and the end of an open plan at an
abort, which lr_arb never raises for a job whose plan is open. A branch is
excluded only when it was shown to be unreachable.

The missed branches of a run are listed by file, line and arm in
``build/coverage/missed_branches.txt``, which ``make coverage`` writes.
The table of them, with the condition of each and a test that would reach
it, is written from that report of the present RTL and is not given yet.

Strobe edges, resets and the standby region
===========================================

``top_cl_apb_strobe_edge`` covers the APB half of row 17: ONU enable writes
and PLOAM pushes that complete from three cycles before to three cycles
after the edge that samples ``frame_start``, and ONU enable writes around
an early cut-off whose fallback map they filter. The status-record half is
covered by ``top_report_during_pass1`` and the lr_rpt tests.
``top_cl_barrier_release`` covers row 2 at top level, and
``top_cl_standby_stall`` covers row 15. In ``top_cl_standby_stall`` a
commit waits for its flip while the framer refuses the map of that frame,
so an early cut-off sends the fallback map from the active fallback
region, and the framer holds that emission after two descriptors. The
commit flips at the next frame start, so the held region is standby and
in emission. The test checks that the commit stays in its copy phase
while the region is held, then commits again, so that the next fallback
build writes that region, and compares every map with the model. In the
second step the hold reaches the next cut-off, which stops the emission
and sends the new fallback map. Because the post-commit copy waits for
every map of the old bank (Configuration, section "Post-commit copy"), no
fallback build can start while the region is still emitted, so the wait
on ``map_standby_busy`` is not reachable at the pins and is covered by
the unit tests only. ``map_stall_vl`` holds the old fallback region in
emission across a flip at unit level.

``top_cl_wait_emission`` reaches ``cp_wait_emission`` (see its cover
point row for how that is seen). The framer holds a
fallback map after two descriptors past the next cut-off, where the next
map is complete and waits. The block stops the emission, discards the
waiting map and sends the fallback map again for the next frame. The
test checks the two fallback maps, the second FALLBACK event with AUX 1
(a complete map was late), and the framer's discard of the held map. A
second fallback map is held until 20,000 cycles into the next frame, and
the map that waited is then sent and used. The held fallback maps reach
the upstream framer too late to be played, so their bursts get the
missing verdict, which block and model must agree on.

The block has one reset, ``rst_n``, so "each reset alone" is that one
reset. ``top_reset_traffic`` asserts it twice in mid-traffic, and
``top_cl_reset_offer`` asserts it at an edge where port 0 offers a
descriptor and a status record (``cp_reset_traffic``), checks that no
transfer is made and every control output is low while the block is in
reset, and accesses every port in the first cycle after the block leaves
reset. In that cycle every port offers a status record and holds
``grant_ready`` and ``timeline_ready`` high, and the setup phase of an
APB read of EVQ_DATA runs. The test checks all of these in the middle of
the cycle, checks that no stream transfer is made in it, and checks that
the read ends with PSLVERR and zero because reset emptied the event
queue.

Port timing tests
=================

The ``top_ports_*`` tests check the timing that the interface specification
gives at the pins, and nothing inside the block. They run in the image of
``top_core_win.f``. In each of them the stream inputs and strobes are
inverted for a moment between two rising edges every few cycles, where the
block never samples them, and the stream outputs and ``irq`` must not move
(interface specification, section "Top-level ports").

The wait states of ``top_ports_apb_waits`` are counted between the first
access cycle and the cycle in which PREADY is high.

.. list-table::
   :header-rows: 1
   :widths: 52 18 30

   * - Access
     - Wait states
     - PSLVERR
   * - register read, or read of COMMIT
     - exactly 1
     - clear
   * - register read that lr_csr refuses
     - exactly 1
     - set, read data zero
   * - register write, and a COMMIT write while no commit is pending
     - 0
     - clear
   * - register write that lr_csr refuses, shadow or COMMIT write while
       the commit is pending
     - 0
     - set
   * - quiet-window and event-queue registers, 0x7C and 0x8C included
     - 2 to 3
     - as the unit decides
   * - counter window after initialization
     - 2 to 7
     - set for a write
   * - table read of a port with no commit pending
     - 1 to 1,098
     - clear
   * - shadow table write of a port with no commit pending
     - 0 to 1,098
     - clear
   * - active-window write, column 3 write
     - 0
     - set
   * - column 3 read
     - 0
     - clear, read data zero

The lower bound of two for a unit access follows from the unit register bus:
the request is made in the first access cycle at the earliest, the unit
answers at least one cycle later, and PREADY rises in the cycle after the
answer. Whether a commit was pending in an access is decided from
COMMIT_STATUS reads before and after it, because a commit stays pending
until it ends and only a COMMIT write starts one. Accesses for which these
reads leave the question open are counted and not judged. Table accesses
of the committing ports are left out, because the specification bounds no
table access while a post-commit copy is pending, and so are column 3 reads
of those ports, because the specification does not say whether a column 3
read waits for the copy like the rest of the shadow window.

The reference model learns whether a committing port flipped at a frame
start from a STATUS read of the testbench, and a round can keep that read
off the bus for a thousand cycles. Until the answer comes, the model would
judge BANK, the active cluster registers and the event queue of the port
against the old bank. The rounds therefore read none of these on the
committing ports, and the event queues of those ports are read between
rounds, at least 200 cycles from their frame starts and once the answer
has come, instead of by the background reader. Rounds may run across frame
starts, and the test prints how many did.

``top_ports_status_accept`` holds each port to its rate only in windows of
1,500 cycles, which cannot fill a queue of 2,040 entries that starts near
empty, whatever the barriers hold. The pins do not show the fill level, so
the test places the windows at least 2,500 cycles after the last flood of
the port. The check of one record in two cycles covers the last 6,000
cycles of a 12,000-cycle flood, after the queue has filled.

In ``top_ports_irq`` the cycle in which lr_evq takes an access is the
cycle two before PREADY, because lr_evq answers in the cycle after the
request and PREADY follows the answer. ``irq`` is checked in every cycle
between two accesses whose effect the test knows, so a change that is late
by one cycle fails.

Share audit
===========

``scripts/share_audit.py`` judges the share of a top-level run a second
time, from the maps that the downstream framer used and from the committed
table, without the arithmetic of the testbench or the model. It takes its
input from a dump that the sharing-rules tests (``share_fail_limits``,
``share_heavy_weights``, ``share_full_credit`` and ``share_binding_max``)
write when you add
``+share_dump=FILE`` to their arguments. The dump holds every grant
descriptor of every used map of port 0 and, at the end of the run,
CAPACITY, the DBA cycle, the flip frame, the window that the model opened,
the four profile overheads and every valid entry of the active table.
Without the plusarg nothing is written. With it, the run adds one check
that the file was opened and is otherwise unchanged.

To audit a test, run it once with ``make test``, then run its image again
from the test's build folder with the dump added. The first line of the
test's ``run.log`` is the command. For example::

   make test TESTS='top_share_full_credit' TEST_BUILD=build/test
   cd build/test/top_share_full_credit
   $(head -1 run.log | sed 's/^\$ //') +share_dump=share_dump.txt
   python3 ../../../scripts/share_audit.py share_dump.txt --first 49 --show 682

The script adds up the words of every allocation over the window, leaving
PLOAM grants out, and splits the words that each sharing class received by
an exact weighted max-min in rational arithmetic, with each allocation
capped at its maximum times the frames of the window. It then applies the
share verdict and prints the result of each rule on its own line:

* bound: an allocation with an ideal of 200 words or more within 0.5% of
  it, and one below 200 words within one word;
* best effort: while a saturated non-assured allocation is below 99.5% of
  its cap, an ideal of zero for best effort, which may then take at most
  0.5% of the sharing words;
* mean: the mean signed error of the allocations below 200 words over the
  whole table within a tenth of a word;
* unused: the words of CAPACITY left without a grant or an overhead,
  charged up to the headroom as in section "Reference model", below 1% of
  the words granted to the sharing classes and below 1% of the class words.

The script forms the headroom itself, from the dumped maxima and the words
of the window: each sharing allocation of weight above 0 is capped at its
maximum times the frames of the window, because the audited tables give
sharing allocations no fixed or poll words. With no such allocation it
prints that the headroom is not formed and charges every unused word. It
prints the unused words, the headroom, the charge and the class words on one
line. The class words are CAPACITY less the fixed words and the overheads of the
bursts that hold a fixed grant, taken from the maps. In these tables they
equal the class words that the testbench prints, and the unused shares of
them agree to the last digit. Bursts are told apart as the interface
specification states, and each burst is charged the overhead of its
profile. The script also counts fallback maps and fixed grants that differ
from their rate, and prints the words and the ideal of any allocation
named with ``--show``. It treats every sharing allocation as saturated,
which holds in the tests above. An allocation of weight 0 is not a sharing
entry (Sharing in rounds), so it is left out of the split, as in the
testbench. The script stops with an error when an allocation of a sharing
class has a fixed, assured, poll or traffic-monitoring setting, when a map
of the window is missing, when the profile lines are not those of profiles
0 to 3, or when a grant names a profile without a line. It exits with 0
when the verdict passes, 1 when it fails and 2 when it cannot judge.

The window holds the maps of 64 DBA cycles. With ``--first N`` it starts
with the map used in frame ``N``, the flip frame counted as 1. With
``--window rule``, the default, it starts with the map built by the first
job at or after 48 frames from the flip frame, the flip frame's own job
counted, which is the map used in frame 50. With ``--window bench`` it is
the window that the model opened. At a DBA cycle of four frames all three
give frames 50 to 305. At one frame the model opens its window one frame
earlier, on frames 49 to 112, and the run ends with it, so those runs are
judged with ``--first 49`` (or ``--window bench``). The default window would
need the map of frame 113, which the dump does not hold, and the script
stops with an error.

Set-up of the audited runs
--------------------------

The share cases that these tests stand for assume the default build with one port, the
burst profiles 4/8/2, 2/3/2, 8/20/4 and 1/2/1 words (overheads 14, 7, 32 and
4), AGING 65,535, HOLDOVER 255, every ONU enabled, no poll, no traffic
monitoring, no quiet window or PLOAM request, a frame start every 11,564
cycles with the cut-off 10,364 cycles after it, one report of 2^24-1 words
from every sharing allocation after the commit and a report of 2^24-1 words
on every grant that requests one. The tests follow this set-up except in
these points, which were read from the testbench:

* Profile 1 is written as guard 2, preamble 4 and delimiter 1 words. Its
  overhead is 7 words, as defined.
* The first reports are sent once the model has seen the flip, not at the
  commit. Each sharing allocation then reports 2^24-1 words with the tag of
  the current frame. At a DBA cycle of one frame the flip and these reports
  fall in frame 1.
* The upstream framer adds 2^20 words to every saturated queue at each frame
  start, up to 2^24-1, and drains the words used, so a later report carries
  2^24-1 less the words that the allocation used in that map. Every sharing
  queue stays saturated.
* The fixed allocations have idle queues, so their requested reports carry
  0 words instead of 2^24-1. Fixed words do not depend on reports.
* Each record of a map is sent 2,000 cycles after the cycle that
  corresponds to the end word of its grant. The cases give no timing.
* At a DBA cycle of four frames the commit is placed so that the flip falls
  on a frame number that is a multiple of 8 (frame 8 in both runs), so that
  the DBA-cycle boundaries meet those of the rounds.
* ``top_share_heavy_weights_small`` runs the reduced build with a frame
  start every 10,000 cycles and the cut-off 8,000 cycles after it.

The tables of ``share_fail_limits`` (both DBA cycles) and
``share_heavy_weights`` (both builds) equal the defining formulas entry for
entry, which was checked against the active table in each dump.
``share_full_credit`` uses the table listed in the testbench, which is
entry for entry the ``full_credit`` table of the share harness. Its ONUs
each have one profile, but the profile is not the ONU number modulo 4.

Audit figures
-------------

The figures below come from one run of each test's image with its
registered arguments and ``+share_dump=FILE`` added, judged with
``python3 scripts/share_audit.py FILE --first 49`` at a DBA cycle of one
frame and ``python3 scripts/share_audit.py FILE`` at four frames. The two
fail-limits runs were made on the final RTL of this release. The other four
were made on the RTL before this release's change of the rounds, and their
audits were not repeated on the final RTL, where ``make test`` prints the
same class words, words, worst errors and unused words for them. No
non-assured allocation is below 99.5% of its cap in any window, so best
effort is judged by the split everywhere and no run has best-effort words
under the zero-ideal rule. Every run has 0 fallback maps, 0 PLOAM words and
every fixed grant equal to its rate. Every run passes the bound, best-effort
and mean rules. Every run except ``top_share_heavy_weights_small`` fails the
unused rule.

.. list-table::
   :header-rows: 1
   :widths: 24 14 12 20 12 18

   * - Test
     - Window (flip frame as 1)
     - Outside their bound
     - Worst error
     - Best-effort words (every non-assured allocation at 99.5% of its cap or more)
     - Unused words of CAPACITY (of the class words)
   * - ``top_share_fail_limits``
     - 49 to 112
     - 0 of 200
     - 0.341%, 0.753 words below 200
     - 16,309
     - 3,643 (1.088%)
   * - ``top_share_fail_limits_dba4``
     - 50 to 305
     - 0 of 200
     - 0.000%, 0.803 words below 200
     - 9,916
     - 10,273 (0.862%)
   * - ``top_share_heavy_weights``
     - 49 to 112
     - 0 of 400
     - 0.000 words, all below 200
     - 12,800
     - 1,792 (6.512%)
   * - ``top_share_heavy_weights_small``
     - 49 to 112
     - 0 of 64
     - 0.000 words, all below 200
     - 4,096
     - 0 (0.000%)
   * - ``top_share_full_credit``
     - 49 to 112
     - 0 of 200
     - 0.313%, 0.761 words below 200
     - 31,727
     - 6,658 (1.833%)
   * - ``top_share_full_credit_dba4``
     - 50 to 305
     - 0 of 200
     - 0.000%, 0.000 words below 200
     - 126,917
     - 26,630 (1.833%)

In ``top_share_fail_limits`` and its four-frame run every non-assured
allocation receives its cap, and best effort shares the words above the
caps. The split of the words that a class received would give a starved
best-effort class an ideal of zero too, so the bound and best-effort rules
cannot see such a class, and only the unused rule would report it. The
four-frame run passes the verdict of the testbench, which bounds the charge
by the class words alone, but fails the unused rule of the script, which
also bounds it by the sharing words: its 10,273 unused words are 0.862% of
the class words and 1.266% of the 811,196 sharing words. The one-frame run
fails both, at 1.088% and 1.682% of 216,629 sharing words. Every allocation
of ``top_share_heavy_weights`` receives 32 words and every allocation of
the small run 64 words. Allocation 682 of ``top_share_full_credit``
receives its cap of 192 words, and 768 words in the four-frame run. The
mean signed error below 200 words is -0.035 words in
``top_share_full_credit``, 0.028 words in ``top_share_fail_limits`` and 0
in the other runs.

The runs with the unused words charged up to the headroom gave the unused
words above and the headroom below. The fail-limits rows come from the runs
on the final RTL above, and the other four from a run of the same tests and
audits with the charge on the RTL before this release's change of the
rounds. In every run the script and the testbench formed the same headroom,
and it exceeds the unused words, so the charge is the unused words.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Test
     - Unused words
     - Headroom
   * - ``top_share_fail_limits``
     - 3,643
     - 180,171
   * - ``top_share_fail_limits_dba4``
     - 10,273
     - 776,004
   * - ``top_share_heavy_weights``
     - 1,792
     - 995,315,200
   * - ``top_share_heavy_weights_small``
     - 0
     - 159,248,384
   * - ``top_share_full_credit``
     - 6,658
     - 159,121
   * - ``top_share_full_credit_dba4``
     - 26,630
     - 636,475

In the fail-limits runs every non-assured allocation is at its cap, so the
headroom is the best-effort maxima over the window less the best-effort
words: 64 times 3,070 words less 16,309, and 256 times 3,070 less 9,916.

The ``top_share_binding_max*`` rows were audited the same way, with the
default window (frames 50 to 305 from the flip frame), on the RTL and
testbench before the every-frame reserve and the headroom charge, which do
not change their maps because their rounds stay at one frame with no
every-frame entry. Their tables hold no best-effort allocation. In each run
the script finds 0 fallback maps, the grant, overhead and unused words that
the testbench prints to the last word, and no allocation outside its bound
(worst 0.000%). The bound, best-effort and mean rules pass in all eight, and
the unused rule of that audit, before the headroom charge, fails in all but
``top_share_binding_max_6000``. The audit was not repeated with the charge.

Not yet covered
===============

No test covers these cases:

* a report of a spread or split allocation at unit level (design review
  row 18, covered at top level by ``top_rreq_last``);
* a DBA cycle of 8 frames with binding maxima, or a flip to a cycle of 8
  frames (row 21);
* the report-during-pass-1 case as a directed unit test of lr_rpt;
* the word counters read after an early cut-off at top level (row 1);
* a change of weights under caps, assured non-assured allocations in the
  period choice and mixed profiles in the overhead reserve (rows 35, 36
  and 38), neither in the engine nor on the model;
* the cases listed under "Coverage figures" for the missed branches.

The lr_bpl proofs are bounded to 22 and 24 cycles and the lr_map proof to 20
cycles. ``lr_bpl_window_bmc24.sby`` runs only with ``make formal-long`` and
not in CI. ``make formal`` and ``make coverage`` run in CI, the second after
``make test COVERAGE=1``.
