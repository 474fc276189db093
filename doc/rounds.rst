Sharing in rounds
=================

The engine shares the non-assured and best-effort words of a port by the
rules below, and the reference model follows them in its rounds mode.

Each port shares its non-assured and best-effort words in rounds of
``P = 2^E`` frames. In the first frame of a round every active sharing
allocation is credited its whole share of the round at once, and the round
then pays the credits in one lap over the port's ONUs in a fixed lap order,
so that the sharing allocations of an ONU pay one burst overhead per round.
A lap that ends pays every saturated allocation exactly its weight times the
round's quantum, wherever the lap reaches it, so over whole rounds the
saturated allocations of a class receive words in proportion to their
weights.

A few allocations do not fit one payment per round and are served in every
frame outside the lap: those whose maximum rate caps them below their share,
and those whose round credit would not fit in their DBA-cycle room or would
take a deficit past half of its bound.

What the rounds replace
-----------------------

The rounds replace these parts of the Assignment document:

* in section "Passes", the resume indexes of passes 3 and 4, their work in
  the pass table and the places of the divisions (passes 3 and 4 visit the
  indexes from 0 to 1,023, and sections "Pool and quanta" to "Pass 4" below
  give their work and the divisions);
* in section "Notation", the 16.16 format of the quantum, because the
  quanta below are 22.8;
* in section "State", the port fields ``R3``, ``R4``, ``QN``, ``QB``,
  ``MN``, ``MB``, ``ME``, ``SN``, ``DN``, ``AN``, ``SB``, ``DB`` and ``AB``,
  the entry fields ``OWED`` and ``PO``, the meaning of ``E`` and the flops
  that hold the port state (section "Implementation" below);
* in section "Frame budget and limits", the list of the counters and the
  three flags per ONU, to which the rounds add the reserves ``RS(2)`` and
  ``RE`` and the flags ``RSV2``, ``EVF`` and ``MEM``;
* in section "Pass 2", everything from "Pass 2 then predicts the sharing"
  to the end of the section except the rule for the new ``R2``, that is the
  phase, the due and owed tests, the claims, the moves and the choice of
  ``E`` (the reservation of ``RS`` stays, in section "Pass 2 sharing terms"
  below);
* sections "Quanta", "Passes 3 and 4", "Service period" and "Phase
  balancing", with the capped-load table ``CG`` and the group claims ``G``;
* in sections "New state", "Integer widths" and "Implementation", the lines
  of the fields and values above.

Everything else in the Assignment document stands: the order of the passes,
the rest of the notation, the two-phase state with ``WROTE`` and ``APPLY``,
the ONU enables, the frame budget and the guard, pass 1, pass 2 up to its
sharing prediction and its rule for the new ``R2``, the grant records, the
fallback-build job and the job interface.
The symbols of that document (``CL``, ``GL``, ``BL``, ``RS``, ``OPEN``,
``REG``, ``DL2``, ``XR2``, ``L``, ``PG``, ``EXG`` and the rest) keep their
meaning here.

Notation
--------

All quantities are integers. A deficit, a credit and a quantum are in units
of 1/256 word. For a value ``x`` in that unit:

.. code-block:: text

   wh(x)   = max(floor(x / 256), 0)        whole words, zero for a debt
   frac(x) = x - 256 x floor(x / 256)      0 to 255, also for a negative x

``floor`` rounds towards minus infinity. ``a mod b`` is 0 to ``b - 1``, also
for a negative ``a``. The job carries the frame number ``f`` (``job_frame``,
the frame number latched after FS(n)) and the bank ``b``. ``NONU`` is the
build's ONU count (256) and ``NC`` the DBA cycle length of bank ``b``. The
job of FS(n) builds the map of frame n+1, and the rounds count frames by the
job's ``f``, so a round of ``P`` frames starting at ``f`` = n carries the maps
of frames n+1 to n+P.

A sharing entry is a valid entry of class 2 or 3 with ``WT`` above zero. For
a sharing entry of ONU ``o`` and class ``c``:

.. code-block:: text

   MX = max(M - F - A, 0)        excess words per frame
   RM = MX x NC                  DBA-cycle room

``MX`` is the maximum less the fixed and assured rates, because assured
words are granted in pass 2 and are no part of the share.

State
-----

The rounds keep the following port state, with base and pending copies that
follow the apply rule of the Assignment document (section "State"). All
fields are zero after reset.

===========  =====  ============================================================
Port state   Bits   Meaning
===========  =====  ============================================================
``R2``       10     resume index of pass 2
``E``        3      exponent of the round in progress, ``P = 2^E``
``XF``       3      exponent that the lap needs, largest asked since the
                    last change of ``E``
``XH``       3      exponent at which half the room would do, largest asked
                    in the round
``RV``       1      a round has been started since reset
``RB``       1      configuration bank of the job that wrote the state
``RF``       16     frame number of the first frame of the round in progress
``RA``       22     sharing words of the round in progress so far
``LS``       8      lap position at which the lap of the round in progress
                    started
``LD``       9      ONUs that the lap has passed, 0 to ``NONU``
``CUT``      1      the ONU at the cursor was cut in the last frame
``QN``       30     non-assured quantum of the round, 22.8
``QB``       30     best-effort quantum of the round, 22.8
===========  =====  ============================================================

The lap visits the ONUs in lap order. The lap position of ONU ``o`` is
``LP(o)``, the ONU index with its ``log2(NONU)`` bits reversed (bit 0
becomes bit 7 at 256 ONUs), and the ONU at lap position ``k`` is
``LP(k)`` too. The lap cursor is position ``(LS + LD) mod NONU``. The lap
has ended when ``LD`` is ``NONU``, and ONU ``o`` is still unpaid in the round
when ``(LP(o) - LS) mod NONU >= LD``.

The reversed order puts ONUs of distant indexes next to each other, so that a
table whose weights or allocation counts follow the ONU index (a heavy and a
light half, for example) gives every frame of the round a similar mix. In ONU
order such a table makes one frame of the round run out of descriptors long
before its words.

Each entry keeps:

============  =====  =========================================================
Entry state   Bits   Meaning
============  =====  =========================================================
``DEF``       25     deficit, signed 16.8, as in the Assignment document
``ACC``       19     as in the Assignment document
``TAG``       4      as in the Assignment document
``AGE``       8      as in the Assignment document
``KIND``      2      how the round serves the entry: 0 ``NONE``, 1 ``LAP``,
                     2 ``CAP``, 3 ``BIG``
``LIM``       1      the entry is a ``LAP`` or ``CAP`` entry credited its
                     demand in this round
============  =====  =========================================================

``KIND`` and ``LIM`` are decided in the round's first job and kept until
the next round starts. ``NONE`` entries are not credited in the round,
``LAP`` entries are paid by the lap, and ``CAP`` and ``BIG`` entries form the
every-frame set.

A map job also keeps a per-ONU want RAM, one word per ONU, which is cleared
(or marked unwritten) at the start of every job:

============  =====  =========================================================
Field         Bits   Meaning
============  =====  =========================================================
``WS(2)``     26     lap want of the ONU's non-assured entries, words
``WS(3)``     26     lap want of the ONU's best-effort entries, words
``ND(2)``     11     descriptors that the non-assured wants need
``ND(3)``     11     descriptors that the best-effort wants need
``WL(2)``     26     part of ``WS(2)`` that limited entries want
``WL(3)``     26     part of ``WS(3)`` that limited entries want
``PRF``       2      burst profile of the ONU
============  =====  =========================================================

The lap-member flag ``MEM`` of each ONU (section "Period choice") is a flag
of the job beside ``OPEN`` and ``RSV``, clear at the start of every job, and
is kept in the ONU flag RAM (section "Implementation").

