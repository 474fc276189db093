==================
Linarite-DBA ports
==================

Linarite-DBA computes the upstream bandwidth map of four 10-Gb/s PON ports
from a table of 1,024 allocations per port and from the reports that the
ONUs send. For every frame of a port it sends the map to the downstream
framer as a stream of grant descriptors, and after the port's cut-off it
sends the burst timeline of the map that was used to the burst-mode
receiver. You configure it over APB, and each port's upstream framer feeds
it allocation and burst records.

This document describes the block as you see it at its pins, fully enough
to verify it without reading the RTL. The rules that decide how many words
each allocation receives and where its bursts are placed are given in the
Assignment, Planning, Reports and Maps documents, which are referred to by
section title below.

Clock and sizes
===============

Everything runs on ``clk`` at 400 MHz nominal, so one 125-us frame lasts
50,000 cycles. The sizes below are module parameters of ``lr_top``. The
full build uses the defaults, and the reduced builds for formal proofs use
two ports and eight allocations.

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - Parameter
     - Default
     - Meaning
   * - ``NPORT``
     - 4
     - PON ports
   * - ``NALLOC``
     - 1,024
     - allocations per port, index 0 to ``NALLOC`` - 1
   * - ``NONU``
     - 256
     - ONUs per port
   * - ``NGRANT``
     - 512
     - descriptors per map, every split and window grant included
   * - ``NBURST``
     - 256
     - bursts per map

A frame holds 38,880 upstream words of 4 bytes. Start words, sizes and
timeline stamps count these words from the start of the frame.

Top-level ports
===============

Per-port buses are packed. Port ``p`` of a bus of element width ``W``
occupies bits ``[p*W +: W]``, and port ``p`` of a one-bit bus is bit
``p``.

.. list-table::
   :header-rows: 1
   :widths: 22 14 10 54

   * - Port
     - Width
     - Direction
     - Description
   * - ``clk``
     - 1
     - in
     - clock, 400 MHz
   * - ``rst_n``
     - 1
     - in
     - asynchronous reset, active low (see `Reset and initialization`_)
   * - ``psel``
     - 1
     - in
     - APB4 select
   * - ``penable``
     - 1
     - in
     - APB4 enable
   * - ``pwrite``
     - 1
     - in
     - APB4 write
   * - ``paddr``
     - 18
     - in
     - APB4 byte address
   * - ``pwdata``
     - 32
     - in
     - APB4 write data
   * - ``pstrb``
     - 4
     - in
     - APB4 write strobes
   * - ``pprot``
     - 3
     - in
     - APB4 protection, accepted and not used
   * - ``prdata``
     - 32
     - out
     - APB4 read data
   * - ``pready``
     - 1
     - out
     - APB4 ready, low while an access waits
   * - ``pslverr``
     - 1
     - out
     - APB4 error, valid with ``pready``
   * - ``frame_start``
     - ``NPORT``
     - in
     - frame-start strobe per port
   * - ``cutoff``
     - ``NPORT``
     - in
     - map cut-off strobe per port
   * - ``status_valid``
     - ``NPORT``
     - in
     - status record valid
   * - ``status_ready``
     - ``NPORT``
     - out
     - status record ready
   * - ``status_data``
     - ``NPORT`` x 57
     - in
     - status record (`Status records`_)
   * - ``grant_valid``
     - ``NPORT``
     - out
     - grant descriptor valid
   * - ``grant_ready``
     - ``NPORT``
     - in
     - grant descriptor ready
   * - ``grant_data``
     - ``NPORT`` x 47
     - out
     - grant descriptor (`Grant descriptors`_)
   * - ``timeline_valid``
     - ``NPORT``
     - out
     - timeline event valid
   * - ``timeline_ready``
     - ``NPORT``
     - in
     - timeline event ready
   * - ``timeline_data``
     - ``NPORT`` x 31
     - out
     - timeline event (`Timeline events`_)
   * - ``irq``
     - ``NPORT``
     - out
     - event interrupt per port, active high, level

