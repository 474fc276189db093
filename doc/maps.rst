Map regions, emission and job arbitration
=========================================

Every port owns four map regions in lr_map. Two of them alternate between
building and emitting the per-frame map, and two hold the fallback map, one
active and one standby. Each region holds ``NGRANT`` map entries
(``LR_ME_W`` bits: the descriptor fields and the ONU), and the four regions
of a port share one single-port RAM. lr_bpl writes a
map into a region, lr_map sends it to the downstream framer on the grant
descriptor stream and, after the port's cut-off, replays the map that was used
to the units that account for it.

lr_arb sits in front of the shared engine. It queues the map and fallback-build
jobs of all ports, starts them one at a time in lr_asg, releases the frame-start
barriers of the status ingest, and arbitrates the per-port configuration and
report slices.

All cycle numbers below are counted at the internal strobes ``fs[p]`` and
``co[p]``, which are the ``frame_start`` and ``cutoff`` pins registered once in
lr_top. A strobe seen at a pin in cycle *c* is seen inside in cycle *c* + 1.
The frame and cut-off strobes of a port must alternate (FS(n), CO(n), FS(n+1)
and so on), with at least two cycles between them, and two cut-offs of a port
must be at least ``NPORT`` + 2 cycles apart. The interface specification asks
for far more.

Map regions
-----------

The regions of a port are numbered as follows.

========  ==============================================================
Region    Use
========  ==============================================================
0, 1      Build and emit regions, used in turn by the port's map jobs
2, 3      Fallback regions, one active and one standby
========  ==============================================================

Every region has a length register (0 to ``NGRANT`` entries). The length
registers are reset to zero, so every region holds a valid empty map after
reset and no RAM needs clearing. The fallback regions start with region 2 active.

When lr_bpl writes a map, lr_map picks the region from the plan's kind
(``bpl_wr_kind``):

* A map-kind plan writes the build region of its port. The build region is the
  one of regions 0 and 1 that does not hold the port's last accepted map. When
  the plan ends with ``bpl_done_ok`` set, the length is stored, the map becomes
  the port's pending map and the other region becomes the build region.
* A fallback-kind plan writes the standby fallback region. Its length is stored
  when the plan ends. A fallback-kind plan always ends with ``bpl_done_ok``
  set.

lr_map registers the write port and ``bpl_done`` once, so a region is written
one cycle after ``bpl_wr_en`` and its map is complete one cycle after
``bpl_done``. A map-kind plan that ends with ``bpl_done_ok`` clear, or that
ends outside the window from ``fs[p]`` to ``co[p]`` of its port, is discarded.
The build region keeps its role, so the next plan overwrites the discarded
entries.

At a configuration flip (``csr_flip[p]``) the active and standby fallback
regions swap, so the region just built by the fallback-build job is active from
the cycle after ``csr_flip[p]``, together with the configuration bank it was
built from.

Emission
--------

A built map is sent as soon as it is complete and the previous emission of the
port has ended. An emission ends when its end-of-map descriptor is accepted, or
at the port's cut-off. A port asks to start the emission of a built map in
every cycle that meets all of these conditions:

* it is at least two cycles after the ``bpl_done`` of the map;
* it is after the cycle in which the previous emission's last descriptor was
  accepted;
* ``co[p]`` is low.

After a cut-off that discards the map, the port asks to start the fallback
emission from the next cycle on, with the active fallback region of the
cut-off cycle. One emission starts per cycle, because the start writes the
port's ONU enables into the filter RAM (see `ONU filter`_). When several ports
ask in the same cycle, the start goes to the first asking port after the one
that started last, in port order (port 0 first after reset), and the others
keep asking. A port
therefore starts at most ``NPORT`` − 1 cycles after it first asks, and the
emission starts in the cycle of that grant.

