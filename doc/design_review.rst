=============
Design review
=============

The architecture was reviewed before design work began. Concrete cases
were worked through the plan, its budgets were recomputed, and only faults
that a failing case could show were reported. Every finding below was
fixed in the plan or, where a row says so, is still open. Row 10 was found
at the top level after the first landing, a second review of the fixed
plan found rows 11 to 14, and rows 15 to 22 were found while the
specification was written.

A row names the registered tests, proofs or runs that cover it, under
their names in the test tables. Where no test covers a case, the row says
so and names none. Its status is "passes" when the named tests pass in
``make test``, "fails, known issue" when a named test or run fails and is
listed as a known issue, "partly covered" when a part of the case has
no test, and "not covered" when the fix is in place but no test covers
the case. A row is "open" while the fix itself is not in the unit
documents or not in the RTL. The test plan lists every test with what it
checks.

The engine and the rounds mode of the reference model share by the rules
of Sharing in rounds, among them the reserve of the ONUs that a round can
pay, the every-frame reserve, the split words of the round words and the
period asks. The rows about sharing (10, 30 to 44, 50 to 53, 69 to 73, 79
to 82 and 88 to 94) say what those rules do with each fault. Each of these
rows also names the engine tests that cover it. Every figure of a
``model_share_*`` test in this document comes from a run of ``make test
TESTS='model_share_*'`` on the final reference model of this release. The
figures of the engine share tests come from runs of ``make test`` on the
final RTL, with ``TESTS='top_share_*,top_fair*'`` at top level and
``TESTS='asg_*'`` for the unit tests of lr_asg. The test plan, section
"Reference model", says which of these runs charge unused words only up to
the headroom of the allocations below their caps. The statuses are those of
the test tables. Block and model agree on every map in every top-level
share test.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 14 12

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
     - Status
   * - 1
     - A map finished early in the frame but was only sent after the
       cut-off, so no map ever reached the framer complete before its
       cut-off.
     - critical
     - Each map is sent as soon as it is built and is used only if its
       end-of-map was accepted before the cut-off. Otherwise emission
       stops and the fallback map follows with an event. The framer
       discards an unterminated map. A replay of the used map after the
       cut-off is the only source of timeline, expected bursts, grant
       updates and counts.
     - ``top_early_cutoff`` (a job cut off while queued, in passes 1 to
       4 and during a slow emission, the fallback map and every later map
       compared with the model, the timeline checked in every test) and
       ``map_race_vl`` (cut-offs from 2 cycles before to 3 cycles after the
       accepted end-of-map, only a used map replayed)
     - passes. No top-level test reads the word counters after an early
       cut-off. They count only the replay, which ``map_race_vl`` checks
   * - 2
     - An early cut-off dropped a job that was still queued. Its
       frame-start barrier waited for a pass 1 that never ran, the next
       job waited behind it, and the port fell back in every later frame
       with a full ingest FIFO.
     - critical
     - A job that is dropped, or aborted before its pass 1 has finished,
       releases its barrier at once.
     - ``top_early_cutoff``, ``rpt_drop``, ``rpt_fifo_full``, assertions
       ``a_release_once`` and ``a_release_by_co`` of the lr_arb
       checker, proof ``lr_rpt_release.sby``, and at the top level
       ``top_cl_barrier_release`` (a dropped job with a full ingest FIFO)
     - passes
   * - 3
     - A fallback build started right after another port's pass 4 and
       sent records to lr_bpl while it was still walking the other
       port's lists, overwriting shared list heads.
     - high
     - A fallback-build job starts only when lr_bpl has finished its
       previous plan.
     - ``arb_directed_vl``, ``top_fallback_order``
     - passes
   * - 4
     - A quiet window over the start of an eighth pushed a spread-8
       anchor cluster past the frame end, a window could overlap a cluster
       that started before it, and the window check ignored the window's
       own reserve.
     - high
     - A cluster whose span a window overlaps is placed right before the
       window when it fits and right after it otherwise. lr_qwn checks each
       window, when a job takes it, against the space and the cluster
       positions with its own reserve, and rejects it with an event.
     - ``bpl_window_placement``, ``top_win_ranging``, ``top_windows``,
       and ``qwn_directed_vl`` for the window check (a window that fills
       the space exactly and one a word over it, and rejections by
       overlap and cluster position)
     - passes
   * - 5
     - With 1,024 saturated best-effort allocations of equal weight and
       about 500 grants per frame, moving the start index by one per frame
       left the last allocations unserved for hundreds of frames, and
       banked credit wrapped the 16-bit deficit.
     - high
     - Passes 2 to 4 resume at the first allocation cut by a count or
       capacity limit in the last used map, kept in the two-phase state.
       Deficits saturate at the bound given in Assignment.
     - ``asg_share_vl``, ``top_fair_share``, ``asg_directed_vl``
     - passes
   * - 6
     - With a class weight sum far above the class words, rounding the
       quantum down to 1/256 word lost several percent of the share in
       every frame, or served no one at all.
     - high
     - The quantum has 16 fraction bits and carries its division
       remainder, and each sharing pass grants the deficits rounded with
       a carry, so every frame grants the class words less a rounding
       bound that Assignment, section "Service period", states. Sharing
       in rounds drops the remainder of its division instead. A class whose
       pool stays below its weight sum gets no word until it asks for a
       longer round, and some frames still grant none (row 79).
     - ``asg_remainder_vl``
     - fails, known issue (row 79)
   * - 7
     - A storm of missing-burst events, masked but still queued, filled
       the event queue. A source that waited for room stopped lr_mon, then
       the ingest FIFO and the job start, and every frame fell back.
     - high
     - lr_evq never stalls a source. A disabled code is not queued, and
       an event that finds the queue full is dropped and sets a sticky
       overflow flag, which raises the interrupt.
     - ``evq_overflow_vl``, ``evq_random_vl`` at unit level;
       ``top_evq_overflow`` at top level (lost bursts and rogue energy
       overflow the queue under traffic, no fallback map)
     - passes
   * - 8
     - When the only ONU of a fallback map was disabled, every descriptor
       was filtered and no end-of-map was sent. An ONU disabled during
       emission had its dropped grants counted, and the model could not
       tell which grants were dropped.
     - medium
     - The filter uses the enables latched when emission starts, an
       emptied map is sent as one end-of-map of size zero, and the
       replay, counters and timeline use the same vector.
     - ``top_onu_disable``, ``map_directed_vl``
     - passes
   * - 9
     - The per-ONU flops were budgeted at 2,000 but come to about 8,000
       with the miss counts and list heads, near 25,000 cells with their
       multiplexers.
     - medium
     - The miss counts moved to SRAM and the budget was corrected.
     - cell count of ``make synth``
     - fails, known issue (133,286 standard cells against 120,000 in
       ``make synth`` on commit f38f6bf)
   * - 10
     - With unequal weights and a full table, the 512-grant limit cuts
       the sharing passes at irregular points, so the service after a cut
       is irregular and the 0.5% share target over 64 DBA cycles is
       missed.
     - high
     - Each port has a power-of-two service period, and a sharing
       allocation is due in the frames of its phase. The engine balances
       the phase groups of each class by load, moving allocations with
       their credit, until the table has settled (Assignment, sections
       "Service period" and "Phase balancing"). The cases in which the
       scheme can still miss the share are listed there. The review of the
       rebuilt sharing rules withdrew this fix (rows 50 to 53), and the
       rounds of Sharing in rounds replace it, and the engine now shares
       in rounds.
     - engine: ``asg_share_vl``, ``asg_share_random_vl``,
       ``asg_share_mixed_vl``, ``top_fair_share``,
       ``top_fair_share_random``, ``top_share_mixed`` (a third idle and a
       third demand-limited), ``top_share_on_off`` (on-off traffic). Rounds
       on the model: ``model_share_fair_share_random``,
       ``model_share_mixed``, ``model_share_on_off``
     - fails, known issues, with block and model in agreement on every
       map. Against the engine in rounds ``asg_share_vl`` (worst
       0.046%), ``asg_share_random_vl`` (0.384%),
       ``asg_share_mixed_vl`` (0.269%), ``top_fair_share``
       (0.125%) and ``top_share_on_off`` (0.341%) pass.
       ``top_fair_share_random`` and ``top_share_mixed`` hold every
       allocation within its bound but miss the mean signed error of the
       allocations below 200 words (0.140 and -0.113 words
       against 0.1). On the model ``model_share_fair_share_random`` (worst
       0.263%) and ``model_share_mixed`` (worst 0.122%) pass.
       ``model_share_on_off`` holds every allocation within its bound but
       misses the mean signed error (0.264 words) and serves
       21 demand-limited reports later than 2P, known issue
   * - 11
     - A report accepted after the cut-off overwrote the occupancy from
       which the grants of the used but not yet sent map had been
       deducted, so those words were granted twice.
     - high
     - Allocation records carry the frame tag of their burst, and the
       report is corrected by the grants of the used maps of the later
       frames. A record more than three frames behind is treated as
       corrupted.
     - ``rpt_tag``, ``rpt_tag_iv``
     - passes
   * - 12
     - Burst records carried no frame number, so after one lost burst
       each record took the verdict of the next frame's expected burst.
     - high
     - Burst records and expected-burst entries carry the frame tag, and
       records are matched on frame, ONU and start word.
     - ``mon_directed``, ``mon_directed_iv`` at unit level,
       ``top_mon_frame_tag_match_vl`` and ``top_mon_frame_tag_match_iv``
       at top level
     - passes
   * - 13
     - A quiet-window or PLOAM request taken by a job whose map was then
       discarded had no defined outcome.
     - medium
     - The request is held until the cut-off and removed only when the
       map that carried it was used. Otherwise the next job takes it
       again (Quiet windows and PLOAM requests, "Request states").
     - ``qwn_directed_vl``, ``qwn_random_s1_vl``,
       ``top_qwn_discarded_request``
     - passes
   * - 14
     - With two quiet windows in one frame, a cluster moved in front of
       the second window could land inside the first.
     - high
     - The space before a window is measured from the nearest earlier
       obstacle, windows included, and lr_qwn checks a request together
       with the windows already accepted for the frame (Planning, section
       "Quiet windows").
     - ``bpl_two_windows``, ``top_win_ranging``
     - passes
   * - 15
     - Just after a flip, the old active fallback region becomes standby
       while it can still be emitted to a slow framer or replayed behind a
       stalled timeline. A fallback build for the next commit then writes
       into it.
     - medium
     - lr_map drives ``map_standby_busy`` while the standby region is in
       emission, waits for its emission start or is in replay, and a
       fallback-build job of that port waits for it (Maps, section "Region
       ownership"). Now that a framer may stall a fallback map, the old
       active region can stay in emission until the next cut-off stops it,
       and the build waits that long.
     - ``arb_directed_vl``, ``map_directed_vl``, ``map_stall_vl``,
       top-level case ``top_cl_standby_stall``
     - partly covered. ``map_stall_vl`` holds the region in emission
       across the flip at unit level. ``top_cl_standby_stall`` holds the
       old fallback map in emission across the flip at top level, so the
       standby region is in use, and the commit then stays in its copy
       phase until the emission ends, because the post-commit copy waits
       for every map of the old bank (Configuration, section "Post-commit
       copy"). No commit, and so no fallback build, can therefore meet the
       busy region at the pins, and the wait on ``map_standby_busy`` is
       covered by the unit tests only
   * - 16
     - The ordering contract promised that a job sees the ONU enables at
       its frame start. Jobs start up to a frame later and no engine unit
       receives the enables, so the block could not keep the promise
       without a snapshot of 1,024 flops, and the model could not predict
       the grants.
     - medium
     - lr_asg latches the enables of each port at its frame start in
       1,024 flops and a map job skips the allocations of disabled ONUs,
       so their capacity goes to enabled ONUs. Emission still removes the
       descriptors of ONUs disabled when it starts (interface
       specification, "Ordering contract", rules 1 and 4).
     - ``asg_directed_vl`` (its disabled case against hand results),
       ``top_onu_skip`` (four ONUs disabled in mid-frame and enabled again
       at the frame-start edge), ``top_onu_disable``
     - passes
   * - 17
     - A status record transferred at the same edge that samples a strobe
       had no defined side of the barrier, so the model and the block
       could apply it to different jobs.
     - low
     - A transfer at the edge that samples the strobe counts as after the
       strobe, for status records, APB writes and the end-of-map
       descriptor alike (interface specification, "Ordering contract").
     - ``top_report_during_pass1``, ``rpt_random_s1``,
       ``rpt_random_s2_resets``, ``top_commit_boundary``,
       ``top_cl_apb_strobe_edge`` (ONU enable writes and PLOAM pushes
       aimed from 3 cycles before to 3 cycles after a frame-start edge,
       which must complete on both sides of it, and ONU enable writes
       around an early cut-off)
     - passes
   * - 18
     - A spread-8 allocation with assured words reports in its first grant
       of frame f, and its seven later anchored grants of frame f drain
       words that the report still counts. The correction subtracts only
       the frames after f, so the next job grants those words again. A
       regular grant split at an obstacle has the same effect.
     - medium
     - lr_bpl sets the report-request flag on the allocation's last
       descriptor of the frame in start-word order, so that the report
       describes the queue after every grant of frame f (Planning, section
       "Grant records").
     - ``top_rreq_last`` (split bursts and spread allocations with regular
       words, the flag on each allocation's last descriptor, and every
       granted word used)
     - passes at top level. No unit test of lr_rpt or lr_bpl covers the
       case
   * - 19
     - A burst profile with zero overhead lets two bursts of one ONU touch,
       so the framer, the timeline and the expected bursts cannot tell
       them apart from the descriptors, and the burst counts of the model
       and the block disagree.
     - low
     - The admission check rejects a valid entry whose profile has zero
       overhead with rule OVERHEAD (Configuration and commit, "Admission
       rules").
     - ``csr_admit_vl``, ``csr_small_admit_vl``, ``csr_small_admit_iv``,
       ``top_zero_overhead`` (zero-overhead profiles named and not named by
       valid, invalid and spread entries, each commit against its worked
       rule and total, and maps compared with the model)
     - passes
   * - 20
     - A burst record of frame f accepted just before FS(f+2) waits behind
       that frame-start barrier until the port's pass 1 has run, up to
       most of a frame when all ports start together. A lr_mon that closed
       frame f at ``fs`` would give the burst a missing verdict and then
       raise a protocol event for its record.
     - high
     - lr_rpt pulses ``rpt_fs_mark`` when an FS barrier reaches the head
       of the ingest FIFO after every record ahead of it has been taken,
       and lr_mon closes the expected bursts of frame f at the mark of
       FS(f+2), so that verdicts follow the pin-level rule of the
       interface specification.
     - the random lr_mon tests at unit level, ``top_mon_late_records`` at
       top level
     - passes
   * - 21
     - Jobs run one frame ahead of the maps they build, so a checker that
       groups maps into DBA cycles by their frame of use sees the block's
       cycles shifted by one and reports a maximum-rate excess that the
       block never made.
     - low
     - The interface specification states that a DBA cycle beginning with
       frame n covers the maps used for frames n+1 to n+L ("Frame
       numbering").
     - maximum-rate check of the framer model in every top-level
       test, ``top_commit_traffic`` (DBA cycles of 1 to 3 frames changed
       at each commit), ``top_share_mixed_dba4`` and
       ``top_share_mixed_dba8``
     - partly covered. The DBA cycles of 4 and 8 frames run only in the
       two share tests, whose maxima of 38,880 words never bind, and no
       test changes the cycle length to 8 frames at a flip
   * - 22
     - A quiet-window grant has no overhead, and the map entry and replay
       record cannot tell it from a PLOAM grant inside a regular burst.
       lr_tln would stamp its reset event before the window, inside the
       previous burst, and lr_mon would expect a response at one exact
       word of a window in which it can arrive anywhere.
     - medium
     - Proposed: the map entry and the replay record carry the WINDOW bit
       of the grant record. A window gets a reset and an enable event at
       its first word and no expected burst, and the upstream framer sends
       no burst record for it (interface specification, "Timeline
       events"). Map entries and replay records carry the bit
       (LR_ME_WINDOW).
     - ``bpl_two_windows`` for the map entry, ``mon_random_s1`` and
       ``mon_stall`` for the timeline, ``asg_ploam_vl`` for the two
       descriptors and two bursts that the engine keeps per window,
       ``top_windows`` at top level
     - passes

Found while the units were built
================================

Rows 23 to 29 and row 45 were found while the engine sharing rules, the
admission reserve and the quiet-window, monitoring and traffic-monitor
units were built.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 14 12

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
     - Status
   * - 23
     - With a valid allocation on every one of 256 ONUs, the admission
       reserve of one burst per served ONU takes all 256 bursts, so no
       spread allocation and no anchor cluster can be admitted. The old
       full test table was rejected with rule BURSTS.
     - medium
     - The BURSTS rule reserves a burst only for ONUs that can receive
       regular fixed or assured words, and the poll and PLOAM guard of
       pass 2 keeps the bursts and overheads of pending assured grants
       (Configuration, "Admission rules"; Assignment, "Pass 2").
     - ``csr_admit_vl`` (every one of 256 ONUs served, with spread
       allocations), ``csr_small_admit_vl``, ``asg_ploam_vl``,
       ``top_admission``
     - passes
   * - 24
     - At exactly full admitted capacity a poll grant takes the overhead
       word that a later assured-only ONU needs, so 3 of 600 assured
       grants fall short.
     - high
     - The poll and PLOAM guard keeps the overheads and bursts of ONUs
       whose assured grant is still pending (``HO``, ``HB``; Assignment,
       "Pass 2").
     - ``asg_ploam_vl`` (a poll that would take the overhead of a later
       assured-only ONU), ``top_admission``
     - passes
   * - 25
     - An allocation whose maximum rate equals its fixed plus assured
       rate has no excess room, so it is never polled and an idle one
       never reports again.
     - medium
     - A poll word counts against the assured rate when the excess room
       is empty (Assignment, "Pass 2").
     - ``asg_ploam_vl``, ``top_polls``
     - passes
   * - 26
     - Polls of saturated sharing allocations took descriptors in pass 2
       and moved the service period between 4 and 8 frames, so service
       was not periodic and random-weight shares missed by up to 53%.
     - high
     - Poll words are paid from the deficit, and the period falls only
       while half of the descriptors stay spare (Assignment, "Service
       period").
     - ``top_fair_share_random``, ``asg_random_vl``
     - ``asg_random_vl`` passes. ``top_fair_share_random`` fails, known
       issue (row 10)
   * - 27
     - A window descriptor carries ONU 0 and profile 0, so the emission
       filter drops it while ONU 0 is disabled.
     - medium
     - Emission and replay keep every entry with LR_ME_WINDOW whatever
       the enables (Maps, "ONU filter").
     - ``map_random_win_s1_vl`` (window entries kept with ONU 0
       disabled), ``top_win_ploam``
     - passes
   * - 28
     - A job could read a traffic-monitor estimate while replay updates
       of the previous cut-off were still in lr_tme.
     - medium
     - lr_tme holds the frame-start barrier of lr_rpt while it has
       updates in flight.
     - ``tme_random_vl``, ``rpt_backpressure``
     - passes
   * - 29
     - Queue-fed allocations predicted capped made a phase group look
       heavier the longer ago it was served, so phases never settled.
     - high
     - Capped loads are measured when the group is due and kept per
       port, and capped allocations never move (Assignment, "Phase
       balancing").
     - ``asg_share_mixed_vl``
     - passes at unit level
   * - 45
     - When a class had no weight to share, the engine skipped the
       division and started pass 3 in the same cycle with the share words
       left by the previous job, which could be another port's. After an
       early cut-off on port 0, an allocation of port 1 received 166 words
       where 374 were due.
     - high
     - The share words of a pass are taken from the class words of the
       job in the cycle of the decision when the division is skipped.
     - ``top_early_cutoff``
     - passes
   * - 46
     - An allocation settled at 125 words whose traffic steps up to
       2,000 words took 11 frames to be granted 2,000, against the 9 that
       Traffic monitoring states, because a fold reaches the grants two
       frames later and twice the average grows them by about 1.28 a
       frame.
     - medium
     - The estimate is three times the average used words while the
       allocation is HIGH, so the grants grow by about 1.5 a frame, and
       the document works the step frame by frame.
     - ``top_tme_step``, ``tme_table_vl``, ``tme_step_vl``
     - passes
   * - 47
     - The first text of PLOAM grants let a saturated allocation with
       maximum 100 and assured 100 words receive 112 words in a frame,
       over its maximum rate.
     - high
     - A PLOAM grant needs 12 words of excess room and counts as excess
       words (Assignment, "Pass 2").
     - ``asg_ploam_vl``, ``top_win_ploam``
     - passes
   * - 48
     - Verdicts relied on burst records arriving in reception order,
       which the interface specification did not require, so a framer
       that swapped two records of a frame would cost a missing verdict
       and a protocol event.
     - medium
     - The interface specification states the order and what the block
       does with a record out of order, and the upstream framer model
       checks it in every top-level test.
     - ``top_mon_out_of_order_vl``, ``top_mon_out_of_order_iv``
     - passes
   * - 49
     - The equivalence proof of surviving mutants used the eqy ``sat``
       strategy, which reported a mutant that changes a register's next
       state as equivalent (M029, which ``tme_random_vl`` kills).
     - high
     - Only unbounded proofs count, eqy with k-induction on every
       partition or a miter of both copies from reset proved by abc pdr,
       and ``make mutants`` first checks the proof flow on deliberate
       faults of a small register.
     - ``scripts/mutant_equiv_check.py`` in ``make mutants``
     - passes

Review of the sharing rules
===========================

The new text of the sharing sections of the Assignment document (service
period, phase balancing, quanta and the capped prediction) was reviewed
with only the requirements and that text at hand. The cases below were
worked by hand and with a scratch model of the text's rules, outside the
project. A rework of the rules for rows 30 to 43 was
written, built and modelled, but not taken: block and model agreed on every
map, yet ``top_share_mixed`` grew to 128% and two unit share tests that pass
moved outside 0.5%. None of the proposed fixes went into the Assignment
document or the engine, which now shares in rounds instead.

The rounds of Sharing in rounds drop the phase groups, the claims, the
moves and the per-frame quanta that most of these rows are about. Each row
says whether the rounds remove the fault, which ``model_share_*`` test
measures the case on the model and which engine tests cover it, with their
verdicts.

.. list-table::
   :header-rows: 1
   :widths: 4 28 8 30 16 14

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
     - Status
   * - 30
     - 1,024 saturated best-effort allocations of weight 100 with a
       maximum rate of 80 words, a one-frame DBA cycle and a service
       period of 4. Each is served once per period and capped at 80
       words, so it receives 20 words per frame against an ideal of
       29.3, and a third of the class words go unused.
     - critical
     - Proposed for the phase groups: an allocation whose cycle room is
       below its period credit is eligible in every frame while it has
       room, and is credited a period share each frame. The rounds remove
       the fault: such an allocation is ``BIG``, because its round credit
       exceeds its DBA-cycle room, and is credited and granted in every
       frame (section "Pass 2 sharing terms").
     - engine: ``top_share_mixed_dba4``, ``top_share_mixed_dba8``. Rounds:
       ``model_share_max_above`` (a 200-word maximum above every share
       of a frame), ``model_share_cap_between`` and
       ``model_share_cap_between_dba3`` (maxima between the share of a
       frame and the round credit)
     - fails on the model, known issues. The engine tests pass,
       ``top_share_mixed_dba4`` at 0.050% and ``top_share_mixed_dba8`` at
       0.008%. Rounds: ``model_share_max_above`` rises to a period of 8
       frames and puts 1,012 allocations outside their bounds (worst
       64.109%), with 56.555% of the class words unused and 3 laps not
       ended (Sharing in rounds, section "Limits").
       ``model_share_cap_between`` has 166 polled allocations outside
       (worst 3.688%), and ``model_share_cap_between_dba3`` has none
       outside but misses the mean signed error (-0.125 words). All three
       are known issues
   * - 31
     - When no due allocation of a class has a limit, the class weight
       is zero, the quantum becomes zero, every claim of the next job is
       zero and the phase moves stop for good (half of the groups idle
       gives 50% less).
     - critical
     - Proposed for the phase groups: keep the previous quantum and
       remainder when the weight is zero. The rounds remove the fault. A
       class with no weight keeps its quantum only while its limits fit
       the pool (row 80), and otherwise shares by weight in the same round
       (row 88). The rounds make no moves, and pass 3 repeats the test on
       half of the deficit bound with the new quantum (sections "Pool and
       quanta" and "Pass 3").
     - engine: ``top_share_mixed``, ``top_share_classes`` (non-assured
       and best-effort allocations mixed on ports 0 and 1). Rounds:
       ``model_share_classes`` (a non-assured class with no saturated
       allocation on port 0) and ``model_share_small_weight`` (a
       non-assured class that starts from a quantum of zero)
     - fails, known issues, with block and model in agreement on every
       map. ``top_share_mixed`` and ``top_share_classes`` hold every
       allocation within its bound but miss the mean signed error of the
       allocations below 200 words (-0.113 and -0.235 words against 0.1).
       Rounds: ``model_share_small_weight`` passes, and its best-effort
       class has an ideal of zero and takes none of the sharing words
       (row 92). ``model_share_classes`` holds every allocation within its
       bound but misses the mean signed error (-0.246 words), known
       issue
   * - 32
     - With a DBA cycle of several frames, a group served earlier in the
       cycle is predicted capped and looks empty, so allocations move
       into it and the phases never settle.
     - critical
     - Proposed for the phase groups: keep each entry's capped flag and
       limit from its last due frame in the state word and measure loads
       from them. The rounds remove the fault: they make no moves, and an
       entry is classified by its demand within the room of a whole DBA
       cycle, so an entry whose room is spent for the rest of a cycle is
       still credited (section "Pass 2 sharing terms").
     - engine: ``top_share_mixed_dba4``, ``top_share_mixed_dba8``. Rounds:
       ``model_share_mixed_dba4``, ``model_share_mixed_dba8``,
       ``model_share_max_above_dba3``, ``model_share_max_above_dba4``,
       ``model_share_max_above_dba5``
     - fails on the model, known issue. The engine tests pass,
       ``top_share_mixed_dba4`` at 0.050% and ``top_share_mixed_dba8`` at
       0.008%. Rounds: ``model_share_mixed_dba8`` (worst 0.224%),
       ``model_share_max_above_dba3``, ``model_share_max_above_dba4`` and
       ``model_share_max_above_dba5`` pass. ``model_share_mixed_dba4``
       holds every allocation within its bound but misses the mean signed
       error (-0.125 words), known issue
   * - 33
     - The move budget is measured with one quantum and spent with the
       next, so a third idle and a third demand-limited never settle
       (shares from -56% to +31%).
     - critical
     - Proposed for the phase groups: move with the quantum of the
       measurement, and predict capping with the due group's own last
       quantum. The rounds remove the fault, because they make no moves
       and credit every entry once per round with the quantum of that
       round.
     - engine: ``top_share_mixed``, ``top_share_on_off``. Rounds:
       ``model_share_mixed``, ``model_share_on_off``
     - fails, known issues, with block and model in agreement on every
       map. ``top_share_mixed`` holds every allocation within its bound
       but misses the mean signed error (-0.113 words against 0.1), and
       ``top_share_on_off`` passes (worst 0.341%). Rounds:
       ``model_share_mixed`` passes. ``model_share_on_off`` holds every
       allocation within its bound but misses the mean signed error
       (0.264 words) and serves 21 demand-limited reports later than
       2P, known issue
   * - 34
     - Balancing stops while two groups are still more than one claim
       apart (equal weights with two allocations idle: +0.59%).
     - high
     - Proposed for the phase groups: allow one move below the gap after
       a job that moved nothing. The rounds remove the fault, because they
       do not balance groups: a lap that ends pays every saturated entry
       its weight times the round's quantum.
     - engine: ``asg_share_random_vl``. Rounds:
       ``model_share_asg_share_random``, ``model_share_fair_share``
     - passes. ``asg_share_random_vl`` passes (worst 0.384%). Rounds:
       ``model_share_asg_share_random`` (worst 0.121%) and
       ``model_share_fair_share`` (worst 0.275%) pass
   * - 35
     - Capped grants are not bounded by the class words after a change
       of weights, so the guard lets them take the sharing reserve and
       the best-effort words.
     - high
     - Proposed for the phase groups: a capped budget of the class words
       less the reserve. In the rounds every capped entry is charged once
       in the pool at its present limit and granted through the guard of
       pass 3, but no table changes weights under caps, so whether the
       rounds remove the fault is not measured.
     - no test
     - open
   * - 36
     - The service period counts sharing allocations that already hold
       a descriptor, so 480 assured non-assured allocations get a period
       of 32 where 1 fits.
     - high
     - Proposed for the phase groups: count only sharing allocations
       without a regular grant. The period choice of the rounds counts a
       descriptor only for a lap member with no regular grant and a burst
       only for an ONU without an open burst (section "Period choice"),
       which removes the fault by its rule.
     - no test. No ``model_share_*`` table holds assured non-assured
       allocations
     - open
   * - 37
     - The service period has no hysteresis, so one on-off allocation
       at the boundary moves it every few frames.
     - high
     - Proposed for the phase groups: raise the period at once and lower
       it only with a margin. The rounds remove the fault: ``P`` rises by
       one step at a round start whose frame number is a multiple of the
       doubled ``P``, and falls only when every frame of the round would
       fit in half of its descriptors and bursts.
     - engine: ``top_share_on_off``, ``asg_period_vl`` and
       ``top_rounds_p_change`` (P rising and falling). Rounds:
       ``model_share_on_off``, ``model_share_period_swing``
     - fails, known issues. ``asg_period_vl``, ``top_rounds_p_change``
       and ``top_share_on_off`` pass, the last with block and model in
       agreement on every map. Rounds: both fail, known issues.
       ``model_share_on_off`` as in row 33. ``model_share_period_swing``
       leaves 3.191% of the class words unused, 3 laps do not end
       and 12 allocations lie outside their bounds (worst 1.332%)
   * - 38
     - The sharing overhead reserve can be taken under one profile and
       released under another of the same ONU, so it wraps and empties
       the best-effort words.
     - high
     - Proposed for the phase groups: reserve the maximum overhead per
       ONU. The admission check already requires one profile per ONU,
       which the review did not have. The rounds form their overhead
       reserve anew in pass 2 of every job, and the guard releases an ONU
       under the one profile that admission allows it, so the reserve
       cannot wrap (section "Pass 2 sharing terms").
     - no test
     - open
   * - 39
     - The admission reserve was read as one descriptor per ONU, and
       assured grants were found cut with three assured allocations per
       ONU.
     - high
     - None needed: the Configuration document reserves one descriptor
       per allocation with fixed or assured words. The rounds do not
       change admission.
     - ``csr_admit_vl``
     - passes
   * - 40
     - Overheads reserved for ONUs that are not due in the frame go
       unused.
     - medium
     - Proposed for the phase groups: reserve only for ONUs with an
       eligible allocation. The rounds reserve no overhead in the frame
       budget for ONUs that the lap does not pay, and the lap scan charges
       the overhead of each burst that it opens. Every round takes the
       overheads of the ONUs that it can pay off its pool, those with a
       non-assured entry off ``R`` and the others off the best-effort
       share. The ONUs that an every-frame entry opens are reserved apart,
       once for every frame of the round, off ``R`` (section "Pool and
       quanta", row 94). The reserve also holds ONUs that the lap pays
       only every few rounds (section "Limits").
     - the words left unused after the laps, which every
       ``model_share_*`` test and every top-level test with the share
       verdict print and bound below 1% of the class words.
       ``model_share_starve``, ``model_share_stale_quantum`` and
       ``model_share_cap_dba4`` only print them, because their
       capacities are small
     - fails, known issues. Over 1% on the model:
       ``model_share_heavy_poll8`` (99.978%, row 93),
       ``model_share_max_above`` (56.555%, row 51),
       ``model_share_unfit`` (1.098%, rows 88 and 94),
       ``model_share_remainder`` (6.512%, row 89),
       ``model_share_period_swing`` (3.191%) and
       ``model_share_assured_on_off`` (1.599%, row 72),
       ``model_share_full_credit`` and ``model_share_full_credit_dba1``
       (1.833%, row 90) and ``model_share_heavy_na`` (1.131%, row 71).
       Against the engine ``top_share_on_off`` leaves 0.479% unused. Over
       1% are ``top_share_stale_quantum`` (2.727%) and
       ``top_share_stale_quantum_small`` (6.461%, row 81),
       ``top_share_capped_dba4_small`` (3.056%, row 82),
       ``top_share_fail_limits`` (1.088%, rows 88 and 94),
       ``top_share_heavy_weights`` (6.512%, row 89), and
       ``top_share_full_credit`` and ``top_share_full_credit_dba4``
       (1.833%, row 90)
   * - 41
     - Capped loads that jitter from frame to frame keep the phases of
       light allocations moving.
     - medium
     - Proposed for the phase groups: a capped-count term in the move
       threshold and a settled-state hysteresis. The rounds remove the
       fault, because they have no phases to move.
     - engine: ``top_share_mixed``, ``top_share_max_rate``. Rounds:
       ``model_share_max_rate``, ``model_share_capped_limited``
     - fails, known issues. ``top_share_max_rate`` passes (0.059%), and
       ``top_share_mixed`` holds every allocation within its bound but
       misses the mean signed error (-0.113 words against 0.1), with
       block and model in agreement on every map. Rounds:
       ``model_share_max_rate`` (worst 0.166%) and
       ``model_share_capped_limited`` (worst 0.134%) hold every allocation
       within its bound but miss the mean signed error (-0.155 and 0.250
       words), known issues
   * - 42
     - The truncated fraction of each credit is not carried, so light
       weights in a class with few words are never credited.
     - low
     - Proposed for the phase groups: carry the truncated low byte
       through the pass. The rounds remove the fault: the quantum is in
       the deficit's own unit, so weight times quantum is exact. The
       remainder of the division is dropped and does not return (section
       "Limits").
     - Rounds: ``model_share_weight_one_dba8``,
       ``model_share_small_weight``
     - passes, no engine test. Rounds: ``model_share_weight_one_dba8``
       (worst 0.266%) and ``model_share_small_weight`` pass. The dropped
       remainders leave words unused, as rows 79 and 89 give
   * - 43
     - The text misstates the unit of the remainder and claims that
       every move lowers the sum of squared group weights.
     - low
     - Correct the text with the fixes above. Sharing in rounds has no
       moves and states its own units.
     - none, a fault of the text
     - open. The Assignment document still claims that every move lowers
       the sum of the squared group weights
   * - 44
     - A discarded map costs the due group a whole service, and the DBA
       cycle tag aliases after 16 cycles without a used map.
     - low
     - None. Both follow from the two-phase state and are stated as
       limits. The rounds keep them. A discarded map loses its frame to
       the lap, and when it was a round's first the next job starts a late
       round (section "Discarded maps and fallback frames").
     - ``model_rounds_vl`` and ``model_rounds_iv`` discard one map in 16
       and check the late rounds. The share harness makes no fallback
       frame, so no share figure covers the case
     - open, stated as a limit

The review also listed ambiguities that stop a bit-exact model: the
names GL, T and E are each used twice, whether the due test uses the
period of the last job or the new one, whether the ideal share is taken
before or after the sharing reserve, which profile a merged burst pays,
and the per-entry fields carried between passes. Whole words also put a
floor under the share error: an allocation whose ideal share over the
measurement is below about 400 words can miss 0.5% by one word (row 91).

Review of the area plan and the rebuilt sharing rules
=====================================================

Rows 50 to 53 come from the review of the rebuilt sharing rules
(proportional, conserved and periodic credit with fixed phases). The rules
with their fixes were written and put into the reference model, and run
alone on the model over every share table in two attempts. The model
missed the share figure in 8 of 16 tables on the second attempt, so the
engine was not rebuilt on them. The rounds of Sharing in rounds replace the
fixed phases in the document, the model and the engine, and rows 50 to 53
give the rule of the rounds for each case, the ``model_share_*`` test that
runs its table on the model and the unit tests of the engine that cover
it. No engine test runs these tables. Row 54 comes from the review of the
area plan, and rows 55 to 59 were found in the area work, where every unit
moved to one pipeline shared by the four ports. Rows 60, 61 and 64
were found when the shared pipelines were made to serve the ports by
request, row 62 when the requirement on the framer during a fallback map
was removed, row 63 in the capacity check of the reference model, and
row 65 when the obstacle list of lr_bpl moved into a macro, row 66
when lr_mon moved to one shared matcher, row 67 in the area work on
lr_csr, and row 68 in the top-level tests of the merged units.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 14 12

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
     - Status
   * - 50
     - A saturated non-assured allocation of weight 200 with a 10-word
       maximum and a one-frame DBA cycle is predicted capped from frame 2
       on, is never credited and so is never granted, while 10 words a
       frame are held back from its class.
     - critical
     - An eligible predicted-capped allocation is granted the limit that
       was taken off the class words, and its deficit is cleared to its
       fraction. In the rounds a capped entry (``CAP``) is granted its
       excess rate within its limit in every frame and charged once in the
       round's pool, and a demand-limited entry is credited its limit
       (section "Pass 2 sharing terms"), which removes the fault.
     - engine: ``asg_every_vl`` (a capped allocation in the every-frame
       set beside a lap, records against the model). Rounds:
       ``model_share_capped_limited`` (that allocation beside
       demand-limited and capped ones, every capped allocation held
       within 0.5% of its cap and every demand-limited report served
       within 2P frames)
     - fails, known issue. ``asg_every_vl`` passes. Rounds:
       ``model_share_capped_limited`` holds every allocation within its
       bound (worst 0.134%, 0.181% of the class words unused) and
       serves every demand-limited report within
       7 frames against 2P = 8, but misses the mean signed error
       (0.250 words)
   * - 51
     - With a 200-word maximum above every share, every saturated
       allocation has its room as its limit and is eligible every frame,
       so 436 to 480 are served per frame in no fixed pattern and 884 of
       1,024 miss 0.5% over 64 frames.
     - critical
     - An allocation is eligible every frame only when its remaining room
       is below its deficit plus the credit it gains before its next due
       frame. In the rounds only an entry whose round credit exceeds its
       DBA-cycle room at the previous quantum is served in every frame
       (``BIG``), and pass 3 does not repeat that test with the new
       quantum, so that a maximum a little above every share leaves most
       entries in the lap.
     - engine: ``asg_every_vl`` (a large non-assured allocation in the
       every-frame set, records against the model). Rounds:
       ``model_share_max_above`` (DBA cycle 1),
       ``model_share_max_above_dba3``, ``model_share_max_above_dba4``,
       ``model_share_max_above_dba5``, each counting the laps that did
       not end in place of the phase slips
     - fails, known issue. ``asg_every_vl`` passes. Rounds:
       ``model_share_max_above`` rises to a period of 8 frames, where most
       entries serve in every frame, leaves 3 laps unended and puts
       1,012 allocations outside their bounds (worst 64.109%), known issue
       (Sharing in rounds, section "Limits"). ``model_share_max_above_dba3``,
       ``model_share_max_above_dba4`` and ``model_share_max_above_dba5``
       pass, and every lap ends in all three
   * - 52
     - A quantum of 0.3 word kept as 16.16 becomes 76/256 in the 16.8
       deficit for weight 1 and loses 1.6 words over a 512-frame window.
     - high
     - The quantum is 16.8 in the deficit's own unit with its remainder
       carried, so weight times quantum is exact. The one-word allowance
       below 200 words was tightened at the same time, so that an
       allocation was held to 0.5% wherever a whole number of words lay
       within it, and row 91 later replaced that rule. In the rounds the
       quantum is 22.8 in the deficit's unit, so weight times quantum is
       exact too. The remainder of the division is dropped and does not
       return (Sharing in rounds, section "Limits").
     - Rounds: ``model_share_weight_one_dba8`` (weight 1 on every odd
       index, DBA cycle 8), and ``model_rounds_vl``, which checks the
       divider against the division operator
     - passes, no engine test. Rounds: ``model_share_weight_one_dba8``
       (worst 0.266%) and ``model_rounds_vl`` pass. The rounds carry no
       remainder, so no test follows one over many frames, and what the
       dropped remainders leave unused is given in rows 79 and 89
   * - 53
     - With 448 fixed grants the period is 16, and a weight-255
       allocation among 575 of weight 1 would bank 69,120 words before its
       due frame, past the 65,535-word bound of the deficit.
     - high
     - An allocation whose credit over one period would pass half the
       bound is served in every frame, and the period choice counts it.
       The rounds keep this rule: an entry whose round credit reaches half
       of the deficit bound is ``BIG`` and is served in every frame.
     - engine: ``asg_bound_vl`` (a large credit held below the bound
       with the bound assertion on) and ``asg_random_commit_vl`` (the
       same assertion across a commit). Rounds: ``model_share_heavy``
       (that table, the weight raised to 255 by a commit after 12
       frames, no deficit allowed at its bound) and
       ``model_share_heavy_poll8`` (the same with polls every 8 frames)
     - fails, known issue. ``asg_bound_vl`` and ``asg_random_commit_vl``
       pass. Rounds: ``model_share_heavy`` passes (worst 0.088%, no
       deficit at its bound). ``model_share_heavy_poll8`` fails, known
       issue (row 93). Its polls take every spare descriptor, so
       99.978% of the class words stay unused and 8 laps do not end
   * - 54
     - Four aligned ports replay 512-descriptor maps through one shared
       pipeline that ends after the next frame start, where one port flips
       to a profile with a longer guard. The last replay records of that
       port are stamped with the new profile, and the post-flip copy may
       rewrite the old bank while it is still read.
     - high
     - Each map region records the bank that built it and the replay
       record carries it. lr_tln and lr_tme select configuration by it,
       and the post-flip copy also waits while ``map_bank_busy`` shows a
       map of the old bank waiting, in emission or in replay.
     - ``top_cl_profile_replay``, ``csr_flip_vl`` (copy waits for the
       old bank), assertion ``a_copy_after_replay``
     - passes
   * - 55
     - A PLOAM request for an invalid allocation, for a disabled ONU or for
       an allocation without 12 words of excess room held its queue slot
       for ever, with no event.
     - medium
     - Pass 2 marks the request dropped with its reason, and a used
       cut-off removes it with the PLOAM_DROPPED event (interface
       specification, "Event codes").
     - ``top_cl_ploam_drop``, ``top_win_ploam``, ``qwn_random_s1_vl``,
       ``asg_ploam_vl``
     - passes
   * - 56
     - Admission kept four descriptors and four bursts for two quiet
       windows even when none was requested, so at most 252 ONUs with
       fixed or assured words were admitted.
     - medium
     - Admission reserves nothing for windows. lr_csr hands lr_qwn the
       descriptors and bursts that the committed table leaves, and the
       window check rejects a window that does not fit in them.
     - ``top_cl_full_onus``, ``top_cl_timeline_full256``,
       ``csr_admit_vl``, ``qwn_random_s1_vl``
     - passes
   * - 57
     - One event RAM shared by the four ports, written once per cycle
       from one waiting slot per port and source, loses a record while the
       queue has room when two sources offer again in the same cycle
       before their waiting records are written, for example the done
       events of several ports at aligned cut-offs.
     - medium
     - The shared queue was not taken. The offers of each source were
       worked out from its RTL: six per port can come in one cycle, and a
       status flood with a fibre cut offers about three records per cycle
       over the ports for as long as it lasts, so a shared RAM with one
       write per cycle would need a staging of 14 records per port. lr_evq
       keeps one register-file RAM per port instead and writes one row per
       cycle with a lane for each source, so every record that fits is in
       the RAM at the end of its offer cycle.
     - ``evq_aligned_vl`` and the other ``evq_*`` unit tests with
       ``a_no_loss`` of the bound checker, ``lr_evq_queue.sby``,
       ``top_evq_sources``
     - passes
   * - 58
     - A random lr_map plan with quiet-window entries (seed 3) was seen to
       emit descriptors after the map had ended.
     - low
     - The fault was in the testbench. Its planner ended a zero-length
       fallback plan in the cycle after a map plan of the same port and
       overwrote the first plan's record before the scoreboard read it.
       The staged plan is now kept apart from the one being checked.
     - ``map_random_win_s1_vl`` to ``map_random_win_s8_vl``
     - passes
   * - 59
     - A traffic-monitor update pipeline shared by the four ports takes
       one update every fourth cycle per port, so a status flood drains
       too slowly and refills the ingest FIFO (41 INGEST_FULL events in
       ``top_evq_sources``).
     - medium
     - lr_tme has one pipeline shared by the ports, served round robin by
       request. A lone port takes one update per cycle while its updates
       hit the same entry, because the read stage forwards its result to
       the younger update, and one every second cycle on different
       entries, because its slice has one port. The ports together take
       one update per cycle. An update caught by pass 1 is parked so that
       the other ports go on.
     - ``tme_flood_vl``, ``tme_flood_iv``, ``top_evq_sources``
     - ``tme_flood_vl`` prints 1.000 records per cycle for a lone port on
       one entry, 0.503 on entries in turn and 1.004 for four ports;
       the flood of ``top_evq_sources`` raises one INGEST_FULL with the
       report pipeline of row 64, and the test passes
   * - 60
     - A lone busy port of lr_tln got one builder and one reader turn in
       every four cycles, so it sent two timeline events every four
       cycles, and the counting pipelines of lr_mon started a port's
       updates at most every second cycle, because its single-port slice
       was written back in the cycle after each read.
     - medium
     - The builder, the reader and both counting pipelines serve the
       ports round robin by request. The reader reads the next entry onto
       the output of the port's RAM in the cycle that the enable event
       leaves. Each counting pipeline writes its sum two
       cycles after the read of the live-value table, into the bank that
       the next update does not read (row 66).
     - ``mon_lone``, ``mon_lone_ready``, ``mon_lone_iv``,
       ``lr_tln_timeline.sby``
     - passes; the three tests measure 1.000 events per cycle
   * - 61
     - The emission and replay readers gave each port a fixed slot in
       every round of ``NPORT`` cycles whether or not the other ports had
       work, so a lone port sent and replayed one descriptor every four
       cycles, and a 512-entry map took 2,050 cycles to reach the framer.
     - medium
     - Each reader serves, round robin, the ports that have a read left
       and room for it, and reads a port again in the next cycle. A read
       that lands on a refused output is dropped and made again, and a
       port whose framer refuses asks for no read. The filter snapshots
       moved from flops into the filter RAM, with one emission start per
       cycle (Maps, section "Emission").
     - ``map_full_rate_vl`` (one descriptor and one replay record per
       cycle for a lone port), ``map_random_*``, ``top_build_time``,
       ``top_cl_slow_framer``
     - passes
   * - 62
     - The interface asked the downstream framer to keep ``grant_ready``
       high through a fallback map, which a valid/ready port cannot be
       held to, and gave no outcome when it did not.
     - medium
     - The requirement is removed. A fallback map held by the framer is
       stopped at the next cut-off like any emission, the map waiting
       behind it is discarded and the fallback is sent again (interface
       specification, "Cut-off and fallback").
     - ``map_stall_vl``, ``map_random_stall_s1_vl``,
       ``map_random_stall_s2_vl``, ``map_random_stall_s3_vl`` at unit
       level, ``top_cl_wait_emission`` at top level (a fallback map held
       past the next cut-off, the waiting map discarded and the fallback
       map sent again with a second FALLBACK event)
     - passes
   * - 63
     - A model self-check with a shifted random sequence produced a map
       whose grant and overhead words exceeded CAPACITY by 14 words, with
       block and model following the same rules. Two windows split two
       regular bursts and added 50 overhead words, of which the unused
       cluster reserve took 36.
     - low
     - None in the block. The overhead of a burst split at a window is
       paid from the window's reserve, which lies outside CAPACITY with
       the window. Grant words never exceed CAPACITY, and grant plus
       overhead words exceed it by at most the window count times the
       largest overhead. Quiet windows (section "Window check") states
       this bound, and the framer model checks it instead of CAPACITY
       alone.
     - ``model_window_split_vl``, ``top_cap_window_split``
     - passes
   * - 64
     - The report pipeline shared by the four ports gave each port a fixed
       slot in a round of four cycles, so a port that alone had records
       took one every 4 to 8 cycles. The flood of ``top_evq_sources``
       refilled the ingest FIFO after each record drained and raised
       INGEST_FULL each time, and the flood of ``top_cl_barrier_release``
       did not fill the FIFO within the 8,000 cycles before its early
       cut-off.
     - medium
     - The ingest RAM and the RMW pipeline serve the ports that have work
       round robin. The RAM has two banks by pointer parity, each port
       reads ahead into its head, and the pipeline forwards the results of
       older updates of the same entry and parks updates whose write is
       refused. INGEST_FULL is armed again only at half the FIFO depth.
     - ``rpt_rate``, ``rpt_rate_2``, ``rpt_b2b``, assertion ``a_entry``,
       ``top_cl_barrier_release``, ``top_evq_sources``,
       ``top_cl_status_rate``
     - passes. ``top_evq_sources`` first failed because it predicted its
       one INGEST_FULL only after 200 refused cycles, while its event
       reader could read the event before; it now predicts the event at
       the first refused cycle, with its flood and its single predicted
       event unchanged
   * - 65
     - With the obstacle list of lr_bpl in a register-file macro, the walk
       needs the end of the obstacle that it passes and the start of the
       next one in the same cycle, from a RAM with one read port whose data
       come a cycle after the address.
     - medium
     - The layout copies the first two obstacles into registers as it
       writes them. When the walk passes an obstacle the registers move up
       and the entry two ahead is read, which is in place two cycles later.
       The walk passes the next obstacle three cycles later at the earliest
       (Planning, section "Implementation").
     - ``bpl_*`` unit tests, ``lr_bpl_plan_bmc22.sby``,
       ``lr_bpl_window_bmc24.sby``, and the count "obstacle three cycles
       after the last" of the bound checker
     - passes, the count is 5 in ``bpl_two_windows`` and 199 in
       ``bpl_seed1_vl``
   * - 66
     - lr_mon kept a matcher, an expected-burst FIFO and a miss-table
       request per port, and each one-read one-write counter slice needed
       a read multiplexer over eight register-file macros, so the unit
       counted 12,739 cells in the hierarchical run of ``make synth``
       against its budget of 8,000.
     - medium
     - One matcher serves the burst records and frame-start marks of the
       four ports, one operation at a time, round robin by request, with
       the expected-burst queues in regions of one SRAM, one push stage
       and the miss counts in one SRAM. Each counter kind keeps its
       values in two single-port banks and a live-value table that names
       the bank of each entry, so a lone port still gets one update per
       cycle and the sweep clears every port's counters of an allocation
       in one cycle. The alarm threshold of the served port is selected
       once per mark and registered.
     - ``mon_full``, ``mon_full_busy``, ``mon_hot``, ``mon_hot_full``,
       ``mon_lone``, the other ``mon_*`` tests, the ``top_mon_*`` tests
     - partly covered: the tests pass and the alarm-select mutant is
       proved equivalent, but the hierarchical run of ``make synth`` on
       commit e51384f counts lr_mon at 8,132 cells against its budget of
       8,000
   * - 67
     - lr_csr counted 41,608 cells in the hierarchical run of ``make
       synth`` against its budget of 14,000. Port and word selects written
       as part-selects at computed offsets were built as shifters, each
       port and bank had its own copy of the shadow write, the reserved
       bits 95:80 of every entry were stored and carried through the pass
       1 pipeline, and the admission scan kept two sums where one does.
     - medium
     - The selects are multiplexers over whole fields, one write placement
       serves every port and bank, the third column RAM holds 16 bits, and
       the scan keeps one load sum and saturates an anchor length once for
       its eight cluster adders. The port configuration of both banks then
       moved into a RAM read once per job, with narrow per-port fields for
       the shared pipelines and the replay, and register reads take one
       wait state through a registered read multiplexer. The ONU enables
       stay in flops.
     - cell count of ``make synth``, the ``csr_*`` unit tests,
       ``top_commit_traffic``, ``top_admission``
     - open: the hierarchical run of ``make synth`` on commit e51384f
       counts lr_csr at 33,185 cells against its budget of 14,000
   * - 68
     - The report pipeline withdrew a sweep visit's request for its slice
       when an update of the same port arrived before the grant, and its
       write back took the request line of a port whose sweep was still
       waiting. While a fallback-build pass 1 held a port's slice, the
       arbiter's check that every request is held until granted failed in
       ``top_commit_traffic``, ``top_admission`` and
       ``top_fallback_order``.
     - medium
     - A sweep request that was not granted keeps its line until it is,
       ahead of the port's write back (which then joins the park), and an
       urgent sweep starts only when no update request of its port waits.
     - ``top_commit_traffic``, ``top_admission``, ``top_fallback_order``,
       ``rpt_*`` unit tests, ``lr_rpt_release.sby``, assertion
       ``a_req_hold``
     - passes

Review of the sharing rounds
============================

Rows 69 to 73 come from the review of the rounds that replace the fixed
phases (Sharing in rounds). The review had only the requirements and the
plan at hand, and the rules were run on a scratch model of the lap outside
the project, with a 1,024-entry best-effort table of random weights from 1
to 255, a one-frame DBA cycle, ``P`` = 4 and overheads of 8 words. Every
fix is in Sharing in rounds, in the rounds mode of the reference model and
in the engine. Each row names the ``model_share_*`` tests that measure the
rule on the model and the engine tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 4 28 8 28 16 16

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
     - Status
   * - 69
     - Laps did not end in a static table. The pool was the previous
       round's words less the unpaid debt, but the lap pays whole words,
       and the fractions left in 1,024 deficits swing together between
       about 270 and 530 words. 211 of 400 laps fell short by up to 783
       words, and 27 allocation windows missed 0.5%, the worst by 6.3%.
     - high
     - The pool is the previous round's words less the overheads of the
       ONUs that the round can pay (row 88) and less the whole words that
       the deficits hold at the round start, debts included. The
       fractions are lent to the round (row 89). One overhead per frame is
       kept for a split (a frame of a longer round in which that overhead
       is over 1% of the class words keeps only what its split cost). The
       remainder of the division is dropped (Sharing in rounds, sections
       "Pass 2 sharing terms", "Pool and quanta" and "Round words").
     - engine: ``top_fair_share_random``. Rounds:
       ``model_share_fair_share_random``, which counts the laps that did
       not end and the words left unused
     - fails, known issue. ``top_fair_share_random`` holds every
       allocation within its bound (worst 0.343%) but misses the mean
       signed error of the 42 allocations below 200 words (0.140 words
       against 0.1), with block and model in agreement on every map.
       Rounds: ``model_share_fair_share_random`` passes. Every lap ends,
       0.366% of the class words are unused and the worst allocation
       lies 0.263% from its ideal
   * - 70
     - Caps were tested against a round's credit. With a one-frame DBA
       cycle and P = 4, an allocation of weight 200 with 150 words of
       maximum less fixed and a share of 58 words a frame was predicted
       capped, joined the every-frame set and took 150 words a frame, 2.6
       times its ideal.
     - high
     - An allocation is capped only when its excess rate is below its
       share of one frame. One whose round credit exceeds its DBA-cycle
       room is credited a P-th of the credit in every frame and granted
       within its maximum and room (section "Pass 2 sharing terms").
     - engine: ``asg_every_vl`` (a capped allocation in the every-frame
       set). Rounds: ``model_share_cap_between``,
       ``model_share_cap_between_dba3``
     - fails, known issues. ``asg_every_vl`` passes. Rounds:
       ``model_share_cap_between`` has 166 polled allocations outside
       their bounds (worst 3.688%), and ``model_share_cap_between_dba3``
       has none outside but misses the mean signed error (-0.125 words)
   * - 71
     - Every-frame grants were left out of the round's words and charged
       again. Four non-assured allocations of weight 100 with credits above
       half the deficit bound filled the frames from the every-frame set,
       the next round's lap words fell to about 2,000 and about 151,000
       best-effort words went unused. Capped limits were also taken off
       twice, which left 1.6% of the class words unused in a static table.
     - critical
     - The round's words count the every-frame grants, allocations with
       large credits stay in the weight sum, and each capped allocation is
       charged once, by what it takes in the round.
     - engine: ``asg_every_vl`` (a large non-assured allocation in the
       every-frame set). Rounds: ``model_share_heavy_na``,
       ``model_share_capped_limited``, which print and bound the words
       left unused
     - fails, known issues. ``asg_every_vl`` passes. Rounds:
       ``model_share_capped_limited`` leaves 0.181% of the class words
       unused and holds every allocation within its bound, but misses
       the mean signed error (0.250 words). ``model_share_heavy_na``
       leaves 1.131% unused, over the bound of 1%, and 300 polled
       allocations lie outside their bounds (worst 3.099%)
   * - 72
     - A round with fewer words than the last left its tail unpaid. A
       10,000-word ranging window in the last round of a share window left
       16 ONUs unpaid, 6.25% below their ideal. P falling from 4 to 2
       credited a 2-frame round with 4 frames of words, and assured demand
       rising inside a round shortened its lap.
     - critical
     - The round's words are scaled by the new P over the old, quiet
       windows are taken only in a round's first frame, and a frame short
       of the words that the lap expected spreads the shortfall over the
       unpaid allocations in proportion to their wants (section "Shortfall
       spread").
     - engine: ``asg_spread_vl`` (a shortfall spread),
       ``asg_period_vl``, ``top_rounds_p_change`` (P falling and rising)
       and ``top_rounds_window_hold`` (windows taken at a round start).
       Rounds: ``model_share_ranging``, ``model_share_period_swing``,
       ``model_share_assured_on_off``
     - fails, known issues. The four engine tests pass. Rounds:
       ``model_share_ranging`` holds every allocation within its bound
       (worst 0.372%, 0.266% unused) but misses the mean signed error
       (0.347 words). ``model_share_period_swing`` leaves 3.191% of the
       class words unused, 3 laps do not end and 12 allocations lie
       outside their bounds (worst 1.332%). ``model_share_assured_on_off``
       leaves 1.599% unused with 12 allocations outside
   * - 73
     - A 16.8 quantum overflowed for a small weight sum. With a one-frame
       DBA cycle and P = 4, one saturated non-assured allocation of weight
       1 beside 1,023 best-effort ones should have a quantum of 153,440
       words. Held at 65,535 words, it took 43% of what it should, and best
       effort took the rest ahead of it.
     - high
     - The quantum is 22.8 and weight x quantum 30.8. Lap credits stay below
       half the deficit bound, so the deficit stays 16.8.
     - ``model_share_small_weight``, which also checks that best effort
       takes at most 0.5% of the sharing words while the non-assured
       allocation is below its cap
     - passes, no engine test. Rounds: in ``model_share_small_weight``
       the non-assured allocation gets its share, no deficit reaches its
       bound, and the best-effort class, whose ideal is zero (row 92),
       takes none of the sharing words

Report rate and the aging sweep
===============================

Row 74 was found when a lone port's status stream was brought to the rates
of the interface specification. The plan gave the aging sweep idle slots
of the report pipeline, but a port flooded with reports through its frames
leaves its slice no idle cycle between the barriers, while the report
history needs every entry visited within 12 frames.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 14 12

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
     - Status
   * - 74
     - A lone port offered a report in every cycle. A sweep visit that
       had waited 7 periods of 32 cycles went ahead of the reports, one
       slot in 256 cycles, so ``top_cl_status_lone`` took 0.499 reports
       per cycle against one in two. A sweep held to idle slots alone
       would never finish a round under the same flood. The port's
       read-ahead also met its writes on one ingest bank now and then, so
       it took 1,495 records in 1,499 cycles against one per cycle.
     - medium
     - Every update empties the old history slots of its entry, a pass 1
       read of the entry that the sweep visits next counts as the visit
       when the sweep has nothing to change there, other visits use idle
       cycles, and a port's visits go first only once it owes 1,024 of
       them at one per 256 cycles, which bounds a round to 528,384
       cycles. In each ingest bank a write goes ahead of a read unless a
       read lost the bank in the previous cycle.
     - ``top_cl_status_lone``, ``rpt_rate``, ``rpt_sweep_flood``,
       ``rpt_sweep_flood_hot``, ``top_evq_sources``, assertion
       ``a_sweep_round``
     - passes. ``top_evq_sources`` then failed because the last port's
       job started first in the frame of its flood and released the
       barrier before the FIFO filled. The job whose barrier is ready
       first runs first, so the test now waits for a frame in which
       another port's job starts first

Configuration in a RAM
======================

Rows 75 to 77 were found while the port configuration moved into a RAM
read once per job (Microarchitecture, Configuration storage and
admission). They come from working the plan through by hand, not from a
separate review.

.. list-table::
   :header-rows: 1
   :widths: 4 28 8 28 16 16

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
     - Status
   * - 75
     - One copy of the replay fields per port, loaded at the flip, is
       wrong for a replay that runs past the flip. In the case of row 15,
       port 3's last old-bank replay ends about 2,000 cycles after CO(n),
       past FS(n+1), where port 3 flips to a profile with a longer guard,
       and a copy loaded at the flip would stamp those bursts with the new
       guard.
     - high
     - The replay fields (lead and overhead of each profile, TM_HIGH) are
       kept in flops for both banks, and lr_tln and lr_tme select them by
       the bank of each replay record.
     - ``top_cl_profile_replay``, the ``mon_*`` unit tests with lr_tln,
       the bound timeline checker
     - passes
   * - 76
     - The fallback build of an admitted commit could read its job row
       before the cluster lengths reached it. The scan result comes at t,
       the build request at t+1 and its job start at t+3, while the
       admission write of the row waits for two cycles in which the APB
       leaves the RAM free, so the build would reserve the obstacles of
       the previous table.
     - high
     - The build is requested only when the admission write has landed.
     - ``csr_admit_vl``, ``top_commit_traffic``, ``top_admission``
     - passes
   * - 77
     - The admission write and the post-commit row copy each need two
       free RAM cycles in a row, so an unbroken run of APB register writes
       in every other cycle holds them off, which delays a fallback build
       or the end of a COPY phase.
     - low
     - None. Nothing is lost, the phase ends once the writes pause, and
       software does not write in every other cycle for long. Configuration
       and commit, Post-commit copy, states the delay.
     - ``csr_copywrite_vl``, ``csr_small_copywrite_iv``
     - passes

Rounds in the engine
====================

Rows 78 and 79 were found while the rounds were built into the engine and
its unit tests compared every record with the reference model.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 14 12

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
     - Status
   * - 78
     - The Sharing in rounds document said that a late round never changes
       ``P`` and that the fall waits for a round start on time, but its own
       round-start rule tests only the alignment of the frame number. After
       a commit on frame 8 with ``XF`` above ``E`` = 2, the rule raises
       ``P`` to 8 in a late round. The section "New state" also named a
       field ``ET`` that the state does not have.
     - low
     - The prose now follows the rule, which the reference model and the
       engine already used: a late round at an aligned frame changes ``P``
       and one between aligned frames keeps it. The new state names ``XF``
       and ``XH``.
     - ``asg_random_vl``, whose bank changes start late rounds compared
       with the model
     - passes
   * - 79
     - A class whose pool is below its weight sum gets nothing. With 400
       non-assured allocations of weight 255 sharing 390 words in rounds of
       one frame, the pool is 99,840 in 1/256 word against a weight sum of
       102,000, so the quantum is 0. The remainder of the division is
       dropped on the promise that it returns in the next round's words,
       but the next round has the same words, so no frame grants a word.
     - high
     - A class with weight whose pool is below its weight asks for a
       longer round (Sharing in rounds, section "Period choice"), and the
       pool lends the fractions of the deficits (row 89). A carry of the
       remainder into the next pool was measured on a copy of the model
       with that rule added, which the tree does not hold, and is not part
       of the rules (Sharing in rounds, section "Limits").
     - ``asg_remainder_vl``, engine and model in agreement on every record
     - fails, known issue: the class receives 18 or 19 words for every
       allocation over 40 frames, but frames 1 to 3 grant none and every
       odd frame from frame 5 grants only 10 of 390. The test holds every
       frame to 386 words or more, which the rounds do not promise

Faults found in the block
=========================

Rows 80 to 86 and 88 to 90 were found by running worked cases on the block and on the
reference model after the engine moved to rounds, and row 87 by a case of
closely spaced cut-offs held against the interface specification. In rows 80
to 82 and 88 to 90 block and model agreed on every map, so the rules of Sharing in
rounds caused the fault, and the document, the model and the engine changed
together. The share figures of the top-level tests come from the runs
that the introduction names.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 14 12

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
     - Status
   * - 80
     - Three best-effort allocations on a capacity of 3,000 words and a
       one-frame DBA cycle: allocation 0 of weight 1 alone on ONU 0 drains
       a 30,000-word report, then allocations 1 and 2 of weight 100 on
       ONU 1 report 60,000 and 20,000 words, allocation 2 after every
       frame. The quantum formed while allocation 0 was alone was kept,
       because every entry was now predicted limited and the class had no
       weight. Allocations 1 and 2 were credited their demand in every
       round, the lap stayed at ONU 1, which was cut in every frame, and
       allocation 2 was never paid until its deficit reached 2^24 - 1 in
       the job of frame 8.
     - critical
     - Pass 2 tests the half-bound deficit (``LZ``) right after an entry
       without demand, ahead of the limited cases, so an unpaid limited
       entry is not credited again. A class without weight keeps its
       quantum only while its limits fit the pool left to it, and best
       effort beside a non-assured class with weight gets a quantum of 0.
       A class whose limits do not fit forms its quantum in the same round
       by weight, as row 88 gives (Sharing in rounds, sections "Pass 2
       sharing terms" and "Pool and quanta").
     - engine: ``asg_starve_vl``, ``asg_starve_small_vl``,
       ``asg_random_commit_vl`` (the same credits after a commit),
       ``top_share_starve``, ``top_share_starve_small``, with the
       deficit-bound assertion of the lr_asg checker. Rounds:
       ``model_share_starve``
     - passes. ``top_share_starve`` and ``top_share_starve_small`` pass
       (block and model equal on every map, allocation 2 served within 2P
       maps of every report, no deficit at its bound), as do
       ``asg_starve_vl``, ``asg_starve_small_vl``,
       ``asg_random_commit_vl`` and ``model_share_starve``
   * - 81
     - 80 (reduced build 30) non-assured allocations with maxima of 10 to
       60 words and weights of 1 to 255 on a capacity of 2,000 (600) words,
       of which allocation 0 of weight 1 has a full queue alone for three
       frames before every queue is full. The quantum became the whole
       pool and was never formed again, because every entry was predicted
       limited at it, so the words went in lap order up to each maximum.
       Over 64 frames allocation 0 (maximum 47) received 1,504 words
       against an ideal of 10.4, and 79 of 80 (30 of 30) allocations lay
       outside 0.5%.
     - high
     - As in row 80, the class keeps its quantum only while its limits
       fit its pool. When they do not, the class forms its quantum in the
       same round by weight over all its lap entries, and a limited
       entry is credited the smaller of its limit and its weighted credit
       (row 88).
     - engine: ``asg_stale_vl``, ``asg_stale_small_vl``,
       ``top_share_stale_quantum``, ``top_share_stale_quantum_small``.
       Rounds: ``model_share_stale_quantum``
     - fails, known issues, with block and model in agreement on every
       map. ``model_share_stale_quantum`` passes, and its
       2.514% of the class words unused are printed but not checked at its
       small capacity. ``top_share_stale_quantum`` holds every allocation
       within its bound but leaves 3,490 of 128,000 class words unused
       (2.727%, 1% allowed), ``top_share_stale_quantum_small`` puts one
       allocation below 200 words outside its bound (8.029 words off) and
       leaves 6.461% unused, and ``asg_stale_vl`` and
       ``asg_stale_small_vl`` miss the mean signed error of the allocations
       below 200 words (+0.144 and -0.253 words)
   * - 82
     - 40 (reduced build) or 100 non-assured allocations with full queues,
       weights of 1 to 255 and maxima of 1 to 120 words whose sum exceeds
       the class words, at a DBA cycle of four frames. A round shorter than
       the DBA cycle credited a limited entry its whole DBA-cycle room, so
       allocations of high weight and low maximum took that room above
       their share (weight 229, maximum 52: 13,312 words over 256 frames
       against 9,197, +44.7%), and every round took it off the pool of the
       others, which received about 8% less. 28 to 36 of 40 and 64 to 81 of
       100 allocations lay outside 0.5%, the worst by 60%. With a
       one-frame DBA cycle the same tables passed.
     - high
     - A limited lap entry is credited ``LC``, its demand within the room
       of ``P`` frames at its excess rate and at most 32,767 words, in the
       pool and in pass 3, or less when the limits of its class fail
       (Sharing in rounds, section "Pass 2 sharing terms", and row 88).
     - engine: ``top_share_capped_dba4``, ``top_share_capped_dba4_small``.
       Rounds: ``model_share_cap_dba4``
     - fails, known issue, with block and model in agreement on every
       map. ``model_share_cap_dba4`` and
       ``top_share_capped_dba4`` pass, and ``top_share_capped_dba4_small``
       holds every allocation within its bound but leaves 10,711 of 350,464
       class words unused (3.056%, 1% allowed)
   * - 83
     - In a build of 64 descriptors and 32 bursts, nine spread-8 fixed
       allocations on nine ONUs (G + C = 89) and four spread-8 allocations
       (B + C = 40) were admitted, and the planner's bound checker fired
       once the first table was in force. 15 ONUs with assured words and
       one spread-8 allocation left a room of one burst, yet a window of
       100 words, which needs two, was accepted. lr_csr formed the GRANTS
       and BURSTS rules and the room from fixed limits of 512 and 256.
     - high
     - lr_csr takes NGRANT and NBURST from lr_top and forms the rules, the
       room and its reset value from them. Configuration, Quiet windows
       and Assignment write NGRANT and NBURST for the limits.
     - ``csr_reduced_limits_vl``, ``csr_reduced_limits_iv`` (every
       limit, one past it and the room against hand-counted figures),
       ``top_rd_admission_limits``, ``top_rd_admission_limits_iv`` (RULE 8,
       RULE 9 and QW_REJECT at the pins)
     - passes
   * - 84
     - In the reduced build, two spread-8 and four fixed allocations left
       room for exactly four bursts and two windows were pushed in every
       frame. The windows were placed but the job granted as if it had
       none, for example a new burst of 4,785 words for a best-effort
       allocation that the burst budget did not hold. lr_asg took the
       window count when pass 2 started, and the window check, which ends
       up to 143 cycles after the job start, outlasts pass 1 of any build
       with fewer than about 140 allocations.
     - high
     - lr_qwn raises ``qwn_job_win_valid`` from the end of a map job's
       check until the next job starts, and lr_asg waits after pass 1
       while it is low. A cut-off that abandons the check also aborts the
       job (Quiet windows, section "Window check"; Assignment, section
       "Frame budget and limits").
     - ``asg_win_late_vl`` (counts that arrive 143 and 120 cycles after
       the job start, records against the model), ``top_rd_window_budget``,
       ``top_rd_window_budget_iv``
     - passes
   * - 85
     - A port with a random table and its upstream framer's reports, and a
       COMMIT written 0 to 180 cycles after its frame start, so that the
       fallback-build job runs beside the port's map job and report
       updates. The report pipeline raised a new read while pass 1 of the
       fallback-build job held the port's slices. In the next cycle the
       port's refused write back joined the park, the read permission
       fell and the request line dropped without a grant, against the
       held requests that the slice arbiter's bound assumes. Nothing wrong
       was seen at the pins.
     - medium
     - Every refused request line of a port is registered and raised
       again, ahead of every other access of the port, until it is
       granted (Status ingest and report table, section "RMW pipeline and
       slice access").
     - ``rpt_req_hold``, ``top_rd_commit_slices_s1``,
       ``top_rd_commit_slices_s2``, ``top_rd_commit_slices_s3``,
       ``top_rd_commit_slices_s4`` (reduced build),
       ``top_cl_commit_slices_s1``, ``top_cl_commit_slices_s2``,
       ``top_cl_commit_slices_s3``, ``top_cl_commit_slices_s4`` (default
       build, 16 commits each), assertion ``a_req_hold`` of the lr_arb and
       lr_rpt checkers
     - passes, the top-level tests in plain and coverage images
   * - 86
     - With all four ports offering a record in every cycle, a window of
       4,000 cycles around a port's frame start took 999 records, with a
       gap of 8 cycles 15 cycles after the FS edge. The FS barrier, which
       came without a record, took a write turn of its own in the ingest
       RAM, and the record behind it waited for the next turn.
     - medium
     - A barrier without a record waits in a tail register while the port
       offered a record in the last cycle and is written as a flag of the
       next record's entry. It is written alone in the cycle after the
       offer ends or when an entry of another form arrives behind it, so
       the order of entries is unchanged (Status ingest and report table,
       section "Status ingest").
     - ``rpt_barrier_rate``, ``top_cl_barrier_release``,
       ``top_cl_status_windows``, proof ``lr_rpt_ingest.sby``
     - passes. ``top_cl_status_windows`` counts at least 1,000 records in
       every window with room on each of the four ports
   * - 87
     - The interface specification said that the replay of a cut-off
       could always finish before the next one. The replay waits until
       the records ahead of its CO barrier have been applied, and a
       fallback map of 480 grants every 1,140 cycles showed that it can
       run past the next cut-off.
     - low
     - The interface specification asks for cut-offs of a port at least
       4 x (2,048 + NGRANT) + NALLOC + 100 cycles apart (11,364 cycles at
       the default sizes), and Maps, section "Replay", states that a
       replay ends before the next cut-off at that spacing.
     - no test
     - not covered. No test checks the end of a replay against the stated
       spacing
   * - 88
     - 100 non-assured allocations of weights 1 to 255 and maxima of 1 to
       60 words beside 10 fixed and 100 best-effort allocations on a
       capacity of 5,513 words. The credits alternated between rounds that
       credited by weight and rounds in which the quantum of the round
       before predicted every entry limited, where the limits added up to
       more than the pool and the lap paid the entries in lap order up to
       their maxima. 97 of 100 allocations lay outside 0.5% (worst 281%),
       and best effort took 3.6% of the sharing words while non-assured
       allocations were below their maxima. At a DBA cycle of four frames
       36 of 100 lay outside.
     - critical
     - The pool is split by class, non-assured first, and a class whose
       limits do not fit its pool forms its quantum by weight over all its
       lap entries, a limited entry taking the smaller of its limit and its
       weighted credit (Sharing in rounds, sections "Pool and quanta" and
       "Pass 3"). The round words are counted before the lap's overheads
       (section "Round words"), and every round reserves the overheads of
       the ONUs that it can pay. Those of the ONUs with a non-assured entry
       come off ``R``, and those of the ONUs that only best effort opens
       come off the best-effort share (section "Pool and quanta"). A round
       whose best effort cannot pay those overheads asks for a longer one
       (row 94).
     - engine: ``top_share_fail_limits``, ``top_share_fail_limits_dba4``.
       Rounds: ``model_share_unfit``, ``model_share_unfit_dba4``
     - fails, known issue, with block and model in agreement on every map.
       At a DBA cycle of four frames ``top_share_fail_limits_dba4`` and
       ``model_share_unfit_dba4`` pass (worst 0.000%, 0.803 and 0.763
       words below 200 words, 0.862% and 0.865% of the class words
       unused). At one frame the rounds run at two frames, every
       non-assured allocation reaches its cap and every allocation lies
       within its bound (worst 0.341% in ``top_share_fail_limits`` and
       0.360% in ``model_share_unfit``), but 1.088% and 1.098% of the
       class words stay unused (1% allowed, Sharing in rounds, section
       "Limits"). Both are known issues
   * - 89
     - 400 best-effort allocations of weight 255, four to an ONU, on a
       capacity of 430 words (reduced build 64 on 80 words). The weights
       added up to more than 256 times the words of a round, so the
       quantum was 0 in every round and no allocation received a word
       (row 79 at the top level).
     - high
     - A class with weight whose pool is below its weight asks for a
       longer round (Sharing in rounds, section "Period choice", and row
       94), and the pool takes only the whole words of the deficits off
       (section "Pass 2 sharing terms"), so the fractions that equal
       credits hold are lent to the round. A round of two frames or more
       takes what its split cost off its words instead of ``H`` when ``H``
       is over 1% of a frame's class words (section "Round words").
     - engine: ``top_share_heavy_weights``, ``top_share_heavy_weights_small``,
       ``asg_remainder_vl``. Rounds: ``model_share_remainder``,
       ``model_share_remainder_small``
     - the reduced-build tests pass, the others fail, known issues, with
       block and model in agreement on every map. Every allocation
       receives its equal share within a word, but the dropped remainders
       leave 6.512% of the class words unused in the default build (0.000%
       in the reduced build), and ``asg_remainder_vl`` finds frames that
       grant nothing (row 79)
   * - 90
     - A table of 10 fixed, 100 non-assured and 100 best-effort
       allocations on 5,924 words at a DBA cycle of four frames. The class
       was credited more words than its frames paid, so the four
       best-effort allocations paid their whole credit lay above their
       share of what the class received (allocation 682: 700 words
       against 692.9, +1.02%).
     - medium
     - Round words counted before the lap's overheads, the reserve of the
       ONUs that a round can pay taken off every round, and only the whole
       words of the deficits off the pool, as in rows 88 and 89.
     - engine: ``top_share_full_credit_dba4``, ``top_share_full_credit``.
       Rounds: ``model_share_full_credit``, ``model_share_full_credit_dba1``
     - fails, known issues, with block and model in agreement on every
       map. Every allocation lies within its bound (worst 0.000% and
       0.313%), but 1.833% of the class words stay unused (1% allowed),
       about 0.56% for ``H``, 0.43% for the dropped remainders and 0.8% for
       the reserve of ONUs that the lap pays every few rounds (Sharing in
       rounds, section "Limits"). The model tables leave the same 1.833%
       unused (worst 0.000% and 0.285%) and are known issues too

Rounds on the reference model
=============================

Rows 91 to 93 were found when an early model of the rounds, written from the
plan, passed 13 of 28 share tables and its failures were read against the
plan. They are faults of the plan itself. The fixes of rows 91 and 92 are in
the share verdict of the model and the top-level tests (test plan, section
"Reference model"), and the fix proposed for row 93 was taken only in part.

.. list-table::
   :header-rows: 1
   :widths: 4 28 8 28 16 16

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
     - Status
   * - 91
     - Row 52 held an allocation whose ideal lies below 200 words to 0.5%
       wherever a whole number of words lies within it.
       ``model_share_fair_share_random`` then had 0 to 10 allocations
       outside 0.5% as the warm-up moved from 128 to 256 frames, each
       within one word of an ideal of 100 to 200 words. An allocation paid
       whole words from a deficit that keeps its fraction receives its
       credits plus the fraction held when the window opens less the
       fraction held when it closes, anywhere within one word either way,
       and the engine cannot know where a window opens.
     - high
     - An allocation whose ideal is below 200 words is held within one
       word of it, and the mean signed error of those allocations in a
       table within a tenth of a word, which still catches the truncated
       quantum of row 52 (Sharing in rounds, section "Limits", states why
       whole words miss).
     - ``model_share_fair_share_random`` and ``top_fair_share_random``,
       which print the allocations outside, the worst error below 200
       words and the mean signed error
     - partly covered. No registered test varies the warm-up, which stays
       at 128 frames in both tables, so the random-weight tables run at
       one warm-up length only. ``model_share_fair_share_random`` passes
       (42 allocations below 200 words, worst 0.750 words, mean
       signed error -0.049 words), and ``top_fair_share_random`` misses
       the mean signed error (0.140 words), known issue (row 10)
   * - 92
     - In ``model_share_small_weight`` (one saturated non-assured
       allocation of weight 1 beside 1,023 saturated best-effort ones)
       the non-assured allocation rightly takes every share word, and best
       effort receives only one-word polls. An ideal that split those poll
       words by weight put 911 best-effort allocations outside their
       bounds (worst 59.6%). Port 1 of ``model_share_classes`` failed in
       the same way.
     - high
     - Poll and PLOAM words are taken out of each allocation's words and
       its class's words before the ideal, as fixed words are. A class
       that the rules leave no share words (best effort beside a saturated
       non-assured allocation below its cap) has an ideal of zero, may
       take at most 0.5% of the sharing words of its port, and its reports
       are exempt from the 2P bound.
     - ``model_share_small_weight``, ``model_share_classes``, and
       ``top_share_classes`` at the top level
     - fails, known issues. ``model_share_small_weight`` passes, and its
       best-effort class takes none of the sharing words.
       ``model_share_classes`` holds every allocation within its bound but
       misses the mean signed error (-0.246 words). ``top_share_classes``
       misses it too (-0.235 words), with block and model in agreement on
       every map, and the best-effort class of its port 1 takes none of
       its 2,391,446 sharing words
   * - 93
     - In ``model_share_heavy_poll8`` (448 fixed grants and 576 best-effort
       allocations on the same ONUs, polled every 8 frames) the polls take
       every spare descriptor, and 99.98% of the class words go unused.
     - high
     - Proposed: an allocation that the lap pays in a frame is polled by
       that grant, and a poll grant made for an allocation that holds
       whole words of credit carries them. Only the first part holds. A lap
       payment is a grant with the report-request flag and clears the
       allocation's poll age like any other grant (Assignment, section
       "New state"). The second part is not in the rules of this release.
       A poll stays a one-word grant of pass 2 paid from the deficit, and
       no rule of Sharing in rounds lets it carry credit, so the polls of
       this table take the descriptors that the lap needs and pay none of
       its words. Sharing in rounds, section "Limits", states the case.
     - ``model_share_heavy_poll8``
     - open. ``model_share_heavy_poll8`` fails, known issue. It leaves
       99.978% of the class words unused, 8 laps do not end and 4
       allocations lie outside their bounds

Every-frame reserve and period asks
===================================

Row 94 is the change of the rounds in this release. It answers the known
issues that rows 40 and 88 gave under the previous rules, and Sharing in
rounds, the rounds mode of the reference model and lr_asg changed together.
Block and model agree on every map of every top-level share test on the
new rules.

.. list-table::
   :header-rows: 1
   :widths: 4 28 8 28 16 16

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
     - Status
   * - 94
     - The fail-limits table of row 88 (10 fixed allocations, 100
       saturated non-assured allocations whose maxima add up to 3,130 words
       a frame and 100 saturated best-effort ones) stayed at rounds of one
       frame. At 5,513 words and a DBA cycle of one frame, and at 4,933
       words and four frames, the words above the non-assured caps did not
       cover the overheads of the ONUs that only best effort holds, so best
       effort received no word and 14.389% and 3.718% of the class words
       stayed unused in ``make test``. The reserve also held ONUs whose
       ``CAP`` or ``BIG`` entries serve in every frame, although the round
       words already left their overheads out, so the pool took them off
       twice and ``model_share_mixed_onu256`` left 1.405% of its class words
       unused.
     - high
     - An ONU that an every-frame entry opens (a ``CAP`` entry without a
       limit, or a ``BIG`` entry) leaves ``RS`` and ``RS(2)`` for the
       every-frame reserve ``RE``, which comes off ``R`` once for every
       frame of the round. The round words keep the every-frame overheads
       and take off only those of the grants of limited ``CAP`` entries
       (``OV3L``). A class with weight asks for a longer round when its
       pool, with the whole words that the deficits carry (``DS``) added
       back, is below its weight, and best effort beside non-assured
       limits asks like any other class. A round keeps its period when half
       of it would leave a class with weight a zero quantum (Sharing in
       rounds, sections "Period choice", "Pass 2 sharing terms", "Pool and
       quanta" and "Round words").
     - engine: ``top_share_fail_limits``, ``top_share_fail_limits_dba4``,
       ``asg_every_vl`` (a capped and a large non-assured allocation in
       the every-frame set, records against the model) and the lr_asg
       checker, which asserts that ``RS(2)`` and ``RE`` never fall below
       zero in every ``asg_*`` test under Verilator. Rounds: ``model_share_unfit``,
       ``model_share_unfit_dba4``, ``model_share_mixed_onu256``
     - fails, known issues, with block and model in agreement on every
       map. ``top_share_fail_limits_dba4`` and ``model_share_unfit_dba4``
       now pass, with best effort paid. ``top_share_fail_limits`` still
       misses with 1.088% of the class words unused (``model_share_unfit``
       1.098%), and ``top_share_heavy_weights`` (6.512%, row 89) and
       ``top_share_full_credit`` and ``top_share_full_credit_dba4`` (1.833%,
       row 90) still miss on their unused words. On the model
       ``model_share_mixed_onu256`` now leaves 0.357% unused and misses
       only the mean signed error (0.278 words), and
       ``model_share_max_rate`` now misses the mean signed error (-0.155
       words, worst 0.166%). ``scripts/share_audit.py`` fails the unused
       words of both fail-limits runs, the four-frame one on its share of
       the sharing words alone (test plan, section "Share audit")
