Burst planning
==============

lr_bpl turns the grant records of one job into the descriptors of one map. It
takes the records from lr_asg at up to one per cycle, links them into lists in
its grant-list RAM, and after the last record walks the lists. Every ONU gets
one regular burst that carries all its regular grants, so its overhead is paid
once. The anchored grants of low-latency allocations are placed as anchor
clusters near the start of the frame eighths, and the regular bursts are packed
around them from the start of the frame. lr_bpl writes the descriptors into the
map region that lr_map assigns to the plan, in start-word order from address 0,
and reports the length of the map.

lr_bpl never shortens or drops a word that lr_asg granted. It relies on the
budget of the assignment engine and on the admission rules of the
configuration, which leave room in every frame for every overhead and for the
cost of every obstacle. The bound checker of lr_bpl asserts that the frame end,
the grant limit and the burst limit hold on every plan.

Plan interface
--------------

lr_asg opens a plan with ``asg_plan_start``, sends any number of records, one
per cycle at most, and closes the plan with ``asg_plan_end``. The first record
can come in the cycle of ``asg_plan_start``, and ``asg_plan_end`` can come
with the last record, or with ``asg_plan_start`` when the plan has no record.
lr_bpl accepts every record without backpressure. lr_asg must not open a plan
while ``bpl_busy`` is high.

=================  =====  ====================================================
Signal             Dir    Meaning
=================  =====  ====================================================
asg_plan_start     in     opens a plan, one-cycle pulse
asg_plan_port      in     port of the plan, valid with ``asg_plan_start``
asg_plan_kind      in     ``LR_JOB_MAP`` or ``LR_JOB_FALLBACK``
asg_plan_bank      in     configuration bank whose burst profiles apply
asg_plan_frame     in     frame number of the job, not used by the plan
asg_gr_valid       in     one grant record in ``asg_gr_data``
asg_gr_data        in     grant record (``LR_GR_*`` fields)
asg_plan_end       in     closes the plan, one-cycle pulse
co                 in     cut-off strobes of the ports
csr_pcfg           in     port configuration of every port and bank
bpl_busy           out    high from the cycle after ``asg_plan_start`` up to
                          and including the cycle of ``bpl_done``
bpl_wr_en          out    writes ``bpl_wr_data`` at ``bpl_wr_addr``
bpl_wr_port        out    port of the plan
bpl_wr_kind        out    kind of the plan
bpl_wr_addr        out    entry address in the region, 0 to 511
bpl_wr_data        out    map entry (``LR_ME_*`` fields)
bpl_done           out    one-cycle pulse at the end of the plan
bpl_done_port      out    port of the plan
bpl_done_kind      out    kind of the plan
bpl_done_len       out    number of entries written, 0 to 512
bpl_done_ok        out    1 when the map is complete, 0 when the plan was aborted
=================  =====  ====================================================

The burst profiles are taken from ``csr_pcfg`` of the plan's port and bank in
the cycle of ``asg_plan_start`` and held for the whole plan. The overhead of
profile p is its guard plus its preamble plus its delimiter, in words.

Grant records
-------------

A record carries the words that lr_asg granted to one allocation in this frame.

============  ================================================================
Field         Use
============  ================================================================
ALLOC         allocation index, copied into every descriptor of the record
ONU           key of the regular burst, copied into every descriptor
PROF          burst profile, copied into every descriptor
SIZE          regular words, placed in the ONU's regular burst
ANCHOR        anchored words of a low-latency allocation
SPREAD        number S of anchored grants (code 1, 2, 3 for S of 2, 4, 8)
RREQ, PLOAM   flags of the allocation, set on its first descriptor
WINDOW        marks the grant of a quiet window, always 0 in this release
============  ================================================================

Records are planned in the order in which they arrive, which is the visiting
order of the assignment pass that sends them. A record contributes a regular
grant when SIZE is above zero, and S anchored grants when SPREAD is not 0 and
ANCHOR is above zero. A record with neither is ignored. ANCHOR must be 0 when
SPREAD is 0.

The allocations of one ONU must name one burst profile, which the admission
check enforces. The overhead of a regular burst is that of the profile of the
ONU's first record. Every descriptor carries the profile of its own record.

Anchored grants
---------------

An allocation with spread S and A anchored words gets S anchored grants, one in
each of the eighths e = k x 8 / S for k = 0 to S − 1:

