Status ingest and report table
==============================

lr_rpt takes the status stream of every port into an ingest FIFO, applies the
allocation records to the port's report table in order, applies the grant
updates of the replayed map, and serves the demand of each allocation to
lr_asg in pass 1. Frame-start (FS) and cut-off (CO) barriers in the FIFO keep
the ordering contract of the interface specification. The ports share one
FIFO RAM, in which each port has its own region, and one read-modify-write
(RMW) pipeline. Each port keeps its own report table slice. The FIFO RAM
and the slices are single-port SRAM behind the project's RAM wrapper.

The shared stages serve the ports that have work waiting, in round-robin
order, with no fixed slots. A port that is the only one with work gets the
whole FIFO RAM and the whole RMW pipeline, and a reduced build with two
ports loses no cycle to the missing ports.

All cycle numbers below are counted at the internal strobes ``fs[p]`` and
``co[p]``, which lr_top registers once from the ``frame_start`` and ``cutoff``
pins.

Report table
------------

The report table holds one entry per allocation and port (1,024 entries of
121 bits per port). Every entry is zero after initialization.

============  =====  ============================================================
Field         Bits   Meaning
============  =====  ============================================================
occupancy     24     reported occupancy in words, less the grants applied since
stamp         16     frame number of the last report taken
holdover      8      corrupted reports since the last good one, saturating at 255
stale         1      set by the aging sweep, cleared by a report
history       4x18   granted words of the four newest used frames (see below)
============  =====  ============================================================

The slot of frame tag t is slot t mod 4, so the four slots always belong to
four different frames. A slot holds the upper two bits of its frame tag
(bits 1:0) and 16 bits of granted words (bits 17:2). Its number gives the
lower two bits of the tag, and a slot with zero words is empty. Every grant
update adds at least one word, so no filled slot looks empty.

Each port also keeps the tag of its newest used frame, v. It is set by every
replay record that is accepted, and it has no value until the first replay
of the port after reset.

Status ingest
-------------

Records are taken from the port's ``st_valid``, ``st_ready`` and ``st_data``
and are delayed by one register, so that they line up with the strobes,
which lr_top also delays by one register. A record transferred at the same
rising edge at which a ``frame_start`` pin is sampled high, or later, is
placed behind the barrier of that FS. The same holds for ``cutoff`` and the
CO barrier. The record, the FS barrier and the CO barrier seen in one cycle
form one FIFO entry (60 bits with the record), and they are applied in the
order CO, FS, record. The interface specification does not allow both
strobes of a port in one cycle.

A barrier that arrives without a record waits in a tail register while the
port offers a record (``st_valid`` high in the previous cycle), and shares
the entry of the next record that comes without a barrier. The barriers of
a port that keeps sending records therefore take no RAM write or read of
their own, and the port's records keep their rate across its FS and CO. The
barrier is written alone in the cycle after the offer ends, or when an entry
in any other form arrives behind it. Such an entry waits one cycle in the
tail itself when it carries a record.

Each port has a region of 2,048 entries in the FIFO RAM. The RAM is split
into two banks of ``NPORT`` x 1,024 entries of 60 bits. Entry k of a region
is held in bank k mod 2, so a port writes and reads its entries in the two
banks by turns. Ahead of the RAM, a port holds up to two records and up to
four staged entries. An entry goes straight to the RAM in the cycle in which
it is formed when nothing is staged ahead of it and its bank takes the write.
Behind the RAM, a port holds its head entry in a register. A frame carries at
most 1,280 records (1,024 allocation records and 256 burst records), so a
full frame of records fits behind an FS barrier that is held for the longest
job backlog (about 30,000 cycles) with room to spare.

Each bank makes one access per cycle. A write goes ahead of a read, unless a
port whose read lost that bank in the previous cycle reads again, and the
ports take turns within the writes and within the reads. A port writes its entries to the two banks
by turns, so a read that lost a bank to the write of its own port gets it
in the next cycle, and a port that is the only one with records never waits
to write. A port reads its next entry while its head is
free or is being taken. The read lands in the next cycle and is kept only if
the head is free then. Otherwise it is dropped and made again later, so a
head that stalls costs one read.

