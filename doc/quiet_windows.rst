Quiet windows and PLOAM requests
================================

lr_qwn holds the quiet-window and PLOAM requests that you push over APB and
hands them to the map jobs. A quiet window keeps a stretch of the upstream
frame free of bursts, so that ONUs in discovery or ranging can answer in it,
and is filled by one PLOAM grant of its own. A PLOAM request asks for one
PLOAM grant of ``LR_PLOAM_WORDS`` (12) words in an ONU's regular burst.
Each port has its own window queue and PLOAM queue of four requests each.

A request waits in its queue until the first map job of its port that starts
after it was written. That job takes it: a window request is checked against
the frame space and the anchor clusters and either accepted into the map or
rejected, and a PLOAM request is handed to the assignment engine. A taken
request stays in the queue until the port's cut-off. It is removed when the
map that carried its window or its PLOAM grant was used, and offered again to
the next job otherwise. Every removal raises an event.

Serial-number and ranging windows are requested the same way. They differ
only in the allocation and the length that you choose, and the block plans
both alike, so a push carries no kind field.

Report polling is not part of lr_qwn in this release. The poll decision and
the poll age stay in the assignment engine (Assignment, section "Pass 2"),
where the age is part of the two-phase entry state.

Registers
---------

The registers sit in each port's register block. QW_START and QW_LENGTH hold
the window that the next QW_PUSH queues. Fields not listed read as zero and
ignore writes, and every register resets to zero.

.. list-table::
   :header-rows: 1
   :widths: 8 14 8 8 62

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x68
     - QW_START
     - RW
     - 0
     - 15:0 START, first word of the window
   * - 0x6C
     - QW_LENGTH
     - RW
     - 0
     - 15:0 LENGTH, length of the window in words
   * - 0x70
     - QW_PUSH
     - WO
     - 0
     - 9:0 ALLOC, allocation of the window's PLOAM grant. A write queues
       a window request of START, LENGTH and ALLOC. Reads zero
   * - 0x74
     - PLOAM_PUSH
     - WO
     - 0
     - 9:0 ALLOC, allocation of the PLOAM grant. A write queues a PLOAM
       request. Reads zero
   * - 0x78
     - REQ_STATUS
     - RO
     - 0
     - 2:0 QW_LEVEL, 6:4 QW_TAKEN, 10:8 PLOAM_LEVEL, 14:12 PLOAM_TAKEN

Writes honour the PSTRB byte lanes. For QW_START and QW_LENGTH the lanes
whose strobe is clear keep the current value. For the two push registers they
read as zero, so a push with PSTRB bit 1 clear names an allocation below 256.

QW_LEVEL and PLOAM_LEVEL count the requests held in the port's queues,
whatever their state, and a push counts from its done pulse on the unit
register bus. QW_TAKEN and PLOAM_TAKEN count the requests that a job has taken
and that wait for the port's cut-off. A read returns the counts of the cycle
in which lr_csr forwards the access. A read that completes between FS(n) and
the first descriptor of M(n+1), or CO(n) if that comes first, may show each
field before or after the job of FS(n) takes its requests, and a read within
8 cycles after CO(n) before or after that cut-off's removals. The order is
free.

.. list-table:: PSLVERR cases
   :header-rows: 1
   :widths: 20 80

   * - Access
     - Condition
   * - any
     - offset 0x7C
   * - write
     - REQ_STATUS
   * - write QW_PUSH
     - the port's window queue holds four requests
   * - write QW_PUSH
     - LENGTH below ``LR_PLOAM_WORDS`` (12), START + LENGTH above 38,880,
       or ALLOC not below the build's allocation count
   * - write PLOAM_PUSH
     - the port's PLOAM queue holds four requests, or ALLOC not below the
       build's allocation count

An access that completes with PSLVERR changes nothing and queues nothing.
The conditions are checked on the register values after the byte lanes are
merged.

Request states
--------------

A request is in one of three states.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Meaning
   * - WAIT
     - pushed, not yet visible to a job
   * - READY
     - visible to the next map job of the port
   * - TAKEN
     - taken by the running or last map job, held until the port's cut-off

