Assignment engine
=================

lr_asg turns the configuration and demand of one port into the grant records of
one map. It is shared by the four ports in time and runs one job at a time. A
map job makes four passes over the port's 1,024 allocations at one allocation
per cycle, and sends one grant record per granted allocation to lr_bpl in its
last pass. A fallback-build job makes the first pass alone. This document and
Sharing in rounds together give every rule that decides a grant record, so that
a model written from them reproduces the records bit for bit. lr_asg shares the
non-assured and best-effort words by the rules of Sharing in rounds, which
replace the parts of this document that its section "What the rounds replace"
names.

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
``floor`` have their usual meaning, ``clamp(x, a, b)`` is ``min(max(x, a),
b)``, and ``x[k-1:0]`` is the low ``k`` bits of ``x`` (zero bits when ``k`` is
0). A deficit or claim in 16.8 format is an integer in units of 1/256 word,
and a quantum in 16.16 format an integer in units of 1/65,536 word per weight
unit.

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
``NW``      number of quiet windows that lr_qwn accepted for the job
            (``qwn_job_win_count``, 0 to 2), 0 for a fallback-build job
==========  ============================================================

Quiet windows are obstacles too. A window and its reserve lie in the frame
space that CAPACITY leaves free (Quiet windows, section "Window check"), so
they take no word of the budget. Pass 1 also reads the PLOAM flag ``PF`` of
each allocation from lr_qwn (``qwn_p1_flags``, bit LR_QF_PLOAM), which is
set when a PLOAM request taken by the job names the allocation. ``PF`` is 0
in a fallback-build job.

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
``QN``       32     non-assured quantum of the last job, 16.16
``QB``       32     best-effort quantum of the last job, 16.16
``MN``       18     non-assured division remainder, 1/65,536 word
``MB``       18     best-effort division remainder, 1/65,536 word
``ME``       3      service period exponent of the last balance measurement
``SN``       6      non-assured phase group that gives allocations
``DN``       6      non-assured phase group that receives them
``AN``       29     non-assured claim still to be moved, 1/256 word
``SB``       6      best-effort phase group that gives allocations
``DB``       6      best-effort phase group that receives them
``AB``       29     best-effort claim still to be moved, 1/256 word
===========  =====  ==========================================================

============  =====  =========================================================
Entry state   Bits   Meaning
============  =====  =========================================================
``DEF``       25     deficit, signed 16.8 in two's complement
``ACC``       19     excess words granted in the DBA cycle ``TAG``
``TAG``       4      DBA cycle tag of ``ACC``
``AGE``       8      frames since the last grant with the report-request flag
``OWED``      1      cut by a capacity or count limit in the last job
``PO``        6      phase offset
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
deficits nor the phases nor the resume indexes nor the quanta. An aborted job
writes nothing.

ONU enables
-----------

lr_asg keeps one copy of the ONU enable vector per port. At the rising edge
that samples ``frame_start`` of port ``p`` the copy of port ``p`` takes
``csr_onu_en`` as it was before that edge, so an enable write that completes
at the same edge is not seen. A map job started by FS(n) therefore uses the
enables in force at FS(n), as the ordering contract of the interface
specification states. The job reads the copy only in pass 1, which always ends
before CO(n) and so before FS(n+1).

In a map job, an allocation whose ONU is disabled (``OFF`` below) is treated
as an allocation with no fixed rate, no demand and no poll due. It receives
nothing, its ONU opens no burst, and its capacity goes to enabled ONUs. Its
state is updated like that of an idle allocation. A fallback-build job ignores
the enables, because emission filters the fallback map. Emission also filters
every map by the enables in force when it starts, so a map built before a
disable still loses the descriptors of the disabled ONU.

Frame budget and limits
-----------------------

A map job keeps these counters and three flags per ONU.

==========  ====================================  ================================
Counter     Start value                           Meaning
==========  ====================================  ================================
``CL``      ``CAP - NOBS x (H + 1)``              words left in the frame
``GL``      ``NGRANT - NOBS - 2 x NW``            descriptors left
``BL``      ``NBURST - NOBS - 2 x NW``            bursts left
``RS``      0                                     overheads reserved for sharing
                                                  bursts