The emission reads the region in address order. The ports share one emission
reader, which makes one region read per cycle. It serves, round robin, the
ports that have a read left and room for the entry, so a lone port is read in
every cycle and, with ``gd_ready`` held high, is offered one descriptor per
cycle. When every port has work, each is read at least once every ``NPORT``
cycles. A port whose framer refuses the presented descriptor asks for no read
while it refuses, so a stalled framer never slows the other ports. A
descriptor is presented once the next kept entry has been read or the region
has ended. The Microarchitecture document gives the worst-case latency. A
presented descriptor and its ``gd_valid`` are held until accepted, with one
exception at cut-off, described below.

The descriptor is the map entry without its ONU field, plus the end-of-map
flag. The end-of-map flag is set on the last descriptor sent and on no other.

Cut-off
-------

A map is used for frame n+1 only if its end-of-map descriptor was accepted at a
clock edge before the edge at which the port's ``cutoff`` pin is sampled high.
An end-of-map descriptor accepted at that same edge is too late, and the map is
discarded. In internal terms, the end-of-map transfer must take place at least
two cycles before the cycle in which ``co[p]`` is high.

The downstream framer must apply the same rule at its own cut-off. It uses a
map whose end-of-map it accepted before the edge at which it samples cut-off
high, and discards every other map, including one whose end-of-map it accepts at
that edge.

In the cycle in which ``co[p]`` is high, lr_map does the following:

* It forces ``gd_valid`` low and stops any emission in progress, whichever map
  it is. No descriptor of a stopped emission is presented again.
* It takes the verdict. ``map_co_valid[p]`` pulses in the next cycle, with
  ``map_co_used[p]`` set when the pending map is used.
* When the map is not used, the port asks to start the emission of the active
  fallback region from the next cycle (see `Emission`_), and
  ``map_ev_valid[p]`` pulses in that cycle with an ``LR_EV_FALLBACK`` event.
* It clears the pending map and starts the replay in the next cycle.

A map is not used, and the fallback is sent, in each of these cases:

* no map-kind plan of the port completed between ``fs[p]`` and ``co[p]``, for
  example because the job was dropped, aborted or not finished;
* the map was complete but its emission had not started, because the previous
  emission was still running;
* the map was in emission and its end-of-map had not been accepted in time.

The fallback event carries the following fields.

=================  ============================================================
Field              Value
=================  ============================================================
code               ``LR_EV_FALLBACK``
frame tag          frame number n+1, modulo 16
index              0
aux                0 when no map was complete, 1 when a complete map was late
=================  ============================================================

Fallback held by the framer
---------------------------

The framer may refuse descriptors at any time, so a fallback emission can
still run when the next map is complete or at the next cut-off. lr_map treats
it as any other emission:

* The fallback map selected at CO(n) is the map of frame n+1, whatever the
  framer accepts of it. Its verdict, event and replay are taken at CO(n).
* A map M(n+2) that becomes complete while the fallback emission runs waits
  for its end, like any built map (the cover point ``cp_wait_emission``).
* When the fallback's end-of-map is accepted before CO(n+1), M(n+2) starts
  next and the usual cut-off rule decides whether it is used.
* When the fallback emission is still running at CO(n+1), that cut-off stops
  it. M(n+2) has not started, so it is discarded, and the port asks to start
  the active fallback region again from the next cycle, from its first entry,
  with a fallback event whose aux field is 1 when M(n+2) was complete.

ONU filter
----------

Emission drops every descriptor whose ONU is disabled in the ONU enable vector
(``csr_onu_en``), except a quiet-window descriptor (LR_ME_WINDOW set), which
names no ONU and is always kept. The vector is sampled once per emission, in the cycle in
which the emission starts, which comes before the map's first descriptor is
presented. For the fallback map this is the cycle after ``co[p]`` unless other
ports start in that cycle, and at most ``NPORT`` cycles after ``co[p]``. A
change of an enable after that cycle does not affect the map.

The sampled vector is written into one of two filter slots of the port in the
filter RAM, which holds one copy for each reader. Each emission takes the slot
that the port's previous emission did not use, and the replay of a map reads
the slot of the emission that sent it.

