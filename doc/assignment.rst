Assignment engine
=================

lr_asg turns the configuration and demand of one port into the grant records of
one map. It is shared by the four ports in time and runs one job at a time. A
map job makes four passes over the port's 1,024 allocations at one allocation
per cycle, and sends one grant record per granted allocation to lr_bpl in its
last pass. A fallback-build job makes the first pass alone. This document gives
every rule that decides a grant record, so that a model written from it
reproduces the records bit for bit.

Passes
------

Each pass visits every index of the port once. Pass 1 always runs from index 0
to 1,023. Passes 2, 3 and 4 start at their own resume index ``R2``, ``R3`` and
``R4`` of the port and visit ``(R + j) mod 1024`` for ``j`` from 0 to 1,023.
The order matters, because grants are made in visiting order against limits
that run out, and because pass 4 sends its records in visiting order.

====  ===================  ==========================================================
Pass  Name                 What it does for each allocation
====  ===================  ==========================================================
1     guaranteed           reads configuration, demand and state, grants fixed words
2     assured              grants assured words or a poll grant, predicts sharing
3     non-assured          shares the non-assured quantum among class 2 allocations
4     best-effort          shares the best-effort quantum among class 3 allocations,
                           writes the state and sends the grant records
====  ===================  ==========================================================

Between passes 2 and 3 the engine divides to find the non-assured quantum, and
between passes 3 and 4 the best-effort quantum.

Notation
--------

All quantities are unsigned integers unless marked signed. ``min``, ``max`` and
``floor`` have their usual meaning, and ``x[k-1:0]`` is the low ``k`` bits of
``x`` (zero bits when ``k`` is 0). A deficit or quantum in 16.8 format is an
integer in units of 1/256 word.

The job carries its port ``p``, kind, configuration bank ``b``, frame number
``f`` (16 bits) and DBA cycle tag ``t`` (4 bits). From the port configuration
of bank ``b`` it takes:

==========  ============================================================
Symbol      Value
==========  ============================================================
``CAP``     CAPACITY, words per frame available for grants
``NC``      DBA cycle length in frames (1 to 8)
``OH(k)``   guard + preamble + delimiter of profile ``k``, in words
``H``       the largest ``OH(k)`` of the four profiles
``NOBS``    number of eighths whose anchor cluster length is not zero
==========  ============================================================

Quiet windows are obstacles too. Their count, their words and their PLOAM
grants are reserved for lr_qwn and are zero in this release.

From the configuration entry of index ``i`` it takes ``VALID``, ``CLASS``,
``TM``, ``ONU``, ``PROF``, ``SPREAD``, ``WT`` (weight), ``PI`` (poll interval),
``F``, ``A`` and ``M`` (fixed, assured and maximum rate). A spread allocation
has ``SPREAD`` not zero and a spread count ``S = 2^SPREAD`` (2, 4 or 8). An
allocation is reporting when ``TM`` is 0. Classes 2 (non-assured) and 3
(best-effort) are the sharing classes.

State
-----

Each port keeps two copies, base and pending, of its port state in flops, and
each entry of the asg state table holds a base and a pending copy of its entry
state. All of them are zero after reset.

===========  =====  ==========================================================
Port state   Bits   Meaning
===========  =====  ==========================================================
``R2``       10     resume index of pass 2
``R3``       10     resume index of pass 3
``R4``       10     resume index of pass 4
``E``        3      service period exponent, period ``P = 2^E`` (0 to 6)
``QN``       24     non-assured quantum of the last job, 16.8
``QB``       24     best-effort quantum of the last job, 16.8
``MN``       18     non-assured division remainder, 1/256 word
``MB``       18     best-effort division remainder, 1/256 word
===========  =====  ==========================================================

============  =====  =========================================================
Entry state   Bits   Meaning
============  =====  =========================================================
``DEF``       24     deficit, 16.8
``ACC``       19     excess words granted in the DBA cycle ``TAG``
``TAG``       4      DBA cycle tag of ``ACC``
``AGE``       8      frames since the last grant with the report-request flag
``OWED``      1      cut by a capacity or count limit in the last job
============  =====  =========================================================