Every input is sampled on the rising edge of ``clk``. ``frame_start`` and
``cutoff`` are one-cycle strobes. A strobe sampled high at a rising edge
takes effect inside the block one cycle later, so in this document "at
FS(n)" and "at CO(n)" name the cycle that follows the edge at which the
strobe was sampled. The stream outputs and ``irq`` depend on no input of
the same cycle.

APB
---

The APB slave follows AMBA APB4. An access may be extended by any number
of wait states with ``pready`` low. Writes to the registers that the
register file holds complete without wait states, and reads of them take
exactly one wait state (Configuration and commit, APB interface). Accesses to the
registers of the quiet-window and event-queue units and to the counter
window wait until that unit answers. PREADY rises by the fourth access
cycle for a quiet-window or event-queue register and, after initialization,
by the eighth for a counter. Table accesses wait while the table
slice is busy, as `Concurrent requests`_ describes. ``pslverr`` is valid only in the cycle
in which ``pready`` is high. The address map, the reset values, the write
strobes and the cases that end in ``pslverr`` are given in `Registers`_.

Streams
=======

The status, grant and timeline streams of every port follow the same
valid/ready rules:

* A transfer takes place at a rising edge of ``clk`` at which valid and
  ready are both high.
* Once valid is raised, it stays high and the data stay stable until the
  transfer takes place. The exceptions are the grant stream at a
  cut-off, described in `Cut-off and fallback`_, and a reset.
* Ready may rise and fall at any time, whether or not valid is high.
* No port accepts or offers a transfer while the logic behind it is in
  reset. ``status_ready`` also stays low until initialization has
  completed.

Data bits outside the fields of a format must be zero when the block
receives them and are zero when the block sends them.

Frame numbering
===============

Each port counts its frames. The first ``frame_start`` after reset begins
frame 1, every later one begins the next frame, and frame 0 is the time
before the first. The frame tag is the frame number modulo 16. The block
tags timeline events and event records with it, and the upstream framer
must tag every status record with it. The framer must therefore count
frames the same way, from the first ``frame_start`` after the block's
reset.

The frame tag of a status record is the tag of the frame in which the
burst was received. That is the frame whose map granted the burst, so a
burst granted by the map used for frame n+1 is tagged (n+1) mod 16
whenever its record arrives.

Frame 1 is the first frame of a DBA cycle. A DBA cycle lasts the number
of frames set in the port's DBA cycle register of the configuration in
force at its first frame, and the ``frame_start`` that ends it is a
DBA-cycle boundary. With a one-frame DBA cycle every ``frame_start`` is a
boundary. Note that maps are built one frame ahead of their use. A DBA
cycle of L frames that begins with frame n holds the jobs of frames n to
n+L-1, so it covers the maps used for frames n+1 to n+L. The maximum rate
of an allocation is kept over these maps, and a configuration that flips
at FS(n) is first used by the map for frame n+1.

Per-port frame sequence
=======================

Each port receives a frame-start strobe FS(n) and a cut-off strobe CO(n)
in every frame, in that order. The block starts the job that builds map
M(n+1) from FS(n), sends the map to the downstream framer as soon as it
is complete, and the map is used for frame n+1 when its end-of-map
descriptor was transferred at a rising edge before the one that samples
``cutoff`` for CO(n). An end-of-map transferred at that same edge is too
late. A map that is used is sent once, and nothing else is sent on the
port's grant stream until the next map.

After CO(n) the block replays the map used for frame n+1 internally. The
replay is the one source of the timeline events, of the expected bursts
that burst records are matched against, of the grant updates to the
report state and of the granted-word counters. A discarded map leaves no
trace in any of them.

Cut-off and fallback
--------------------

