Burst timeline and monitoring
=============================

Two units account for the map that a port used. lr_tln turns the replay of
the used map into the burst timeline that the burst-mode receiver wrapper
reads on ``timeline_valid``, ``timeline_ready`` and ``timeline_data``.
lr_mon keeps the bursts that the map expects, matches them against the burst
records of the upstream framer, counts consecutive misses per ONU, raises the
rogue, missing, protocol and alarm events, and counts granted and used words
per allocation for the counter window. Both units take the replay that lr_map
sends after every cut-off (Maps, section "Replay"), so a discarded map leaves
no trace in either of them.

Every port has its own queues, and nothing in one port waits for another
port. All cycle numbers are counted at the internal strobes ``fs[p]`` and
``co[p]``.

Bursts of a replay
------------------

lr_tln and lr_mon cut the replay of a port into bursts by the same rule. The
records of one replay are taken in order, and records of size zero (the
record of an empty map) are skipped. A record starts a new burst when one of
the following holds:

* it is the first record of size one or more in the replay;
* its WINDOW bit is set, or the WINDOW bit of the record before it was set;
* its ONU is not the ONU of the record before it;
* its START is not the START plus SIZE of the record before it, modulo
  65,536.

Otherwise it continues the burst of the record before it. "The record before
it" is the previous record of size one or more in the same replay. A record
with the WINDOW bit set is the grant of a quiet window and is a window of its
own, never part of a burst. The ONU, profile and start word of a burst or
window are those of its first record, and its frame tag is the replay's
FTAG, the frame the map is used for. A map holds at most ``NBURST`` bursts
and windows together.

lr_tln takes the burst profiles from the configuration bank named in each
replay record, which is the bank that built the used map. A bank flip at the
next frame start therefore does not change a replay that is still running.
The post-commit copy into the old bank must wait until ``map_bank_busy``
shows no map of that bank still to be replayed, because lr_tln reads the
bank while the replay runs.

Burst timeline
--------------

For every burst and window of the replay, in replay order, lr_tln sends two
timeline events on the port's stream: a reset event (TYPE 0) and then an
enable event (TYPE 1). With G, P and D the guard, preamble and delimiter
lengths of the burst's profile, the stamps are these.

==========  =======================================  ======================
Event       Burst                                    Window
==========  =======================================  ======================
reset       (start word - G - P - D) mod 65,536      start word
enable      (reset stamp + G) mod 65,536             start word
==========  =======================================  ======================

ONU and PROF are those of the burst's first record and FTAG is the replay's
frame tag. A replay of an empty map sends no event. The format is given in
the interface specification, section "Timeline events".

Each port has a timeline FIFO of 2 x ``NBURST`` entries (512 with the
default build, two frames of 256 bursts) in a one-read one-write RAM of its
own. An entry holds one burst or window and gives both of its events.
``timeline_valid`` and ``timeline_data`` are driven from the registered
output of that RAM and a valid and phase flop, so they depend on no input
of the same cycle, and an offered event stays until it is taken.

One builder and one reader serve the ports by request, round robin among
the ports that have work waiting, so a lone busy port has the whole of both.
Each port holds a replay record in an input register, whose ready is high
while the register is empty or the builder takes it in that cycle. A port
requests the builder while its register holds a record and its FIFO has
room for one more entry. The granted record is cut into bursts, the burst
profile of the port and of the bank named in the record is selected and
registered with it, and one cycle later the stamped entry is written into
the port's FIFO. A port requests the reader while its FIFO holds an entry
and it offers no event or its enable event is taken in that cycle. The
read moves the entry onto the RAM output, which offers its reset event in
the next cycle. A port whose enable event is taken without a read offers
nothing for a cycle and then requests again. A lone port thus sends one
event per cycle for as long as the receiver takes them, and four busy
ports share one read per cycle, two events each.

An event is offered at most 2 x ``NPORT`` + 2 cycles after its replay record
entered the input register (10 cycles with four ports, 4 with one busy port),
unless the port's FIFO holds earlier entries.