The filter looks one entry ahead, so a descriptor is presented only when the
next kept entry has been read or the end of the region has been reached. The
end-of-map flag therefore always marks the last descriptor sent. A map left
with no descriptor, because it was empty or because every entry was dropped, is
sent as one end-of-map descriptor of size zero with allocation, start word and
profile zero and both flags clear.

Replay
------

After every cut-off lr_map replays the map used for frame n+1 on
``map_rp_valid``, ``map_rp_ready`` and ``map_rp_data``, starting in the cycle
after ``co[p]``. The used map is the
pending map when ``map_co_used`` is set and the active fallback region
otherwise. The replay reads the region in address order and drops the same
entries as the emission did, with the same sampled enable vector. When the
fallback is replayed, the vector is the one that the fallback emission
sampled, and the replay makes no read until that emission has started.

A replay record is the map entry, including its ONU, with the frame tag, a
last flag and the configuration bank that built the map.

=================  ============================================================
Field              Value
=================  ============================================================
entry              the map entry as written by lr_bpl
frame tag          frame number n+1, modulo 16
last               set on the last record of the replay
bank               the bank of the plan that wrote the region (``bpl_done_bank``)
=================  ============================================================

Every replay has at least one record. A map with no kept entry replays one
record of size zero, with every entry field zero and last set.

``map_replay_busy[p]`` is high from the cycle in which ``co[p]`` is high until
the cycle in which the last replay record is accepted. The replay of a
cut-off ends before the next cut-off of its port when the two cut-offs are at
least 4 x (2,048 + NGRANT) + NALLOC + 100 cycles apart (11,364 cycles at the
default sizes), the distance that the interface specification asks of the
framers (section "Requirements on the framers"). If a replay has not
ended at the next cut-off, the next replay is queued behind it, and a third
cut-off in that state is not supported.

The ports also share one replay reader, which serves the ports round robin
like the emission reader. The region RAM of a port takes one access per
cycle, with a planner write first, then the emission read, then the replay
read, and a reader asks only for ports whose RAM is free for it. A replay read
of port p therefore waits while the emission reads port p, which happens only
while the fallback of the same cut-off is sent, because the next map is built
after the replay. A lone replay runs at one record per cycle while its
consumers take every record.

Region ownership
----------------

A region in emission or in replay is never written. Map regions rely on the
order of jobs: the job that builds the next map starts only after the previous
replay has ended, and it writes the region that holds neither the pending nor
the last used map.

The standby fallback region may still be in emission or in replay just after
a flip, because the flip swaps the roles and a stalled framer can hold the
fallback emission of the old active region for as long as it likes. lr_map
drives ``map_standby_busy[p]`` while the standby region of port p is being
emitted, waits for its emission start, is being replayed or has a replay
queued, and lr_arb does not start a fallback-build job of that port until it
is low. A fallback-build job that is already running cannot meet the case,
because the flip waits for that job and emission reads only the active
fallback region. The build therefore waits until the framer has taken the
old fallback map's end-of-map, or until the next cut-off stops that emission,
and until its replay has ended.

Every region keeps the bank of the plan that wrote it, taken from
``bpl_done_bank`` with the plan's end. Bit 2p+b of ``map_bank_busy`` is high
while a map of port p built from bank b is waiting to be emitted, is being
emitted, has its replay queued or is being replayed. A map-kind map counts from
the cycle after it becomes pending, and a fallback map counts from the cut-off
that selects it. Configuration that a region was built from must not be
rewritten while its bit is high.

Ports added to lr_map and lr_arb
--------------------------------

==================  ======  ======  ===========================================
Signal              From    To      Meaning
==================  ======  ======  ===========================================
map_standby_busy    lr_map  lr_arb  Standby fallback region of port p in use
map_bank_busy       lr_map  lr_csr  A map of port p built from bank b is still
                                    to be emitted or replayed (bit 2p+b)
bpl_done_bank       lr_bpl  lr_map  Bank of the plan, with ``bpl_done``
==================  ======  ======  ===========================================