Round start
-----------

A map job starts a round unless the round of its state is still running.
With ``st`` the current state of the job (the base or pending copy, as
``APPLY`` selects):

.. code-block:: text

   RUNNING = st.RV and st.RB == b and ((f - st.RF) mod 65536) < 2^st.E
   RSTART  = not RUNNING

   if RUNNING:
     EJ = st.E ; RF = st.RF
   else:
     EJ = st.E
     if st.XF > st.E and f mod 2^(st.E + 1) == 0: EJ = st.E + 1
     if st.XF < st.E and st.XH < st.E and f mod 2^st.E == 0: EJ = st.XH
     RF = f - (f mod 2^EJ)
   ONTIME = RSTART and st.RV and st.RB == b
            and ((f - st.RF) mod 65536) == 2^st.E and f mod 2^EJ == 0
   P  = 2^EJ
   FL = P - ((f - RF) mod 65536)

``EJ`` is the job's exponent and ``FL`` the frames left in the round, the
job's own frame included. In ordinary operation a round starts in every job
whose frame number is a multiple of ``P``, and ``ONTIME`` is set. A round
also starts in the first job after reset (``RV`` clear), in the first job
that uses a new configuration bank (``RB`` differs from ``b``), and in the
first job after a round whose state was lost to discarded maps. Such a
round is late: it keeps the alignment of ``RF`` and has fewer than ``P``
frames.

``P`` rises by one step at a round start whose frame number is a multiple of
the doubled ``P``, and falls to ``2^XH`` at a round start whose frame number
is a multiple of ``P``. The rule does not ask whether the round is on time,
so a late round that starts at such a frame changes ``P`` too, and a late
round that starts between them keeps ``P``.

``P`` divides 64 x ``NC`` for every DBA cycle length, so a window of 64 DBA
cycles holds ``64 x NC / P`` rounds' worth of frames. A round and a DBA cycle
start together only when the alignments allow it (with ``NC`` = 3 and ``P`` =
4 in every third round), so a window is taken from a DBA-cycle boundary.
While ``P`` stays the same and the lap ends in every round, each allocation
is paid at the same frame of every round, and a window of 64 DBA cycles pays
it exactly ``64 x NC / P`` times whatever its phase to the rounds: the frames
that the window cuts off the first round are the ones that it adds from the
last.

Period choice
-------------

Every map job measures the room that the lap has in its frame and records
the exponent that it asks for in ``XF`` and ``XH`` of its pending state. The
next round start uses ``XF`` and ``XH`` of the state that it applies, so the
measurement comes from the used maps of the round.

In pass 3, an entry is a lap member when it is a sharing entry with ``L``
above zero and ``KIND``, after the ``BIG`` test of pass 3, neither ``CAP``
nor ``BIG``. In visiting order:

.. code-block:: text

   if member:
     if REG == 0: NDL = NDL + 1
     if not MEM[ONU]:
       MEM[ONU] = 1
       if not OPEN[ONU]: NBL = NBL + 1

``REG`` and ``OPEN`` are read as they stand when pass 3 visits the entry.
``NDL`` is thus the descriptors and ``NBL`` the bursts of one lap. The scan
also counts ``NDW`` and ``NBW``, the descriptors and bursts of the ONUs that a
whole frame of lap words would pay, and sets ``FULL`` when the lap still has
ONUs beyond them (section "Lap scan"). When the scan ends, with ``GL`` and
``BL`` after the every-frame grants of pass 3 and ``NW`` the windows of the
job:

.. code-block:: text

   GR  = max(GL + 2 x NW - 1, 0)
   BR  = max(BL + 2 x NW - 1, 0)
   NDX = max(NDL, P x NDW) if FULL else NDL
   NBX = max(NBL, P x NBW) if FULL else NBL
   EF  = smallest e in 0..6 with NDX <= 2^e x GR and NBX <= 2^e x BR, else 6
   EH  = smallest e in 0..6 with 2 x NDX <= 2^e x GR and 2 x NBX <= 2^e x BR,
         else 6
   EC  = min(floor(log2(PM)), 6), or 6 when no entry sets PM

   if RSTART: XF = max(st.XF if st.XF > EJ else 0, EF) ; XH = EH
   else:      XF = max(st.XF, EF) ; XH = max(st.XH, EH)
   if RSTART and ((W(2) > 0 and A2 + DS < W(2)) or
                  (W(2) == 0 and W(3) > 0 and A3 + DS < W(3))):
     XF = max(XF, EJ + 1) ; XH = max(XH, EJ + 1)
   if RSTART and ((W(2) > 0 and not F2 and QN < 2) or
                  (W(2) == 0 and W(3) > 0 and A3 < 256 x (RX + LT(3)) + 2 x W(3))):
     XH = max(XH, EJ)
   XF = min(XF, EC) ; XH = min(XH, EC)

The one descriptor and one burst taken off ``GR`` and ``BR`` are the split of
the ONU at which a frame runs out. The window terms are added back so that a
round's first frame, which alone can hold windows, asks for the same period
as the others. ``NDX`` and ``NBX`` are the counts of one lap, either on
average or at the density of this frame's part of the lap, whichever is
larger, because a lap that fits on average still leaves words unused in a
frame whose ONUs have many descriptors per word.

``XF`` keeps the largest ask of the round, and keeps an ask above ``E``
across round starts until ``P`` has risen to it one step at a time. ``XH``
keeps the largest ask of the round at which half of the room would do, so
``P`` falls only when every frame of the round would still fit in half of
its descriptors and bursts.

A class with weight whose pool is below its weight asks for a longer round,
because its quantum is zero whatever the division and only a longer round
holds enough words for it. The pool is taken with the whole words that the
deficits carry added back (``DS``), so a round whose pool the carried words
of an unended lap have emptied does not ask. Best effort beside a
non-assured class with weight is left out, because its quantum is zero
whenever non-assured takes the whole pool. Best effort beside non-assured
limits asks like any other class: a round of one frame cannot pay the
overheads of the ONUs that only best effort holds when the words above the
limits do not cover ``RX``, and a round of several frames pays each of them
once. A round whose class with weight would be left a zero quantum by half
its period keeps its period: the non-assured quantum is below 2, or the
best-effort share is below twice its weight above the reserve and limits that
a half round would still carry. Without that hold, ``XH`` would let ``P``
fall back in the next round and the class would lose every other round.

``PM`` is the smallest poll interval ``PI`` (not zero) of the reporting
sharing entries with ``L`` above zero, found in pass 2. ``P`` never rises
above it, because a lap member whose payments lie further apart than its
poll interval is polled between them, and the polls of every member cost
more descriptors and bursts than the longer round saves. A poll frame would
then ask for a still longer round.

Pass 2 sharing terms
--------------------

Pass 2 follows the Assignment document up to its grants and ``L``. For every sharing entry it
then forms the entry's deficit before sharing and reserves the overhead of
its ONU:

.. code-block:: text

   D0 = clamp(st.DEF - 256 x PG, -2^24, 2^24 - 1)
   LR = min(DL2, RM)
   LC = min(LR, P x MX, 32767)
   DZ = frac(D0) if RSTART and LR == 0 else D0
   if L > 0 and not TM and PI != 0: PM = min(PM, PI)

It then reserves the overhead of the entry's ONU once, with ``KIND`` and
``LIM`` of the entry as the job has them (decided below in a round's first
job, ``st.KIND`` and ``st.LIM`` in the others):