``AL``      0                                     assured words not yet granted
``AD``      0                                     descriptors of assured grants
                                                  not yet granted
``HO``      0                                     overheads held for ONUs whose
                                                  assured grant is pending
``HB``      0                                     bursts held for those ONUs
==========  ====================================  ================================

``OPEN[o]`` is set when ONU ``o`` has a regular burst in the frame. ``RSV[o]``
marks an ONU whose overhead is reserved in ``RS``, and ``HOLD[o]`` an ONU whose
overhead and burst are held in ``HO`` and ``HB``. All three are clear at the
start of the job. ``REG(i)`` is the regular words granted to allocation ``i``
so far in the job and ``ANC(i)`` its anchored words.

Each window takes two descriptors and two bursts: its own descriptor, which
is a burst window of its own, and the continuation of a regular burst that is
split at it. ``NW`` is known only when the window check of lr_qwn ends, which
can be after pass 1 in a build with few allocations. The engine takes the
window terms off ``GL`` and ``BL`` when pass 2 starts, and a map job whose
check has not ended by then waits between the passes until it has. Pass 1
makes no check against them, so the result is the same.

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
       CL = CL - g - ohc ; GL = GL - nd ; BL = BL - nb
       if nb and RSV[o]:  RS = RS - OH(PROF)
       if nb and HOLD[o]: HO = HO - OH(PROF) ; HB = HB - 1
       OPEN[o] = 1 ; REG(i) = REG(i) + g
   cut = (g < w)

A burst overhead is thus charged when an ONU receives its first regular grant
of the frame, and a descriptor when an allocation receives its first regular
words. Every anchored grant is a burst of its own with its own overhead and
descriptor. An overhead that was reserved in ``RS`` or held in ``HO`` leaves
it when it is charged, so ``RS`` always holds the overheads of reserved ONUs
that have no burst yet, and ``HO`` and ``HB`` the overheads and bursts of the
ONUs marked in ``HOLD`` that have no burst yet.

The admission check reserves, besides the fixed words and the obstacles, the
assured rates of all valid allocations, one burst overhead for every ONU that
has a valid allocation, one burst for every ONU that can receive fixed or
assured words, a descriptor for every allocation that can receive fixed or
assured words and at least one for every such ONU (Configuration, section
"Admission rules"). It keeps nothing for quiet windows. lr_qwn accepts a
window only when the room that the committed table leaves holds the two
descriptors and two bursts that the engine takes off ``GL`` and ``BL`` for it
(Quiet windows, section "Window check"). The engine adds the rule that a poll or PLOAM grant may
take only what the assured wants leave (section "Pass 2"). With both, pass 2
never cuts an assured word of an admitted table.

Pass 1
------

Pass 1 reads entry ``i`` of bank ``b``, the demand of entry ``i`` and the asg
state of entry ``i``. An invalid entry gets nothing in any pass. For a valid
entry:

.. code-block:: text

   OFF = map job and ONU disabled in the port's enable copy
   FE  = 0 if OFF else F
   DM  = 0 if OFF else min(TM ? tme_demand : rpt_demand, 65535)
   if FE > 0 and SPREAD != 0:
     ANC = FE ; CL = CL - FE - S x OH(PROF) ; GL = GL - S ; BL = BL - S
   else if FE > 0:
     REG = FE ; GL = GL - 1
     if not OPEN[ONU]:
       OPEN[ONU] = 1 ; BL = BL - 1 ; CL = CL - OH(PROF)
       if HOLD[ONU]: HO = HO - OH(PROF) ; HB = HB - 1
     CL = CL - FE
   DL  = max(DM - FE, 0)
   AW  = min(DL, A, max(M - FE, 0))
   ACC0 = st.ACC if st.TAG == t else 0
   XR  = min(max(max(M - FE - A, 0) x NC - ACC0, 0), 65535)
   PA  = 1 if A > 0 and M > FE else 0
   PF  = map job and not OFF and LR_QF_PLOAM of qwn_p1_flags
   AL  = AL + AW
   if AW > 0 and REG == 0: AD = AD + 1
   if AW > 0 and not OPEN[ONU] and not HOLD[ONU]:
     HOLD[ONU] = 1 ; HO = HO + OH(PROF) ; HB = HB + 1