When the receiver wrapper holds ``timeline_ready`` low, the FIFO fills.
While it is full, lr_tln holds its replay ready low, and the replay of that
port waits in lr_map. Because lr_top hands the replay to every consumer in
the same cycle, lr_rpt, lr_tme and lr_mon of that port wait with it. No
record of the replay is lost, repeated or reordered, and the other ports do
not wait. A long stall also holds the port's status records behind the
cut-off barrier, so ``status_ready`` of that port eventually goes low. A
wrapper that accepts the events of the map used for frame n+1 before
``cutoff`` (n+1), as the interface specification requires, never fills the
FIFO.

Expected bursts
---------------

For every burst of a replay, lr_mon appends one expected burst to the port's
expected-burst queue: the frame tag, the ONU and the start word. A window
makes no expected burst, because the response can arrive anywhere in the
window, and a replay of an empty map makes none. The queue holds
4 x ``NBURST`` entries per port (1,024 with the default build), in a
region of one single-port SRAM shared by the ports. Up to three frames of bursts can be open at once, plus the
frame being closed, so the queue never fills when the framers follow the
interface specification. If it is full, the replay waits as described for
the timeline.

Status order
------------

lr_mon sees the input of a port in the order of the port's status ingest
FIFO (Reports), which is the order at the pins: a status record transferred
before the edge that samples a strobe is ahead of that strobe, and one
transferred at that edge or later is behind it. lr_mon acts on the following
items one at a time, in that order:

* the replay of CO(n), which appends the expected bursts of frame n+1 and
  adds the granted words;
* the frame-start mark of FS(k), which lr_rpt pulses on ``rpt_fs_mark``
  when FS(k) reaches the head of its ingest FIFO, after every record ahead
  of it;
* a burst record;
* an allocation record, which adds its used words.

A verification model that processes the strobes and records of a port in
pin order, and the replay of each cut-off at its CO, predicts every verdict,
event and counter value. Only the cycles in which events are raised depend on
the implementation.

The upstream framer must send the burst records of a port in the order in
which the bursts were received: every record of frame f before any record of
frame f+1, and the records of one frame in ascending start word. Records with
verdict 2 may come anywhere. lr_mon relies on this order to give a burst
that was skipped its missing verdict before the frame closes.

Matching burst records
----------------------

Frame tags are compared modulo 16. Tag a is older than tag b when
(b - a) mod 16 is between 1 and 7.

A burst record with verdict 2 raises a ROGUE event and does nothing else.
Every other burst record (verdict 0, 1, or the forbidden 3) is matched
against the head of the expected-burst queue as follows, repeated until a
step ends the record:

1. When the queue is empty, the record raises a PROTOCOL event and ends.
2. When the head has the record's frame tag, ONU and start word (BSTART),
   the head receives the record's verdict and leaves the queue. Verdict 0 is
   received, verdicts 1 and 3 are missing. The record ends.
3. When the head's tag is older than the record's tag, or the tags are equal
   and the head's start word is below BSTART, the head receives the missing
   verdict and leaves the queue. Matching goes on with the next head.
4. Otherwise the record raises a PROTOCOL event and ends. The queue is not
   changed.

A record for a burst that has already had its verdict, a record for a frame
that has been closed and a record that no map asked for all end in step 4 or
step 1.

Frame close
-----------

lr_mon counts the frame-start marks of each port modulo 16, starting from 0
after reset, so the mark of FS(k) sets the count m to k mod 16. At each mark,
every head of the queue whose tag is older than (m - 1) mod 16 receives the
missing verdict and leaves the queue, until the head is younger or the queue
is empty. The expected bursts of frame f are therefore closed by the mark of
FS(f+2), which matches the interface specification: a record for a burst of
frame f must be accepted before FS(f+2) takes effect.

Verdicts, miss counts and alarms
--------------------------------

Each port keeps a consecutive-miss count for each of its ``NONU`` ONUs. The
counts are in one single-port SRAM shared by the ports, are cleared by the
initialization sweep and cannot be read over APB.

* A received verdict sets the ONU's count to 0.
* A missing verdict raises a MISSING event and adds 1 to the ONU's count,
  which saturates at 255. When the count was T - 1 before the miss and the
  threshold T is not 0, the miss also raises an ALARM event.

The ALARM event is therefore raised once, when the count reaches T. Further
misses raise MISSING only, until a received verdict clears the count and a
new run of T misses raises the next ALARM. A threshold of 0 disables the
alarm.

