Traffic monitoring
==================

lr_tme estimates the demand of allocations that send no reports (the TM
flag of the allocation table). It watches how many of the granted words
an allocation actually used, keeps moving averages of used and granted
words per frame, and derives an estimate that pass 1 takes in place of
the report demand. An allocation whose estimate is zero still receives a
periodic probe grant, so that new traffic can show up in its used words.

lr_tme keeps one TM table slice per port in single-port SRAM. It updates an
entry for every used-word record from lr_rpt and for every record of the
replay of a used map, and pass 1 reads the entry of every allocation once
per map job. lr_tme keeps an entry for every allocation, whether or not it
has the TM flag, and lr_asg uses the estimate of TM allocations only.

TM table
--------

Each port has 1,024 entries of 104 bits. Every entry is zero after
initialization.

============  =====  ==========================================================
Field         Bits   Meaning
============  =====  ==========================================================
USED          16     used words taken since the last fold, saturating at 65,535
GRANTED       16     words granted in the frame of SEQ, saturating at 65,535
SEQ           16     replay number of the newest frame that granted words
AVG_USED      20     moving average of used words per frame, 16.4 fixed point
AVG_GRANTED   20     moving average of granted words per frame, 16.4
ESTIMATE      16     demand estimate in words
============  =====  ==========================================================

Each port also counts its replays. The replay number starts at 0 after
reset and is incremented by every replay record with the last flag, so all
records of one replay carry the same number. It wraps at 65,536.

Updates
-------

Used words
  A used-word record (allocation a, used words w) adds w to USED of entry
  a, saturating at 65,535. Nothing else changes, so used words never move
  the estimate by themselves.

Replay record
  A replay record of size s > 0 for allocation a, with replay number r,
  updates entry a. When SEQ equals r, the record belongs to a frame that
  has already granted words to a, and s is added to GRANTED, saturating at
  65,535. Otherwise the entry is folded, and then USED is set to 0,
  GRANTED to s and SEQ to r. A record of size 0 updates no entry.

Fold
  The fold closes the frame of SEQ. With u = USED and g = GRANTED:

  .. code-block:: text

     AVG_USED    = floor((AVG_USED + 16 x u) / 2)
     AVG_GRANTED = floor((AVG_GRANTED + 16 x g) / 2)
     HIGH        = TM_HIGH != 0 and 256 x AVG_USED >= TM_HIGH x AVG_GRANTED
     ESTIMATE    = min(ceil(3 x AVG_USED / 16), 65535)   when HIGH
                   min(ceil(5 x AVG_USED / 64), 65535)   otherwise

  The averages on the right-hand sides of HIGH and ESTIMATE are the new
  ones. The moving averages weigh the newest frame by one half. The
  estimate is three times the average used words when the allocation uses
  at least TM_HIGH / 256 of its grants, and the average used words plus a
  quarter otherwise. The high gain lets a growing allocation catch up in
  a few frames (see "Following a step").

TM_HIGH is the 8-bit field of the port configuration, taken from the bank
that built the replayed map (BANK of the replay record) in the cycle the
record is transferred, so a replay that runs past a flip still uses the
configuration of its map. A value of 0 turns the high gain off. A value
above 204 is needed for a steady allocation to settle, because an
allocation granted 1.25 times what it uses sits at a utilisation of 0.8
(204.8 / 256).

Only the replay moves the averages and the estimate. lr_map replays only
the map that was used for a frame, so a map that was built and then
discarded at its cut-off leaves the TM table as it was, and the two-phase
rule of the engine needs no extra state here. Used words that arrive for
the frame of a discarded map go to the fallback frame's fold instead.

Order
  Used-word records and replay records of a port are applied in the order
  they are transferred. A used-word record and a replay record transferred
  at the same edge are applied used-word record first.

The fold pairs the used words taken since the previous fold with the
grants of that fold's frame. When every used-word record of a frame is
transferred before the replay of the next map that grants the allocation,
the pairing is exact. When the upstream framer reports a frame's used
words later, the pairing lags by the same number of frames. The averages
reach the same values in steady state, but the estimate then grows more
slowly after a step up (see below).

Demand in pass 1
----------------