Two flags per port decide which copy a job starts from. ``WROTE`` is set when
a map job of the port enters pass 4. When ``map_co_valid`` pulses for the port
with ``WROTE`` set, ``APPLY`` takes ``map_co_used`` and ``WROTE`` is cleared.
A pulse with ``WROTE`` clear changes nothing, because the job of that frame
wrote no state. A map job starts from the pending copies when ``APPLY`` is set
and from the base copies otherwise, for the port state and for every entry.
That choice is the current state of the job (``st`` below).

Pass 4 writes every entry of the port, with the base copy set to ``st`` exactly
as read and the pending copy set to the new state. When the job ends, the port
base copy takes the current port state and the port pending copy takes the new
port state. A map that is discarded at cut-off therefore moves neither the
deficits nor the resume indexes nor the quanta. An aborted job writes nothing.

Frame budget and limits
-----------------------

A map job keeps three signed counters and two flags per ONU.

==========  ===========================  =================================
Counter     Start value                  Meaning
==========  ===========================  =================================
``CL``      ``CAP - NOBS x (H + 1)``     words left in the frame
``GL``      ``512 - NOBS``               descriptors left
``BL``      ``256 - NOBS``               bursts left
==========  ===========================  =================================

``OPEN[o]`` is set when ONU ``o`` has a regular burst in the frame, and is
clear at the start of the job. ``RSV[o]`` marks an ONU whose overhead is
already reserved for the next sharing pass, and is cleared at the start of
passes 2 and 3. ``REG(i)`` is the regular words granted to allocation ``i`` so
far in the job and ``ANC(i)`` its anchored words.

Pass 1 charges fixed grants without a check, because the admission check
guarantees that they fit. Passes 2 to 4 grant through the guard. For
allocation ``i`` of ONU ``o`` that wants ``w`` words:

.. code-block:: text

   if w == 0: g = 0
   else:
     nd   = 1 if REG(i) == 0 else 0
     nb   = 0 if OPEN[o] else 1
     ohc  = OH(PROF) if nb else 0
     room = 0 if GL < nd or BL < nb else max(CL - ohc, 0)
     g    = min(w, room)
     if g > 0:
       CL = CL - g - ohc ; GL = GL - nd ; BL = BL - nb ; OPEN[o] = 1
       REG(i) = REG(i) + g
   cut = (g < w)

A burst overhead is thus charged when an ONU receives its first regular grant
of the frame, and a descriptor when an allocation receives its first regular
words. Every anchored grant is a burst of its own with its own overhead and
descriptor.

Pass 1
------

Pass 1 reads entry ``i`` of bank ``b``, the demand of entry ``i`` and the asg
state of entry ``i``. An invalid entry gets nothing in any pass. For a valid
entry:

.. code-block:: text

   DM  = min(TM ? tme_demand : rpt_demand, 65535)
   if F > 0 and SPREAD != 0:
     ANC = F ; CL = CL - F - S x OH(PROF) ; GL = GL - S ; BL = BL - S
   else if F > 0:
     REG = F ; GL = GL - 1
     if not OPEN[ONU]: OPEN[ONU] = 1 ; BL = BL - 1 ; CL = CL - OH(PROF)
     CL = CL - F
   DL  = max(DM - F, 0)
   AW  = min(DL, A, max(M - F, 0))
   ACC0 = st.ACC if st.TAG == t else 0
   XR  = min(max(max(M - F - A, 0) x NC - ACC0, 0), 65535)

``DM`` is the report occupancy from lr_rpt, which has already been aged and
decremented by the grants of used maps, for a reporting allocation, and the
lr_tme estimate for a traffic-monitored one. lr_tme is not built in this
release and its estimate is zero. ``DL`` is the demand left after the fixed
words, and ``AW`` the assured want.

Fixed words are granted every frame whatever the demand. The maximum rate is
kept over the DBA cycle on the words above the fixed and assured grants, which
are called excess words. ``XR`` is what the cycle leaves of them. The assured
grant is at most ``min(A, M - F)`` in every frame, and the excess words of a
cycle are at most ``(M - F - A) x NC``, so the non-fixed words of the cycle
never exceed ``(M - F) x NC`` and the assured words of the remaining frames of
the cycle always stay deliverable. ``ACC`` carries the DBA cycle tag, so a new
cycle starts from zero without a clearing pass.

Pass 2
------

Pass 2 visits from ``R2``. For each valid entry it first reserves the PLOAM
words of the port, which are reserved for lr_qwn and zero in this release, and
then grants the assured want or a poll grant through the guard.