A push enters WAIT. Every request in WAIT moves to READY at each FS of the
port. A push therefore reaches the job of FS(n) when its APB access completes
at a rising edge before the one that samples ``frame_start`` for FS(n), as
the interface specification's ordering contract states, and the job of
FS(n+1) otherwise. Requests keep their push order within each queue, and
"oldest first" below refers to that order.

When a map job of the port starts, its PLOAM requests are taken at once and
its window requests are checked as described below. A fallback-build job takes
no request and plans no window.

When the port's cut-off has decided about the map (``map_co_valid``), every
TAKEN request of the port is either removed, when the map was used
(``map_co_used``), or returned to READY for the next job, when it was
discarded. A TAKEN PLOAM request is removed at a used cut-off only when the
job planned its grant or dropped it (section "PLOAM requests"), and is
returned to READY otherwise. A job that is dropped or aborted at the cut-off leads to a
discarded map, so its requests are returned. A request is never removed
without an event:

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Event
     - Raised when
     - Fields
   * - QW_REJECT (3)
     - a job rejects a window request
     - INDEX is ALLOC, AUX 0, FTAG the frame of the map the job builds
       ((n+1) mod 16 for the job of FS(n))
   * - QW_DONE (4)
     - a used map carried the window
     - INDEX is ALLOC, AUX 0, FTAG the frame the map is used for
   * - PLOAM_DONE (5)
     - a used map carried the PLOAM grant of the request
     - INDEX is ALLOC, AUX 0, FTAG the frame the map is used for
   * - PLOAM_DROPPED (11)
     - the job of a used map dropped the request
     - INDEX is ALLOC, AUX the drop reason (0 invalid allocation, 1 ONU
       disabled, 2 no excess room), FTAG the frame the map is used for

lr_qwn offers at most one event per port per cycle to the event queue and
never waits for it. QW_REJECT events of one job leave in queue order, from
the cycle after the check ends. The events of a used cut-off leave from the
cycle after ``map_co_valid``, the QW_DONE events first in queue order, then
the PLOAM_DONE events in queue order and then the PLOAM_DROPPED events in
queue order. The requests themselves leave the
queue, and free their places for pushes, in the cycle of the decision.

PLOAM requests
--------------

At the start of a map job every READY PLOAM request of the port is taken,
oldest first, except a request whose allocation is the same as that of an
older request taken by the same job. That request stays READY for the next
job, so each allocation receives at most one PLOAM grant per map.

Pass 1 reads ``qwn_p1_flags`` for each allocation, and LR_QF_PLOAM is set
when a request taken by the running job names that allocation. The
assignment engine gives such an allocation one grant of ``LR_PLOAM_WORDS``
words with the PLOAM flag, in the allocation's regular burst, when the grant
fits beside the pending assured grants (Assignment, section "Pass 2"). It
gives none to an invalid allocation or to one whose ONU is disabled for the
job.

lr_qwn watches the grant records of the job (``asg_gr_valid`` and
``asg_gr_data``) and marks a TAKEN request of the job's port as planned when
a record carries LR_GR_PLOAM and names the request's allocation. At a used
cut-off a planned request is removed with PLOAM_DONE, and a request that is
not planned returns to READY and is offered to the next job. At a discarded
cut-off every TAKEN request returns to READY and loses its mark. The mark
follows the map as planned. A descriptor that emission drops because its ONU
was disabled after the job started still counts as carried.

A request that the engine cannot grant is dropped. When pass 2 visits a
flagged allocation that is invalid, whose ONU is disabled in the job's enable
copy, or whose excess room ``XR`` is below 12 words, lr_asg pulses
``asg_ploam_drop_valid`` with the port, the allocation and the reason
(Assignment, section "Pass 2"). lr_qwn marks the TAKEN request of that port
and allocation as dropped and keeps the reason with it. At a used cut-off a
dropped request is removed with PLOAM_DROPPED, whose AUX is the reason. At a
discarded cut-off it returns to READY and loses its mark like any other, so
the next job drops it again. A request whose allocation is valid and enabled
and has the excess room, but whose grant does not fit in the frame, is
neither planned nor dropped and is offered to the next job.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Reason
     - Condition at the pass 2 visit, first that holds
   * - 0
     - the allocation is invalid in the job's bank
   * - 1
     - the allocation's ONU is disabled for the job (the enables in force
       before the job's FS)
   * - 2
     - the allocation's excess room ``XR`` is below ``LR_PLOAM_WORDS``