T is the ALARM register of the port, read from the active bank when lr_mon
handles a frame-start mark, so it is the value of the configuration in force
at FS(k) from the mark of FS(k) on. The verdicts given at that mark's frame
close use the new value. T is 0 after reset until the first mark.

Events
------

lr_mon raises MISSING, ROGUE and PROTOCOL on ``mon_ev`` (source
``LR_EVS_MON``) and ALARM on ``mon_alarm_ev`` (source ``LR_EVS_ALARM``),
at most one event per port and channel in a cycle, never stalled. The events
of one channel keep the order of the matching steps above. The order between
the two channels is free.

=========  ====  ======  =======================  ==========================
Event      Code  INDEX   AUX                      FTAG
=========  ====  ======  =======================  ==========================
MISSING    6     ONU     start word, bits 15:2    the expected burst's tag
ROGUE      7     ONU     BSTART, bits 15:2        the record's tag
PROTOCOL   8     ONU     BSTART, bits 15:2        the record's tag
ALARM      9     ONU     the count (T)            the tag of the missed burst
=========  ====  ======  =======================  ==========================

Word counters
-------------

lr_mon keeps two 48-bit counters for every allocation of every port, in
single-port banks named per entry by a one-read one-write live-value table
(see the Microarchitecture document).

GRANTED
  Every replay record of size one or more adds its SIZE to the counter of
  its allocation. Window grants and every piece of a split grant count.

USED
  Every allocation record adds its USED field to the counter of its
  allocation, whether or not it carries a report.

The counters wrap modulo 2\ :sup:`48`. They are cleared by the
initialization sweep after reset and are read only. Entry i of port p sits
at 0x30000 + p x 0x4000 + i x 16 in the counter window.

======  ==========  =========================================================
Offset  Name        Read value
======  ==========  =========================================================
0x0     GRANTED_LO  bits 31:0 of GRANTED, and a snapshot of bits 47:32
0x4     GRANTED_HI  bits 15:0 are bits 47:32 of GRANTED (see below)
0x8     USED_LO     bits 31:0 of USED, and a snapshot of bits 47:32
0xC     USED_HI     bits 15:0 are bits 47:32 of USED (see below)
======  ==========  =========================================================

lr_mon has one snapshot register for the whole block. A read of a low word
stores bits 47:32 of the same counter value in the snapshot and marks it
with the port, allocation and counter. A read of a high word returns the
snapshot when its mark names the same port, allocation and counter, and bits
47:32 of the counter as it is now otherwise. A high-word read leaves the
snapshot unchanged, and reset clears its mark. When you read the low word
and then the high word of a counter, the pair is one value of the counter,
even when an update lands between the two reads. A read that meets an update
of the same counter returns the value either before or after the update,
and the order is free. Bits 31:16 of a high word read as zero.

A write anywhere in the counter window completes with PSLVERR and changes
nothing. So does a read of an allocation index of ``NALLOC`` or more, which
only a reduced build has, with read data zero. Accesses wait for
initialization in lr_csr like the other table windows.

Throughput
----------

Each counter kind (granted, used) has one counting pipeline for the four
ports. Each port has a one-record buffer for its replay records and one
for its allocation records, and a buffer takes a record while it is empty
or while its update starts. A replay record of size zero adds nothing and
is not buffered. Each cycle a pipeline starts the update of one full
buffer, round robin among the ports with a full buffer, and writes the sum
two cycles later. The update behind it reads the same counter in time, or
takes the sum just computed. A lone port therefore has its records taken at
one per cycle per kind, and four busy ports at one every fourth cycle each.
A counter read goes ahead of the updates of its kind in the next cycle and
returns its value two cycles later.

Each port has a push register for the expected burst of its last replay
record, and one push per cycle is written into the queue RAM, round robin
among the ports. A port's replay record is taken while its push register
is empty or pushes in that cycle.

One matcher serves the burst records and frame-start marks of the four
ports, one operation at a time, round robin among the ports with a record
or mark waiting. Each port has a one-record buffer for its burst records,
which takes a record while it is empty and no mark of the port waits, and
keeps it until the record's operation ends. An operation takes one cycle
to read the head of the queue and two cycles per verdict, and a rogue
record takes one cycle. A push takes the queue RAM ahead of a read, which
then waits a cycle. The replay of a port waits while its burst record
waits or is being matched, so that the record never meets expected bursts
of a later replay, and a port is served only after its pushes have landed.
These rates only slow the drain of the ingest FIFO, which carries at most
1,280 records per frame, and the replay of at most 512 records.

