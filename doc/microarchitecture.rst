=================
Microarchitecture
=================

Linarite-DBA is one engine shared in time by four ports. For every frame
of a port, lr_arb starts a map job in lr_asg, which reads each of the
port's 1,024 allocations once per pass in four passes and sends grant
records to lr_bpl. lr_bpl plans the bursts of the map while lr_asg runs
the next job, and writes the map into one of the port's regions in
lr_map. lr_map sends the map to the downstream framer, decides at the
cut-off whether it was used, and replays the used map to the units that
account for it. Every per-allocation word lives in single-port SRAM, split
into one slice per port, so that a port's job only contends with that
port's own background traffic.

This document is written for the designers of the units. What the block
does at its pins is given in the interface specification, and each unit
document gives the rules of its unit.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 12 48 25 15

   * - Unit
     - Job
     - Main storage
     - State
   * - lr_csr
     - APB4 slave, register file, shadow and commit, post-commit copy,
       admission check, ONU enables, frame counters
     - configuration banks A and B, port configuration RAM and job RAM
     - in the release
   * - lr_rpt
     - status ingest FIFO with barriers, report table with one RMW
       pipeline shared by the ports, grant history, aging sweep, holdover
     - ingest FIFO, report table
     - in the release
   * - lr_asg
     - four passes at one allocation per cycle, divisions, two-phase
       state, grant records
     - state table, scratch tables X and Y
     - in the release
   * - lr_bpl
     - grant lists per ONU and per eighth, anchor clusters, regular
       bursts around obstacles, descriptor writes
     - grant-list RAM
     - in the release
   * - lr_map
     - four map regions per port, early emission, cut-off verdict,
       fallback selection, ONU filter, replay
     - map regions
     - in the release
   * - lr_arb
     - job queue and start conditions, barrier releases, slice arbiters
     - none
     - in the release
   * - lr_tme
     - traffic-monitor averages, demand estimate, probe grants
     - TM table
     - in the release
   * - lr_qwn
     - quiet-window and PLOAM request queues, window checks, removal at
       a used cut-off (the poll-due decision stays in lr_asg)
     - window request RAM shared by the ports (one register-file macro),
       small flop queues
     - in the release
   * - lr_tln
     - burst reset and enable events from the replay
     - timeline FIFOs
     - in the release
   * - lr_mon
     - expected bursts, verdicts, miss alarms, rogue events, granted and
       used counters
     - expected-burst queue RAM and miss counts shared by the ports,
       counter banks and LVTs
     - in the release
   * - lr_evq
     - event queue per port, enables, overflow, interrupt
     - event queues
     - in the release

lr_top registers ``frame_start`` and ``cutoff`` once into ``fs`` and
``co``, synchronizes the reset release through ``lr_rst_sync``, and
connects the units by name. The replay and the used words fan out to
their consumers with a valid gated by the other consumers' readies, so
that every consumer takes each transfer at the same edge. lr_asg takes
the PLOAM flags and the window count of lr_qwn, and lr_qwn watches the
grant records of lr_asg to mark the PLOAM requests whose grant was
planned. The window words of lr_qwn end on a named wire, because the
windows lie outside CAPACITY.

Tables and SRAM slices
======================

Every RAM is an ``lr_spram`` (single port) or ``lr_tpram`` (one read and
one write port) instance, whose read data are valid in the cycle after the
read. The read data of an ``lr_spram`` are undefined after a write, and an
``lr_tpram`` read of the word written in the same cycle returns undefined
data. Arrays of 32 entries or 1,024 bits and more map onto ASAP7 macros in
synthesis. Every per-allocation state table is split into one slice per
port, and a slice serves one access per cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 10 26 24 24

   * - Table
     - Owner
     - Entry per port
     - Written by
     - Read by
   * - configuration bank A and B
     - lr_csr
     - 1,024 x 80 bits, as two 32-bit column RAMs and one 16-bit column
       RAM per bank
     - APB (shadow bank), post-commit copy
     - pass 1 (active bank), admission scan, APB
   * - report
     - lr_rpt
     - 1,024 x 133 bits, with the granted words of the four newest used
       frames
     - report, grant update and sweep RMW
     - pass 1 through lr_rpt
   * - ingest FIFO
     - lr_rpt
     - one RAM of ``NPORT`` x 2,048 x 60 bits, a region per port
     - status stream and strobes
     - report and grant RMW, burst and used outputs
   * - asg state
     - lr_asg
     - 1,024 entries, base and pending copy
     - pass 4
     - pass 1
   * - scratch X and Y
     - lr_asg
     - 1,024 entries, one port at a time
     - passes 1 and 3 (X), pass 2 (Y)
     - passes 2 and 4 (X), pass 3 (Y)
   * - grant list
     - lr_bpl
     - 1,024 records in four banks of 256, one plan at a time
     - grant records in pass 4 or the fallback pass
     - the list walk
   * - obstacle list
     - lr_bpl
     - up to 10 x 38 bits in a 32-entry register-file macro, one plan at
       a time
     - the layout
     - the list walk, two entries ahead
   * - map regions
     - lr_map
     - 2,048 x 55 bits per port, four regions
     - lr_bpl
     - emission, replay
   * - map filter
     - lr_map
     - two copies of one RAM of ``NPORT`` x 2 x ``NONU`` bits, two slots
       per port
     - emission start
     - emission (first copy), replay (second copy)
   * - TM table
     - lr_tme
     - 1,024 entries
     - used-word and grant RMW
     - pass 1 through lr_tme
   * - event queues
     - lr_evq
     - 16 rows x 198 bits per port, one ``lr_tpram`` per port
     - the queuing path
     - APB through EVQ_DATA
   * - counters
     - lr_mon
     - per kind, two banks of 4,096 x 48 bits and an LVT of 1,024 x 8
       bits
     - replay (granted), ingest (used)
     - APB with a high-half snapshot
   * - expected bursts, timeline
     - lr_mon, lr_tln
     - FIFOs of two frames, the timeline in one ``lr_tpram`` of 512 x 46
       bits per port
     - replay
     - burst matching, timeline stream