When the end-of-map descriptor of M(n+1) has not been transferred before
the edge that samples CO(n), the block discards M(n+1). In the cycle of
CO(n) ``grant_valid`` is low, even when a descriptor of M(n+1) was on
offer. The block then sends the port's fallback map, which is used for
frame n+1, and queues a fallback event. The same happens when M(n+1) was
complete but still waiting for the previous emission to end. The fallback
map holds the fixed grants of the committed configuration only and is
built whenever a commit passes admission (Assignment). Before the first
commit it is empty.

The downstream framer must apply the same rule. It uses a map whose
end-of-map it accepted before the edge at which it samples ``cutoff``
high, and discards every other map. When it discards one, the descriptors
that it accepts after that edge, up to and including the next end-of-map,
are the fallback map of the same frame.

The framer may hold ``grant_ready`` low at any time, also while a fallback
map is sent. The block then behaves as follows:

1. The fallback map sent after CO(n) is the map of frame n+1, whatever the
   framer accepts of it. Its replay, and so the timeline events, expected
   bursts, grant updates and counters, follow from CO(n) as for any
   fallback map.
2. While that fallback map is still being sent, a map M(n+2) that is
   complete waits until the fallback map's end-of-map has been transferred.
3. If the fallback map's end-of-map is transferred before CO(n+1), M(n+2)
   is sent next, and it is used for frame n+2 when its own end-of-map is
   transferred before the edge that samples ``cutoff`` for CO(n+1), as
   for any map.
4. If the fallback map's end-of-map has not been transferred at CO(n+1),
   the block stops sending it, so ``grant_valid`` is low in the cycle of
   CO(n+1) and the framer discards the unterminated map at its cut-off.
   M(n+2) is discarded, and the fallback map is sent again from its first
   descriptor for frame n+2, with a fallback event, exactly as when M(n+2)
   is complete but still waiting at CO(n+1).

The fallback map sent for frame n+2 is the one of the configuration in
force at CO(n+1), so after a flip at FS(n+1) it is the new configuration's
fallback map.

A cut-off that arrives before the first ``frame_start`` after reset is
CO(0). No job has built a map for frame 1, so the fallback map is sent
for it and a fallback event is queued.

Map contents
------------

A map holds at most ``NGRANT`` descriptors in at most ``NBURST`` bursts,
sent in order of ascending start word. The last descriptor has the
end-of-map flag set. A map with no grant, including one whose every
descriptor was removed by the ONU filter, is sent as a single end-of-map
descriptor whose fields are all zero apart from the flag. Every other descriptor has a size of at
least one word.

Descriptors of one burst are contiguous. A descriptor starts a new burst
when its allocation belongs to another ONU than the previous descriptor's
allocation, or when its start word is not the end of the previous
descriptor. A burst window starts with the overhead of the burst's
profile (guard, preamble and delimiter words), and its first grant begins
right after the overhead. Bursts can be told apart this way only when
their overhead is at least one word, so every profile that a valid
allocation names must have a non-zero overhead. No burst window overlaps
another, crosses the frame end or enters a quiet window. A quiet window
holds one grant of its own, with the PLOAM flag, which starts at the
window's first word without an overhead. The word counts, the burst
placement and the order rules are given in Assignment and Planning.

Ordering contract
=================

The block and the reference model follow these four rules. A status
transfer or APB write is "before FS(n)" when it completes at a rising
edge before the one that samples ``frame_start`` for FS(n), and "at or
after FS(n)" when it completes at that edge or later. The same holds for
CO(n), and for the end-of-map descriptor as `Per-port frame sequence`_
states.

1. The job started by FS(n) sees the committed configuration in force at
   FS(n), a flip at FS(n) included, every status record accepted before
   FS(n), the grants of every map used for a frame up to n, every
   quiet-window and PLOAM request written before FS(n), and the ONU
   enables written before FS(n). A map job grants nothing to the
   allocations of an ONU that is disabled in that vector, so their words
   go to the enabled ONUs. A fallback-build job does not use the enables.