=====  ======================
S      Eighths
=====  ======================
2      0, 4
4      0, 2, 4, 6
8      0 to 7
=====  ======================

Grant k has floor(A / S) words, plus one word when k is below A mod S. For
example 11 words at spread 4 give 3, 3, 3 and 2 words in eighths 0, 2, 4 and 6.
The admission check keeps A at S or more, so every anchored grant has at least
one word. An anchored grant of zero words, should one be sent, is not written
and does not count.

Every anchored grant is a burst of its own, with the overhead of its record's
profile before it. The anchor cluster of eighth e holds the anchored grants of
that eighth in record order, back to back. Its length L(e) is the sum of their
words and overheads. An eighth without anchored grants has no cluster.

Clusters are placed in eighth order. The cluster of eighth e starts at
e x 4,860 words, or at the end of the previous cluster when that one runs past
e x 4,860. Inside a cluster, each grant's descriptor starts right after its own
overhead, and the next grant's overhead follows its last word.

Every cluster is an obstacle for the regular bursts. The obstacle occupies the
words from the cluster start to the cluster end, overheads included.

Regular bursts
--------------

The regular grants of one ONU form its regular burst, in record order. The
bursts are packed in the order in which their ONUs first appear with a regular
grant in the record stream, from word 0, each one starting where the previous
one ended. Within a burst, the first grant starts after the overhead and every
following grant starts right after the previous one.

A burst meets an obstacle when its words do not all fit before the next
obstacle. Two rules decide what happens, and they are applied each time a
burst, or the rest of a burst, is about to be opened, and each time a grant is
placed.

* Opening. Let the gap be the words from the current position to the start of
  the next obstacle. When the gap is not larger than the overhead of the burst,
  the burst is moved past the obstacle. The position becomes the end of the
  obstacle and the rule is applied again with the next obstacle. Otherwise the
  overhead is placed and the position advances by the overhead.
* Placing. Let the room be the words from the current position to the start of
  the next obstacle. A grant of r words with r not above the room is written
  whole, and the position advances by r. Otherwise the first (room) words of
  the grant are written as one descriptor, when the room is above zero, and the
  position becomes the end of the obstacle. The remaining words continue in a
  new opening of the same burst, with a new overhead.

When no obstacle follows the current position, the overhead is placed and
every grant is written whole. A split can therefore cut one
allocation's grant into two or more descriptors, and the continuation after the
obstacle counts as a burst of its own for the burst limit. The budget of the
assignment engine reserves one maximum overhead plus one word, one grant and
one burst for every obstacle, which covers either a split or a move at each.

Descriptors
-----------

A descriptor is written as a map entry.

============  ================================================================
Field         Value
============  ================================================================
ALLOC         ALLOC of the record
START         first word of the grant, counted from the frame start
SIZE          words of this piece of the grant
PROF          PROF of the record
RREQ, PLOAM   the record's flags on its first descriptor, otherwise 0
ONU           ONU of the record
============  ================================================================

The first descriptor of a record is the first piece of its regular grant. A
record without regular words carries its flags on its anchored grant in
eighth 0.

The map holds every descriptor of the plan sorted by start word, strictly
increasing, from region address 0. bpl_done_len is the number of descriptors.
The entries are written in address order, except that the descriptors of one
anchor cluster are written from the cluster's last address down to its first,
because the cluster lists are walked from their tail. lr_map must therefore not
rely on the order of the writes, only on the addresses and the length.

An empty plan, with no record or with records that carry no words, writes no
entry and ends with bpl_done_len 0 and bpl_done_ok 1. lr_map sends it as one
end-of-map descriptor of size zero.

Invariants
----------

The bound checker asserts the following on every plan that ends with
bpl_done_ok set. A burst window is a burst's overhead together with its grants.

* No burst window overlaps another, and none starts before word 0 or ends
  after word 38,880.
* Start words are strictly increasing with the address.
* The plan has at most 512 descriptors and at most 256 burst windows.

These hold whenever the records respect the budget of the assignment engine.
lr_bpl does not check the budget itself, so a plan that breaks it fails an
assertion rather than being trimmed.

Fallback plans and abort
------------------------

A fallback-kind plan comes from a fallback-build job, which sends its records
during its only pass. It follows the same rules, with the profiles of the bank
named by the plan, and lr_map writes it into the standby fallback region. A
fallback-kind plan is never aborted.

