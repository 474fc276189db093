Burst planning
==============

lr_bpl turns the grant records of one job into the descriptors of one map. It
takes the records from lr_asg at up to one per cycle, links them into lists in
its grant-list RAM, and after the last record walks the lists. Every ONU gets
one regular burst that carries all its regular grants, so its overhead is paid
once. The anchored grants of low-latency allocations are placed as anchor
clusters near the start of the frame eighths, quiet windows are placed where
lr_qwn puts them, and the regular bursts are packed around both from the start
of the frame. lr_bpl writes the descriptors into the map region that lr_map
assigns to the plan, in start-word order from address 0, and reports the
length of the map.

lr_bpl never shortens or drops a word that lr_asg granted. It relies on the
budget of the assignment engine and on the admission rules of the
configuration, which leave room in every frame for every overhead and for the
cost of every obstacle. lr_bpl relies on lr_qwn for the position of every
quiet window. The bound checker of lr_bpl asserts that the frame end, the grant
limit and the burst limit hold on every plan.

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
csr_job_cfg        in     job row that lr_csr holds for the job of lr_asg
                          (``LR_JC_*`` fields)
qwn_win            in     accepted quiet windows of every port, ``LR_QW_MAX``
                          entries per port (``LR_QWE_*`` fields)
bpl_busy           out    high from the cycle after ``asg_plan_start`` up to
                          and including the cycle of ``bpl_done``
bpl_wr_en          out    writes ``bpl_wr_data`` at ``bpl_wr_addr``
bpl_wr_port        out    port of the plan
bpl_wr_kind        out    kind of the plan
bpl_wr_addr        out    entry address in the region, 0 to ``NGRANT`` - 1
bpl_wr_data        out    map entry (``LR_ME_*`` fields)
bpl_done           out    one-cycle pulse at the end of the plan
bpl_done_port      out    port of the plan
bpl_done_kind      out    kind of the plan
bpl_done_len       out    number of entries written, 0 to ``NGRANT``
bpl_done_ok        out    1 when the map is complete, 0 when the plan was aborted
=================  =====  ====================================================

The profile overheads are taken from ``csr_job_cfg`` in the cycle of
``asg_plan_start`` and held for the whole plan. lr_asg opens the plan while
it runs the plan's job, so the row is that of the plan's port and bank. The quiet windows
of a map-kind plan are taken from ``qwn_win`` of the plan's port in the same
cycle. A fallback-kind plan has no window, and ignores ``qwn_win``. The overhead of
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
RREQ          report request of the allocation, set on its last descriptor
PLOAM         PLOAM grant of the allocation inside SIZE, flag set on one
              descriptor
WINDOW        0, because the windows come from ``qwn_win``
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
e x 4,860. A quiet window can move a cluster, as Quiet windows describes. Inside a cluster, each grant's descriptor starts right after its own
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

The obstacles are the anchor clusters and the quiet windows (see Quiet
windows), taken in start-word order. A burst meets an obstacle when its words
do not all fit before the next obstacle. Two rules decide what happens, and they are applied each time a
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
one burst for every obstacle, windows included, which covers either a split or
a move at each.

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
RREQ          RREQ of the record on its last descriptor, otherwise 0
PLOAM         PLOAM of the record on its PLOAM descriptor, otherwise 0
ONU           ONU of the record
WINDOW        0
============  ================================================================

The descriptors of a record are the pieces of its regular grant and its
anchored grants. They never overlap, so they are ordered by start word. The
last descriptor is the one with the highest start word, which makes the report
that it requests cover every word granted to the allocation in the frame. For
example, a spread-4 record whose regular burst lies between the clusters of
eighths 2 and 4 carries RREQ on its anchored grant in eighth 6, and a record
whose regular grant is split at an obstacle carries it on the piece after the
obstacle. The PLOAM descriptor is the first piece of the regular grant, or the
anchored grant in eighth 0 for a record without regular words. Note that this
is not always the first descriptor in start-word order, because the cluster of
eighth 0 can come before the regular burst. A record with one descriptor
carries both flags on it.