Window check
------------

At the start of a map job lr_qwn checks the port's READY window requests,
oldest first, against the configuration bank of the job. From the port
configuration of that bank it takes:

=========  ==============================================================
Symbol     Value
=========  ==============================================================
``CAP``    CAPACITY
``H``      the largest overhead (guard + preamble + delimiter) of the four
           profiles
``L(e)``   the committed anchor cluster length of eighth ``e``, 0 to 7
``RG``     the descriptors that the committed table leaves,
           ``NGRANT`` - G - C (``csr_room_grants``)
``RB``     the bursts that the committed table leaves, ``NBURST`` - B - C
           (``csr_room_bursts``)
=========  ==============================================================

``G``, ``B`` and ``C`` are the admission terms of the committed table
(Configuration, section "Admission rules"), and ``NGRANT`` and ``NBURST``
are the build's descriptor and burst limits of a map. After reset no
allocation is valid, so the room is ``NGRANT`` and ``NBURST``.

The windows accepted so far by the job form the list ``A``, which starts
empty and holds at most ``LR_QW_MAX`` (2) windows. A window ``w`` occupies the
words ``w.start`` to ``w.end - 1`` with ``w.end = w.start + w.len``.

.. code-block:: text

   for r in READY window requests, oldest first:
     if size(A) == LR_QW_MAX: r stays READY
     else:
       T = A + [r], sorted by start
       if room(T) and space(T) and disjoint(T) and clusters(T): A = T ; r is TAKEN
       else: r is rejected and removed with QW_REJECT

   room(T)     = 2 x size(T) <= RG and 2 x size(T) <= RB
   space(T)    = sum over w in T of (w.len + H + 1) <= 38880 - CAP
   disjoint(T) = no two windows of T share a word

   clusters(T):
     prev = 0
     for e in 0 to 7 with L(e) > 0:
       s = max(e x 4860, prev)
       for w in T, in start order:
         if s < w.end and s + L(e) > w.start:
           lo = max(prev, largest w'.end of the windows w' in T with
                    w'.end <= w.start, 0)
           if lo + L(e) <= w.start: s = w.start - L(e) ; stop the loop over T
           else: s = w.end
       if s + L(e) > limit(e): return false
       prev = s + L(e)
     return true

   limit(e) = e' x 4860 for the smallest e' > e with L(e') > 0,
              38880 when there is none

The windows sit in the frame space that CAPACITY leaves free, so a port whose
CAPACITY is 38,880 accepts no window. Each window also takes the reserve of an
obstacle, one maximum overhead plus one word, which pays for the split or move
of a regular burst at the window.

Because that reserve lies outside CAPACITY, the burst words of a map with
windows can exceed CAPACITY. The grant words of a map, window descriptors
excluded, never exceed CAPACITY. Its grant words plus the overheads of its
burst windows stay within CAPACITY plus the overhead of each regular burst
split at a window, which is at most the window count times ``H``, because a
window splits at most one burst. For example, with CAPACITY 32,505, eight
anchor clusters, two windows and a largest overhead of 26 words, the engine
spends its whole budget of 32,289 words, the splits at the clusters take 180
of the 216 reserve words, and the two splits at the windows add 50 overhead
words, so the map carries 31,237 grant words and 1,282 overhead words, 14
words above CAPACITY and within the window reserve. ``clusters`` places the clusters exactly as
the planner does (Planning, section "Quiet windows") and asks that a cluster
moved by a window still ends before the point of the next cluster and before
the frame end, so that no cluster leaves the order of the eighths. A cluster
that no window moves always passes, because the admission check limits
``L(e)`` to 4,860 words. Because ``T`` contains the windows already accepted,
a cluster moved in front of one window can never land in another (design
review, row 14).

The job keeps ``A`` for the whole plan. The planner places each window of
``A`` with one descriptor that fills it, the window's allocation with the
PLOAM flag (Planning, section "Quiet windows"). Because ``space`` holds, the
windows and their reserve words fit in the frame space that CAPACITY leaves
free, so the word budget of the engine does not leave them out. The engine
receives the window count, the size of ``A``, and takes two descriptors and
two bursts off its limits for each window, one for the window descriptor and
one for the split of a regular burst at the window (Assignment, section
"Frame budget and limits"). Admission keeps nothing for windows, so ``room``
makes sure that what the committed table leaves holds these descriptors and
bursts for every window of ``A``. A port whose table uses all ``NBURST``
bursts therefore rejects every window until a commit frees room. The
window words, the sum of ``w.len`` over ``A``, are also output and are not
used by the engine.

The check ends at most 143 cycles after ``job_start`` (Implementation gives
the exact cycle). That is far less than pass 1 of a build of 1,024
allocations, but pass 1 of a build with fewer than about 140 allocations
can end first. The engine therefore starts pass 2 of a map job only when
``qwn_job_win_valid`` is high, so that the job's budget holds its windows in
every build. When ``co[p]`` of the job's port is
high in a cycle from the one after ``job_start`` up to the last cycle of the
check, the check is abandoned: no
request is rejected or taken, and every window request stays READY for the
next job. The PLOAM requests taken by the job are returned at that cut-off as
for any discarded map.

Unit interfaces
---------------

.. list-table::
   :header-rows: 1
   :widths: 24 18 8 50

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``csr_ur_req``
     - ``LR_UR_NTGT``
     - in
     - bit ``LR_UR_QWN`` starts one register access, a pulse
   * - ``csr_ur_write``, ``csr_ur_port``, ``csr_ur_addr``,
       ``csr_ur_wdata``, ``csr_ur_strb``
     - 1, 2, 16, 32, 4
     - in
     - the access, stable from the request until done. Address bits 7:0
       are the port offset
   * - ``qwn_ur_done``
     - 1
     - out
     - pulse in the cycle after the request
   * - ``qwn_ur_rdata``, ``qwn_ur_err``
     - 32, 1
     - out
     - read data and PSLVERR, valid with ``qwn_ur_done`` and zero otherwise
   * - ``fs``, ``co``
     - ``NPORT`` each
     - in
     - registered strobes
   * - ``job_start``, ``job_port``, ``job_kind``, ``job_bank``,
       ``job_frame``
     - 1, 2, 1, 1, 16
     - in
     - job start from lr_arb
   * - ``asg_p1_rd``, ``asg_p1_port``, ``asg_p1_index``
     - 1, 2, 10
     - in
     - pass 1 reads of lr_asg
   * - ``asg_gr_valid``, ``asg_gr_data``
     - 1, 57
     - in
     - grant records of lr_asg (``LR_GR_*`` fields), which mark the planned
       PLOAM requests
   * - ``map_co_valid``, ``map_co_used``
     - ``NPORT`` each
     - in
     - cut-off decision of lr_map, one cycle after ``co[p]``
   * - ``csr_job_cfg``
     - 156
     - in
     - job row of the job's port and bank (``LR_JC_*`` fields), from the
       cycle after ``job_start``
   * - ``csr_room_grants``, ``csr_room_bursts``
     - ``NPORT`` x ``LR_GCNT_W`` each
     - in
     - per port ``RG`` and ``RB`` of the active bank, flipping with it
   * - ``asg_ploam_drop_valid``, ``asg_ploam_drop_port``,
       ``asg_ploam_drop_alloc``, ``asg_ploam_drop_reason``
     - 1, 2, 10, 2
     - in
     - a PLOAM request dropped by pass 2, a pulse
   * - ``qwn_p1_flags``
     - ``LR_QF_W``
     - out
     - ``LR_P1_LAT`` (3) cycles after ``asg_p1_rd``, LR_QF_PLOAM for the
       read allocation, zero for a fallback-build job
   * - ``qwn_job_win_words``, ``qwn_job_win_count``
     - 16, 2
     - out
     - window words and count of the last checked job, from the end of its
       check until the next job starts
   * - ``qwn_job_win_valid``
     - 1
     - out
     - high from the cycle after the check of a map job ends until the next
       job starts, low otherwise. An abandoned check leaves it low
   * - ``qwn_win``
     - ``NPORT`` x 2 x 43
     - out
     - per port the accepted windows (``LR_QWE_*``), ascending start, valid
       entries first, from the end of the check until the port's next job
       starts. Cleared at every job start of the port
   * - ``qwn_ev_valid``, ``qwn_ev_data``
     - ``NPORT``, ``NPORT`` x 32
     - out
     - one event record per port and cycle

A register write takes effect at the end of the request cycle, so a push
reads QW_START and QW_LENGTH as they stand in that cycle. lr_csr completes
the APB access in the cycle after ``qwn_ur_done``. A push whose done pulse is
in cycle ``d`` enters its queue in WAIT at the end of cycle ``d + 2``, one
cycle after the APB access completes, so ``fs[p]`` in cycle ``d + 3`` or
later moves it to READY and ``fs[p]`` in an earlier cycle does not.

Reset
-----

``rst_n`` empties both queues of every port, clears QW_START, QW_LENGTH, the
accepted windows and the pending events, and abandons a check in progress.
No event is raised for the requests lost. The unit answers a register access
from the first cycle after the reset ends.

Implementation
--------------

The queues are ordered flop arrays that close up when a request leaves. A
PLOAM queue slot holds the request's allocation. A window queue slot holds
only the row of the window request RAM, where the allocation, start, length
and end of the request sit. The RAM is one ``lr_tpram`` shared by the four
ports, with four rows per port. It has 32 rows, of which the ports use 16,
so that the RAM wrapper places it in a register-file macro instead of
flops. A window push writes the lowest row of its port that no held request
uses, in the cycle of the register access, and its queue slot follows when
the push enters the queue. The row is free again as soon as its request
leaves the queue.

The check is one sequencer shared by the ports, because jobs run one at a
time. It takes the fields it needs from the job row that lr_csr reads at the
job start (``csr_job_cfg``): the four profile overheads and CAPACITY, and
the cluster length of each eighth when it places that eighth. The largest overhead, the space that CAPACITY
leaves and the cluster length are held in registers. The check reads the
RAM row of each READY slot one cycle ahead of the slot. Its last cycle is
``job_start`` plus 3 plus the cycles of the four queue slots. A slot takes
35 cycles when its request is placed against the clusters (one to order the
trial list, one for the room, space and overlap tests, four per eighth and
one for the result), 3 cycles when the request fails the room, space or
overlap test, and one cycle when it holds no READY request or its request
is deferred. The results apply at the end of the last cycle.

The check keeps the first accepted window in registers. Once it has
accepted a second window it reads the RAM no more, so the RAM output holds
the second window until the results apply. The trial list, the window ends
and the space left after the first window are formed from these two and
the candidate, so the check needs no copy of the list. A cluster is
checked against the point of the next used eighth when the placement
reaches that eighth, and the last one against the frame end.

The PLOAM take at a job start, the lookup of pass 1, the planned marks and
the dropped marks all compare against the PLOAM entries of one port, the
starting port in a job start cycle and the job's port otherwise. The lookup
is a two-stage pipeline. A planned mark is one flop per PLOAM queue slot,
and a dropped mark one flop with two bits of reason. The queue does not
close up between the take and the cut-off, so the marks stay with their
slots.

The events wait in small buffers that drain one event per port per cycle.
The allocations that the check rejects stay in the check with their slots,
because only one check runs at a time and the next one reaches its first
result long after the last rejection event. The window events of a used
cut-off take the allocations from the port's accepted windows, oldest
first. Those are the port's TAKEN windows, because a port runs at most one
map job between two cut-offs. The allocations are kept when a job start
clears the window list, which then only reads as zero. The done and dropped
PLOAM allocations are copied per port at the cut-off, and the drop reasons
are read from the slots' marks, which change again no sooner than pass 2 of
the port's next map job.

Most of the cells of lr_qwn are the flops of the accepted window lists,
the window registers, the PLOAM queues and their event copies.