When ``asg_p1_rd`` is high, lr_tme reads entry ``asg_p1_index`` of port
``asg_p1_port``, and ``tme_p1_demand`` carries the result exactly
``LR_P1_LAT`` (3) cycles later. Reads can follow each other in every cycle.
``tme_p1_demand`` holds each result until the next one and is 0 after
reset.

.. code-block:: text

   DUE    = SIZE != 0 and (n + i) mod 2^PERIOD == 0
   demand = ESTIMATE + (DUE ? SIZE : 0)

Here i is the allocation index, n is the port's frame number
(``csr_frame_num[p]``) in the cycle of the read, and SIZE (15:0) and
PERIOD (19:16) are the fields of TM_PROBE of the active bank in that cycle.
A probe is therefore due once every 2^PERIOD frames, and the allocations of
a port take their probes in different frames according to their index, so
no per-allocation counter is needed. With PERIOD = 0 every frame carries a
probe. A probe size of 0 turns probes off. The demand is at most 131,070
words, and lr_asg limits every demand to 65,535.

Following a step
----------------

The figures below assume exact pairing, grants equal to the estimate (no
probe due) and a TM_HIGH between 205 and 230. Frames are numbered from the
step, so frame 1 is the first frame with the new traffic. The fold at
CO(k) closes frame k, the job of FS(k+1) reads its estimate, and the map
of that job is used for frame k+2. A grant therefore carries the estimate
of the fold two frames earlier.

Step up
  While the traffic exceeds the grants, the allocation uses every granted
  word, so its utilisation approaches 1 and HIGH holds. With U(k) the
  average used words after the fold that closes frame k, the grant of
  frame k is 3 U(k-2), which is also its use, so U(k) = (U(k-1) + 3
  U(k-2)) / 2. Its growth per frame tends to 1.5, the positive root of
  x^2 = x / 2 + 3 / 2. Frames 1 and 2 are still granted the estimate E
  from before the step, so the grant of frame k carries an estimate of at
  least R for some k up to ceil(log(R / E) / log 1.5) + 2.

  An allocation that sends 100 words per frame settles at an estimate of
  125. When its traffic steps up to 2,000 words per frame, the bound is
  ceil(log(16) / log 1.5) + 2 = 9 frames. The table below works the folds
  with TM_HIGH = 220 (AVG_USED and AVG_GRANTED in 16.4 fixed point). The
  grant of frame 8 is the first to carry 2,000 words or more.

  =====  =====  ========  ===========  ====  ========
  Frame  Grant  AVG_USED  AVG_GRANTED  HIGH  ESTIMATE
  =====  =====  ========  ===========  ====  ========
  0      125    1,600     2,000        no    125
  1      125    1,800     2,000        yes   338
  2      125    1,900     2,000        yes   357
  3      338    3,654     3,704        yes   686
  4      357    4,683     4,708        yes   879
  5      686    7,829     7,842        yes   1,468
  6      879    10,946    10,953       yes   2,053
  7      1,468  17,217    17,220       yes   3,229
  8      2,053  25,032    25,034       yes   4,694
  =====  =====  ========  ===========  ====  ========

  The grants then overshoot the traffic while the backlog built up during
  the step drains, and HIGH ends once the backlog is gone. A probe that is
  due adds its size to the grant. With a probe of 50 words in every frame,
  the fold that closes frame 1 is not HIGH, and the estimate in the grants
  still reaches 2,000 words in frame 8.

  An idle allocation needs two probes, because its first probe frame with
  traffic is closed by the fold at the replay of the next probe. With
  probe size P that fold gives an estimate of at most 1.5 P, less when the
  averages still hold idle probe frames, and the step up continues from
  there.

Step down
  When the traffic falls to r words per frame below the grants, each fold
  halves the distance of AVG_USED / 16 from r, and HIGH ends once the
  utilisation falls below TM_HIGH / 256, which takes one or two folds
  because the grants are then several times the use. The estimate is
  within one eighth of 1.25 r after ceil(log2(8 (U0 - r) / r)) + 3 granted
  frames after the step, where U0 is the average used words before it.
  For a step down from 2,000 to 100 words per frame the bound is 11 frames.

Pipelines and slice access
--------------------------