The map holds every descriptor of the plan sorted by start word, strictly
increasing, from region address 0. bpl_done_len is the number of descriptors.
The entries are written in address order, except that the descriptors of one
anchor cluster are written from the cluster's last address down to its first,
because the cluster lists are walked from their tail. lr_map must therefore not
rely on the order of the writes, only on the addresses and the length.

An empty plan, with no window and with no record or only records that carry
no words, writes no entry and ends with bpl_done_len 0 and bpl_done_ok 1. lr_map sends it as one
end-of-map descriptor of size zero.

Invariants
----------

The bound checker asserts the following on every plan that ends with
bpl_done_ok set. A burst window is a burst's overhead together with its grants.
The descriptor of a quiet window is a burst window of its own, without an
overhead.

* No burst window overlaps another, and none starts before word 0 or ends
  after word 38,880. In particular, nothing but its own descriptor enters a
  quiet window.
* Start words are strictly increasing with the address.
* The plan has at most ``NGRANT`` descriptors and at most ``NBURST`` burst
  windows.
* Every valid window of a map-kind plan has its descriptor, at its start and
  with its length.

These hold whenever the records respect the budget of the assignment engine
and the windows follow the rules in What lr_bpl relies on.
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

A quiet window is a stretch of the frame that is kept free of bursts, so that
ONUs can answer a ranging or serial-number request anywhere in it. lr_qwn
accepts the window requests and hands lr_bpl the windows of a map-kind plan in
``qwn_win``. Each of the ``LR_QW_MAX`` entries of the plan's port carries the
following fields.

=============  ===============================================================
Field          Meaning
=============  ===============================================================
VALID          the entry holds a window
ALLOC          allocation that receives the window's grant
START          first word of the window, counted from the frame start
LEN            length of the window in words
=============  ===============================================================

The valid entries are taken in entry order, and an entry that is not valid is
skipped. A window occupies the words from START to START + LEN − 1.

Window grant
~~~~~~~~~~~~

Every window is placed where its entry puts it and holds exactly one
descriptor, which fills the whole window:

============  ================================================================
Field         Value
============  ================================================================
ALLOC         ALLOC of the window
START         START of the window
SIZE          LEN of the window
PROF          0
RREQ          0
PLOAM         1
ONU           0
WINDOW        1
============  ================================================================

No overhead is placed for a window, so its descriptor starts at the window's
first word. ONU and PROF are zero because a window names no ONU, and the
ONU filter of emission keeps the descriptor whatever the ONU enables. The window
descriptor belongs to no record. It does not count as a descriptor of a record
of the same allocation for the placement of RREQ and PLOAM, and lr_bpl writes
it even when no record of the plan names its allocation. It takes its place in
the map by start word like every other descriptor, and it counts as one
descriptor and one burst window towards the limits of the map.

Clusters and windows
~~~~~~~~~~~~~~~~~~~~

A window is an obstacle for the regular bursts like a cluster, and a cluster
whose span a window overlaps is moved. The clusters are placed in eighth order.
For the cluster of eighth e with length L(e), let P be the end of the cluster
placed last, or 0 before the first one. The cluster is placed as follows.

1. The span starts at s, the larger of e x 4,860 and P, and runs for L(e)
   words.
2. The windows are examined in start order. A window overlaps the span when it
   starts before s + L(e) and ends after s. Windows that do not overlap are
   passed over.
3. For the first window that overlaps, let B be the nearest earlier obstacle
   end: the largest of P and the ends of the windows that end at or before the
   window's start. When the window's start less B is L(e) or more, the cluster
   is placed right before the window, so that it ends at the window's start,
   and the placement of this cluster is done.
4. Otherwise s becomes the end of the window, the span follows the window, and
   the examination goes on from step 2 with the later windows.
5. When no window overlaps the span, the cluster starts at s.