.. code-block:: text

   PD  = (not TM) and PI != 0 and (st.AGE + 1 >= PI)
   PW  = 1 if PD and REG == 0 and ANC == 0 and AW == 0 and XR >= 1 else 0
   g   = guard(AW + PW)
   PG  = g if PW else 0
   DL2 = max(DL - g, 0)
   XR2 = XR - PG
   EXG = PG
   L   = min(DL2, XR2) if CLASS is 2 or 3 and WT != 0 else 0

A poll grant is one word. It counts as an excess word. ``L`` is the limit of a
sharing allocation for the frame.

Pass 2 then predicts the sharing of both classes. With the quantum ``Q`` of the
allocation's class from the port state (``QN`` or ``QB``):

.. code-block:: text

   H    = i[6:0] xor {0000, i[7], i[8], i[9]}
   DUE  = (H[E-1:0] == f[E-1:0])
   EL   = (DUE or st.OWED) and L > 0
   CR   = DUE and L > 0
   CAPD = (L x 256 < WT x Q)
   if L > 0:
     NSH = NSH + 1
     if CR and not CAPD: W(class) = W(class) + WT
   if EL and CAPD:     LC(class) = LC(class) + L
   if EL and not CAPD: BK(class) = BK(class) + min(st.DEF, L x 256)
   if CLASS == 2 and EL and not OPEN[ONU] and not RSV[ONU]:
     RSV[ONU] = 1 ; RN = RN + OH(PROF)

``EL`` marks an allocation that may be served in this frame, ``CR`` one that is
credited with a quantum in this frame, and ``CAPD`` one that is predicted
capped. ``OPEN`` is read after the allocation's own pass 2 grant. ``W`` is the
weight of the credited allocations predicted uncapped, ``LC`` the limits of the
eligible allocations predicted capped, ``BK`` the credit already banked by the
eligible allocations predicted uncapped (in 1/256 word), ``NSH`` the number of
sharing allocations with a limit, and ``RN`` the overhead of the bursts that
pass 3 may open.

The first entry in visiting order with ``cut`` set becomes the new ``R2``. When
no entry is cut, the new ``R2`` is ``(R2 + 1) mod 1024``.

After pass 2 the new service period exponent is the smallest ``e`` from 0 to 6
with ``2 x NSH <= max(GL, 0) x 2^e``, or 6 when there is none.

Quanta
------

The quantum of a class is a 16.8 share per weight unit, computed by an
iterative restoring divider.

.. code-block:: text

   SC  = max(CL - RSVD - LC(class), 0)
   if W(class) == 0: Qn = 0 ; Mn = 0
   else:
     N  = max(SC x 256 + Mprev - BK(class), 0)
     Qn = floor(N / W(class))
     Mn = N - Qn x W(class)

For the non-assured class ``CL`` is taken after pass 2, ``RSVD`` is ``RN`` and
``Mprev`` is ``MN``. For the best-effort class ``CL`` is taken after pass 3,
``RSVD`` is ``RB`` and ``Mprev`` is ``MB``. ``Qn`` and ``Mn`` become the new
``QN`` and ``MN`` (or ``QB`` and ``MB``). Because the remainder is carried into
the next frame's division, rounding the quantum down to 1/256 word loses no
share over time, even when the class weight far exceeds its words. Because the
banked credit is taken off first, the credit that the eligible allocations can
claim in a frame exceeds the class words by less than ``Mprev / 256`` words.
CAPACITY is at most 38,880, so ``N`` is below 2^24, ``Qn`` fits 24 bits and
``Mn`` is below ``W`` and fits 18 bits.

Whatever the non-assured pass leaves is shared by the best-effort pass.

Passes 3 and 4
--------------

Pass 3 visits from ``R3`` and shares ``QN`` (the new one) among class 2. Pass 4
visits from ``R4`` and shares ``QB`` among class 3. For each valid entry of the
pass's class with ``WT`` not zero:

.. code-block:: text

   D1  = min(st.DEF + (WT x Q if CR else 0), 16777215)
   w   = 0 if not EL else (L if CAPD else min(floor(D1 / 256), L))
   g   = guard(w)
   if g == L: D2 = D1 mod 256
   else:      D2 = max(D1 - 256 x g, 0)
   OWED2 = EL and cut
   EXG = EXG + g