2. The grants of the map used for frame n+1 take effect at CO(n), ahead of
   any status record accepted at or after CO(n). An allocation record
   tagged with frame f reports the queue after its burst of frame f. Let v
   be the newest frame whose used map has taken effect when the record is
   applied. When (v - f) mod 16 is 3 or less, the block subtracts from the
   reported occupancy the words granted to that allocation in the maps used
   for frames f+1 to v, and clamps the result at zero. When it is 4 or
   more, the record is too old to be corrected and its report is handled
   as a corrupted report (Reports). Before the first replay after reset a
   report is taken without correction.
3. Status records accepted at or after FS(n) apply to the next job,
   whatever cycle the engine reads the allocation in.
4. Emission removes the descriptors of ONUs disabled in the cycle in which
   the map's emission starts, and keeps every quiet-window descriptor
   (LR_ME_WINDOW set) whatever the enables. That vector applies to the whole map, to
   its replay, to the timeline, to the expected bursts and to the
   counters. Emission of M(n+1) starts once the map is complete and the
   previous emission has ended, and at least 3 cycles before its first
   descriptor is offered. Emission of a fallback map starts in the cycle
   after CO(n), or up to ``NPORT`` − 1 cycles later when fallback
   emissions of other ports start in the same cycles, because one
   emission starts per cycle (Maps, section "Emission").

The grant descriptor stream never waits for the status stream inside the
block, and the framers must not make one wait for the other either.

Requirements on the framers
===========================

The block relies on the framers and on the receiver wrapper for the
following:

* The strobes of a port alternate and are at least two cycles apart. The
  first strobe after reset may be either. No strobe is sent in the first
  8 cycles after ``rst_n`` is deasserted, because the block may or may
  not see it.
* ``frame_start`` (n+1) follows ``cutoff`` (n) by at least 1,000 cycles.
* ``cutoff`` (n) follows ``frame_start`` (n) by at least 41,000 cycles
  for the map to be ready in time (`Performance`_). A shorter distance is
  allowed and produces fallback maps.
* The phases of the four ports are arbitrary.
* The receiver wrapper accepts the timeline events of the map used for
  frame n+1 before ``cutoff`` (n+1).
* ``cutoff`` (n+1) follows ``cutoff`` (n) by at least
  4 x (2,048 + NGRANT) + NALLOC + 100 cycles (11,364 cycles at the
  default sizes), so that the replay of a cut-off ends before the next one
  whatever the status traffic. The replay waits until the records ahead of
  its CO barrier have been applied. A full ingest queue of 2,048 entries
  takes up to 8,192 cycles at one report in four cycles with four busy
  ports, the grant updates of the replay up to 4 x NGRANT more, and a
  pass 1 that holds the report slice up to NALLOC + 100. A 125-us frame of
  50,000 cycles meets this with a wide margin.
* The downstream framer discards at its cut-off a map whose end-of-map it
  has not accepted, and neither framer makes the grant stream wait on the
  status stream.
* The upstream framer counts frames as `Frame numbering`_ describes, sends
  allocation indices below ``NALLOC`` and ONU numbers below ``NONU``, and
  never sends verdict code 3.
* The upstream framer sends the burst records of a port in the order in
  which the bursts were received: every record of frame f before any
  record of frame f+1, and the records of one frame in ascending BSTART.
  Records with verdict 2 and allocation records may come anywhere between
  them. `Status records`_ says what the block does with a burst record
  that breaks this order.
* A burst record for a burst of frame f is accepted before
  ``frame_start`` (f+2) takes effect. At that point a burst without a
  record receives the missing verdict, and a later record for it raises a
  protocol event.
* When the block is reset, the framers drop the map and the status
  records that were in flight and restart their frame count.

Formats
=======

Bit positions are given with bit 0 as the least significant bit.