A window end is the first word after the window, START + LEN. A cluster
placed right before a window can therefore start earlier than e x 4,860, and
it never lands in an earlier window, because the earlier windows count in B.
A cluster placed after a window that is followed closely by a second window
is tested against the second one in turn, which moves it past both when it
does not fit between them.

The obstacle list of the regular bursts holds the placed clusters and the
windows, sorted by start word. A cluster and a window can touch, for example
when a cluster ends at the window's start. A burst that reaches the first of
the two moves past both, because the gap in front of the second is zero.

Examples
~~~~~~~~

The examples use one profile with an overhead of 14 words and one spread-8
record of 80 anchored words, so every cluster is 24 words long and, without
windows, the cluster of eighth e takes words e x 4,860 to e x 4,860 + 23.
Ranges give the first and the last word.

=========================  ===================================================
Windows                    Placement
=========================  ===================================================
0 to 99                    Cluster 0 does not fit before the window (B = 0)
                           and is placed at 100 to 123.
10 to 29, 40 to 139        Cluster 0 does not fit before the first window,
                           moves to 30, overlaps the second window, does not
                           fit between the two (B = 30) and is placed at 140
                           to 163.
10 to 29, 60 to 159        Cluster 0 moves to 30 and is placed at 30 to 53,
                           between the windows.
9,700 to 9,739             Cluster 2 overlaps the window and fits before it
                           (B = 4,884), at 9,676 to 9,699.
4,800 to 4,829,            Cluster 1 overlaps the second window and fits
4,870 to 4,969             between the two (B = 4,830), at 4,846 to 4,869.
4,800 to 4,849,            Cluster 1 does not fit between the two windows
4,870 to 4,969             (B = 4,850) and is placed at 4,970 to 4,993.
38,800 to 38,879           No cluster moves. The regular bursts end at or
                           before word 38,799.
=========================  ===================================================

What lr_bpl relies on
~~~~~~~~~~~~~~~~~~~~~

lr_bpl places the windows without checking them. lr_qwn accepts a window when
a job takes it and lr_asg counts it in the budget, and together they must keep
the following true for every map-kind plan:

* every valid window has a length of at least one word and ends at or before
  word 38,880;
* the valid windows come in ascending start order and do not overlap;
* every cluster that the rules above move fits before the next obstacle and
  before the frame end, so no cluster overlaps a window, another cluster or
  the frame end;
* the budget of the frame leaves out the words of every window, its
  descriptor and its burst window, and a reserve of one maximum overhead plus
  one word, one descriptor and one burst for it as an obstacle.

A plan that breaks one of these fails an assertion of the bound checker, as a
plan beyond the budget does.

Implementation
--------------

Records go into a 1,024-entry grant-list RAM with one write each. The RAM is
built as four banks of 256 entries, one macro each, and a read takes its
word from the bank named by a one-hot register set at the read. This costs
fewer cells than the row multiplexer that the RAM wrapper builds for a deep
array. The planner keeps the following lists and sums:

* One regular list per ONU, linked forward. Each later record of an ONU is
  written into the entry that the ONU's previous record reserved, and reserves
  a new one. A per-ONU table in RAM holds the reserved entry and the burst
  order of every ONU, and an order table in RAM holds the ONU of every burst
  order.
* One chain of burst heads in order of first appearance. The first record of
  an ONU is written into the entry that the previous burst head reserved, and
  reserves the entry of the next burst head. The walk takes the overhead of a
  burst from the profile of its first record, as soon as that record is read.
* Three anchor lists, linked backward: the records of spread 8, of spread 4 or
  8, and of any spread. Eighth e walks the first list when e is odd, the second
  when e is 2 or 6 and the third when e is 0 or 4. Each anchored record stores
  its predecessor in every list it belongs to.
* Per eighth, the cluster length and the number of anchored grants, summed in
  flops while the records arrive. Every record can add to all eight sums in
  one cycle, so they are not in RAM. They are cleared when a plan opens and
  have no reset, because nothing reads them before that.