The deficit grows by ``WT x Q`` in each frame in which the allocation is
credited, and saturates at 16,777,215 (65,535 255/256 words). The grant is
``floor(D1)`` words at most. When the grant equals the limit, because the
demand or the maximum rate limited it or because the allocation has no demand,
the deficit is cut back to its fractional part, so idle allocations bank no
credit. Credit that a capacity or count limit withheld is kept up to the
saturation bound, and the allocation is owed service in the next frame.

In pass 3 each class 3 entry with ``EL`` set and ``WT`` not zero whose ONU has
neither ``OPEN`` nor ``RSV`` set sets ``RSV`` and adds ``OH(PROF)`` to ``RB``,
the overhead of the bursts that pass 4 may open.

The first entry in visiting order with ``EL`` and ``cut`` set becomes the new
``R3`` (``R4``), otherwise the index is advanced by one as in pass 2.

Service period
--------------

At the grant limit not every sharing allocation can be served in every frame.
A sharing allocation is therefore due once per service period ``P = 2^E``, in
the frames whose low ``E`` bits equal the low ``E`` bits of its phase ``H``.
The phase is the low seven bits of the index with index bits 9, 8 and 7
added (exclusive or) into bits 0, 1 and 2. Each block of 128 consecutive
indices then spreads over the phase groups in a different order, so a table
whose weights follow the index, either in its low bits (weights repeating
every few entries) or in its high bits (weights set per range of entries),
gives phase groups of equal weight. Index bits that a reduced build does not
have are zero. Only the
due allocations are credited, and the words of the class are shared among them
by weight. ``E`` is chosen from the last used map so that the sharing
allocations with a limit, divided by ``P``, take at most half of the
descriptors that passes 1 and 2 left. The other half absorbs uneven phase
groups and allocations that are owed. An allocation that a capacity or count
limit cut is owed and is served in the next frame whether due or not, the
resume index puts it first in the visiting order, and its banked credit is
taken off the class words before the quantum is formed.

When the phase groups have equal weight sums, every saturated allocation is
served on each of its due frames and nothing is cut. Over any 64 frames it is
then served exactly ``64 / P`` times and receives its weighted share of the
class words to within one word, the fraction carried in its deficit. The
testbench measures this with 1,024 saturated best-effort allocations, weights
10 and 1, at the grant limit.

The scheme can still miss the share in these cases:

* The phase groups (equal phase bits) have unequal weight sums, as happens
  with weights that vary at random from entry to entry. Each
  group shares the words of its own frames, so an allocation in a light group
  receives more than its share and one in a heavy group less.
* The burst limit binds. ``E`` is sized on descriptors only, so allocations of
  many ONUs can still be cut by ``BL``, and a cut allocation is served late.
* ``E`` changes, or the table changes. Allocations whose phase moves can wait
  up to the old plus the new period, and owed allocations are served late
  until the backlog has drained.
* Fewer than 32 descriptors are left after pass 2, so even ``P = 64`` does not
  fit.
* The carried remainder lets the credit exceed the class words by less than
  ``W / 256`` words, and the last allocation visited is then cut by that much.
* The demand changes faster than one frame of quantum prediction. An
  allocation wrongly predicted capped or uncapped takes more or less than its
  share until the next frame corrects the quantum.

Taking the banked credit off before the division keeps the service regular,
but the credit fractions of the eligible allocations (less than one word each)
and the carried remainder stay reserved and are not granted in the frame. With
many allocations and few words, such as 400 allocations of weight 255 sharing
390 words, this leaves about half of the class words unused, although every
allocation is still served and equal weights still receive equal words.

New state
---------

Pass 4 writes, for each entry, the pending copy:

============  ==========================================================
Field         Value
============  ==========================================================
``DEF``       ``D2`` of the entry's sharing pass, zero for an invalid entry,
              a class 0 or 1 entry, or weight zero
``ACC``       ``ACC0 + EXG``, zero for an invalid entry
``TAG``       ``t``
``AGE``       0 when the entry is invalid, traffic-monitored or sends a record,
              otherwise ``min(st.AGE + 1, 255)``
``OWED``      ``OWED2`` of the entry's sharing pass, otherwise 0
============  ==========================================================

The new port state is ``R2``, ``R3``, ``R4`` and ``E`` as found above, and the
quanta and remainders of both classes.

Integer widths
--------------

Every value is held wide enough that no rule above overflows.