Grant descriptors
-----------------

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - ALLOC
     - allocation index
   * - 25:10
     - START
     - first word of the grant, in words from frame start
   * - 41:26
     - SIZE
     - grant length in words, 0 only in the empty-map descriptor
   * - 43:42
     - PROF
     - burst profile of the allocation's ONU
   * - 44
     - RREQ
     - the allocation is asked to send a report in this grant
   * - 45
     - PLOAM
     - the grant carries a PLOAM message (quiet-window and PLOAM grants)
   * - 46
     - EOM
     - last descriptor of the map

Status records
--------------

A status record is either an allocation record or a burst record. Bit 0
selects the kind and bits 56:53 hold the frame tag in both.

.. list-table:: Allocation record (KIND = 0)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 0
     - KIND
     - 0
   * - 10:1
     - ALLOC
     - allocation index
   * - 26:11
     - USED
     - words the allocation used in the burst
   * - 27
     - RPRES
     - the burst carried a report for the allocation, otherwise OCC and
       CORRUPT are ignored
   * - 51:28
     - OCC
     - reported buffer occupancy in words
   * - 52
     - CORRUPT
     - the report failed its check and OCC is not to be trusted
   * - 56:53
     - FTAG
     - frame tag of the frame in which the burst was received

.. list-table:: Burst record (KIND = 1)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 0
     - KIND
     - 1
   * - 8:1
     - ONU
     - ONU of the burst
   * - 24:9
     - BSTART
     - start word of the burst's first grant, or for rogue energy the
       word at which it was seen
   * - 26:25
     - VERDICT
     - 0 received, 1 missing, 2 energy outside a window
   * - 52:27
     -
     - zero
   * - 56:53
     - FTAG
     - frame tag of the frame in which the burst was received

A burst record with verdict 0 or 1 is matched to the expected burst with
the same frame tag, ONU and start word. Every expected burst receives
exactly one verdict, the record's own or missing when no record has come
by the time given in `Requirements on the framers`_. A record that
matches no expected burst, or a second record for one, raises a protocol
event. A record with verdict 2 reports energy where no burst was
expected. It is not matched and raises a rogue event only.

The block matches burst records in the order in which they are accepted,
and it relies on the reception order that `Requirements on the framers`_
states. A record of a later burst, of the same frame or of a later one,
gives every earlier burst still waiting for a record the missing verdict,
with a missing event and a count towards the ONU's alarm. When the record
of such an earlier burst comes after all, it matches nothing and raises a
protocol event, and the burst keeps its missing verdict. So a record out of
order costs a missing verdict and a protocol event, but no record is lost,
the status stream does not wait, and every expected burst still receives
exactly one verdict. The matching steps are given in Burst timeline and
monitoring, section "Matching burst records".

Allocation records carry no order requirement. The used words of each one
are added to the allocation's USED counter whenever it is accepted. The
traffic-monitor estimate pairs used words with grants in the order of
arrival, so used words that come late make the estimate follow a step more
slowly (Traffic monitoring, section "Updates").

Timeline events
---------------

After CO(n) the block sends two timeline events for every burst of the
map used for frame n+1, in start-word order: a reset event at the start
of the burst window and an enable event at the start of its preamble. A
map with no grant produces no timeline event. A quiet window gets a
reset event and an enable event both stamped with its first word, and no
expected burst, because the response can arrive anywhere in the window.
The upstream framer sends no burst record for it. The timeline queue
holds the events of two frames.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 0
     - TYPE
     - 0 burst reset, 1 burst enable
   * - 16:1
     - STAMP
     - words from frame start. A reset event is stamped with the first
       grant's start word less guard, preamble and delimiter, an enable
       event with the reset stamp plus guard
   * - 24:17
     - ONU
     - ONU of the burst
   * - 26:25
     - PROF
     - burst profile of the burst
   * - 30:27
     - FTAG
     - frame tag of the frame that the map is used for

Event records
-------------

Each port has an event queue that software reads over APB. An event
record is 32 bits wide.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - CODE
     - event code, below
   * - 7:4
     - FTAG
     - frame tag of the frame that the event concerns
   * - 17:8
     - INDEX
     - allocation index or ONU, per code
   * - 31:18
     - AUX
     - detail, per code