``st_ready`` comes from a register. It is high in the cycle after an edge
that leaves the port with at most one record waiting for its entry and with
fewer than 2,040 entries (``DEPTH`` - 8), counting its region, its staged
entries, its tail and a record accepted at that edge. It is low during reset and
until ``init_done`` is high. Barriers are never
refused, and the 8 spare entries take the strobes that arrive while the FIFO
is full. The spacing rules of the interface specification let no strobe
find two entries without a record in the staging and the tail together.

The interface specification states the rates at which the status stream is
accepted. A port that is the only one with records accepts one record in
every cycle while its FIFO has room, and drains one record per cycle from
its head. A report takes one read and one write of the port's own slice, so
the reports of a single port are applied at one every two cycles, and a
FIFO that holds mostly reports then fills. When every port is busy, each
port accepts at least one record in four cycles while its FIFO has room.
The unit test rpt_rate measures these rates (see Verification).

Order of application
--------------------

The FIFO entries of a port are handled strictly in order, and a port can
take one step in every cycle.

CO barrier
  The replay of the cut-off is accepted (``rpt_rp_ready[p]`` high) only while
  the CO barrier is at the head of the FIFO, after every entry ahead of it,
  and while neither the used-word nor the burst output holds a record. The
  consumers therefore take every record ahead of the cut-off before its
  first replay record.
  An accepted record waits in the port's replay register, which holds one
  record, so ``rpt_rp_ready[p]`` is low from the transfer until the record
  has been applied. Every replay record sets v to its frame tag when it is
  accepted and, when its size is not zero, becomes a grant update of its
  allocation. A record of size zero is applied in the cycle after it is
  accepted, and a grant update is applied when the RMW pipeline issues it.
  The barrier is removed when the record with the last flag has been
  applied. A port applies at most one replay record every two cycles.
  Grant updates read no port configuration, so the bank bit of the replay
  record (``LR_RP_BANK``) is not used.

FS barrier
  When the oldest FS barrier is at the head and neither output holds a
  record, ``rpt_fs_mark[p]`` is high for one cycle. Every record accepted
  before that FS has then been taken on the used-word or burst output, and
  no record behind it has left the FIFO. lr_mon closes its frame with the
  mark. ``rpt_fs_ready[p]`` is high from the mark on while the barrier is at
  the head, no report or grant update of the port is still in the RMW
  pipeline or waiting to be written again, ``tme_busy[p]`` is low, and no
  release is pending for that barrier. The pipeline state reaches
  ``rpt_fs_ready[p]`` through a register, so it rises one cycle after the
  last such update has been written. Once a release has been counted and
  the barrier is at the head with its mark given, it is removed in the first
  cycle in which ``tme_busy[p]`` is low. lr_arb may release a
  barrier that has not reached the head yet (a dropped job), so releases are
  counted per port (up to 15 pending) and each one removes the next FS
  barrier to reach the head. ``rpt_fs_ready[p]`` may stay high in the cycle of
  the release itself. Removing an FS barrier advances the port's ingest frame number by
  one. It is 0 after reset, so it equals the frame number of lr_csr at the
  time the records behind the barrier were transferred.

Allocation record
  A record without report-present leaves the FIFO in a cycle in which the
  used-word output is free or is taken, and changes no report state. A
  record with report-present becomes a report update of its allocation. It
  leaves the FIFO in the cycle in which the RMW pipeline issues the update,
  which needs the used-word output free or taken, because an issued update
  always completes. Its used words appear on ``rpt_used_valid`` and
  ``rpt_used_data`` in the cycle after it leaves.

Burst record
  The record is offered unchanged on ``rpt_burst_valid`` and
  ``rpt_burst_data`` from the head register while it is the next step of
  the port, and leaves the FIFO when it is taken.

lr_tme and lr_mon are the consumers of the used words, and lr_mon of the
burst records. Each output holds one record, and its valid and data stay
unchanged until the cycle in which ``used_ready[p]`` or ``burst_ready[p]``
is high. The readies may change in any cycle and must not depend on the
valids. While the used-word output is not taken the FIFO stops at the next
allocation record, and while a burst record is not taken the FIFO stops at
that record, so backpressure delays reports and barriers but loses
nothing.