The four ports share one update pipeline, which takes one update per cycle
in total. Each port keeps its slice, its replay number, a one-record buffer
for replay records and a two-record buffer for used-word records, and the
oldest buffered record of a port is offered to the pipeline. The pipeline serves the ports with an offer in round-robin order,
so a port that is alone gets every cycle in which its update can start.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - What it does
   * - issue
     - picks the port, reads the entry from its slice, or takes the result
       of the update in the read stage when that update is of the same
       entry
   * - read
     - adds the used or granted words, or folds the averages
   * - write
     - computes HIGH and the estimate of a fold and writes the entry back
       to the slice

Pass 1 has strict priority on a slice. Its read of a slice comes one cycle
after the request, so lr_tme knows one cycle ahead which slice pass 1 takes
and stops issuing updates of that port. An update of the port that is
already in flight and finds its slice taken at the write is parked in a
one-entry register and written once the slice is free, while the other
ports go on. No update of a port starts while its entry is parked.

A slice has one port, so an update that reads its entry needs the slice
twice, once to read and once to write. A port alone therefore takes one
update per cycle while each update is of the same entry as the one before
it, and one every second cycle otherwise. With three or four ports loaded
the pipeline starts an update in every cycle.

The replay input takes a record in a cycle in which its buffer is empty or
its record starts in the pipeline. The used-word input has a skid register
behind its buffer and takes a record whenever the skid register is empty.
``tme_used_ready[p]`` is therefore formed from flops of the port and
``init_done`` alone, and a lone port still takes one record per cycle.
``tme_rp_ready[p]`` and ``tme_used_ready[p]`` depend on no valid.

``tme_busy[p]`` is high while any update of the port is buffered, in
flight or parked. lr_rpt holds its FS barrier while it is high, so the job of FS(n)
reads a TM table to which every replay before FS(n) has been applied.
Used-word records taken after FS(n) can still be in flight during the
pass 1 of that job. They change only USED, which the demand does not use.

Reset and initialization
------------------------

Reset empties the buffers, the pipeline and the parked entry and sets every replay number to
0. The SRAM is not reset. After reset lr_tme writes zero to every entry of
every port in parallel, one entry per cycle, and raises ``tme_init_done``
at the 1,024th rising edge after reset (``NALLOC`` edges in reduced
builds). Until then both readies are low, and ``tme_used_ready[p]`` also
waits for ``init_done`` of the whole block.

Verification
------------

The unit testbench (``dv/tme``) drives lr_tme alone with a model written
from this document. It checks the demand of every pass 1 read against the
model and the held demand in every other cycle, and compares every field
of every entry with the model whenever the ports are quiet. The bound
checkers in ``dv/sva/lr_tme_sva.sv`` run in the Verilator tests, and at
the end of a run they print the used-word records taken and the port
cycles in which lr_tme held an offered record back. You run the unit tests
with ``make test UNIT=tme``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it covers
   * - tme_random_vl
     - two ports and eight allocations with random replays (empty maps,
       zero sizes, several records per allocation, sizes near saturation),
       used words at any time, jobs after each replay, random probe and
       TM_HIGH settings in both banks, bank flips, replays of maps built
       from either bank, and two resets in
       mid-traffic with a replay and a used-word record offered in the
       first cycle after each reset
   * - tme_step_vl
     - one allocation in a closed loop where grants follow the demand: idle
       frames with probes, traffic that appears (first estimate within two
       probe periods), a discarded map, a step up from 200 to 3,000 words
       per frame and a step down to 500, each checked against the bounds
       above
   * - tme_table_vl
     - the worked example of the step up from 125 to 2,000 words, with
       every grant and the averages and estimate of every fold compared
       with its table
   * - tme_flood_vl
     - four ports. Port 0 alone offers a used-word record in every cycle
       on one entry, on two entries in turn, on three at random and on
       every entry in turn, then all four ports do so at once, and the
       test prints the records taken per cycle. It checks one record per
       cycle for the lone port on one entry and for the four ports
       together, and at least one every second cycle otherwise. Then 300
       frames of replays, jobs and bank flips on every port run under a
       flood on three entries per port, which parks updates during pass 1
       and holds the inputs back.

Every test also runs under Icarus (names ending in ``_iv``), with a shorter
random run and without the bound checkers.