``DM`` is the report occupancy from lr_rpt, which has already been aged and
decremented by the grants of used maps, for a reporting allocation, and the
lr_tme estimate for a traffic-monitored one. ``DL`` is the demand left after
the fixed words, and ``AW`` the assured want. ``PA`` marks an allocation
whose assured rate leaves room for a poll word, and ``PF`` one that is owed a
PLOAM grant. When pass 1 ends, ``HO`` and ``HB`` hold the overheads and
bursts of the ONUs that have an assured want and no burst yet.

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

Pass 2 visits from ``R2``. For each valid entry it grants the assured want,
together with a PLOAM grant when the entry is owed one, or else a poll grant.
A PLOAM or poll grant is made only when it fits in what the assured wants of
the entries not yet granted leave:

.. code-block:: text

   nbx   = 1 if nb and not HOLD[ONU] else 0
   ndx   = 1 if REG == 0 and AW == 0 else 0
   FREE  = CL - OH(PROF) x nbx - AL - HO
   FITS(w) = FREE >= w and GL - AD >= ndx and BL - HB >= nbx

   PD  = (not TM) and (not OFF) and PI != 0 and (st.AGE + 1 >= PI)
   PLW = LR_PLOAM_WORDS if PF and XR >= LR_PLOAM_WORDS and FITS(LR_PLOAM_WORDS)
         else 0
   PW  = 1 if PD and PLW == 0 and REG == 0 and ANC == 0 and AW == 0
              and (XR >= 1 or PA == 1) else 0
   if AW > 0 or PLW > 0:
     g = guard(AW + PLW)
     AL = AL - AW
     if AW > 0 and REG == 0 before the grant: AD = AD - 1
   else if PW and FITS(1):
     g = guard(1)
   else:
     g = 0
   PP  = g if PW else 0
   PG  = (PP if XR >= 1 else 0) + PLW
   DL2 = max(DL - (g - PLW), 0)
   XR2 = XR - PG
   EXG = PG
   L   = min(DL2, XR2) if CLASS is 2 or 3 and WT != 0 else 0

``nb`` is the guard's burst term for the allocation (1 when ``OPEN[ONU]`` is
clear), and all terms are taken before the entry's own grant. ``AL``, ``AD``,
``HO`` and ``HB`` still contain the entry's own assured want, its descriptor
and its ONU's held overhead and burst, so ``nbx`` and ``ndx`` count only what
the entry needs beyond them. ``FREE`` is thus the words that the entry can
take beyond every pending assured want, the overheads of their ONUs included.