========================  ======  ============================================
Output                    Bits    Content
========================  ======  ============================================
``rpt_used_data``         9:0     allocation index
                          25:10   used words
``rpt_burst_data``        56:0    the status record as received
========================  ======  ============================================

Ingest-full event
-----------------

The FIFO counts as full while it holds 2,040 entries or more (8 or fewer
free), which is when it refuses records for lack of room. In the first
cycle in which it is full, ``rpt_ev_valid[p]`` is high for one cycle with an
INGEST_FULL event record on ``rpt_ev_data[p]``: code 10, INDEX 0, AUX 0 and
FTAG the low four bits of ``csr_frame_num[p]`` in that cycle. The event is
then disarmed. It is armed again once the FIFO holds 1,024 entries or fewer,
half its depth, so a FIFO that a flood keeps near full raises one event, and
a second event needs the FIFO to drain by about 1,000 records first. The
count of entries is the one that ``st_ready`` uses.

Updates
-------

Every update reads one entry, computes the new value and writes it back. The
result of each update depends only on the entry as left by the updates
before it in FIFO order (and the sweep, which changes no result). Every
update also empties the old history slots of its entry, as the sweep does
(Aging sweep), which the rules below leave out.

Report
  Let f be the record's frame tag and d = (v - f) mod 16, or d = 0 while the
  port has no v. v is taken when the update is computed, while the record
  is still at the head, so a replay that follows the record in FIFO order
  never changes d. When the corrupted flag is set, or when d is 4 or more, the
  report is corrupted. Otherwise the new occupancy is the record's occupancy
  less the sum of the granted words of every filled history slot whose tag t
  satisfies (v - t) mod 16 < d, clamped at zero. These are the frames f+1 to
  v. Because the sweep clears older slots, the sum equals the words granted
  to the allocation in the d newest used frames. The stamp is set to the ingest frame number, the holdover count and the
  stale flag are cleared, and the history is kept.

Corrupted report
  The occupancy, stamp, stale flag and history are kept, and the holdover
  count is incremented unless it is 255.

Grant update
  A replay record of size s > 0 and frame tag u lowers the occupancy by s,
  clamped at zero. When history slot u mod 4 holds tag u, s is added
  to its words, saturating at 65,535. Otherwise the slot is set to tag u and
  words s. The stamp, holdover count and stale flag are kept.

Example: a map used for frame 6 grants 300 words to allocation 5, and its
replay lowers the occupancy from 1,000 to 700 and fills slot 2 with
(6, 300). A report of 900 words tagged frame 5 then arrives. With v = 6 and
f = 5, d = 1, so the 300 words of frame 6 are subtracted and the occupancy
becomes 600. The same report tagged frame 6 would set 900, because the ONU
had already sent those words when it reported.

Demand in pass 1
----------------

When ``asg_p1_rd`` is high, lr_rpt reads entry ``asg_p1_index`` of port
``asg_p1_port``, and ``rpt_p1_demand`` carries the result exactly
``LR_P1_LAT`` (3) cycles later. Reads can follow each other in every cycle.

The demand is zero when any of these holds, and the occupancy otherwise:

* the stale flag is set;
* the age, (n - stamp) mod 65,536, is above the aging limit or is 32,768 or
  more, where n is the port's current frame number (``csr_frame_num[p]``);
* the holdover count is above the holdover limit.

Both limits come from the port configuration of the active bank
(``csr_bank[p]``): the aging limit from the ``LR_PCFG_AGING`` field (16 bits)
and the holdover limit from ``LR_PCFG_HOLD`` (8 bits). An aging limit of
32,768 or more therefore acts as 32,767. A record applied before FS(n) has a
stamp of n-1 or less, so the smallest age a job sees is 1, and an aging
limit of 0 (the reset value) makes the demand of every reporting allocation
zero. With a holdover limit of 0 the first
corrupted report zeroes the demand, and the next good report restores it.

The sweep sets the stale flag only at an age of 32,768 or more, so the first
two conditions together are the same as a true age (n - stamp, counted
without the modulo) above the smaller of the aging limit and 32,767, and you
can model them in that form.