.. code-block:: text

   EV = L > 0 and ((KIND == CAP and not LIM) or KIND == BIG)
   if EV and not OPEN[ONU] and not EVF[ONU]:
     EVF[ONU] = 1 ; RE = RE + OH(PROF)
     if RSV[ONU]:  RSV[ONU] = 0 ; RS = RS - OH(PROF)
     if RSV2[ONU]: RSV2[ONU] = 0 ; RS(2) = RS(2) - OH(PROF)
   if L > 0 and not EV and not OPEN[ONU] and not EVF[ONU] and not RSV[ONU]:
     RSV[ONU] = 1 ; RS = RS + OH(PROF)
   if L > 0 and not EV and class 2 and not OPEN[ONU] and not EVF[ONU]
            and not RSV2[ONU]:
     RSV2[ONU] = 1 ; RS(2) = RS(2) + OH(PROF)

``OPEN`` is read after the entry's own pass 2 grant. ``RS``, ``RS(2)`` and
``RE`` serve only section "Pool and quanta". ``RE`` holds the overheads of
the ONUs that an every-frame entry opens in every frame of the round (a
``CAP`` entry without a limit, or a ``BIG`` entry), and ``RS`` those of the
other ONUs whose sharing allocations have no burst after pass 2, which the
lap opens once a round. ``RS(2)`` holds those of the ``RS`` ONUs that hold an
active non-assured allocation, so ``RS(2)`` is never above ``RS``. ``RSV2``
and ``EVF`` are flags of the ONU beside ``RSV``, cleared with it at the
start of the job, and the guard releases an ONU from ``RS(2)`` and ``RE`` as
it does from ``RS``:

.. code-block:: text

   if nb and RSV2[o]: RS(2) = RS(2) - OH(PROF)
   if nb and EVF[o]:  RE = RE - OH(PROF)

A limited ``CAP`` entry is reserved in ``RS`` like a lap entry, because its
credit drains within the round and its bursts stop when it does.

In a round's first job pass 2 also classifies every sharing entry and sums
the terms of the pool. ``Qc`` is ``st.QN`` for class 2 and ``st.QB`` for
class 3, that is the quantum of the previous round:

.. code-block:: text

   CRP = WT x Qc
   if LR == 0:
     KIND = NONE
   else if DZ >= 2^23:
     KIND = LAP ; LZ = 1
   else if 256 x DL2 < CRP and DL2 <= RM:
     KIND = LAP ; LM = 1 ; LT(c) = LT(c) + LC ; WM(c) = WM(c) + WT
   else if 256 x MX x P < CRP and P > 1 and DL2 < min(P x MX, 65535):
     KIND = CAP ; LM = 1 ; CT = CT + DL2
   else if 256 x MX x P < CRP and P > 1:
     KIND = CAP ; CT = CT + P x min(MX, LR)
   else if 256 x MX x P < CRP:
     KIND = LAP ; LM = 1 ; LT(c) = LT(c) + LC ; WM(c) = WM(c) + WT
   else if CRP > 256 x RM or CRP >= 2^23:
     KIND = BIG ; W(c) = W(c) + WT
   else:
     KIND = LAP ; W(c) = W(c) + WT
   DS = DS + DZ - frac(DZ)

``LR`` is the entry's demand within the room of a whole DBA cycle. The
classification uses it rather than ``L``, because ``L`` also holds the room
left in the current cycle: an allocation whose cycle room is spent in the frame
of a round start, but comes back in the next cycle inside the round, is still
active and is credited. ``CRP`` is the credit that the entry would get at the
previous quantum. An entry with ``LM`` set is predicted limited and is credited
its limit instead of a share: its demand is below its credit and one payment
can take all of it, or at ``P`` = 1 its excess rate is below its credit. The
demand test comes first, so that an allocation with little demand is paid once
a round whatever its maximum, and does not take a descriptor in every frame. A
``CAP`` entry is predicted capped, because its excess rate is below its share
of one frame while its demand is not. A ``CAP`` entry with ``LM`` set is
limited as well: its demand would drain within the round at its excess rate,
so it is credited that demand once and granted at most its excess rate in
each frame until the credit is spent. A ``BIG`` entry has a round credit that
exceeds its DBA-cycle room or reaches half of the deficit bound (2^23 is 32,768
words), and shares by weight, so a demand-limited allocation of large weight is
never ``BIG``: it would keep the weight of the whole pool in ``W(c)`` and leave
its words unused. ``BIG`` applies at every ``P``, because at ``P`` = 1 a credit
can be a whole frame of 38,880 words, which a deficit carried from the frame
before would take past the bound. At ``P`` = 1 only the test on half of the
bound can hold, since a credit above the DBA-cycle room has an excess rate
below the credit. A limited ``LAP`` entry is credited ``LC``, its demand
within the room of ``P`` frames at its excess rate, or less when the limits
of its class fail (section "Pool and quanta"). When the round is
shorter than the DBA cycle, ``LR`` can hold the room of the whole cycle,
which the entry's limit lets one frame pay, and a credit of ``LR`` in every
round would give a capped allocation its whole DBA-cycle room and take that
room off the pool in every round of the cycle, although only one of them can
pay it. When ``P`` is at least ``NC``, ``P x MX`` is at least ``RM`` and
``LC`` is ``min(LR, 32767)``. An entry with ``LZ`` set already holds half of
the deficit bound, because the lap has not reached it for a while, and it is not
credited in this round, whatever its kind would otherwise be. The test comes
ahead of the limited cases, because a limited entry whose ONU the lap does
not reach (one cut in every frame, for example) would otherwise be credited
its demand again in every round. ``LC`` is at most 32,767 words, so that
together with a deficit below 2^23 it stays below the bound.

``LM`` and ``LZ`` are flags of the job, clear unless set here, and ``LIM``
is ``LM`` of a ``LAP`` or ``CAP`` entry. ``W(c)`` is the
weight of the entries that share the class by weight, ``BIG`` entries included.
``CT`` is what the capped entries will take in the round: a limited one its
demand, which its credit bounds, and any other one its present limit in every
frame. A capped entry reserved at its excess rate whose backlog drains inside
the round would take less and leave the rest of its reservation unused, and
one reserved at its backlog and granted its excess rate would take the words
that arrive inside the round as well and shorten the lap of every round.
``LT(c)``
is the credits of the limited ``LAP`` entries of class ``c`` and ``WM(c)``
their weight, ``LT`` is ``LT(2) + LT(3)``, and ``CAP`` entries are in neither
sum. ``DS`` is the whole words that the deficits of the sharing entries hold,
debts included. The fractions are lent to the round: no lap pays a fraction,
so a pool that took them off would leave about half a word per saturated
entry unused in every round, and with equal weights the fractions would be
equal and no entry would reach a whole word. With the fractions lent, the
credits of a round add up to ``R`` and the fractions, and whole-word grants
pay them as each fraction crosses a word. After reset
``st.QN`` and ``st.QB`` are zero, so the first round credits every active entry
by weight.

An entry that is not a sharing entry has ``KIND`` ``NONE``. In a job that
does not start a round, ``KIND`` and ``LIM`` are ``st.KIND`` and ``st.LIM``
and pass 2 makes no sums.

Pool and quanta
---------------

In a round's first job the engine forms the pool after pass 2 and divides it
before pass 3. ``R`` is the sharing words of the previous round:

.. code-block:: text

   if ONTIME and EJ >= st.E: R = max(st.RA x 2^(EJ - st.E) - RS(2) - P x RE, 0)
   else if ONTIME:           R = max(floor(st.RA / 2^(st.E - EJ)) - RS(2) - P x RE, 0)
   else:                     R = max(FL x max(CL - H, 0) - RS(2) - FL x RE, 0)

   RX   = RS - RS(2)
   POOL = 256 x R - DS - 256 x CT - 256 x LT
   A2   = POOL + 256 x LT(3)
   F2   = A2 < 0
   if not F2 and W(2) > 0:  QN = floor(A2 / W(2)) ; N3 = A2 - W(2) x QN
   else if not F2:          QN = st.QN            ; N3 = A2
   else:                    QN = floor(max(A2 + 256 x LT(2), 0) / (W(2) + WM(2))) ; N3 = 0
   A3   = N3 - 256 x RX - 256 x LT(3)
   F3   = A3 < 0
   if not F3 and W(3) > 0:  QB = floor(A3 / W(3))
   else if not F3:          QB = 0 if W(2) > 0 else st.QB
   else:                    QB = floor(max(A3 + 256 x LT(3), 0) / (W(3) + WM(3)))

``CL``, ``RS`` and ``RS(2)`` are taken after pass 2. A round on time takes the words that
its predecessor measured (section "Round words"), scaled by the new ``P``
over the old when ``P`` changes. A round without a predecessor, which is the
first after reset, after a commit or after discarded maps, estimates them
from its own first frame: the frame's words less one maximum overhead ``H``, times
the frames left. Every round then keeps one overhead for every ONU that
holds an active sharing entry without a burst after pass 2, and one in every
frame of the round for every ONU that an every-frame entry opens (``RE``),
because the round words keep the overheads of those bursts (section "Round
words"). Taking the every-frame overheads off the new round rather than off
the measured frames keeps ``R`` right when entries change kind, as when a
longer round turns rate-capped lap entries into ``CAP`` entries. The measured
words are taken before the overheads of the lap's bursts (section "Round
words"), because a round whose new credits reach ONUs that the previous lap
did not pay (best effort, once the non-assured limits fit) would otherwise
find their overheads missing from ``R``, leave its lap unended and turn the
next pool negative with the unpaid credits. The overheads of the ONUs with a
non-assured entry (``RS(2)``) come off ``R``, and those of the ONUs that
only best effort would open (``RX``) come off the best-effort share. When
best effort receives no word, because non-assured shares by weight or its
limits fail, the words of ``RX`` thus go to the non-assured class instead of
staying unused.

The quiet windows of a round take no word of ``CL``, because a window and
its reserve lie in the frame space that CAPACITY leaves free (Quiet windows,
section "Window check"). The pool therefore has no window term. The
windows take their descriptors and bursts from the lap of the round's first
frame.

``QN`` and ``QB`` are quotients of the iterative divider, one bit per cycle,
and a quotient whose divisor is zero is 0. The divisor ``W(c) + WM(c)`` fits
in the 18 bits of ``W(c)``, because an entry is in one of the two sums at
most. The dividends are below 2^30
because ``R`` is below 2^22, so both quanta fit in 30 bits and ``WT x Q`` is
exact in the deficit's unit. The remainder of each division is dropped. Its
words are not granted and do not return, because the next ``R`` is measured
on the frames (section "Limits"). The
classes divide the pool in turn, non-assured first. Best effort shares what
the non-assured credits leave, which is the whole pool less the non-assured
limits when no non-assured entry shares by weight and otherwise the
non-assured remainder.

``F2`` and ``F3`` are flags of the job. The limits of a class fail (``F2`` or
``F3`` set) when the pool left to the class does not cover them. The class
then shares by weight over all its ``LAP`` entries, the limited ones
included, and pass 3 credits a limited entry of the failed class at most its
weight times the quantum. Such a quantum lies at or below the exact
water-filling level of the class, so the next round's prediction approaches
that level from below, where a zeroed quantum would share the failed round in
lap order up to each limit. A failed non-assured class leaves best effort
nothing in that round.

A class with no weight whose limits fit has every active entry predicted
limited or capped. It keeps its quantum, so that the next round can still
predict the same limits and caps, except that best effort beside a
non-assured class with weight gets 0.

When non-assured has no weight and its limits fit beside ``RS(2)`` but not
beside the whole reserve (``N3`` below ``256 x (RX + LT(3))``), every
non-assured limit is credited in full and best effort fails its own share.
The round then asks for a longer one (section "Period choice"), in which the
words above the limits of several frames pay the overheads of the ONUs that
only best effort holds.

Pass 3
------

Pass 3 visits the indexes from 0 to 1,023 (there is no ``R3``). For each
sharing entry:

.. code-block:: text

   Q   = QN if class 2 else QB
   D1  = DZ
   if RSTART and KIND == LAP and not LM and not LZ and WT x Q >= 2^23:
     KIND = BIG
   if RSTART and KIND == LAP and not LZ and LM and F(c):
     D1 = D1 + min(256 x LC, WT x Q)
   else if RSTART and KIND == LAP and not LZ and LM:
     D1 = D1 + 256 x LC
   else if RSTART and KIND == LAP and not LZ:
     D1 = D1 + WT x Q
   if KIND == BIG:            D1 = D1 + floor(WT x Q / P)
   if RSTART and KIND == CAP and LIM:
     D1 = min(D1, frac(D1)) + 256 x DL2
   D1  = min(D1, 2^24 - 1)

   if KIND == CAP and LIM:
     w = min(MX, L, wh(D1)) ; g = guard(w)
     D2 = frac(D1) if g >= DL2 else D1 - 256 x g
     ER = ER + FL x g - min(wh(D1), FL x MX)
   else if KIND == CAP:
     w = min(MX, L) ; g = guard(w) ; D2 = frac(D1)
   else if KIND == BIG:
     w = min(wh(D1), L, MX) ; g = guard(w) ; D2 = frac(D1)
   else:
     g = 0
   EXG = EXG + g

   UNPAID = ((LP(ONU) - LS) mod NONU) >= LD
   WN  = min(wh(D1), L) if KIND == LAP and UNPAID else 0
   if WN > 0:
     if WS(2)[ONU] == 0 and WS(3)[ONU] == 0:
       UO = UO + (0 if OPEN[ONU] else OH(PROF))
     WS(c)[ONU] = WS(c)[ONU] + WN ; UW = UW + WN
     if LIM: WL(c)[ONU] = WL(c)[ONU] + WN ; UL = UL + WN
     if REG == 0: ND(c)[ONU] = ND(c)[ONU] + 1
     PRF[ONU] = PROF

``F(c)`` is ``F2`` for class 2 and ``F3`` for class 3.
``LS`` and ``LD`` are the job's lap start and passed count: at a round start
``LS = (st.LS + st.LD) mod NONU`` and ``LD = 0``, so that a round starts at
its predecessor's cursor, and otherwise both are taken from ``st``. ``Q`` is
the quantum of the round, which is the one just divided in a round's first
job and ``st.QN`` or ``st.QB`` in the others. ``guard`` is
the guard of the Assignment document (section "Frame budget and limits"),
which charges the words, the descriptor and the overhead of each grant.

A ``LAP`` entry is credited once, in the round's first job. Pass 2 tests
for ``BIG`` with the previous quantum, which can be far below the new one
(zero after reset, for example), so pass 3 repeats the test on half of
the bound with the new quantum and makes such an entry ``BIG``. It shares by
weight either way, so the pool and the quanta do not change. Pass 3 does not
repeat the test on the room: a table whose maximum lies a little above every
share would then put most entries in the every-frame set in the round after
a rise of ``P``, and their grants would take every descriptor of every frame
from the lap. A ``BIG`` entry is
credited a ``P``-th of its round credit in every job of the round and granted
the whole words of its deficit, within its limit and its excess rate. It
keeps only the fraction, so a frame that cannot grant it (one whose
descriptors the polls of pass 2 have taken, for example) costs it that
frame's credit, and every ``BIG`` entry of the frame alike. A carried
credit would instead be paid first to the entries of low index in the next
frames, which leaves the shortfall to the last ones. A ``CAP`` entry is not
credited and is granted its excess rate, within its
limit, in every frame. A limited ``CAP`` entry drops the whole words that its
deficit still holds at the round start, is credited its demand after pass 2
(``DL2``, at most 65,534 words, so the deficit stays below its bound), and
keeps the rest of its credit from frame to frame until a grant reaches that
demand. Because its credit drains in the first frames of the round, ``ER``
counts the words that the later frames of the round gain over this one, for
the spread test below. Both every-frame kinds are served here, ahead of the
lap. ``WN`` is the lap want of a ``LAP`` entry whose ONU the lap has not yet
passed, and ``UW`` and ``UO`` the words and the new overheads that the lap
still has to pay.

A deficit that reaches 2^24 - 1 is a design fault. A lap credit stays below
2^23 and is not added to a deficit of 2^23 or more, a ``BIG`` entry
carries only a fraction into the next frame, where its credit adds less than
one frame of 38,880 words, and a limited ``CAP`` entry starts its round from
a fraction or a debt and a credit of at most 65,534 words. The model flags a
deficit at the bound, and the engine will carry an assertion.

Shortfall spread
----------------

After pass 3 the engine checks whether the rest of the round can still pay
the lap, if every frame left gives what this one gives:

.. code-block:: text

   SUP = FL x CL + ER - UO
   K   = 65536                                  if RSTART or UW == 0 or SUP >= UW
         0                                      if SUP <= UL
         floor((SUP - UL) x 65536 / (UW - UL))  otherwise

with ``CL`` and ``ER`` after pass 3. ``K`` is a 0.16 fraction, 65,536 for
one, found by the iterative divider. In this frame the lap pays the want of every entry
that is not limited scaled by ``K``, in the scan and in pass 4, and the want
of a limited entry (``LIM`` set) in full. A frame with fewer words than the
lap expected therefore spreads its shortfall over the saturated allocations
that the round has not yet paid, in proportion to their wants, instead of
leaving the tail of the lap unpaid. What an allocation is not paid stays in
its deficit and is paid at its next visit, and the pool of the next round
has already taken it off.

A limited lap entry is credited its demand and is paid in full, because a
scaled payment leaves the last words of its report to the next round, two
rounds after the report. Its demand can rise inside the round, so ``LIM``
rather than ``WN == L`` marks it in the later frames. When the limited wants
alone exceed the words left, ``K`` is 0 and the scan pays the limited wants
in lap order until the frame runs out.

A round's first frame never spreads, because its pool was just formed from
the words of the previous round and holds no shortfall yet. A first frame
with fewer words than the others (one that carries the polls of many idle
allocations, for example) would otherwise scale every payment of that
frame, although the later frames make up for it. In a static table ``K`` is
65,536 in every frame.

Lap scan
--------

The scan walks the ONUs from the cursor and takes whole ONUs
while the frame has room for them. With ``CL``, ``GL`` and ``BL`` after
pass 3:

.. code-block:: text

   S(c, o) = WL(c)[o] + floor((WS(c)[o] - WL(c)[o]) x K / 65536)   for c = 2, 3
   LW = CL ; GW = GL ; BW = BL ; NT = 0 ; CUTO = none
   while LD + NT < NONU:
     o   = LP((LS + LD + NT) mod NONU)
     w   = S(2, o) + S(3, o)
     nb  = 0 if OPEN[o] else 1
     ohc = OH(PRF[o]) x nb
     nd  = ND(2)[o] + ND(3)[o]
     if w == 0:
       NT = NT + 1
     else if w + ohc <= LW and nd <= GW and nb <= BW:
       LW = LW - w - ohc ; GW = GW - nd ; BW = BW - nb ; NT = NT + 1
     else:
       CUTO = o ; stop

The ONUs passed, ``NT`` of them from the cursor, are taken (an ONU without a
want is passed at no cost). When the frame runs out at an ONU, that ONU is
cut and receives the words left, non-assured first. With no descriptor left
it can still pay its entries that already have one, such as those polled in
pass 2:

.. code-block:: text

   if nb <= BW and LW > ohc: WC = LW - ohc ; DC = GW
   else:                      WC = 0 ; DC = 0
   if S(2, CUTO) <= WC and ND(2)[CUTO] <= DC:
     CW(2) = S(2, CUTO) ; CD(2) = ND(2)[CUTO]
     CW(3) = WC - S(2, CUTO) ; CD(3) = DC - ND(2)[CUTO]
   else:
     CW(2) = WC ; CD(2) = DC ; CW(3) = 0 ; CD(3) = 0

The scan then walks on from the cursor for the period choice, with the words
alone, and counts what a whole frame of lap words would need:

.. code-block:: text

   MW = CL ; NDW = 0 ; NBW = 0 ; FULL = 0 ; k = 0
   while LD + k < NONU:
     o  = LP((LS + LD + k) mod NONU)
     w  = S(2, o) + S(3, o)
     nb = 0 if OPEN[o] else 1
     if w > 0 and w + OH(PRF[o]) x nb > MW: FULL = 1 ; stop
     if w > 0:
       MW = MW - w - OH(PRF[o]) x nb ; NDW = NDW + ND(2)[o] + ND(3)[o]
       NBW = NBW + nb
     k = k + 1

The walk reads the same words as the scan and goes on past the cut ONU, so
the scan and the walk visit at most ``NONU - LD`` ONUs together.

The new ``LD`` is ``LD + NT``, so the cursor stops at the cut ONU, whose rest
is paid in the next frame. The new ``CUT`` is set when the scan cut an ONU
with ``WC`` above zero, and is clear otherwise. When the scan comes back to
``LS`` without a cut, the lap has ended, and the round's later frames make no
lap grants. A job whose lap has already ended makes no scan, takes no ONU
(``NT`` = 0, no cut ONU) and writes ``CUT`` clear.

Pass 4
------

Pass 4 visits the indexes from 0 to 1,023 (there is no ``R4``). For each
sharing entry of ``KIND`` ``LAP``, with ``pos = (LP(ONU) - LS - LD) mod NONU``
and ``LD`` as before the scan:

.. code-block:: text

   w0 = WN if LIM else floor(WN x K / 65536)
   nd = 1 if REG == 0 else 0
   if pos < NT:
     w = w0
   else if ONU == CUTO:
     w = min(w0, CW(c)) if CD(c) >= nd else 0
   else:
     w = 0
   g = guard(w)
   if ONU == CUTO and g > 0: CW(c) = CW(c) - g ; CD(c) = CD(c) - nd
   if pos < NT or ONU == CUTO:
     D2 = frac(D1) if g == L else D1 - 256 x g
   else:
     D2 = D1
   EXG = EXG + g

A sharing entry of ``KIND`` ``NONE`` keeps ``D2 = D1``, and ``CAP`` and ``BIG``
entries keep ``D2`` of pass 3. The cut ONU's entries are thus paid in index
order, its non-assured entries first, up to the words and descriptors left.

A grant is the whole words of the deficit, and the fraction stays. A grant
that reaches the entry's own limit ``L`` clears the deficit to its fraction,
so idle and demand-limited allocations bank nothing and a poll debt is
forgiven. The scan charges the words, descriptors and bursts of every taken
ONU with sums that are never below what pass 4 grants, so the guard of pass
4 never cuts a grant of a taken ONU. The guard still runs, and the engine
will carry an assertion that it does not cut.

Round words
-----------

Every map job adds its frame's sharing words to ``RA``:

.. code-block:: text

   SP = 0                    if the scan cut no ONU
        OH(PRF[CUTO]) x nb   if the scan cut ONU CUTO with WC > 0
        LW                   if the scan cut ONU CUTO with WC = 0
   if EJ > 0 and 100 x H > CL2: SW = CL2 - OV3L - SP - (CL4 if CC else 0)
   else:                        SW = CL2 - OV3L - H - (CL4 if CC else 0)
   RA = min((0 if RSTART else st.RA) + max(SW, 0), 2^22 - 1)

``CL2`` is ``CL`` after pass 2 and ``OV3L`` the burst overheads that the
guard charged in pass 3 to the grants of limited ``CAP`` entries. ``CC`` is set when the guard of pass 3 cut an
every-frame grant because ``GL`` or ``BL`` ran out, and ``CL4`` is ``CL``
after pass 4. ``LW`` and ``nb`` are the values of the scan when it stops at
the cut ONU (section "Lap scan"). ``SW`` is thus the frame's words after
passes 1 and 2, every-frame grants included, less the overheads of the
bursts of limited ``CAP`` entries, less a split reserve. The overheads of the
lap's bursts and of the other every-frame bursts are left in, and the next
pool takes them off as ``RS(2)``, ``RX`` and ``RE``.

A frame that ran out of descriptors or bursts before its every-frame grants
could be made leaves out the words that remain after pass 4, because no
sharing entry could be granted them, and a pool that promised them would
credit the every-frame set more than the other frames can pay. The next round
on time takes ``RA``, less ``RS(2)`` and the every-frame reserve, as its
``R``. A discarded map writes no
state, so a fallback frame adds nothing to ``RA``, which is right because it
carried no sharing word.

The split reserve ``SP`` is what the frame's split cost: the second
overhead of a cut ONU that was paid part of its want, or the words left in
front of a cut ONU that could take none. A round makes at most ``P - 1``
splits, and a later frame of a round that comes up short spreads the
shortfall (section "Shortfall spread"), so the lap needs no further margin.
A round of one frame has no frame that spreads, so its lap keeps one maximum
overhead ``H`` in every frame whether or not the frame made a split. The
frames of longer rounds keep ``H`` too where it is at most 1% of their class
words, which is within the bound on unused words and leaves the lap of a
large frame its margin. In a frame of a few hundred words ``H`` would leave
much of the frame unused: with 80 class words and ``H`` = 32, two fifths of
every frame.

Discarded maps and fallback frames
----------------------------------

Every field above is in the two-phase state, so a discarded map moves neither
the deficits nor the cursor nor the round. The next job starts from the same
state and the same cursor, and the frame whose map was discarded is lost to
the lap. When the discarded map was a round's first, the next job finds the
round not started and starts it late, with the estimated ``R``. A round that
loses frames may not end its lap. Its unpaid allocations keep their
deficits, which the next pool takes off, and the next round starts at the
cursor.

Reset and commit
----------------

After reset every state field is zero, so the first map job starts a round
with ``P`` = 1, the estimated ``R`` and zero quanta, and its lap starts at
ONU 0. A commit keeps the deficits and the lap position, and the first job on
the new bank starts a late round, with the estimated ``R``, because the
previous round's words were measured on the old configuration. The
``KIND`` of every entry is decided again in that job. A fallback-build job
reads and writes none of this state.

Limits
------

The rounds meet the share figure only as far as the frames carry sharing
grants. The cases below fall short of it, or of the bound on unused words,
in the share tables. Their figures come from the share tables of the
reference model (``make test TESTS='model_share_*'``), and the top-level
tests named beside them give the same unused words (``make test``).

* Polls. Pass 2 grants polls before any sharing word. Allocations that are
  idle, or starved by the other class, are polled together once per poll
  interval, because their ages run in step from the commit. Such a frame can
  be left with few descriptors, so its lap takes few ONUs and leaves most of
  its words unused. The period choice counts the frame, up to the poll
  interval cap, but no rule here can grant its words. A table whose polls
  alone need more descriptors than the frames leave (576 allocations polled
  every 8 frames beside 448 fixed grants need 72 a frame where 64 are left)
  cannot pay its lap at any period.
* A class that receives only poll words. Its allocations get one word per
  poll interval each, whatever their weights, and the share tests hold them
  to their weighted ideal like any other.
* Poll words of a sharing allocation. The allocation pays for them from its
  deficit (``D0``), so the lap pays it one word less for each, while the
  share tests take the poll words out of its words. A saturated allocation
  polled k times in a window therefore lies k words below its ideal, and
  ``model_share_cap_between`` and ``model_share_heavy_na`` put 166 and 300
  allocations outside their bounds for this reason.
* Whole words. Over ``N`` rounds at a steady credit of ``x`` words a round,
  whole-word grants pay ``floor(N x)`` or ``ceil(N x)`` words, as the
  fraction that the deficit holds when the window opens decides, and a static
  table has windows of both. Below 200 words of ideal, often only one of the
  two lies within 0.5%, so the figure holds in some windows and misses in
  others, whatever the rule. Allocations of equal weight carry the same
  fraction and miss together.
* Changing traffic. A round credits the words of the previous round, so a
  round with more words than its predecessor leaves the difference unused,
  and one with fewer spreads the shortfall. A spread in the last frames of a
  window leaves more than a word in the deficits of the late part of the lap.
* Best effort beside non-assured caps. When the non-assured limits fit
  beside ``RS(2)`` but the words above them do not cover ``RX``, the rounds
  rise to ``P`` = 2, where the words above the caps of two frames pay the
  overheads of the ONUs that only best effort holds. The fail-limits table,
  whose non-assured maxima add up to 3,130 words a frame, brings every
  non-assured allocation to its cap and every best-effort allocation within
  its bound, and leaves 1.098% of its class words unused at 5,513 words of
  CAPACITY and a DBA cycle of one frame, and 0.865% at 4,933 words and four
  frames (``model_share_unfit`` and ``model_share_unfit_dba4``; 1.088% and
  0.862% in the windows of ``top_share_fail_limits`` and
  ``top_share_fail_limits_dba4``). At one
  frame the words left are the split reserve ``H`` of both frames (0.6%),
  the words in front of the ONU cut in the first frame and the dropped
  remainder of the best-effort division. Where the words above the caps are
  only a small part of ``RX``, the round must be much longer. The same table
  at 4,800 words, and at 4,933 words with a DBA cycle of one frame, climbs
  step by step to ``P`` = 32 and falls back again, and at 4,933 words and
  one frame 99 non-assured allocations end outside their bound (Reference
  model, section "Reserve of the ONUs that a round can pay").
* Dropped remainders. The remainder of each division is dropped, up to
  ``W(c) / 256`` words per round, which is less than ``1 / Q`` of the
  class's pool for a quantum ``Q`` in 1/256 word. 400 best-effort
  allocations of weight 255 at 430 words share exactly equally at ``P`` = 2
  with ``QB`` = 1, and 6.512% of the class words stay unused
  (``model_share_remainder``, ``top_share_heavy_weights``).
* Rounds of one frame. Such a round keeps the split reserve ``H`` in every
  frame, and an entry credited less than a word per round holds the overhead
  of its ONU in ``RS`` in every round, although the lap pays it only every
  few rounds. The full-credit table, with best-effort weights of 2 to 6
  beside larger ones at ``QB`` = 11 and 5,924 words, leaves 1.833% of its
  class words unused (``model_share_full_credit`` and
  ``model_share_full_credit_dba1``, ``top_share_full_credit`` and
  ``top_share_full_credit_dba4``): about 0.56% for ``H``, 0.43% for the
  dropped remainders and about 0.8% for the reserve of the ONUs that the lap
  pays every few rounds.
* A period of 8 frames with maxima of 200 words. The share table of 1,024
  best-effort allocations with a 200-word maximum at a DBA cycle of one frame
  rises to ``P`` = 8 (``model_share_max_above``). At 8 most of its entries
  are ``BIG`` or ``CAP``, the every-frame grants take the descriptors of the
  lap, and most allocations miss their share.
* Reports above a round's credit. A queue whose report exceeds its credit of
  one round, because it waited for a poll or because its class has no share
  beside a saturated class ahead of it, is paid over more than one round and
  waits longer than ``2P`` frames.

The rules below are not part of the rounds. Their figures were measured on
the share tables of ``model_share_*`` run on copies of the reference model
with the rule changed, which the tree does not hold, so no make target
reproduces them:

* Finer quanta. A quantum with 8 more fraction bits, whose credit
  ``WT x Q`` is rounded to 1/256 word, leaves 6.2% unused in the
  equal-weight table above, because the 400 equal fractions then cross a
  word in the same rounds. It also moves the mean signed error below 200
  words past a tenth of a word in seven share tables that pass with the
  present quanta, which credit exactly by weight, so the quanta keep 8
  fraction bits.
* A carry of the remainder into the next round. It puts allocations below
  200 words out of their bound in eight other share tables, so the rounds
  do not carry it.
* The remainder spread by weight. Entries from a rotating start, each
  credited one more unit of the quantum while the remainder lasts, leave
  0.86% unused in the fail-limits table but put 17 of its best-effort
  allocations out of their bound, and leave 17.4% unused in the equal-weight
  table, whose fractions no longer cross a word together in every round.
  Whole words handed out by a weight accumulator keep those fractions, but
  put allocations out of their bound in 16 tables that hold every allocation
  within it without them.
* Rounded-up shortfall scaling. A scaled want of one word becomes zero
  under the floor of section "Shortfall spread", so a frame a few words short
  pays none of its one-word wants. Rounding the scaled wants up keeps them,
  but then a short frame cuts its lap, and laps end late in 11 tables whose
  laps all end without it.
* The split cost instead of ``H`` in every frame of a round of two frames or
  more. It brings the fail-limits table to 0.72% unused, but puts two of its
  best-effort allocations out of their bound and moves the mean signed
  error below 200 words of ``model_share_mixed`` and ``model_share_mixed_onu``
  past a tenth of a word.
* A reserve only for the ONUs that the round pays, judged by whether the
  entry's deficit and its credit at the previous quantum reach a word. It
  brings the full-credit table to 0.96% unused, but its laps end late, and
  at a DBA cycle of four frames the fail-limits table then leaves 11.5%
  unused.

Quiet windows
-------------

lr_qwn takes quiet windows into a map only in a job that starts a round.
lr_asg offers, for the job that is starting, ``RSTART`` as computed above
from the port state, ``job_frame`` and ``job_bank``, and the window check of
a job that does not start a round takes no window, so its ``NW`` is 0. A
window request stays READY until a round-start job takes it, at most ``P``
frames after the first job that could take it. PLOAM requests are taken by
every job.

Worked examples
---------------

The examples use the profiles of the share tests (overheads 14, 7, 32 and 4
words, so ``H`` is 32), a DBA cycle of one frame, no fixed grants, no
windows and no polls (``PI`` = 0). Every allocation named is valid and all
others are invalid, and every sharing allocation has a maximum of 38,880
words and profile 1 (7 words).

A round with a cut ONU
~~~~~~~~~~~~~~~~~~~~~~

CAPACITY is 300 words. Five best-effort allocations are saturated (demand
65,535), and allocation 5 is assured (class 1, ``A`` = ``M`` = 93) with no
demand yet:

=====  =====  ======  =================
Index  ONU    ``WT``  ``st.DEF``
=====  =====  ======  =================
0      0      1       128
1      0      3       0
2      1      2       64
3      2      4       0
4      3      6       200
5      4      0       0 (class 1)
=====  =====  ======  =================

The port state before frame 100 holds ``E`` = 1, ``XF`` = ``XH`` = 1, ``RV`` =
1, ``RF`` = 98, ``RA`` = 500, ``LS`` = 0, ``LD`` = 256, ``CUT`` = 0 and
``QB`` = 8,000, and every ``KIND`` is ``LAP``. Lap positions 0, 64, 128 and
192 hold ONUs 0, 2, 1 and 3.

Frame 100 starts a round on time with ``P`` = 2 and ``FL`` = 2. ``CRP`` is at
most 6 x 8,000, so every entry stays ``LAP`` without a limit and ``W(3)`` is
16. The deficits hold no whole word, so ``DS`` is 0, and ONUs 0 to 3 have no
burst after pass 2, so ``RS`` is 28. None of them holds a non-assured
allocation, so ``RS(2)`` is 0 and ``RX`` 28. ``R`` is 500, ``POOL`` = 256 x
500 = 128,000, ``A3`` = 128,000 - 256 x 28 = 120,832 and ``QB`` = 120,832 /
16 = 7,552. The lap starts at position 0
with ``K`` = 65,536:

=====  ===============  ===========  ====  ======  ===========
Index  ``D1``           ``WN``       ONU   Grant   ``D2``
=====  ===============  ===========  ====  ======  ===========
0      128 + 7,552      30           0     30      0
1      22,656           88           0     88      128
2      64 + 15,104      59           1     43      4,160
3      30,208           118          2     118     0
4      200 + 45,312     177          3     0       45,512
=====  ===============  ===========  ====  ======  ===========

The scan takes ONU 0 (118 + 7 words, 175 left) and ONU 2 (118 + 7, 50 left),
passes the empty positions between them at no cost, and stops at ONU 1, whose
59 + 7 words do not fit. ONU 1 is cut with ``WC`` = 50 - 7 = 43 words, all of
them best effort, so allocation 2 is paid 43 of its 59 words. ``NT`` is 128,
the new ``LD`` 128 and ``CUT`` 1. The frame grants 279 words and 21 overhead
words. ``H`` is more than 1% of the 300 class words, so the split reserve is
ONU 1's second overhead, ``SP`` = 7, and ``SW`` = 300 - 7 = 293, so ``RA`` =
293. The walk of the period
choice finds ``FULL`` with ``NDW`` = 3 and ``NBW`` = 2, so ``NDX`` = 6,
``NBX`` = 4, and ``XF`` = ``XH`` = 0.

Frame 101 is the round's last (``FL`` = 1). ONUs 1 and 3 are unpaid, ``UW`` =
16 + 177 = 193 and ``UO`` = 14, and ``SUP`` = 300 - 14 = 286 leaves ``K`` at
65,536. The scan takes ONU 1 (16 + 7) and ONU 3 (177 + 7), and the lap ends
with 93 words unused. Allocation 2 is left with 64 and allocation 4 with 200.
No ONU is cut, so ``SP`` = 0, ``SW`` = 300 and ``RA`` = 593. Over the round each allocation
received the whole words of its deficit: 30, 88, 59, 118 and 177.

Frame 102 starts the next round on time. ``XF`` and ``XH`` are 0, below ``E``,
so ``P`` falls to 1 and ``R`` = floor(593 / 2) = 296. Every deficit
holds less than a word, so ``DS`` = 0, ``POOL`` = 75,776, ``A3`` = 68,608
and ``QB`` = 4,288.

A shortfall spread
~~~~~~~~~~~~~~~~~~

Take the same frame 100, but let allocation 5 report 93 words before frame
101. Pass 2 of frame 101 grants them with ONU 4's overhead, so ``CL`` is 200
after pass 3. ``SUP`` = 200 - 14 = 186 is below ``UW`` = 193, so ``K`` =
floor(186 x 65,536 / 193) = 63,159. The scan pays ONU 1 floor(16 x 63,159 /
65,536) = 15 words and ONU 3 floor(177 x 63,159 / 65,536) = 170 words, which
leaves one word, and the lap ends. Allocation 2 keeps 320 (1.25 words) and
allocation 4 keeps 1,992 (7.78 words) for the next round, whose pool takes
their whole words off first. The lap ended without a cut, so ``SW`` = 200 and
``RA`` = 493.

A period that rises and falls
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Take a table of 700 saturated best-effort allocations on 200 ONUs, none with
a burst of its own, which measures ``NDL`` = 700 and ``NBL`` = 200 with ``GR``
= 511 and ``BR`` = 255, and whose walk finds no part denser than the average.
At ``P`` = 1 a job asks ``EF`` = 1 (700 <= 2 x 511) and ``EH`` = 2
(1,400 <= 4 x 511). ``XF`` becomes 1, and the next job whose frame number is
even starts a round with ``P`` = 2. With the same counts ``XF`` stays 1 and
``XH`` 2, so ``P`` stays 2. When 500 of the allocations and 140 of the ONUs go
idle, ``NDL`` is 200 and ``NBL`` 60, every job of a round asks ``EF`` = ``EH``
= 0, and ``P`` falls to 1 at the next round start on time. With ``PI`` = 8
on the active entries ``EC`` is 3, and no ask takes ``P`` above 8.

Every-frame and large entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``NC`` = 1 and ``P`` = 4, an allocation of weight 200 with ``MX`` = 150
and a previous quantum ``Qc`` of 297 (1.16 words per weight unit) has
``CRP`` = 59,400, a round credit of 232 words. It is not ``CAP``, because
256 x 150 x 4 = 153,600 is not below ``CRP``, but it is ``BIG``, because
``CRP`` exceeds 256 x ``RM`` = 38,400. It is credited floor(59,400 / 4) =
14,850 in every frame and granted 58 words a frame, with a 59th word
whenever its fraction has grown past a word.
With ``NC`` = 3 its room is 450 words, so it is an ordinary ``LAP`` entry
paid 232 words once a round.

An allocation whose ``MX`` is 40 and whose ``CRP`` is 59,400 at ``P`` = 4 is
``CAP`` (40,960 < 59,400): it is granted 40 words in every frame, takes 160
words of the pool and is not credited.

A single non-assured allocation of weight 1 beside best-effort ones takes
the whole pool as its credit, for example ``QN`` = 38,000,000 at ``P`` = 4.
That is above 2^23, so it is ``BIG`` and credited 9,500,000 (37,109 words)
in every frame, which stays below the deficit bound because the entry keeps
only its fraction. At ``P`` = 1 the same entry is ``BIG`` with the credit of
one frame.

New state
---------

Pass 4 writes, for each entry, the pending copy:

============  =============================================================
Field         Value
============  =============================================================
``DEF``       ``D2`` of the entry, zero for an entry that is not a sharing
              entry
``ACC``       ``ACC0 + EXG``, zero for an invalid entry
``TAG``       ``t``
``AGE``       as in the Assignment document
``KIND``      the kind of the entry after pass 3 of a round's first
              job, ``st.KIND`` otherwise, ``NONE`` for an entry that is not
              a sharing entry
``LIM``       ``LM`` of a ``LAP`` or ``CAP`` entry in a round's first job,
              ``st.LIM`` otherwise, zero for any other entry
============  =============================================================

The new port state is ``R2`` as in the Assignment document, ``E = EJ``,
``XF`` and ``XH`` from the period choice, ``RV = 1``, ``RB = b``, ``RF``, ``RA``, ``LS``,
``LD`` and ``CUT`` from the scan, and the quanta of the round.

Integer widths
--------------

=================================  =====  ===============================
Value                              Bits   Note
=================================  =====  ===============================
``D0``, ``DZ``, ``D1``, ``D2``     25     signed
``DS``                             35     signed
``POOL``, ``A2``, ``A3``           42     signed
``CRP``, ``WT x Q``                38
``Q``, ``N3``                      30
``W(c)``, ``WM(c)``                18
``CT``                             32
``LT``, ``LT(c)``, ``WS(c)``       26
``S(c, o)``                        26
``RS(2)``, ``RX``, ``RE``          17     like ``RS``
``OV3L``                           20
``P x RE``, ``FL x RE``            23
``WL(c)``                          26
``UW``, ``UL``                     26
``R``, ``RA``                      22
``RM``                             19
``LR``                             16
``LC``                             15
``UO``                             17
``SP``                             16     0 to CAPACITY
``SUP``                            29     signed
``ER``                             27     signed
``K``                              17
``NDL``, ``NBL``, ``ND(c)``        11
``NDW``, ``NBW``                   11
``NDX``, ``NBX``                   17
``PM``                             8
``EF``, ``EH``, ``EC``             3
``NT``                             9
``LW``, ``MW``, ``WC``             28     signed, as ``CL``
``SW``                             28     signed, as ``CL``
``GW``, ``BW``, ``DC``, ``CD(c)``  16     signed, as ``GL``
``GR``, ``BR``                     16
``CW(c)``                          16
=================================  =====  ===============================

``POOL`` takes 42 bits because ``CT`` can reach 1,024 x 64 x 65,535 words,
so that ``256 x CT`` alone lies just below 2^40 before ``DS`` and ``LT`` add
to it. ``ER`` takes 27 bits because each limited ``CAP`` entry can take up
to 65,534 words off it, which 1,024 entries bring just below 2^26, while its
gains stay below 64 times CAPACITY.

Implementation
--------------

The rounds need no group tables, claims, capped-load table or balancer. Per
port, lr_asg keeps the port state above in a small RAM with a base and a
pending row per port. Per entry, ``KIND`` and
``LIM`` join the asg state table, and pass 3 reads ``DL2`` from the scratch
table that pass 2 writes. The per-ONU want RAM is one one-read one-write
register-file RAM of ``NONU`` words, used by one job at a time, with the
last write forwarded to a read of the same ONU in its cycle, because pass 3
can add to one ONU in consecutive cycles. A want-written flag per ONU, kept
in the ONU flag RAM whose words are marked unwritten at every job start,
records which rows the job has written, so the want RAM needs no clearing
pass.

Pass 2 forms ``CRP`` with a two-stage multiply, and pass 3 forms ``WT x Q``
and its ``P``-th part, which is a shift. Pass 4 scales ``WN`` by ``K`` in the
same two-stage multiply. Its high partial product is idle in pass 3, so it
forms the ``FL x MX`` of the ``ER`` term there, and ``FL x g`` takes one
7 x 16 multiply. ``P x MX`` in pass 2 is a shift, and the scan scales the
wants of both classes in turn with one 26 x 17 multiply-add. The lap order
``LP`` is a reversal of the ONU address bits and costs no logic.

The round work multiplies the words left by ``FL`` one bit per cycle, for
``R`` and for ``SUP``, and then forms each sum of the pool, of the two
period tests and of ``SUP`` in one cycle on a shared adder. The quanta are
at most two divisions of the iterative divider in a round's first job, and
``K`` is one more in a later job whose frame falls short (``UL`` < ``SUP``
< ``UW``). Every division forms 42 quotient bits, one per cycle. The scan
reads one want word and one flag word every other cycle and decides one ONU
every other cycle, because one multiplier scales the two classes of an ONU
in turn. It keeps the budgets of the payment and of the period walk side by
side, so the two take two cycles per ONU from the cursor and seven more for
the read and the scan pipeline. The capacity and count guard
remains the only loop that closes in one cycle of a pass, and the scan's own
budget update is of the same depth.

A map job therefore takes the four passes, the quanta divisions in a round's
first job, the ``K`` division in a frame that falls short, the scan and the
seven cycles of the period choice.