.. list-table:: Event codes
   :header-rows: 1
   :widths: 6 18 30 14 32

   * - Code
     - Name
     - Raised when
     - INDEX
     - AUX and FTAG
   * - 0
     - COMMIT_DONE
     - a passed commit flips to the new bank
     - 0
     - AUX bit 0 is the new active bank. FTAG is the frame begun by the
       flipping ``frame_start``
   * - 1
     - COMMIT_REJECT
     - the admission check rejects a commit
     - INDEX of COMMIT_DETAIL
     - AUX is RULE of COMMIT_DETAIL. FTAG is the current frame
   * - 2
     - FALLBACK
     - a fallback map is sent
     - 0
     - AUX is 1 when a complete map was late and 0 when no map was
       complete. FTAG is the frame the fallback map is used for. AUX
       depends on the engine's timing, so a model compares the code and
       FTAG only
   * - 3
     - QW_REJECT
     - a job rejects a quiet-window request
     - allocation of the request
     - AUX is 0. FTAG is the frame of the map the job builds
   * - 4
     - QW_DONE
     - a map carrying a quiet window is used
     - allocation of the request
     - AUX is 0. FTAG is the frame the map is used for
   * - 5
     - PLOAM_DONE
     - a map carrying a PLOAM grant is used
     - allocation of the request
     - AUX is 0. FTAG is the frame the map is used for
   * - 6
     - MISSING
     - an expected burst gets the missing verdict
     - ONU
     - AUX is bits 15:2 of the start word. FTAG is the burst's frame
   * - 7
     - ROGUE
     - a burst record has verdict 2
     - ONU
     - AUX is bits 15:2 of BSTART. FTAG is the record's tag
   * - 8
     - PROTOCOL
     - a burst record matches no expected burst, or repeats one
     - ONU
     - AUX is bits 15:2 of BSTART. FTAG is the record's tag
   * - 9
     - ALARM
     - an ONU's consecutive missing verdicts reach the alarm threshold
     - ONU
     - AUX is the count. FTAG is the burst's frame
   * - 10
     - INGEST_FULL
     - the port's status ingest queue becomes full
     - 0
     - AUX is 0. FTAG is the current frame
   * - 11
     - PLOAM_DROPPED
     - a map is used whose job dropped a PLOAM request it could not grant
     - allocation of the request
     - AUX is the reason: 0 the allocation is invalid, 1 its ONU is
       disabled for the job, 2 it has less than 12 words of excess room.
       FTAG is the frame the map is used for

Codes 12 to 15 are not used. A missing verdict raises MISSING and counts
towards the ONU's alarm, and a received verdict clears the count.

A port's status ingest queue holds 2,048 entries and is full when it holds
2,040 or more, which is when ``status_ready`` stays low for lack of room.
INGEST_FULL is raised once when the queue becomes full. It is raised again
only after the queue has drained to 1,024 entries or fewer, half its depth,
and has then filled again.

``irq`` of a port is high while its event queue holds an event or its
overflow flag is set, and its interrupt enable is set. The per-code
enables sit in EVENT_EN. The registers that read the queue, clear the
overflow flag and enable the interrupt are given in the Event queue and
interrupt document.

Reset and initialization
========================

The block has one clock and one reset. ``rst_n`` is asserted
asynchronously and released through a two-stage synchronizer, so the
block leaves reset on the second rising edge of ``clk`` after ``rst_n``
rises. While the block is in reset, ``grant_valid``, ``timeline_valid``,
``status_ready``, ``irq`` and ``pready`` are low.

Reset returns every register to its reset value, empties every queue and
map, clears the quiet-window and PLOAM requests and the event queues, and
sets the frame count of every port to 0. The SRAM tables are not reset.
After reset an initialization sweep clears every table (both
configuration banks, so that no allocation is valid, the report and
engine state and the counters) in about 1,024 cycles. The INIT_DONE bit
of the STATUS register is set when the sweep has finished, no later than
1,100 cycles after ``rst_n`` is deasserted.