A map-kind plan of port p is aborted when ``co[p]`` is high in any cycle from
the cycle after ``asg_plan_start`` up to the cycle before ``bpl_done`` would
pulse. lr_bpl stops writing at once, pulses ``bpl_done`` in the next cycle with
``bpl_done_ok`` clear and ``bpl_done_len`` 0, and ignores the rest of the
plan's records and its ``asg_plan_end``. A ``co`` of another port has no
effect. When ``co[p]`` is high in the cycle of ``bpl_done``, the plan completes
normally, and lr_map applies its own cut-off rule.

Reset
-----

``rst_n`` returns lr_bpl to idle at once. A plan in progress is dropped
without ``bpl_done``, ``bpl_busy`` and ``bpl_wr_en`` are low while ``rst_n``
is low, and a plan can open in the first cycle after the reset ends. The
grant-list RAM is not cleared, because every plan writes an entry before it
reads it.

Quiet windows
-------------

Quiet windows need lr_qwn, which this release does not contain, so no map of
this release has one. The rules below fix how windows join the plan, and the
planner is built so that they enter as a second source of obstacles beside the
anchor clusters.

A window sits where its request puts it, from its start word for its length.
It holds exactly one grant, the request's allocation with the PLOAM flag set,
which starts at the window's first word. No overhead is placed for it by the
planner. The window is an obstacle for the regular bursts like a cluster, and
it costs the same reserve.

A cluster whose span overlaps a window is moved. Clusters are placed in eighth
order, and for each one the windows are examined in start order:

1. Take the span the cluster would have without the window, from its placed
   start for its length L(e).
2. When a window overlaps the span, find the nearest earlier obstacle, which is
   the one ending last among the clusters already placed and the windows that
   end at or before the window's start. When L(e) fits between the end of that
   obstacle and the window's start, the cluster ends exactly at the window's
   start.
3. Otherwise the cluster starts right after the window, and the check repeats
   with the next window.

Earlier windows count as obstacles in step 2 as well as earlier clusters, so a
cluster moved before a window can never land inside another window.

When a job takes a window request, lr_qwn checks it before the plan uses it.
The request must fit in the frame space outside the port capacity less its own
obstacle reserve, and its position must work together with the windows already
accepted for that frame: every cluster that the placement above moves must
fit before the next obstacle and before the frame end. A request that fails
either check is rejected with an event and takes no part in the map.

Implementation
--------------

Records go into a 1,024-entry grant-list RAM with one write each. The planner
keeps the following lists and sums:

* One regular list per ONU, linked forward. Each later record of an ONU is
  written into the entry that the ONU's previous record reserved, and reserves
  a new one. Per-ONU flops hold the reserved entry and a seen flag.
* One chain of burst heads in order of first appearance. The first record of
  an ONU is written into the entry that the previous burst head reserved, and
  reserves the entry of the next burst head. A small flop table keeps the
  profile of every burst in that order, so that the walk knows the overhead of
  a burst before its first record is read.
* Three anchor lists, linked backward: the records of spread 8, of spread 4 or
  8, and of any spread. Eighth e walks the first list when e is odd, the second
  when e is 2 or 6 and the third when e is 0 or 4. Each anchored record stores
  its predecessor in every list it belongs to.
* Per eighth, the cluster length and the number of anchored grants, summed in
  flops while the records arrive.

After ``asg_plan_end`` and the drain of the record pipeline, the cluster starts
are computed, in one cycle for an empty eighth and two for an eighth with a
cluster. The walk then follows the ONU order. A regular grant takes two
cycles, one read of the list and one placement. When the walk passes an
obstacle, the cluster's list is walked from its tail, with start words
computed back from the cluster end, at two cycles per anchored grant.

Plan time
---------

The time from ``asg_plan_end`` to ``bpl_done`` is about 15 cycles, plus one
cycle per anchor cluster, two cycles per descriptor and two to three cycles
per obstacle that the walk passes. The unit tests (``make test``, tests
``bpl_seed1_vl`` and ``bpl_seed2_vl``) print it for every plan.

=======================================================  =================
Plan                                                     Cycles after end
=======================================================  =================
empty                                                    14
one ONU with 200 allocations                             415
23 descriptors in 8 clusters, with splits and moves      93
512 grants in 256 bursts                                 1,039
=======================================================  =================

The grant-list RAM holds one entry per record with words, one reserved entry
per ONU with a regular burst and one reserved burst head, at most 769 entries
within the grant and burst limits. The bound checker asserts that it never
overflows.