The ONU enables are held in flops. lr_asg keeps one copy of the enables per
port, latched at the port's frame start, because a job can start long after
its frame start and the other ports' frame starts fall while it waits. The
per-job ONU flags of lr_asg are in a register-file RAM with eight ONUs to
a word, which needs no clearing between jobs (section "Engine modules and
state"). The per-ONU tables of lr_bpl are one-read one-write RAMs
(Planning, section "Implementation"), and lr_bpl selects the burst profiles
and quiet windows of the plan's port once per plan and registers them. No
per-allocation state is held in flops. The per-ONU miss counts of lr_mon
are in a small SRAM shared by the ports.

Passes and divisions
====================

A map job makes four passes, each over the port's 1,024 allocations at
one per cycle. Passes read one table and write another, so no single-port
slice is read and written in the same pass.

.. list-table::
   :header-rows: 1
   :widths: 10 22 22 46

   * - Pass
     - Reads
     - Writes
     - Work
   * - 1
     - configuration, report or TM view, asg state
     - scratch X
     - fixed words, demand, cycle budget, overhead charges, assured want
   * - 2
     - scratch X
     - scratch Y
     - assured words, PLOAM and poll grants, the reserved overheads and, in
       a round's first job, the kind of each sharing entry and the pool sums
   * - 3
     - scratch Y
     - scratch X
     - round credits, every-frame grants, lap wants
   * - 4
     - scratch X
     - asg state, grant records
     - lap grants, new state, one record per granted allocation

Pass 2 starts at its port's resume index, and passes 3 and 4 start at
index 0. A divider that yields one quotient bit per cycle forms the quanta
between passes 2 and 3 of a round's first job and the shortfall fraction
after pass 3, and the weight times quantum product is a two-stage
multiply. Pass 1 holds both
slices of its port, so lr_arb grants them to no one else while
``asg_pass`` is ``LR_PASS_1``. A fallback-build job runs pass 1 alone on
the shadow bank, with fixed grants only, and sends its records during that
pass. The rules of the passes are in Assignment and in Sharing in rounds.

The guard of passes 2 to 4 is the one loop of a pass that closes within a
cycle: the words left, the descriptors and bursts left, the poll room of
pass 2 and the share words left all depend on the previous allocation's
grant. The stage before the guard therefore costs each possible want (the
assured or share want and the want with a PLOAM grant) with and without a
burst overhead, and the guard forms the words left and the poll room of
every outcome in parallel and only selects among them. The guard is thus one
adder deep, except for the cut ONU of pass 4, whose share words left take a
three-operand sum.

The guard stage also keeps the reserves ``RS``, ``RS(2)`` and ``RE``,
because they follow the ONU flags that it reads and writes. Whether an
entry reserves in ``RE`` depends on its kind, which lr_asg_kind decides two
stages later. Only an entry that pass 2 leaves without a grant can reserve,
and for such an entry ``DL2`` and ``D0`` do not depend on the guard, so the
stage before the guard repeats the every-frame tests of the kind rules
(``CAP`` without ``LM``, and ``BIG``) and registers the result. The tests
of ``CRP`` against rate and room do not take ``DL2``, so stage 3 makes them
once for both, and the later stages carry ``CRP`` only as its whole words
and a fraction bit. It does so
twice, with and without the PLOAM words of the entry, and the guard selects
by its PLOAM test. The bound checker compares every such prediction with the
kind that lr_asg_kind decides. The flags are never cleared inside a job, so
a set ``EVF`` marks the ``RSV`` and ``RSV2`` of its ONU as moved to ``RE``.

Engine modules and state
========================

lr_asg follows the Sharing in rounds document. It is split by function into
the modules below, one per file under ``rtl/asg``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Function
   * - lr_asg
     - job context (the job-start configuration taken from lr_csr),
       sequencer, port state RAM and new port state, round start, scratch
       and state tables
   * - lr_asg_p1
     - pass 1 stages: configuration, demand, fixed grants, assured want
   * - lr_asg_pipe
     - passes 2 to 4 at one allocation per cycle: grants through the guard,
       the reserves ``RS``, ``RS(2)`` and ``RE``, pass 2 classification and pool
       sums, pass 3 credits, every-frame grants and lap wants, pass 4 lap
       grants, new entry state, records
   * - lr_asg_kind
     - pass 2 kinds (``KIND``, ``LM``, ``LZ``), ``DZ``, ``LC`` and the pool
       sums ``W``, ``WM``, ``LT``, ``CT`` and ``DS``, and ``PM``, within
       lr_asg_pipe
   * - lr_asg_lapsum
     - pass 3 sums ``UW``, ``UL``, ``UO``, ``NDL``, ``NBL``, ``ER``,
       ``OV3L`` and ``CC``, within lr_asg_pipe
   * - lr_asg_onu
     - per-job ONU flag RAM and want RAM with their written marks and
       forwarding
   * - lr_asg_lap
     - lap scan and period walk over the want RAM from the lap cursor, and
       the split cost ``SP`` of the cut ONU
   * - lr_asg_round
     - pool and spread terms on one shared adder, quanta and shortfall
       fraction through the divider, period choice (``XF``, ``XH``), round
       words (``RA``)
   * - lr_asg_div
     - restoring divider, one quotient bit per cycle

The port state of the Sharing in rounds document is held in a small RAM, a
base and a pending copy per port, read at ``job_start``. The round start of
the job (``RSTART``) is therefore known in the setup cycle that follows,
which is the cycle in which lr_qwn samples the window candidates of its
check. lr_asg drives it on ``asg_job_round`` from then until the next job,
and lr_qwn offers no candidate to a job that starts no round.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Storage
     - Size per port
     - Contents
   * - port state (RAM, shared)
     - 2 x 137 bits
     - ``R2``, ``E``, ``XF``, ``XH``, ``RV``, ``RB``, ``RF``, ``RA``,
       ``LS``, ``LD``, ``CUT``, ``QN``, ``QB``
   * - asg state (RAM)
     - 1,024 x 118 bits
     - base and pending copies of ``DEF``, ``ACC``, ``TAG``, ``AGE``,
       ``KIND`` and ``LIM``
   * - scratch X and Y (RAM, shared)
     - 1,024 x 247 bits
     - configuration fields, grants and the view that one pass hands to
       the next
   * - ONU flags (RAM, shared)
     - 32 x 56 bits
     - open burst, held overhead, reserved overhead in ``RS``, in
       ``RS(2)`` and in ``RE`` (``RSV``, ``RSV2`` and ``EVF``), lap member
       and want written, eight ONUs to a word, on one ``fakeregfile_64x64``
       macro
   * - want RAM (RAM, shared)
     - 256 x 128 bits
     - ``WS``, ``WL`` and ``ND`` of both classes and ``PRF``, on four
       ``fakeregfile_128x64`` macros

The want RAM needs no clearing pass. A row counts as written only while
the want-written flag of its ONU is set in the flag RAM, whose words are
themselves marked unwritten by one flop per word at every job start. The
last write of each RAM is forwarded to a read of the same word made in its
cycle, because pass 3 can add to one ONU in consecutive cycles.

A map job runs pass 1, pass 2, the two quanta divisions (round start only),
pass 3, the division of the shortfall fraction ``K`` (only when a spread
is needed), the lap scan and pass 4. The scan streams the rows of the want
RAM in lap order from the cursor, one every other cycle, scales the two
classes of a row by ``K`` in turn with one 26 x 17 multiply-add, and closes
the scan and the walk budgets in one stage each. The period choice then
tests one exponent per cycle for seven cycles before pass 4. The pool and
the spread first multiply the words left by ``FL`` in seven cycles and then
take one cycle for each sum on a shared adder. The two tests on the pool of
a class with weight, the ask for a longer round and the hold of the present
one, are formed after the ``QN`` division, when ``N3`` is final. The
products ``WT x Q`` and ``WN x K`` share one two-stage multiply in the pass
pipeline, whose first stage works on the scratch read data as it leaves the
RAM. The capacity and count guard
stays the only loop of a pass cycle. The share words left (``CW`` of the
cut ONU in pass 4) close beside it through two adders, and the scan budgets
at the depth of one adder.

Job queue and start conditions
==============================

lr_arb keeps one map-job slot and one fallback-build slot per port, in
arrival order, and starts the oldest job whose conditions hold whenever
the engine is idle. A map job is queued in the cycle after ``fs[p]``, when
it latches the frame state of its port. A fallback-build job is queued on
``csr_fbj_req[p]`` and runs on the shadow bank.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Job
     - Starts when
   * - map job of port p
     - ``init_done``, the engine idle, ``rpt_fs_ready[p]`` high,
       ``map_replay_busy[p]`` low and the port cool-down expired
   * - fallback-build job of port p
     - ``init_done``, the engine idle, ``bpl_busy`` low,
       ``map_standby_busy[p]`` low and the port cool-down expired

A map job still queued at ``co[p]`` is dropped. A running map job is
aborted at ``co[p]`` unless it is in pass 4, which finishes its state
writes while its map is discarded. A fallback-build job is never dropped
or aborted. The pass 4 of a map job waits for ``bpl_busy`` to fall before
it sends ``asg_plan_start``, so lr_bpl plans one job while lr_asg runs the
passes 1 to 3 of the next. The queue order and the cool-down are given in
Maps, section "Job queue".

Barriers
========

Every ``fs[p]`` and ``co[p]`` enters the port's ingest FIFO as a barrier,
ahead of a status record transferred in the same cycle.

FS barrier
  The records behind it wait until lr_arb pulses ``arb_fs_release[p]``.
  That happens at ``asg_pass1_done`` of the port's map job, or at once
  when the job is dropped or aborted before its pass 1 has finished. A map
  job starts only when its FS barrier is at the head and nothing ahead of
  it is in the RMW pipeline (``rpt_fs_ready[p]``). The job therefore reads
  every record accepted before its FS and none after it.

CO barrier
  The replay of a cut-off is accepted only while its CO barrier is at the
  head. Every record ahead of it is applied before the grant updates of
  the used map, and every record behind it after them. The replay must
  finish before the next map job of the port starts.

A dropped job releases its barrier at once, so a cut-off never leaves
records stranded behind a barrier that no pass 1 will release. The
release counting and the order inside one FIFO entry are in Reports.

Records can wait behind an FS barrier for most of a frame. A unit that
times anything by the status records must therefore count frames by the
barriers as they leave the FIFO, not by ``fs``. lr_mon gives the missing
verdicts of frame f when the barrier of FS(f+2) leaves, which needs a
per-port pulse from lr_rpt that the port lists do not have yet (design
review, row 20).

Shared report pipeline
======================

lr_rpt serves the four ports with one ingest RAM in two banks and one RMW
pipeline, each shared round robin among the ports that have work waiting
(Reports, "Status ingest" and "RMW pipeline and slice access"). A port that
is alone with work gets every cycle of both. The worst-case latency per
port below is counted from the cycle in which the step can be made, with
all four ports busy and no slice refused.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Step of port p
     - Worst case
     - Rate of one port alone, of each of four
   * - FS barrier removed after its release is counted (mark given,
       ``tme_busy[p]`` low)
     - same cycle
     - one per cycle
   * - free head refilled from the ingest RAM
     - 9 cycles
     - one per cycle, one in four
   * - burst record, or allocation record without a report, handed on
       from the head
     - same cycle
     - one per cycle, one in four
   * - report issued to the RMW pipeline, and its record handed on
     - 4 cycles
     - one in two, one in four
   * - report or grant update written
     - 3 cycles after its issue
     - one in two, one in four
   * - replay record of size zero applied
     - 1 cycle after it is accepted
     - one in two

The status stream of a port is accepted at the rates that the interface
specification states, which the unit test rpt_rate measures (Reports,
"Verification"). Two choices keep a lone port at those rates. In each
ingest bank a write goes ahead of a read unless a port whose read lost the
bank in the previous cycle reads again, so a port's own read-ahead never costs it an accepted
record. The aging sweep counts a pass 1 read of the entry it visits next as
the visit when it has nothing to change there, and every update empties the
old history slots of its entry as the sweep would. Other visits use only
cycles in which the port has no update to issue, and go ahead of the port's
updates only once it owes 1,024 visits at its pace of one per 256 cycles
(Reports, "Aging sweep"). A port flooded with reports through its frames
therefore keeps one report in two cycles (unit test rpt_sweep_flood). A frame needs at most 1,280 records and
512 grant updates per port, so the pipeline keeps up with every port at
the rates of the specification with a margin of more than ten.

A write of port p is refused only during a pass 1 of port p, and only the
pass 1 of a fallback-build job can find a report or grant update of the port
in flight. That update and the later ones of the port wait in the park
until the pass ends, about 1,030 cycles at most, and are written within a few
cycles after it. While the park holds updates, the other ports issue an
update only when every update in flight could still join the park, so with
three parked updates the pipeline takes one update in three cycles for the
rest of that pass.

The ordering contract holds exactly as before. Updates of one port are
issued in FIFO order, and an update that reads an entry with an older update
of its port still to write takes the older result, so the report table
goes through the same states as if every update were made alone. An FS
barrier reaches the head only after every record ahead of it has been
issued, and ``rpt_fs_ready[p]`` waits until none of the port's report and
grant updates is in flight or parked. The records behind the barrier stay in
the FIFO until the release. The replay of a cut-off is taken only while its
CO barrier is at the head, after every record ahead of it has been issued
and taken on the outputs, and the records behind it wait until the last
replay record has been applied, so the grants of the used map take effect
ahead of every record accepted at or after the cut-off.

Shared emission and replay
==========================

lr_map has one emission reader and one replay reader. Each makes at most one
region read per cycle and serves, round robin, the ports that ask for a read.
A port asks while it has an entry left to read, its region RAM is free for
that reader, and its registers will have room for the entry. The entry
returns in the next cycle, where the ONU filter decides whether it is kept. A
kept entry waits in the port's look-ahead register until the next kept entry
or the end of the region is known, and then moves to the port's output
register with its last flag. A port therefore holds only its two registers per
reader, its read pointer and length, and the region roles of Maps.

At full rate a read is made while the output register and the look-ahead
register are both full, because the output is taken in the same cycle and
the returning entry lands as the look-ahead moves on. A port counts its
registers and its read in flight, less an output taken in the current cycle,
and asks when that sum is below two, or equal to two while its consumer is
not refusing the output. If the consumer refuses in the cycle the entry
returns, the entry is dropped and the read pointer steps back to it, so the
entry is read again. A refusing consumer makes its port stop asking, so it
costs the other ports at most the one dropped read per refusal.

The four regions of a port share one single-port RAM. A planner write takes
it first, then the emission read, then the replay read, and the replay reader
asks for port p only in cycles in which the emission reader has not taken it.
A planner write meets a reader only while a fallback-kind plan of the port is
written during an emission or replay of the port, or a map-kind plan during
its fallback emission, and each write costs the reader that cycle.

The enables are taken when the emission starts, as Maps requires. One
emission start is granted per cycle, round robin among the ports that ask,
and the granted port's enables are written into one of its two slots in the
filter RAM. The filter RAM has one copy for each reader, both written with
the same word, and each reader reads the port's slot together with the region
entry. A replay reads the slot of the emission that sent its map. The replay
of a fallback makes no read while the fallback start is still waiting for its
grant.

The figures below are worst cases per port at ``NPORT`` = 4, with no planner
write to the port, a consumer that takes every record and no entry removed by
the filter. A planner write to the port adds one cycle each, and a slower
consumer sets the rate instead.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Worst case per port, ``NPORT`` = 4
     - Emission
     - Replay
   * - start after the port asks
     - 3 cycles
     - the fallback start, as for the emission
   * - first record offered after the start, lone port
     - 4 cycles
     - 4 cycles
   * - first record offered after the start, every port reading
     - 10 cycles
     - 10 cycles
   * - records per cycle, lone port
     - 1
     - 1
   * - records per cycle, every port reading
     - at least 1 in 4 cycles
     - at least 1 in 4 cycles
   * - 512-entry region, start to last record accepted, lone port
     - 515 cycles
     - 515 cycles
   * - 512-entry region, start to last record accepted, every port reading
     - 2,051 cycles
     - 2,051 cycles

A replay of port p can also wait for the fallback emission of port p, which
the region RAM serves first. That happens only for the replay of a cut-off
that discarded its map, because the next map of the port is built only after
the replay. Beside a fallback emission of 512 entries at full rate that replay
ends at most about 2,570 cycles after the cut-off. The replay of a used map
never meets its own emission, and with every consumer taking every record it
ends at most about 2,055 cycles after the cut-off. A 512-entry map reaches the
framer at most about 2,060 cycles after it is complete, and about 520 cycles
after it when no other port is sending a map. The lone-port figures are measured by
``map_full_rate_vl`` (``make test``), which prints 512 descriptors and 512
replay records in 512 cycles each, the first descriptor 4 cycles after the
start, and 0.5 descriptors per cycle for each of two ports sending together.
The cut-off rule, the ONU filter with one entry of look-ahead and the
end-of-map marking are those of Maps and do not depend on the reader's rate.

Two-phase state
===============

A map's effect on the engine state must vanish when the map is
discarded. Pass 4 therefore writes, for every entry, a base copy (the
state the job started from) and a pending copy (after the job's grants),
and the port state (the resume index of pass 2, the round, the lap
position and the quanta) is kept the same way in a RAM of two words per
port. The job reads one word when it starts. It writes the base copy when pass 4 starts,
because the job can no longer be aborted then, and the pending copy when it
ends. lr_asg learns at every
cut-off, from ``map_co_valid`` and ``map_co_used``, whether the map of the
job that last wrote state was used. The next job starts from the pending
copies when it was and from the base copies otherwise. A job in pass 4 at
the cut-off completes its writes, so every entry of the port always
carries the same job.

The map regions follow the same idea. A discarded map leaves its region
as the build region of the next job. The grant updates, counters,
timeline and expected bursts come only from the replay of the used map,
and the quiet-window and PLOAM requests are removed only when the map
that carried their window or grant was used.

Internal interfaces
===================

The widths use ``NPORT`` ports and ``NONU`` ONUs per port. Per-port buses
are packed with port ``p`` at ``[p*W +: W]``. A pulse is high for one cycle.

Strobes and frame state
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 10 52

   * - Signal
     - Width
     - Source
     - Meaning
   * - ``fs``, ``co``
     - ``NPORT``
     - lr_top
     - ``frame_start`` and ``cutoff`` registered once, the same cycle in
       every unit
   * - ``csr_frame_num``
     - ``NPORT`` x 16
     - lr_csr
     - frame n from the cycle after ``fs[p]``, 0 before the first FS
   * - ``csr_dba_first``
     - ``NPORT``
     - lr_csr
     - frame n is the first of its DBA cycle
   * - ``csr_dba_tag``
     - ``NPORT`` x 4
     - lr_csr
     - DBA cycle count modulo 16
   * - ``csr_bank``
     - ``NPORT``
     - lr_csr
     - active bank, after any flip at this FS
   * - ``csr_flip``
     - ``NPORT``
     - lr_csr
     - pulse in the cycle after ``fs[p]`` when the banks flipped
   * - ``csr_job_cfg``
     - 156
     - lr_csr
     - configuration of the job's port and bank (``LR_JC_*`` fields:
       CAPACITY, DBA_CYCLE, the four profile overheads and the eight
       cluster lengths), from the cycle after ``job_start`` until the next
       ``job_start``
   * - ``csr_rpt_cfg``
     - ``NPORT`` x 24
     - lr_csr
     - AGING and HOLDOVER of the active bank
   * - ``csr_tme_probe``
     - ``NPORT`` x 20
     - lr_csr
     - TM_PROBE of the active bank
   * - ``csr_mon_alarm``
     - ``NPORT`` x 8
     - lr_csr
     - ALARM of the active bank
   * - ``csr_evq_en``
     - ``NPORT`` x 16
     - lr_csr
     - EVENT_EN of the active bank
   * - ``csr_rp_cfg``
     - ``NPORT`` x 2 x 72
     - lr_csr
     - replay fields of port p and bank b at ``[(p*2+b)*LR_RPC_W +:
       LR_RPC_W]``: per profile the lead (preamble and delimiter) and the
       overhead, and TM_HIGH
   * - ``csr_onu_en``
     - ``NPORT`` x ``NONU``
     - lr_csr
     - ONU enable, bit ``p*NONU + onu``, acting directly
   * - ``csr_fbj_req``
     - ``NPORT``
     - lr_csr
     - pulse, queue a fallback-build job
   * - ``csr_room_grants``, ``csr_room_bursts``
     - ``NPORT`` x 10 each
     - lr_csr
     - descriptors and bursts that the committed table of the active bank
       leaves for quiet windows, ``NGRANT`` and ``NBURST`` after reset
   * - ``map_bank_busy``
     - 2 x ``NPORT``
     - lr_map
     - bit ``2p+b``, a map region of port p built from bank b is waiting
       to be emitted, emitting, waiting for its replay or replaying
   * - ``init_done``
     - 1
     - lr_top
     - AND of ``csr_init_done``, ``rpt_init_done`` and ``asg_init_done``

Jobs
----

.. list-table::
   :header-rows: 1
   :widths: 22 16 10 52

   * - Signal
     - Width
     - Source
     - Meaning
   * - ``job_start``
     - 1
     - lr_arb
     - pulse, starts a job with the fields below valid in that cycle
   * - ``job_port``
     - 2
     - lr_arb
     - port of the job
   * - ``job_kind``
     - 1
     - lr_arb
     - ``LR_JOB_MAP`` or ``LR_JOB_FALLBACK``
   * - ``job_bank``
     - 1
     - lr_arb
     - bank latched for a map job, the shadow bank for a fallback build
   * - ``job_frame``
     - 16
     - lr_arb
     - frame number latched in the cycle after ``fs[p]``
   * - ``job_dba_tag``
     - 4
     - lr_arb
     - DBA cycle tag latched with the frame
   * - ``job_dba_first``
     - 1
     - lr_arb
     - first frame of a DBA cycle, latched with the frame
   * - ``job_abort``
     - 1
     - lr_arb
     - pulse, aborts the running job while it is in pass 1, 2 or 3
   * - ``asg_busy``
     - 1
     - lr_asg
     - from the cycle after ``job_start`` until the job has finished
   * - ``asg_pass``
     - 3
     - lr_asg
     - ``LR_PASS_*`` code of the pass in progress
   * - ``asg_pass1_done``
     - 1
     - lr_asg
     - pulse when pass 1 has received its last table read
   * - ``asg_job_done``
     - 1
     - lr_asg
     - pulse when the job has finished, also after an abort
   * - ``arb_fs_release``
     - ``NPORT``
     - lr_arb
     - pulse, once per FS barrier
   * - ``arb_bank_use``
     - 2 x ``NPORT``
     - lr_arb
     - bit ``p*2+b``, a job of port p that latched bank b has not finished
       pass 1

Start conditions
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 10 52

   * - Signal
     - Width
     - Source
     - Meaning
   * - ``rpt_fs_ready``
     - ``NPORT``
     - lr_rpt
     - oldest FS barrier at the head and nothing ahead of it in the RMW
       pipeline
   * - ``map_replay_busy``
     - ``NPORT``
     - lr_map
     - from ``co[p]`` until the last replay record is accepted
   * - ``map_standby_busy``
     - ``NPORT``
     - lr_map
     - the standby fallback region of port p is emitted, replayed or has a
       replay queued
   * - ``map_bank_busy``
     - 2 x ``NPORT``
     - lr_map
     - bit 2p+b: a map of port p built from bank b waits for emission, is
       emitted, has a replay queued or is replayed
   * - ``bpl_busy``
     - 1
     - lr_bpl
     - from the cycle after ``asg_plan_start`` up to ``bpl_done``

Slice arbitration
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 10 52

   * - Signal
     - Width
     - Source
     - Meaning
   * - ``cfg_req``
     - ``NPORT`` x 3
     - lr_csr
     - bit ``p*LR_CFG_NREQ + r``, requester r (APB, scan, copy) wants the
       configuration slice of port p and holds the request until granted,
       driven from a register of lr_csr
   * - ``cfg_gnt``
     - ``NPORT`` x 3
     - lr_arb
     - combinational grant, at most one per slice, the access happens in
       this cycle
   * - ``rpt_req``
     - ``NPORT`` x 3
     - lr_rpt
     - as ``cfg_req`` for the report slice (ingest, grant, sweep), driven
       from a register of lr_rpt
   * - ``rpt_gnt``
     - ``NPORT`` x 3
     - lr_arb
     - as ``cfg_gnt``

Pass 1 reads
------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 10 52

   * - Signal
     - Width
     - Source
     - Meaning
   * - ``asg_p1_rd``
     - 1
     - lr_asg
     - read entry ``asg_p1_index`` of port ``asg_p1_port``, one per cycle
   * - ``asg_p1_port``
     - 2
     - lr_asg
     - port of the read
   * - ``asg_p1_bank``
     - 1
     - lr_asg
     - configuration bank of the read
   * - ``asg_p1_index``
     - 10
     - lr_asg
     - allocation index
   * - ``csr_p1_cfg``
     - 96
     - lr_csr
     - configuration entry, exactly ``LR_P1_LAT`` (3) cycles after the read
   * - ``rpt_p1_demand``
     - 24
     - lr_rpt
     - report demand, exactly ``LR_P1_LAT`` cycles after the read
   * - ``tme_p1_demand``
     - 24
     - lr_tme
     - traffic-monitor demand, zero until lr_tme is built

Plan and map writes
-------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 10 52

   * - Signal
     - Width
     - Source
     - Meaning
   * - ``asg_plan_start``
     - 1
     - lr_asg
     - pulse, opens a plan, never while ``bpl_busy`` is high
   * - ``asg_plan_port``, ``asg_plan_kind``, ``asg_plan_bank``
     - 2, 1, 1
     - lr_asg
     - port, kind and bank of the plan, with ``asg_plan_start``
   * - ``asg_plan_frame``
     - 16
     - lr_asg
     - frame number of the job
   * - ``asg_gr_valid``
     - 1
     - lr_asg
     - one grant record per cycle at most, no backpressure
   * - ``asg_gr_data``
     - 57
     - lr_asg
     - grant record (``LR_GR_*``)
   * - ``asg_plan_end``
     - 1
     - lr_asg
     - pulse after the last record
   * - ``bpl_wr_en``
     - 1
     - lr_bpl
     - write one map entry
   * - ``bpl_wr_port``, ``bpl_wr_kind``
     - 2, 1
     - lr_bpl
     - region selection, lr_map maps (port, kind) to a region
   * - ``bpl_wr_addr``
     - 9
     - lr_bpl
     - entry address, start-word order from 0
   * - ``bpl_wr_data``
     - 55
     - lr_bpl
     - map entry (``LR_ME_*``)
   * - ``bpl_done``
     - 1
     - lr_bpl
     - pulse at the end of a plan
   * - ``bpl_done_port``, ``bpl_done_kind``
     - 2, 1
     - lr_bpl
     - port and kind of the plan
   * - ``bpl_done_len``
     - 10
     - lr_bpl
     - number of entries, 0 to ``NGRANT``
   * - ``bpl_done_ok``
     - 1
     - lr_bpl
     - 0 when a map-kind plan was aborted at ``co[p]``
   * - ``bpl_done_bank``
     - 1
     - lr_bpl
     - configuration bank of the plan (``asg_plan_bank``)

Cut-off, replay and ingest outputs
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 10 52

   * - Signal
     - Width
     - Source
     - Meaning
   * - ``map_co_valid``
     - ``NPORT``
     - lr_map
     - pulse once per ``co[p]``
   * - ``map_co_used``
     - ``NPORT``
     - lr_map
     - with ``map_co_valid``, the map of the preceding FS was used
   * - ``map_rp_valid``, ``map_rp_ready``
     - ``NPORT`` each
     - lr_map, consumers
     - replay handshake, taken by lr_rpt, lr_tme, lr_tln and lr_mon
       together
   * - ``map_rp_data``
     - ``NPORT`` x 61
     - lr_map
     - map entry, frame tag of the frame the map is used for, last flag,
       bank that built the map (``LR_RP_*``)
   * - ``rpt_burst_valid``, ``rpt_burst_data``
     - ``NPORT``, ``NPORT`` x 57
     - lr_rpt
     - burst record as received, in FIFO order, held until lr_mon takes
       it
   * - ``rpt_used_valid``, ``rpt_used_data``
     - ``NPORT``, ``NPORT`` x 26
     - lr_rpt
     - allocation index (9:0) and used words (25:10), held until lr_tme
       and lr_mon take it together
   * - ``*_ev_valid``, ``*_ev_data``
     - ``NPORT``, ``NPORT`` x 32
     - lr_csr, lr_map, lr_qwn, lr_mon, lr_rpt
     - pulse with one event record (``LR_EV_*``)

Internal formats
----------------

The formats below are defined in the shared include file by their
``LR_*`` names. Bit 0 is the least significant bit.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Format
     - Fields, from bit 0
   * - grant record (57)
     - ALLOC 9:0, ONU 17:10, PROF 19:18, SIZE 35:20, ANCHOR 51:36,
       SPREAD 53:52, RREQ 54, PLOAM 55, WINDOW 56
   * - map entry (55)
     - ALLOC 9:0, START 25:10, SIZE 41:26, PROF 43:42, RREQ 44, PLOAM 45,
       ONU 53:46, WINDOW 54
   * - replay record (61)
     - map entry 54:0, FTAG 58:55, LAST 59, BANK 60
   * - configuration entry (96)
     - VALID 0, CLASS 2:1, TM 3, ONU 11:4, PROF 13:12, SPREAD 15:14,
       WEIGHT 23:16, POLL 31:24, FIXED 47:32, ASSURED 63:48, MAX 79:64,
       reserved 95:80
   * - port configuration (320)
     - CAPACITY 15:0, DBA cycle 19:16, profiles 0 to 3 at 20 + 24k (guard
       7:0, preamble 15:8, delimiter 23:16), AGING 131:116, HOLDOVER
       139:132, ALARM 147:140, EVENT_EN 163:148, TM probe size 179:164, TM
       probe period 183:180, TM high 191:184, anchor cluster lengths of
       eighths 0 to 7 at 192 + 16e

Configuration storage and admission
===================================

lr_csr keeps the allocation tables of each port in its own slice, two
banks of three column RAMs, one per APB word of an entry, so that an APB
write never needs a read-modify-write. The third column RAM is 16 bits
wide, because bits 95:80 of an entry are reserved and are written as zero
by the APB, the sweep and the copy alike. The slice returns them as zero.

The port configuration of both banks sits in one single-port RAM with a
row per port and bank (every shadowed register and the eight cluster
lengths). A second RAM, a one-read one-write macro, holds
the job row of every port and bank (CAPACITY, DBA_CYCLE, the overhead of
each profile and the cluster lengths) and is written with every write of
the first. Its read port belongs to the job start. lr_csr reads the row of
``job_port`` and ``job_bank`` when ``job_start`` is asserted, and the RAM
output holds it as ``csr_job_cfg`` until the next job start, because
nothing else reads that RAM. lr_asg takes it in its setup cycle, lr_bpl
registers the overheads when its plan opens, and the window check of
lr_qwn reads it during the job.

The fields that a shared pipeline applies to the port it serves at the
moment (AGING, HOLDOVER, ALARM, EVENT_EN, TM_PROBE), the replay fields
(the profile lead and overhead, TM_HIGH) and DBA_CYCLE, which the frame
counter of the port needs at every FS, are also kept in flops for both
banks, 144 bits per port and bank. Each row of flops is loaded from the
write data of every write of its RAM row, whether an APB write, the sweep,
the admission write or the post-commit copy. The flops feed only the
units. The APB reads every shadowed register from the row, so that the
read multiplexer does not reach the flops. The first group reaches the
units as the active bank's value per port and switches in the cycle
``csr_bank`` changes. The replay fields reach lr_tln and lr_tme for both
banks, and each selects by the bank recorded with the replay record,
because a replay can run past the flip. The room of each bank stays in
flops too.

Every access to the per-port registers reads the row in its setup cycle,
whatever the rest of the address decode finds, so that the decode and the
error checks of the setup cycle reach only the enables and the address of
the RAM. An APB register write merges its byte lanes with the row read in
the setup cycle and writes the row at the end of the access cycle, so a
write still completes without wait states. The range check of CAPACITY,
DBA_CYCLE and the profiles is made on the written field merged with the
row as the RAM presents it, beside a check against the reset row, and the
flag that tells whether the read reached the RAM picks one of the two. The
APB takes the first RAM in both cycles, and the admission write and the
post-commit copy, which each read a row and write it in the next cycle,
wait or start again when the APB takes the RAM between the two. A run of
APB register writes in every other cycle would hold them off, which delays
the fallback build or the end of the COPY phase but loses nothing. After
reset a sweep writes the reset row into every row that no APB write has
reached, and a row that no write has reached reads as the reset row, so
that APB accesses in the first cycles need no wait. An APB register read
takes one wait state. The setup cycle registers the address group, port
and word and reads the row, the first access cycle selects the value from
the registered selects, and ``pready`` is asserted in the second access
cycle. The read multiplexer is split into groups (global, RAM row, commit
state, ONU enables), each selected by registered address bits. The ONU
enable words of every port are also held in a small RAM of 32 words,
written together with the enable flops and read in the setup cycle like
the row, so that the read multiplexer does not reach the 1,024 enable
flops. A word that no write has reached reads as zero, as the flops do
after reset.

An access to a unit register is forwarded on the unit register bus from
flops that the setup cycle loads with the port, the address, the write
flag, the data and the strobes. The request follows at the earliest in
the second access cycle, so every field is stable from the request until
the answer, and no APB input reaches another unit in the cycle it
arrives.

The admission scan reads the capacity and the profile overheads of the
shadow row before it starts and holds them for the scan. An admitted
scan writes the cluster lengths into the shadow row, and the fallback
build is requested only when they are there, because its job start reads
the row. The job RAM is never read and written at the same row in one
cycle: a job reads the active row or, for a fallback build, the shadow
row after its admission write, and the copy writes the old bank only
once no job uses it.

One admission scan serves the four ports. Commits wait in QUEUED and
the lowest queued port is scanned next. The scan reads one entry per
slice grant and forms the guaranteed load in a three-stage pipeline. The
rates and overheads of the load go into one saturating sum, which gives
the same admission total as two sums would, because any sum that reaches
the bound fails the capacity rule. An anchor length is saturated once to
the cluster width before the eight cluster adders take it. Its
per-ONU flags (seen, counted and the profile of the first entry) sit in
a ``NONU`` x 4 one-read one-write RAM. The flags of an entry are read one
stage ahead of their use and written in the stage that uses them, and
the flags written in the cycle of a read are forwarded to the next entry,
because allocations of one ONU often follow each other. After reset and
after each scan, the scan clears the flag RAM, one ONU per cycle, so the
next port's scan starts ``NONU`` cycles after the previous result at the
earliest.

An admitted scan also gives the room of the table, ``NGRANT`` - G - C
descriptors and ``NBURST`` - B - C bursts. It is kept per bank with the
cluster lengths and reaches lr_qwn as ``csr_room_grants`` and ``csr_room_bursts``
of the active bank.

After a flip, the copy of port p waits until lr_arb no longer shows the
old bank in use (``arb_bank_use``) and lr_map no longer holds a map
region of port p built from it (``map_bank_busy``), because a replay can
run past the next frame start and must read the configuration its map
was built from.

Shared pipelines
================

Each function below runs as one pipeline that serves the four ports by
request, round robin among the ports with work waiting, so a lone busy port
has the whole pipeline at one operation per cycle. A port keeps only its
input buffers, its pointers and its output register. The latency is the
worst case for one port, from the cycle a record is held at the unit's
input to the cycle its result is held, with the other three ports loaded.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Unit
     - Pipeline
     - Worst-case latency per port
   * - lr_tln
     - one builder, which takes one replay record per cycle and writes
       the stamped burst into the port's timeline RAM in the next cycle,
       and one reader, which reads one entry per cycle onto the output of
       the port's RAM
     - 2 x ``NPORT`` + 2 cycles from the input register to the reset
       event offered (10 cycles, 4 for a lone port), with room in the
       port's FIFO and its earlier entries sent
   * - lr_mon
     - one counting pipeline per counter kind (granted, used), which
       starts one update per cycle from the ports' buffers, reads the
       live-value table in that cycle and the bank it names in the next,
       and writes the sum in the third cycle into the bank that the next
       update does not read
     - ``NPORT`` + 2 cycles from the buffer to the written counter (6
       cycles, 2 for a lone port), because a counter read over APB goes
       ahead once and the other ports are served first at most once each
   * - lr_mon
     - one push stage, which writes one expected burst per cycle from the
       ports' push registers into the port's region of the queue RAM
     - ``NPORT`` - 1 cycles from the push register loaded to the burst
       written (3 cycles, none for a lone port), because the other ports
       push first at most once each
   * - lr_mon
     - one matcher, which runs one operation at a time (a frame close or
       a burst record), reads the head of the port's queue, compares it
       in the next cycle and writes the miss count in the cycle after
     - 4 x ``NPORT`` - 2 cycles from the record or mark held to its
       first verdict (14 cycles, 2 for a lone port) when every operation
       ahead gives one verdict. Each further verdict of an operation ahead
       adds 2 cycles, and each push that takes the queue RAM in a read
       cycle adds one. A rogue record takes one cycle.
   * - lr_tme
     - one update pipeline for used-word and replay records, which starts
       one read-modify-write per cycle from the ports' buffers in
       round-robin order, forwards the result in its read stage to a
       younger update of the same entry, and writes in the third cycle
     - 6 cycles from the buffer to the written entry for the older record
       of a port, because the three other ports can go first and the
       write comes two cycles after the start. The port's other record
       waits one more round of 4 cycles. While pass 1 reads the port's
       slice no update of the port starts, and an update caught in flight
       is parked until the pass ends, which adds up to 3 cycles after it.

lr_qwn has one window check for the four ports, because only one job
starts at a time. It reads the requests of the job's port from the shared
window request RAM and takes CAPACITY, the profile overheads and the
cluster lengths from the job row (``csr_job_cfg``), and it ends at most
143 cycles after the job start. The
request queues, the accepted windows and the event buffers stay per port.

The matcher holds a port's replay while that port's burst record waits or
walks the queue, and serves a port only after that port's pushes have
landed, so a record always meets the bursts of the replays taken before
it. The miss count of a verdict is read in the compare cycle and written in
the next one, and the next verdict reads two cycles later at the earliest,
so the miss table needs no forward.

The counters of each kind are held in two single-port banks of ``NPORT`` x
``NALLOC`` entries and a live-value table (LVT) of ``NALLOC`` rows, each
with a two-bit code per port: zero, bank A or bank B. An update writes its
sum into the bank that the update behind it does not read, so the banks
serve one read and one write per cycle between them, and the LVT, a
one-read one-write RAM, names the bank that holds the value. The LVT row
read in the cycle of the last write and the row of the update ahead are
forwarded, and the sum of the update ahead is forwarded to an update of the
same entry. The clearing sweep writes the LVT rows to zero, which clears
every port's counter of an allocation in one cycle. The banks hold twice
the counter bits, which costs macro area but no read multiplexer wider than
the two banks.

lr_evq has no shared write path, because its sources can offer more
records in one cycle than one RAM write can take (`Event queues`_).

Event queues
============

lr_evq keeps each port's queue in its own one-read one-write RAM of 16
rows. A row holds the records that the port queued in one cycle: six
32-bit lanes, one per source in source order, and a 6-bit mask of the
lanes that hold a queued record. Every cycle in which at least one
enabled record of the port fits writes one row at the tail, so every
record that is queued is in the RAM at the edge that ends its offer
cycle. Nothing waits for a write, and no record can be lost while the
queue has room, whatever the pattern of offers. A row holds at least one
record, so 16 rows always hold the 16 records of a full queue.

The queue-full decision is taken at the input. The room is 16 less the
level held at the start of the cycle, and the enabled records of the
cycle take it in source order. The records that find no room are dropped
and set the overflow flag, so a record is dropped only when the port's
queue is full.

A pop reads the head row in the request cycle. In the next cycle the
record is the n-th set bit of the row's mask, where n counts the records
of that row already read, and the head moves on to the next row once the
last record of the row has been read. Because that step needs the mask
read from the RAM, two pops of one port must be at least two cycles
apart. The unit register bus of lr_csr issues one request and waits for
its answer, so its requests are at least two cycles apart. The read
answers in the cycle after the request, as the flop queues did.

Offers per port
---------------

The table gives what the RTL of each source allows. A source offers at
most one record per port in a cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 28 30 32

   * - Source
     - When it offers
     - Minimum spacing
     - Longest run
   * - lr_csr
     - COMMIT_REJECT at the end of an admission scan, COMMIT_DONE at the
       flip
     - one commit per port at a time, each with a full scan of the
       port's slice: ``NALLOC`` cycles or more
     - one record
   * - lr_map
     - FALLBACK in the cycle after a cut-off that discards a map
     - the strobes of a port alternate and FS(n+1) follows CO(n) by at
       least 1,000 cycles, so 1,002 cycles
     - one record
   * - lr_qwn
     - one record per cycle while its event buffers hold any: up to four
       QW_REJECT after a window check, and after a used cut-off up to two
       QW_DONE and up to four PLOAM_DONE or PLOAM_DROPPED
     - 1 cycle
     - 6 records in consecutive cycles after a cut-off
   * - lr_mon (matcher)
     - ROGUE or PROTOCOL for a burst record, MISSING for a burst without
       one
     - 1 cycle (a MISSING can follow a ROGUE). The shared matcher offers
       at most one record per cycle over all ports, a port's burst
       records end at most once per 2 cycles, and misses come at most
       once per 2 cycles over all ports
     - unbounded, as long as the status stream floods or bursts go
       missing
   * - lr_mon (alarm)
     - ALARM after a miss count update
     - 2 cycles
     - unbounded, with the misses
   * - lr_rpt
     - INGEST_FULL when the port's ingest FIFO becomes full
     - the FIFO fills again only after a pop, one per ``NPORT`` cycles
     - unbounded while the framer floods the port

Nothing keeps the six sources of a port apart, so the worst case is six
records per port in one cycle, and 24 in one cycle when the cut-offs of
the four ports are aligned. Over all ports the matcher, alarm and
ingest sources together can offer about three records per cycle for as
long as a status flood and a fibre cut last (one ROGUE and one
INGEST_FULL per report pipeline slot, one MISSING and one ALARM per two
cycles).

With one RAM for the four ports and one write per cycle, a staging
buffer of each port would have to hold every record that the port takes
before its queue is full, less the writes it is granted. Take a port that
receives six records in one cycle, then the lr_qwn run and the matcher,
alarm and ingest records at their spacing, while the other ports keep the
write busy. It can take its 16 records within seven cycles and is granted at
most two writes in that time (one in four cycles, round robin), so its
staging must hold 14 records. That bound is the queue itself. The
per-port rows above need no staging, and the delay from offer to RAM is
zero cycles.

Each RAM is 16 x 198 bits, which the RAM wrapper maps onto five
``fakeregfile_32x46`` macros, 20 for the four ports. The logic left in
flops is the level, the row pointers, the count of records read from the
head row, the overflow flag, the interrupt enable and ``irq`` of each
port, and the unit register bus answer.

Reset and initialization
========================

Every control flop is reset through the synchronized ``rst_n``. After
reset lr_csr, lr_rpt and lr_asg each clear their tables in parallel, one
entry per cycle, and raise their init-done outputs. lr_map needs no sweep
because its region lengths reset to zero. No job starts and no status
record is accepted before ``init_done``. The strobes are taken into the
ingest FIFOs, barriers are released and empty maps are replayed during
the sweep, so the barrier counts stay balanced.

Budgets
=======

The budgets below are design targets. Each names the make target that
measures it, and the measured figures are in the results table of the
README (section "Measured results").

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Budget
     - Plan
     - Make target
   * - map written within 40,000 cycles of FS, all ports loaded,
       arbitrary phases
     - A map job takes about 4 x 1,024 cycles plus pipeline fill, up to
       three divisions, the lap scan of up to 512 cycles and the period
       choice, about 4,750 cycles. With every frame start in the same
       cycle, four map jobs, four fallback builds, their waits for lr_bpl,
       the last plan and the barrier backlog take about 31,000 cycles. The
       shared report pipeline applies the grant updates of a port at one in
       two cycles alone and at one in four or faster with every port busy,
       so a replay of 512 grant updates is applied within 2,048 cycles and
       ends with the replay of lr_map, about 2,060 cycles after CO(n). When
       FS(n+1) follows CO(n) by the minimum 1,000 cycles, its job waits
       about 1,060 cycles for the replay, so about 32,100 cycles in all.
       The records held behind FS(n), at most 1,280 per port, are applied
       within about 5,200 cycles of their release with every port busy,
       long before FS(n+1). A fallback build that parks updates holds the
       pipeline back for at most the rest of its pass 1, while the engine
       is busy with that pass anyway.
     - ``make test``
   * - single-port slices
     - Every pass uses each slice at most once per cycle. The report slice
       of a port sees about 3,100 other accesses per frame, and every
       requester is granted within one pass plus the number of requesters.
     - ``make test``, ``make formal``
   * - 120,000 standard cells without macros
     - No per-allocation flops. Per-ONU flops (enables, lr_bpl job flags
       and list heads) come to about 4,200, because the 1,792 job flags of
       lr_asg are in a RAM.
     - ``make synth``
   * - 400 MHz at the slow corner
     - SRAM outputs are registered, the weight times quantum product takes
       two stages, the capacity and count guard is the only loop closed in
       one pass cycle, and lr_bpl may take two cycles per descriptor.
     - ``make synth``, ``make pnr``