Both tables are one-read one-write RAMs of 256 entries, and neither is
cleared between plans or after reset. An ONU counts as seen in the plan when
its entry in the ONU table holds a burst order below the number of bursts
opened so far and the order table names the ONU at that order. An entry left
from an earlier plan, or the unknown contents after reset, therefore never
counts, and no per-ONU state is held in flops.

A record reads the ONU table in the cycle in which it arrives, reads the
order table at the stored order in the next cycle, and decides and writes
both tables in the cycle after that. Records arrive at up to one per cycle,
so the two records ahead of a record may write its ONU's entry after its
read. The record takes the newer of those two entries instead of the RAM
word, and a read of the order table that meets a write to the same order
counts as not seen. The ONU table holds 256 entries of 18 bits and the order
table 256 entries of 8 bits, so synthesis maps both onto register-file
macros.

After ``asg_plan_end`` and the drain of the record pipeline, the obstacle list
is built (lr_bpl_layout). It takes one cycle for an empty eighth and two for
an eighth with a cluster. When the plan has windows, a cluster takes one more
cycle and then one cycle for each window that it is tested against, plus one
when the window moves it past, and every window takes one cycle to enter the
list. The list holds up to ten obstacles in start order, in a register-file
macro of 32 entries. The walk reads the list in order and needs the obstacle
that it passes and the start of the next one, so the layout copies the first
two entries into registers as it writes them. Each time the walk passes an
obstacle, the registers move up by one and the entry two ahead is read from
the macro. It arrives two cycles later, and the walk cannot pass the next
obstacle in less than three. The walk then follows the ONU order. A regular grant takes two cycles, one read of the list
and one placement. When the walk passes a cluster, the cluster's list is
walked from its tail, with start words computed back from the cluster end, at
two cycles per anchored grant. When it passes a window, it writes the
window's descriptor in one cycle and resumes after the window in the next.

The burst profiles of the plan's port and bank are selected once, when the
plan opens, and the overhead of each profile is registered for the plan. The
quiet windows of the plan's port are registered at the same time as lr_qwn
gives them, and the layout looks at one window per cycle: the one it tests
against a cluster, or else the next one to list, found as the n-th valid
entry. Window end words are summed where they are used. The layout adds the
cluster length to the cluster start or to the nearest end with one adder,
and the walk moves the position and the room of a burst with one adder and
one subtractor, whose borrow also decides whether a grant fits and whether
the walk moves past an obstacle.

Each record also stores the burst order of its ONU, so that the report
request can be placed without a second pass. The walk keeps a flag per eighth
that is set once the walk has passed that eighth's cluster. The last piece of
a regular grant carries RREQ when the record has no anchored grant or when the
cluster of its last anchored grant has been passed. An anchored grant in that
last cluster carries RREQ when the record has no regular words or when its
regular grant has been placed, which is the case for a record of an earlier
burst, and for a record of the current burst that comes before the current
record. Along the list of one ONU the entry addresses rise, so the entry
address decides the second case.

Plan time
---------

The time from ``asg_plan_end`` to ``bpl_done`` is about 15 cycles, plus one
cycle per anchor cluster, two cycles per descriptor and two to three cycles
per obstacle that the walk passes, and the layout cycles of the windows. The
unit tests (``make test``, tests ``bpl_seed1_vl``, ``bpl_seed2_vl``,
``bpl_window_placement`` and ``bpl_two_windows``) print it for every plan.

=======================================================  =================
Plan                                                     Cycles after end
=======================================================  =================
empty                                                    14
two windows, no record                                   23
one ONU with 200 allocations                             415
23 descriptors in 8 clusters, with splits and moves      93
13 descriptors in 8 clusters, no window                  71
the same records with one window over cluster 2          98
21 descriptors in 8 clusters, split at two windows       117
512 grants in 256 bursts                                 1,039
=======================================================  =================

The grant-list RAM holds one entry per record with words, one reserved entry
per ONU with a regular burst and one reserved burst head, at most 769 entries
within the grant and burst limits. The bound checker asserts that it never
overflows.