While the sweep runs:

* APB register accesses complete as usual, from the first cycle after
  the block leaves reset.
* APB accesses to the table windows (both configuration windows and the
  counters) wait with ``pready`` low until the sweep has finished.
* ``status_ready`` is low.
* Frame strobes are counted, but no job starts. A job whose cut-off comes
  first is dropped and the fallback map, which is empty after reset, is
  sent.

A reset in mid-traffic ends every transfer in progress. A descriptor or
timeline event on offer is withdrawn, and a map that was being sent is
lost. The framers must drop what was in flight (`Requirements on the
framers`_).

Concurrent requests
===================

The table lists every place where two requests can meet on one address
or resource, with the outcome or the statement that the order is free.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - APB write to a port's shadow window or shadowed port register
       while a commit of that port is pending
     - The write completes with ``pslverr`` high and changes nothing. A
       read completes as usual.
   * - APB shadow access after a flip, while the post-commit copy of that
       port runs
     - The commit is still pending, so a write completes with ``pslverr``
       high. A read waits with ``pready`` low until the copy has finished.
       The copy waits for any job still reading the old bank and then
       takes one slice grant per allocation.
   * - APB table access while a job of the same port reads that table
     - ``pready`` stays low until the slice is granted. The slice is
       granted within one pass plus the number of requesters, so the
       access completes within 1,100 cycles when no post-commit copy is
       pending.
   * - APB counter read while the replay updates the same counter
     - Reading the low word takes a snapshot of the high word, which the
       next read of the high word returns. The pair reflects the counter
       either before or after the update. The order is free.
   * - Status record for an allocation that the engine is reading
     - The record applies to the next job (ordering contract, rule 3).
   * - Status records and replay grant updates on one allocation
     - The grants of the used map take effect at CO(n) ahead of every
       record accepted at or after CO(n), and each record is corrected
       for the grants of frames after its own tag (rule 2). The result
       does not depend on the cycles in which they are applied.
   * - Commit requested in the cycle of a DBA-cycle boundary
     - The commit does not flip at that boundary. It flips at the first
       boundary that arrives after its admission scan and fallback build,
       while it waits in phase FLIP (Flip). The COMMIT_DONE event and the
       BANK register show which boundary was taken.
   * - Second commit request for a port while one is pending
     - The write completes with ``pslverr`` high and changes nothing.
   * - Commit requests of several ports pending at once
     - The admission scan serves one port at a time, lowest port first
       (Commit). Each commit still flips at a boundary of its own port.
   * - Report and aging sweep on one allocation
     - The sweep changes no result, so the order is free (Reports).
   * - ONU disabled or enabled after FS(n), while M(n+1) is built
     - The job of FS(n) uses the enables written before FS(n) (rule 1),
       so the change first decides the grants of M(n+2). The enables in
       force when emission starts still decide which descriptors of
       M(n+1) are sent (rule 4).
   * - ONU enable write completing at the edge that samples FS(n)
     - The write counts as after FS(n). The job of FS(n) does not see it
       and the next job does.
   * - ONU disabled or enabled while a map is emitted
     - The vector latched when emission started applies to the whole map
       and its replay. The change applies from the next map.
   * - ONU enable write completing after FS(n) and before the first
       descriptor of M(n+1) is offered, or after CO(n) and before the
       first descriptor of a fallback map is offered
     - The order is free, because the start of emission is not visible at
       the pins. Whichever vector was latched applies to the whole map,
       its replay, timeline, expected bursts and counters.
   * - Cut-off while the job is queued
     - The job is dropped, its frame-start barrier is released, the
       fallback map is sent and a FALLBACK event is queued.
   * - Cut-off while the job runs passes 1 to 3
     - The job is aborted and its state writes are not made. The fallback
       map follows as above.
   * - Cut-off while the job is in pass 4
     - The job finishes its state writes, so every allocation of the port
       carries the same job, but its map is discarded and the next job
       continues from the state before it. The fallback map follows as
       above.
   * - Cut-off while the map is being planned or written
     - The plan is aborted and the map discarded. The fallback map follows
       as above.
   * - Cut-off while the map is being emitted
     - Emission stops at once. No further descriptor of the map is
       transferred after the edge that samples the cut-off, and the
       fallback map follows as above.
   * - End-of-map transferred at the edge that samples the cut-off
     - The transfer is too late. The map is discarded and the fallback map
       follows as above.
   * - Cut-off of one port while the engine runs another port's job
     - No effect on the other port.
   * - Cut-off while a fallback build for the same port runs
     - The fallback build is never aborted.
   * - Frame-start strobes of several ports in the same cycle
     - The jobs are queued in a fixed order. No map depends on the order,
       only the time at which each map is complete.
   * - Frame start while the replay of the previous cut-off still runs
     - The job waits until the replay has finished.
   * - Quiet-window or PLOAM request taken by a job whose map is then
       discarded
     - The request is held until the cut-off and removed only when the
       map that carried it was used, which raises QW_DONE or PLOAM_DONE.
       Otherwise it is offered again to the next job.
   * - Quiet-window request that fails the room, space or position check
     - The job rejects it with a QW_REJECT event, it takes no part in the
       map and it is removed. The room check fails when the committed
       table leaves fewer than two descriptors or two bursts for each
       window of the job, this one included (Quiet windows, section
       "Window check").
   * - PLOAM request for an allocation that is invalid, whose ONU is
       disabled for the job, or that has less than 12 words of excess room
     - The job makes no PLOAM grant and drops the request. It is removed
       with a PLOAM_DROPPED event when the job's map is used, and offered
       again to the next job when the map is discarded. A request that
       only lacks room in the frame is kept for the next job.
   * - Quiet-window or PLOAM request written at or after FS(n)
     - The job of FS(n) does not see it (rule 1). The next job does.
   * - Push to a full quiet-window or PLOAM request queue
     - The write completes with ``pslverr`` high and queues nothing.
   * - Event offered while the port's event queue is full
     - The event is dropped and the sticky overflow flag is set, which
       holds ``irq`` high until software clears it. No source is ever
       stalled.
   * - Event of a disabled code
     - It is not queued.
   * - Events from several sources in the same cycle
     - All are queued if there is room. Their order is free, and the
       events of one source keep their order.
   * - APB read of the event queue while an event is queued
     - The order is free. No event is lost or read twice.