Reset
-----

Reset empties the timeline FIFOs and the expected-burst queues, clears the
snapshot mark and the mark counts, and sets every threshold to 0. While
``rst_n`` is asserted ``timeline_valid`` is low and no event is raised.
After reset lr_mon clears its live-value tables (one allocation of every
port per cycle) and the miss counts in parallel, one entry per cycle
(``NALLOC`` or ``NPORT`` x ``NONU`` cycles, whichever is more). Until that sweep has finished it takes no replay record,
no status record and completes no counter access, which then waits with
PREADY low. lr_tln needs no sweep. A replay that a reset cuts short is lost
with the rest of the frame's state, as the interface specification states
for every stream.

Internal interfaces
-------------------

The buses are packed per port as in the Microarchitecture document.

lr_tln
^^^^^^

=================  ==============  ======  ====================================
Signal             Width           Dir     Meaning
=================  ==============  ======  ====================================
``co``             ``NPORT``       in      cut-off, not used
``csr_bank``       ``NPORT``       in      active bank, not used
``csr_rp_cfg``     ``NPORT`` x     in      profile lead and overhead of every
                   2 x 72                  port and bank (``LR_RPC_*`` fields)
``tln_rp_valid``   ``NPORT``       in      replay valid, gated by lr_top
``tln_rp_ready``   ``NPORT``       out     replay ready, independent of valid
``map_rp_data``    ``NPORT`` x 61  in      replay record
``tl_valid``       ``NPORT``       out     timeline event valid, registered
``tl_ready``       ``NPORT``       in      timeline event ready
``tl_data``        ``NPORT`` x 31  out     timeline event
=================  ==============  ======  ====================================

lr_mon
^^^^^^

===================  ==============  ======  ===================================
Signal               Width           Dir     Meaning
===================  ==============  ======  ===================================
``mon_rp_valid``     ``NPORT``       in      replay valid, gated by lr_top
``mon_rp_ready``     ``NPORT``       out     replay ready, independent of valid
``map_rp_data``      ``NPORT`` x 61  in      replay record
``rpt_used_valid``   ``NPORT``       in      used words valid, gated by lr_top
                                             with the ready of lr_tme
``mon_used_ready``   ``NPORT``       out     used words ready
``rpt_used_data``    ``NPORT`` x 26  in      allocation (9:0), used words
                                             (25:10)
``rpt_burst_valid``  ``NPORT``       in      burst record valid
``mon_burst_ready``  ``NPORT``       out     burst record ready
``rpt_burst_data``   ``NPORT`` x 57  in      burst record as received
``rpt_fs_mark``      ``NPORT``       in      FS barrier reached the head
``csr_bank``         ``NPORT``       in      active bank, not used
``csr_mon_alarm``    ``NPORT`` x 8   in      ALARM of the active bank
``csr_ur_*``         section below   in      unit register request
``mon_ur_done``      1               out     access done, pulse
``mon_ur_rdata``     32              out     read data with done
``mon_ur_err``       1               out     error with done
``mon_ev_*``         ``NPORT``,      out     MISSING, ROGUE, PROTOCOL
                     ``NPORT`` x 32
``mon_alarm_ev_*``   ``NPORT``,      out     ALARM
                     ``NPORT`` x 32
===================  ==============  ======  ===================================

The event data outputs are zero in every cycle in which their valid is
low. The ready outputs depend only on the unit's state, never on the valid
inputs. lr_top gives each consumer of the replay a valid that is
``map_rp_valid`` ANDed with the ready of every other consumer, so every
record is transferred to all of them at one edge. The used words reach
lr_tme and lr_mon the same way. The counter accesses
arrive from lr_csr on the unit register bus with target ``LR_UR_MON``:
``csr_ur_port`` selects the port, ``csr_ur_addr`` bits 13:4 the allocation
and bits 3:2 the word. ``mon_ur_done`` pulses once per request, one or more
cycles after it.