==============================  =====  ==================================
Value                           Bits   Note
==============================  =====  ==================================
``CL``                          28     signed
``GL``, ``BL``                  16     signed
``DM``, ``DL``, ``AW``, ``L``   16
``XR``                          16
``ACC``, ``ACC0 + EXG``         19
``W``                           18
``LC``                          26
``BK``                          34
``RN``, ``RB``                  17
``NSH``                         11
``WT x Q``                      32
``N``, ``Qn``                   24
``D1``, ``D2``                  24
==============================  =====  ==================================

Grant records
-------------

Pass 4 sends one record for each valid entry with ``REG`` or ``ANC`` above
zero, in its visiting order. asg_plan_start comes before the first record and
asg_plan_end after the last, and a job with no record still sends both.

============  ===========================================================
Field         Value
============  ===========================================================
ALLOC         index ``i``
ONU           ``ONU``
PROF          ``PROF``
SIZE          ``REG``, the fixed words of a non-spread allocation plus the
              assured, poll, non-assured and best-effort words
ANCHOR        ``ANC``, the fixed words of a spread allocation
SPREAD        ``SPREAD`` when ``ANC`` is above zero, otherwise 0
RREQ          1 for a reporting allocation, 0 for a traffic-monitored one
PLOAM         0, reserved for lr_qwn
WINDOW        0, reserved for lr_qwn
============  ===========================================================

lr_bpl splits ``ANCHOR`` into ``S`` anchored grants in the eighths of the
spread.

Fallback-build job
------------------

A fallback-build job runs pass 1 alone on bank ``b`` (the shadow bank). It
waits until bpl_busy is low, sends asg_plan_start, and then sends during pass 1
one record in index order for every valid entry with ``F`` above zero: ``SIZE``
is ``F`` and ``ANCHOR`` 0 for a non-spread allocation, ``SIZE`` 0 and
``ANCHOR`` ``F`` for a spread one, and the other fields as in a map job. It
grants no demand, makes no count or capacity check, and reads and writes no
state, so the port state, the flags and the entry states are left as they were.

Job interface
-------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Behaviour
   * - job_start
     - in
     - starts a job, with job_port, job_kind, job_bank, job_frame and
       job_dba_tag valid in the same cycle
   * - job_abort
     - in
     - stops the job while it is in pass 1, 2 or 3
   * - asg_busy
     - out
     - high from the cycle after job_start until the cycle of asg_job_done
   * - asg_pass
     - out
     - the LR_PASS code of the pass in progress, LR_PASS_IDLE when idle
   * - asg_pass1_done
     - out
     - pulses in the cycle that the read data of index 1,023 arrives
   * - asg_job_done
     - out
     - pulses when the job has finished, after an abort too
   * - asg_p1_rd
     - out
     - one read per cycle for 1,024 cycles, data LR_P1_LAT cycles later
   * - asg_plan_start, asg_gr_valid, asg_plan_end
     - out
     - the plan of the job, described above
   * - asg_init_done
     - out
     - high once the state tables have been cleared after reset

asg_pass is LR_PASS_1 from the cycle after job_start through the cycle of
asg_pass1_done, so that lr_arb grants no other access to the port's
configuration and report slices while pass 1 reads them. A map job then shows
LR_PASS_2 until pass 3 starts reading, LR_PASS_3 until asg_plan_start, which
waits while bpl_busy is high, and LR_PASS_4 from asg_plan_start until the job
ends. A fallback-build job shows LR_PASS_1 until it ends. asg_pass is
LR_PASS_IDLE in the cycle of asg_job_done.

An aborted job stops issuing reads, drops the data still in flight, writes no
state and pulses asg_job_done. A map job has sent no record before pass 4, so
an abort never leaves a plan open.

Implementation
--------------

The engine processes one allocation per cycle in every pass, with a pipeline
fill and drain between passes. The scratch tables X and Y are used in turn so
that no RAM is read and written in the same pass: pass 1 writes X, pass 2 reads
X and writes Y, pass 3 reads Y and writes X, and pass 4 reads X and writes the
state table. Pass 1 reads the state table. The weight times quantum product is
a two-stage multiply, the divider produces one quotient bit per cycle, and the
guard is the only loop that closes within one cycle.

A map job with both divisions takes 4,187 cycles from job_start to
asg_job_done when lr_bpl is free, as printed by the unit test asg_directed_vl
(``make test TESTS=asg_directed_vl``).

After reset the engine clears the state table of every port (1,024 cycles)
before it raises asg_init_done.