Performance
===========

The block is designed to write every map into its map SRAM within 40,000
cycles of its FS, with all ports loaded and arbitrary frame phases. With
strobes spaced as `Requirements on the framers`_ asks and ``grant_ready``
held high, no fallback map is then expected. The test plan lists these
targets with the make targets that measure them.

The status stream of a port is accepted at one record per cycle while the
port is the only one sending records and its ingest queue has room. While
all four ports send records, each is accepted at one record in four cycles
or faster while its queue has room. A report takes a read and a write of
the report table, so the reports of one port alone are applied at one in
two cycles, and a flood of reports longer than the queue is then taken at
that rate. At the status rate of a loaded port (about 800 records per
frame) the queue never fills.

Release contents
================

Every unit of the block is present. Quiet-window and PLOAM requests are
accepted, checked and removed by their own unit, accepted windows are
placed in the map with their grant, and the assignment engine makes the
PLOAM grants outside windows and keeps two descriptors and two bursts for
each window of the job. Admission keeps no descriptor or burst for quiet
windows, so a port can serve as many ONUs with fixed or assured words as
a map has bursts, and a window that the committed table leaves no room
for is rejected. A PLOAM request that can never be granted is dropped
with an event.

Registers
=========

The register map, the commit sequence and the admission rules follow.

.. include:: configuration.rst