An entry that was never reported has occupancy zero, so its demand is zero.

Aging sweep
-----------

A background sweep visits the entries of each port in index order. It sets
the stale flag of an entry whose age is 32,768 or more, so that the 16-bit
stamp can wrap without a stale entry looking fresh, and it empties every
filled history slot whose tag t has (v - t) mod 16 of 4 or more, so that a
slot is never taken for a frame 16 frames later. Every report, corrupted
report and grant update also empties such slots in the entry it writes
(except the slot that a grant update fills). None of these changes alters a
result of the rules above. The sweep writes an entry only when it changes
it.

A visit is made in one of three ways, and each takes the next entry of the
port's own sweep address:

* A pass 1 read of the entry counts as its visit when the sweep would not
  change the entry. During a pass 1 of port p no report or grant update of
  port p writes its slice, so the read shows the entry as it stands. A
  pass 1 reads the entries in index order, so a sweep that meets no entry
  to change follows the whole pass without a slice cycle of its own.
* The port makes a visit through the RMW pipeline in a cycle in which it has
  no report or grant update to issue and its slice is free. A visit whose
  write would fall in a cycle in which a new update of its port waits gives
  the write up and is made again later.
* Each port counts the visits it owes at a pace of one per 256 cycles
  (``LR_RPT_SWEEP_GAP``), less the visits it has made. Once it owes 1,024
  visits (``LR_RPT_SWEEP_LAG``), its RMW visits go ahead of its updates and
  keep their writes until the count falls below 1,024.