A PLOAM grant is ``LR_PLOAM_WORDS`` (12) words with the PLOAM flag, made in
the allocation's regular grant and so in its ONU's burst. It is made whole or
not at all, and only in pass 2. Its words are not demand, so they leave
``DL2`` alone, but they count as excess words against the maximum rate, so
the allocation needs 12 words of excess room ``XR``. An allocation whose
PLOAM grant does not fit in the frame gets none in this map, and lr_qwn
offers its request again to the next job (Quiet windows, section "PLOAM
requests"). You therefore send PLOAM requests to an allocation whose maximum
rate exceeds its fixed plus assured rate by at least 12 words per frame.

A request that no later job could grant is dropped instead. When pass 2 of a
map job visits index ``i`` with LR_QF_PLOAM set in its pass 1 flags, the
engine pulses ``asg_ploam_drop_valid`` for one cycle, with the port, the
index and a reason, when the first of these holds:

====== ==============================================================
Reason Condition
====== ==============================================================
0      ``VALID`` is 0
1      ``OFF``, the allocation's ONU is disabled in the job's enable copy
2      ``XR`` is below ``LR_PLOAM_WORDS``
====== ==============================================================

A flagged entry that passes all three and gets no PLOAM grant because
``FITS`` fails raises no drop. Pass 2 visits each index once, so the pulses
of a job come in visit order, at most one per cycle, and never in a
fallback-build job. A PLOAM grant carries
the report request like any grant of a reporting allocation, so it replaces
the poll grant.

A poll grant ``PP`` is one word. It counts as an excess word when the excess
room ``XR`` has one, and otherwise against the assured rate, which an
allocation with ``AW`` = 0 has not used in this frame. An allocation whose
maximum rate equals its fixed plus assured rate is therefore polled from its
assured rate. ``PG`` is the excess words of the poll and PLOAM grants. A
sharing allocation pays for them from its deficit, so they add nothing to its
share. ``L`` is the limit of a sharing allocation for the frame.

Pass 2 then predicts the sharing of both classes and balances the phase
groups. With the quantum ``Q`` of the allocation's class from the port state
(``QN`` or ``QB``) and the balance fields of that class (``SRC`` and ``DST``
below stand for ``SN`` and ``DN``, or ``SB`` and ``DB``):

.. code-block:: text

   PH   = HX(i) xor st.PO
   K    = 2^E - 1
   DUE  = (PH and K) == (f and K)
   EL   = (DUE or st.OWED) and L > 0
   CR   = DUE and L > 0
   PR   = floor(WT x Q / 256)
   CAPD = (L x 256 < PR)
   CLM  = 0 if CAPD else PR
   PO2  = st.PO
   if L > 0:
     NSH = NSH + 1
     if CR and not CAPD: W(class) = W(class) + WT
     if E == ME and (PH and K) == SRC and 0 < CLM <= ML(class):
       ML(class) = ML(class) - CLM
       PO2 = st.PO xor ((PH xor DST) and K)
     G(class, (HX(i) xor PO2) and K) += CLM, saturating at 2^30 - 1
     if not OPEN[ONU] and not RSV[ONU]:
       RSV[ONU] = 1 ; RS = RS + OH(PROF)
   if EL and CAPD:     LC(class) = LC(class) + L
   if EL and not CAPD: BK(class) = BK(class) + min(st.DEF - 256 x PG, L x 256)

``HX(i)`` is the home phase of index ``i`` (section "Service period"), ``PH``
its phase and ``K`` the mask of the ``E`` bits that count. ``EL`` marks an
allocation that may be served in this frame, ``CR`` one that is credited with
a quantum in this frame, and ``CAPD`` one that is predicted capped. ``PR`` is
the credit that the allocation would receive with the last quantum and
``CLM`` its claim, which is that credit for an allocation predicted uncapped
and zero for one predicted capped. ``OPEN`` is read after the
allocation's own pass 2 grant. ``W`` is the weight of the credited
allocations predicted uncapped, ``LC`` the limits of the eligible allocations
predicted capped, ``BK`` the signed credit already banked by the eligible
allocations predicted uncapped (in 1/256 word), ``NSH`` the number of sharing
allocations with a limit and ``G(class, j)`` the claim of phase group ``j``
(section "Phase balancing"). ``ML`` starts the pass at ``AN`` and ``AB`` of
``st``. ``PO2`` is the phase offset that pass 4 writes. A moved allocation
keeps its deficit, is served in this frame by its old phase and counts in its
new group.

Every ONU with a sharing allocation that has a limit reserves one overhead,
whether the allocation is due or not, unless the ONU already has a burst. The
words that a frame leaves for sharing are therefore the same in every frame
of the service period, whichever phase group is due, and a reserved overhead
that no burst uses is left unused.

The first entry in visiting order with ``cut`` set becomes the new ``R2``.
When no entry is cut, the new ``R2`` is ``(R2 + 1) mod 1024``.

After pass 2 the engine finds ``EF``, the smallest ``e`` from 0 to 6 with
``2 x NSH <= max(GL, 0) x 2^e`` (6 when there is none), and ``EH``, the
smallest ``e`` with ``4 x NSH <= max(GL, 0) x 2^e`` (6 when there is none).
The new service period exponent is ``EF`` when ``EF >= E``, and ``min(E,
EH)`` otherwise. ``E`` thus grows as soon as the sharing allocations need
it, but falls only when half of the descriptors would still be spare, so a
few poll grants or owed allocations in one frame do not switch the period
back and forth.

Quanta
------

lr_asg does not use this section, which Sharing in rounds replaces. It
describes the phase-group mode of the reference model.

The quantum of a class is a 16.16 share per weight unit, that is an integer
in units of 1/65,536 word, computed by an iterative restoring divider.

.. code-block:: text

   SC  = max(CL - RS - LC(class), 0)
   if W(class) == 0: Qn = 0 ; Mn = 0
   else:
     N  = min(max(SC x 65536 - BK(class) x 256 + Mprev, 0), 2^32 - 1)
     Qn = floor(N / W(class))
     Mn = N - Qn x W(class)

For the non-assured class ``CL`` and ``RS`` are taken after pass 2 and
``Mprev`` is ``MN``. For the best-effort class they are taken after pass 3 and
``Mprev`` is ``MB``. ``Qn`` and ``Mn`` become the new ``QN`` and ``MN`` (or
``QB`` and ``MB``). ``SC`` is the share of the class in the frame, in words.
The banked credit of the eligible allocations, fractions and debts included,
is taken off first, so after the pass has credited them the eligible
allocations hold ``SC`` words of credit to within ``n / 128`` words, where
``n`` is their number. The remainder ``Mn`` is below ``W`` and so below one
word for every 256 weight units. It is carried into the next frame's
division.

Whatever the non-assured pass leaves is shared by the best-effort pass.

Passes 3 and 4
--------------

lr_asg does not use this section, which Sharing in rounds replaces. It
describes the phase-group mode of the reference model.

Pass 3 visits from ``R3`` and shares ``QN`` (the new one) among class 2. Pass 4
visits from ``R4`` and shares ``QB`` among class 3. Each pass keeps a signed
rounding carry ``C``, which starts at 0, and the share words left ``SL``,
which start at the pass's ``SC``. For each valid entry of the pass's class
with ``WT`` not zero:

.. code-block:: text

   CRD = floor(WT x Q / 256) if CR else 0
   D1  = clamp(st.DEF - 256 x PG + CRD, -2^24, 2^24 - 1)
   T   = C + D1
   RR  = floor((T + 128) / 256)
   if not EL:   w = 0
   else if CAPD: w = L
   else:        w = min(max(RR, 0), L, SL)
   g   = guard(w)
   TR  = EL and not CAPD and SL < min(max(RR, 0), L)
   if EL and not CAPD:
     SL = SL - g
     C  = T - 256 x RR
   if g == L and (not EL or CAPD or L < RR): D2 = 0
   else: D2 = clamp(D1 - 256 x g, -2^24, 2^24 - 1)
   OWED2 = EL and cut
   EXG = EXG + g

``PG`` is the entry's poll and PLOAM words of pass 2 that count as excess. ``floor`` rounds towards minus
infinity, also for negative values, so the
carry ``C`` always lies from -128 to 127. The deficit grows by ``CRD`` in each
frame in which the allocation is credited and saturates at 2^24 - 1 (65,535
255/256 words). An eligible allocation predicted uncapped is granted its
deficit plus the carry of the allocations visited before it, rounded to the
nearest word. When it takes exactly that, its deficit keeps the difference of
the carry after and before it, which lies above -256 and below 256. The
rounding errors of one pass therefore never add up, and the words granted by
the pass equal the credit it distributes to within half a word. A grant
limited by ``L`` ends the allocation's credit and debt, so idle allocations
bank nothing. A grant cut by the share words left (``TR``) or by a capacity or
count limit keeps its credit up to the saturation bound. Only a cut by a
capacity or count limit makes the allocation owed, so it is served in the
next frame. An allocation cut by ``SL`` waits for its next due frame.

A class 2 allocation that is eligible and predicted capped takes its limit
from ``LC``, which the quantum has already set aside, and leaves ``SL``
alone.

The first entry in visiting order with ``EL`` set and ``cut`` or ``TR`` set
becomes the new ``R3`` (``R4``), otherwise the index is advanced by one as in
pass 2.

Service period
--------------

lr_asg does not use this section, which Sharing in rounds replaces. It
describes the phase-group mode of the reference model.

At the grant limit not every sharing allocation can be served in every frame.
A sharing allocation is therefore due once per service period ``P = 2^E``, in
the frames whose low ``E`` bits equal the low ``E`` bits of its phase ``PH``.
Only the due allocations are credited, and the share of the class in the
frame is divided among them by weight, so an allocation's credit per period
depends on the weight of the phase group that shares its frames. ``E`` is
chosen from the last used map so that the sharing allocations with a limit,
divided by ``P``, take at most half of the descriptors that passes 1 and 2
left. The other half absorbs uneven phase groups and allocations that are
owed. An allocation that a capacity or count limit cut is owed and is served
in the next frame whether due or not, the resume index puts it first in the
visiting order, and its banked credit is taken off the class words before the
quantum is formed.

The phase of allocation ``i`` is ``PH = HX(i) xor PO``. The home phase
``HX(i)`` is the low six bits of ``i[6:0] xor {0000, i[7], i[8], i[9]}``, that
is the low seven index bits with index bits 9, 8 and 7 added (exclusive or)
into bits 0, 1 and 2, of which bit 6 is dropped. Index bits that a reduced
build does not have are zero. The phase offset ``PO`` is zero after reset, so
every allocation starts in its home phase, which gives phase groups of equal
size and spreads tables whose weights follow the index evenly.

With saturated demand, the words granted to a class in a frame lie between
``SC - ceil((n + 64) / 128)`` and ``SC``, where ``n`` is the number of
eligible allocations of the class. Saturated means here that every sharing
allocation of the class has a limit above its credit, so that none is
predicted capped, and that no count limit cuts. Neither the fractions of the
deficits nor the carried remainder hold back any word, because a deficit
fraction is granted as soon as the rounding carry makes it a word and the
remainder is below one word per 256 weight units. With 200 eligible
allocations, for example, every frame grants at least ``SC - 3`` words.

Phase balancing
---------------

lr_asg does not use this section, which Sharing in rounds replaces. It
describes the phase-group mode of the reference model.

A phase group is the set of sharing allocations of one class with equal low
``E`` bits of the phase. The frames of a group share the class words left
after the limits of its capped allocations, so each group's uncapped members
receive a share that is off by the ratio of their group's load to the mean.
The engine therefore balances the groups of each class by their load, which
is the claim of their uncapped members (weight times quantum) plus the limits
that their capped members take when the group is due.

Pass 2 adds every claim into the claim ``G(class, j)`` of the allocation's
group ``j`` after any move, so ``G`` measures the groups as the next job will
find them. The limits of capped allocations depend on how long ago their
group was served, so they are measured only when the group is due. Each port
keeps a capped-load table ``CG(class, j)`` of 64 entries per class, with
``CG.V`` (26 bits, words) and ``CG.E`` (3 bits). Every map job that finishes,
whether its map is used or not, writes ``CG(class, f and K)`` with ``V =
LC(class)`` and ``E = E``. An aborted job writes nothing and a fallback-build
job does not touch the table. The table is zero after reset.

The load of group ``j`` is

.. code-block:: text

   GL(class, j) = G(class, j) + 256 x LC(class)          when j == (f and K)
                  G(class, j) + 256 x CG(class, j).V     when CG(class, j).E == E
                  G(class, j)                            otherwise

where ``CG`` is read before the job's own write. After pass 2 the engine
finds, for each class, among the groups ``j`` from 0 to ``P - 1`` of the
job's own ``E``:

.. code-block:: text

   s    = the lowest j with the largest GL(class, j)
   d    = the lowest j with the smallest GL(class, j)
   DIFF = GL(class, s) - GL(class, d)
   T    = floor(GL(class, s) / 4096)
   AMT  = min(floor((DIFF - T) / 2), 2^29 - 1) if DIFF > T else 0

The new port state takes ``s``, ``d`` and ``AMT`` as ``SN``, ``DN`` and
``AN`` (``SB``, ``DB`` and ``AB`` for the best-effort class), and ``ME``
takes the job's ``E``. The next job moves allocations of group ``s`` with a
positive claim to group ``d``, in its pass 2 visiting order, as long as the
claim fits in what is left of ``AMT``. Allocations predicted capped claim
nothing and never move, so the capped loads in ``CG`` stay valid. A job moves
nothing when its ``E`` differs from ``ME``, because the groups of another
period are different sets. A move is written in ``PO`` of the pending copy, so
a discarded map moves no allocation.

Each move takes from the heaviest group at most half of its lead over the
lightest, so it lowers the spread of the group loads. With a static table and
saturated demand the claims are the weights scaled by one quantum, every move
lowers the sum of the squared group weights, and the moves stop after a
finite number of jobs. The groups then stay as they are and service is
strictly periodic. The threshold ``T`` keeps the rounding of the quantum from
one job to the next from moving an allocation back and forth when capped
loads are mixed in. When the moves have stopped, no group load exceeds the
lightest by more than ``T`` plus twice the smallest claim of the heaviest
group.

An allocation that moves is credited once more or once less than its period
would give in a window that contains the move, because the gap between its
last due frame in the old group and its first in the new one lies between 1
and ``2P - 1`` frames. That is the cost of a move while the table settles, and
the reason why no phase may move once it has.

The scheme can still miss the share in these cases:

* The burst limit binds. ``E`` is sized on descriptors only, so allocations of
  many ONUs can still be cut by ``BL``, and a cut allocation is served late.
* ``E`` changes, or the table or the demand changes so that allocations move.
  An allocation whose phase moves can wait up to the old plus the new period,
  and owed allocations are served late until the backlog has drained.
* Fewer than 32 descriptors are left after pass 2, so even ``P = 64`` does not
  fit.
* The demand changes faster than one frame of quantum prediction. An
  allocation wrongly predicted capped or uncapped takes more or less than its
  share until the next frame corrects the quantum.
* A measurement window of a few periods meets the deficits at both of its
  ends. Every deficit lies between -1 and +1 word, so an allocation's words
  over any window differ from its credit by less than two words, which is
  more than 0.5% of a share below 400 words.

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
``PO``        ``PO2`` of pass 2
============  ==========================================================

The new port state is ``R2``, ``R3``, ``R4`` and ``E`` as found above, the
quanta and remainders of both classes, and the balance fields of both
classes.

Integer widths
--------------

Every value is held wide enough that no rule above overflows.

==============================  =====  ==================================
Value                           Bits   Note
==============================  =====  ==================================
``CL``                          28     signed
``GL``, ``BL``, ``AD``          16     signed
``HB``                          16
``AL``                          26
``RS``, ``HO``                  17
``DM``, ``DL``, ``AW``, ``L``   16
``XR``                          16
``ACC``, ``ACC0 + EXG``         19
``W``                           18
``LC``                          26
``BK``                          36     signed
``NSH``                         11
``WT x Q``                      40
``PR``, ``CRD``                 32
``CLM``                         24
``G``                           30
``GL(class, j)``                35
``N``, ``Qn``                   32
``D1``, ``D2``                  25     signed
``C``                           9      signed
``SL``                          16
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
              assured, PLOAM, poll, non-assured and best-effort words
ANCHOR        ``ANC``, the fixed words of a spread allocation
SPREAD        ``SPREAD`` when ``ANC`` is above zero, otherwise 0
RREQ          1 for a reporting allocation, 0 for a traffic-monitored one
PLOAM         1 when pass 2 made the allocation's PLOAM grant, whose words
              ``SIZE`` includes
WINDOW        0, because lr_bpl writes the window descriptors itself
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
   * - fs
     - in
     - the ``frame_start`` strobe of each port, as sampled at the block's
       pins, which latches the port's copy of the ONU enables
   * - csr_onu_en
     - in
     - the ONU enable vector of every port from lr_csr
   * - qwn_p1_flags
     - in
     - LR_QF_PLOAM for the allocation read, LR_P1_LAT cycles after
       asg_p1_rd like the configuration entry
   * - qwn_job_win_count
     - in
     - the window count ``NW`` of the job, taken when pass 2 starts
   * - qwn_job_win_valid
     - in
     - high once the window check of the job has ended. A map job does not
       start pass 2 before it is high
   * - asg_ploam_drop_valid, asg_ploam_drop_port, asg_ploam_drop_alloc,
       asg_ploam_drop_reason
     - out
     - one-cycle pulse with ``LR_PORT_W``, ``LR_ALLOC_W`` and 2 bits, a
       PLOAM request that pass 2 drops (section "Pass 2")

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
guard is the only loop of a pass that closes within one cycle. The sharing
passes follow Sharing in rounds, section "Implementation".

A map job that starts a round takes 4,779 cycles from job_start to
asg_job_done when lr_bpl is free, as printed by the unit test asg_directed_vl
(``make test TESTS=asg_directed_vl``).

After reset the engine clears the state table of every port (1,024 cycles)
before it raises asg_init_done.