Job queue
---------

lr_arb holds one map-job slot and one fallback-build-job slot per port. Jobs
are kept in arrival order. Jobs that arrive in the same cycle are ordered by
port, lowest first, with the map jobs ahead of the fallback-build jobs.

* A map job of port p is queued in the cycle after ``fs[p]``, and it latches
  ``csr_bank``, ``csr_frame_num``, ``csr_dba_tag`` and ``csr_dba_first`` of its
  port in that cycle.
* A fallback-build job of port p is queued on ``csr_fbj_req[p]``. It runs on
  the shadow bank (``~csr_bank[p]`` when it starts). A request while the slot is
  full is ignored.

In every cycle in which the engine is idle (``asg_busy`` low and no job
running), the oldest job whose start conditions hold is started with a
one-cycle ``job_start``. The conditions are these:

==================  ===========================================================
Kind                Start conditions
==================  ===========================================================
Map job             ``rpt_fs_ready[p]`` high, ``map_replay_busy[p]`` low and
                    the port cool-down expired
Fallback-build job  ``bpl_busy`` low, ``map_standby_busy[p]`` low and the port
                    cool-down expired
==================  ===========================================================

No job starts before ``init_done``. The cool-down of port p expires
``NREQ`` − 1 cycles after the last cycle in which a job of port p was in pass 1
(``NREQ`` is the number of requesters of a slice, 3 for both slices). It costs
a job at most two cycles and guarantees the slice requesters of that port
``NREQ`` free cycles between two pass 1 runs.

Drop, abort and barrier release
-------------------------------

A map job that is still queued when ``co[p]`` is high is dropped. A map job of
port p that is in pass 1, 2 or 3 (by ``asg_pass``) when ``co[p]`` is high is
aborted with a one-cycle ``job_abort`` in the same cycle. A job in pass 4
finishes and its map is discarded by the cut-off rule. A fallback-build job is
never dropped or aborted.

Every ``fs[p]`` sets one barrier in the port's status ingest, and lr_arb pulses
``arb_fs_release[p]`` exactly once for it, one cycle after the first of these
events:

* ``asg_pass1_done`` of the port's map job;
* the drop of the job;
* the abort of the job before its pass 1 has finished.

A job aborted after pass 1 has finished released its barrier already. When an
``fs[p]`` arrives while the port's map slot is still full, which the strobe
order rules out, the older job is dropped and released, so the counts stay
balanced.

``arb_bank_use[p*2+b]`` is high while a job of port p that uses bank b is
queued, or running and not past pass 1.

Slice arbitration
-----------------

Each port has a configuration slice and a report slice, each with three
requesters. lr_arb grants a slice to at most one requester per cycle, round
robin, starting after the requester granted last. It grants neither slice of
port p while the running job of port p is in pass 1 (``asg_pass`` equal to
``LR_PASS_1``), because the job's reads use the slices then. Grants do not wait
for ``init_done``. The owner of a slice does not request it while it clears the
slice after reset.

A requester that holds its request is granted within a bounded wait. Let P1 be
the longest run of cycles in which one job holds ``asg_pass`` at ``LR_PASS_1``,
which is ``NALLOC`` plus the pipeline fill F of pass 1. The number of cycles in
which a request is high and not granted is at most

   P1 + NREQ − 1 = NALLOC + F + NREQ − 1.

The bound holds because a request waits for at most the rest of one pass 1, and
the cool-down then leaves at least NREQ cycles in which the round robin reaches
every requester. lr_asg holds pass 1 for ``NALLOC`` + 4 cycles in a map job and
``NALLOC`` + 9 cycles in a fallback-build job (measured by the pass 1 length
assertion in the top-level smoke test, ``make test``), so F is 9 and the bound
is 1,035 cycles at 1,024 allocations. The bound checker asserts both the pass 1
length and the bound in every simulation. The formal proof (``make formal``)
proves the bound without a depth limit at two ports and eight allocations with
F = 9, against an engine that may end any pass at any cycle within that
length.