A visit that cannot be made (a slice refused during the port's pass 1)
keeps its request until it is granted, without holding back the other
ports. The sweep therefore takes
a cycle from the reports of a port only when the port has owed 1,024 visits,
which needs 262,144 cycles in which neither a pass 1 nor an idle cycle
visited an entry, and then one visit (a read, and a write when it changes
the entry) in 256 cycles.

The history rules above need every entry to be visited within 12 frames. A
round of the sweep (1,024 visits) takes at most (1,024 + 1,024) x 256 =
524,288 cycles, 10.5 frames of 50,000 cycles, plus the cycles in which the
port's slice is held by pass 1. Assertion ``a_sweep_round`` checks every
round against 528,384 cycles in every Verilator test. The unit tests print
the longest round they see (``make test UNIT=rpt``). rpt_full_size, with
far more records per cycle than the specification allows, fails a round
longer than two frames (100,000 cycles), and rpt_sweep_flood fails one
longer than 528,384 cycles.

RMW pipeline and slice access
-----------------------------

One RMW pipeline serves reports, grant updates and sweep visits of every
port and issues at most one update per cycle. In each cycle it takes one
update from the ports that have one ready, in round-robin order, and a
report or grant update goes ahead of a sweep visit of a port that owes
fewer than 1,024 visits. A report takes part in the pick while its
used-word output is full, because ``used_ready[p]`` arrives late in the
cycle. When the picked report cannot go, no update is issued in that cycle
and the turn still moves on, so the port cannot hold the pipeline. Each update is one read and one write of the port's slice,
requested on ``rpt_req`` with the requester of the update
(``LR_RPT_REQ_INGEST``, ``LR_RPT_REQ_GRANT`` or ``LR_RPT_REQ_SWEEP``) and
made in the cycle of its grant.

==========  ===============================================================
Cycle       Step
==========  ===============================================================
t           read request; the update is issued when it is granted
t + 1       the entry is captured from the slice, or from an older result
t + 2       the new value is computed
t + 3       write request; the update completes when it is granted
==========  ===============================================================

A port can issue updates in consecutive cycles, so an update can read an
entry that one or two older updates of its port have still to write. The
pipeline then takes the entry from the newer of their results instead of
the slice, and updates on one entry give the same result as updates made
one after the other. A port does not read its slice in a cycle in which it
writes it, so a single port issues at most three updates in six cycles, one
every two cycles on average. An update is not issued while a sweep visit
of the same entry and port is in flight, because a visit can be dropped
after its result was computed. A sweep visit that changes nothing completes
at t + 3 without a write, and its port may read its slice in that cycle.

An issued report or grant update always completes. When its write is
refused, it joins a park of four updates, and every later report or grant
update of its port joins the park behind it instead of writing. The port
issues nothing new while it has an update in the park. The oldest parked
update is issued again, from the read, once no update of its port is in the
pipeline, and leaves the park when its write is granted. While the park
holds an update, a new update is issued only when every report and grant
update in flight could still join the park. A refused sweep visit is
dropped and made again. Only the port's own pass 1 refuses its slice,
because lr_rpt is the only other requester and raises one request per port
at a time.

``rpt_req`` is driven from a register, so no input of lr_rpt reaches lr_arb
in the same cycle. Each port raises one line at a time, chosen one cycle
ahead for the access that the port is expected to pick: the write back of
the update that reaches t + 3, else the oldest parked update of the port,
else a late sweep visit, else the report or grant update at its head, else
a sweep visit. A port with none of these raises the ingest line while it
runs, so a record that reaches the head finds the request already raised.
A grant on any line of the port serves whatever access the port picks in
that cycle, and a cycle with nothing to do is left unused.

A request that is refused is raised again on the same line in every cycle
until it is granted, because the grant bound of Maps ("Slice arbitration")
holds only for held requests. A write back refused this way joins the park.

lr_arb grants no access of port p while a job of port p is in pass 1, and
``rpt_fs_ready[p]`` guarantees that no report or grant update of the port is
in flight or parked when its map job starts. Only a sweep visit may be in
flight, and its write is then refused and the visit dropped. During the
pass 1 of a fallback-build job, whose fixed grants need no demand, report and
grant updates of the port are parked and written after the pass.

Reset and initialization
------------------------

Reset empties every FIFO and pipeline, clears the pending release counts and
the ingest frame numbers, and forgets v. The SRAM is not reset. After reset
lr_rpt writes zero to every report table entry of every port in parallel,
one entry per cycle, and raises ``rpt_init_done`` at the 1,024th rising edge
after reset (``NALLOC`` edges in reduced builds). No report slice access is
requested before that.

Strobes are taken into the FIFO from the first cycle after reset, because
lr_arb releases every FS barrier and lr_map replays after every cut-off,
also during initialization. They wait in the FIFO until ``rpt_init_done``.
No status record is accepted before ``init_done``.

Verification
------------

The unit testbench (``dv/rpt``) drives lr_rpt alone. It stands in for lr_arb
and lr_asg with a job engine that runs one pass 1 at a time, drops a job that
is still queued at its cut-off and aborts one that is in pass 1, and grants
the report slice with a random delay and never during the port's pass 1,
so refused writes fill the park. On request it also runs fallback-build
jobs, which hold a port's slice through a pass 1 without waiting for its FS
barrier. It
stands in for lr_map with a replay driver that sets the bank bit of the
replay records at random. A reference model in the
testbench applies records, barriers and replays in pin order with the rules
above, using true frame numbers instead of the 16-bit stamp and four-slot
history, and predicts the demand of every entry at every pass 1 read and the
used-word and burst streams. Every test also checks that an output holds
its record until taken, that each FS mark comes when exactly the records
accepted ahead of its barrier have been taken, that every refused slice
request is raised again on its line until it is granted, and the format of
every INGEST_FULL event. Traffic is random on fixed seeds, and every test holds
the used-word and burst outputs with ``used_ready`` and ``burst_ready`` low
in 15% of cycles and ``tme_busy`` high in 5% unless it says otherwise. The
random tests offer a record in 4% of cycles per port and around every
strobe, about 2.5 times the rate of the specification. The bound
checkers in ``dv/sva/lr_rpt_sva.sv`` run in every Verilator test. You run
the tests with ``make test UNIT=rpt``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it covers
   * - rpt_random_s1
     - random records, strobes, replays and grant delays, 2 ports and 8 allocations
   * - rpt_backpressure
     - random traffic with both output readies low in 45% of cycles and
       ``tme_busy`` high in 20%, a reset in mid-traffic, and checks that the
       outputs hold until taken and that each FS mark follows exactly the
       records accepted ahead of its barrier
   * - rpt_random_s2_resets
     - the same with three resets in mid-traffic and bank flips
   * - rpt_b2b
     - bursts of traffic on two entries, with a check that each order of
       updates follows closely on one entry (report after report, grant,
       corrupted report and sweep, grant after report) and that updates of
       one entry are issued one or two cycles apart, so that they take the
       older result by forwarding
   * - rpt_fifo_full
     - an FS barrier held until the FIFO is full, no record taken in 2,000 cycles while full, a cut-off taken while full, the drop and the release, and exactly one INGEST_FULL event per port
   * - rpt_drop
     - bursts of records ahead of FS barriers, so that dropped jobs release barriers that have not reached the head
   * - rpt_wrap
     - about 66,700 frames of 48 cycles, so that the stamp wraps, with aging on both sides of the 32,768 limit
   * - rpt_hold
     - the holdover count against its limit, and its clearing
   * - rpt_tag
     - the frame-tag correction of the worked example, and a record four frames behind
   * - rpt_alias
     - a history slot 16 frames old that must not count for the newest frame
   * - rpt_first
     - a record offered from the first cycle after each of two resets, and the ``rpt_init_done`` timing
   * - rpt_full_size
     - random traffic with 4 ports and 1,024 allocations, and a reset in mid-traffic
   * - rpt_rate
     - at 4 ports and 1,024 allocations, with every output ready, one port
       offering a record in every cycle while the others are idle, and then
       every port doing so. Each phase prints the records accepted and
       handed on per cycle. The test fails below one record per cycle
       accepted by the lone port behind a held barrier (0.99) and while it
       takes reports into a FIFO with room (1.0), 0.95 taken and handed on
       while it drains records without a report, 0.5 reports applied from
       a full FIFO, 0.25 accepted by each of four ports behind held barriers,
       0.24 handed on by each of four draining ports, and 0.2 reports
       applied by each of four ports
   * - rpt_rate_2
     - the same at 2 ports and 8 allocations
   * - rpt_rearm
     - one port filled behind a held barrier, drained to about 1,200
       records and filled again with no second INGEST_FULL, then drained
       to about 900 records and filled again with a second one
   * - rpt_sweep_flood
     - at 4 ports and 1,024 allocations, one port offering a report in
       every cycle through 14 frames of 50,000 cycles with its jobs and
       replays. Every window from 20,000 cycles after an FS to 1,000 cycles
       before its CO must take at least half as many reports as it has
       cycles, rounded down, and no sweep round may exceed 528,384 cycles
   * - rpt_sweep_flood_hot
     - the same with the reports of allocations 0 to 15 only and up to 500
       replay records per cut-off, so that the grants of the others leave
       history slots for the sweep to empty
   * - rpt_req_hold
     - reports on both ports while fallback-build jobs take a port's slice
       with its updates in flight, with slices granted at once outside
       pass 1 as lr_arb does. The test fails unless refused requests were
       held while their port parked a write
   * - rpt_barrier_rate
     - at 4 ports and 1,024 allocations, every port offering a used-word
       record in every cycle through frames of 15,000 cycles with their
       jobs and replays. Every window of 4,000 cycles in which the port's
       FIFO did not fill must take at least 1,000 records, and windows
       with the port's FS and with its CO must be among them

The rates that rpt_rate printed in ``make test`` are below, in records
per cycle per busy port.

==========================================  ========  ==========
Phase                                       Accepted  Handed on
==========================================  ========  ==========
one port, barrier held                      1.000     0
one port, records without a report          1.000     0.999
one port, reports into a FIFO with room     1.000     0.500
one port, reports only, FIFO full           0.500     0.500
four ports, barriers held                   0.500     0
four ports, records without a report        0.250     0.249
four ports, reports only                    0.250     0.250
==========================================  ========  ==========

While the lone port takes reports into a FIFO with room, it accepts one
record per cycle but applies and hands on one report every two cycles, so
the FIFO fills. Once the FIFO is full, it takes records at the rate at which
they are applied.

Every test except rpt_wrap, rpt_full_size, the rate tests and rpt_rearm also
runs under Icarus, with
shorter random runs and without the bound checkers, which Icarus cannot run
(tests ending in ``_iv``).

