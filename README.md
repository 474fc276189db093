# Linarite-DBA

Linarite-DBA is the upstream dynamic bandwidth allocation and burst scheduler of a four-port
10-Gb/s symmetric PON OLT line card. One time-shared engine assigns the 1,024 allocations of each
port in four passes, plans the bursts and writes each port's bandwidth map into single-port SRAM
before the port's cut-off, on one 400 MHz clock. The downstream framer receives grant descriptors in
start-word order, and the upstream framer returns status records.

```
                 APB4 --------------------------------------------+
                   |                                               |
   frame_start,    v                                               v
   cutoff    +-----------+    +-----------+                  +-----------+
      ------>|  lr_arb   |    |  lr_csr   |--- unit regs --->|  lr_qwn   |
             | jobs,     |    | config,   |                  | windows,  |
             | slices    |    | commit    |                  | PLOAM     |
             +-----------+    +-----------+                  +-----------+
                   | job            | config                       | windows
                   v                v                              v
  status     +-----------+    +-----------+  grant records   +-----------+ map entries +-----------+ grant
  ---------->|  lr_rpt   |--->|  lr_asg   |----------------->|  lr_bpl   |------------>|  lr_map   |------>
  records    | reports   |    | 4 passes  |                  | bursts    |             | emission  | descriptors
             +-----------+    +-----------+                  +-----------+             +-----------+
               |     ^              ^ estimates                                              |
               |     |        +-----------+                                                  |
               |     +--------|  lr_tme   |<------------ replay of the used map -------------+
               |              +-----------+                     |               |
               | used words,                                    v               v
               | burst records                            +-----------+   +-----------+ timeline
               +----------------------------------------->|  lr_mon   |   |  lr_tln   |---------->
                                                          | verdicts, |   +-----------+
                                                          | counters  |
                                                          +-----------+
                    events of every unit ---> +-----------+
                                              |  lr_evq   |----> irq
                                              +-----------+
```

The specification is in `doc/` (start at `doc/index.rst`). `doc/interface.rst` describes everything
seen at the ports and registers, and the C register header is `sw/lr_regs.h`.

## Features

The list names only what runs in this release.

- Four ports, 1,024 allocations, 256 ONUs, 512 grants and 256 bursts per map, set by module
  parameters of `lr_top`; a build of 2 ports and 8 allocations elaborates and lints.
- APB4 register file with shadow and active configuration banks, one admission scan shared by
  the ports that reserves an overhead and a descriptor for every served ONU and a burst for every
  ONU with fixed or assured words, hands the room left for quiet windows to `lr_qwn`, and rejects
  zero-overhead profiles, the flip at a DBA-cycle boundary after the fallback map is built, the
  post-commit copy, which also waits for the replay of the last map of the old bank, and a unit
  register bus to the quiet-window, event-queue and counter units (`lr_csr`).
- Status ingest FIFOs of the four ports in one two-bank RAM with frame-start and cut-off
  barriers, one report read-modify-write pipeline that serves the ports with work round robin,
  with forwarding between updates of one entry, so that one busy port is accepted at one record
  per cycle, aging, holdover, the correction of reports by the grants of later used maps through
  frame tags, INGEST_FULL armed again at half the FIFO depth, and used words and burst records
  handed on with backpressure (`lr_rpt`).
- Job queue with drop and abort at cut-off, barrier release, and SRAM slice arbiters with a proved
  grant-latency bound (`lr_arb`).
- Four-pass assignment engine at one allocation per cycle: fixed, assured, non-assured and
  best-effort words, maximum rate over the DBA cycle, 16.16 quanta with carried remainders and a
  rounding carry, phase groups of a power-of-two service period balanced by active weight during
  the jobs, signed deficits, resume indexes, polls (from the assured rate where the maximum leaves
  no excess room), PLOAM grants and the drop of PLOAM requests that cannot be granted, the
  overheads and bursts of pending assured grants held against polls, two descriptors and two
  bursts per quiet window off the limits, the ONU enables of the frame start, per-job ONU flags
  and port state in RAM, and two-phase state (`lr_asg`).
- Burst planner: one burst per ONU, anchored low-latency grants in evenly spaced eighths, packing
  and splitting around anchor clusters and quiet windows, window grants, the report request on
  each allocation's last descriptor, descriptors in start-word order, and per-ONU tables in SRAM
  (`lr_bpl`).
- Quiet-window and PLOAM request queues per port, the window requests of all ports in one
  register-file macro with their window ends, one window check against room, space and clusters, removal at a used cut-off (a PLOAM request
  when its grant was planned or it was dropped, with PLOAM_DROPPED and the reason) and re-offer
  after a discarded one, with events (`lr_qwn`).
- Map regions of a port in one RAM, each recording the bank that built it, one emission and one
  replay reader that serve the ports with work round robin at one descriptor per cycle for a lone
  port, early emission, the cut-off race with the fallback map, a fallback map held by a stalled
  framer stopped at the next cut-off and sent again, the ONU filter snapshots in a filter RAM
  (quiet-window entries pass the filter), and the replay of the used map (`lr_map`).
- Burst timeline of two frames per port from one builder and one reader that serve the ports
  with work round robin, one event per cycle for a lone port, the FIFOs in one RAM, stamped with
  the profiles of the bank that built the map (`lr_tln`).
- Expected bursts in per-port regions of one RAM, verdicts from one matcher shared by the ports,
  matched on frame tag, ONU and start word, missing verdicts at the frame close, consecutive-miss
  alarms, rogue and protocol events, and 48-bit granted and used word counters per allocation,
  counted by one pipeline per counter kind that serves the ports by request at one update per
  cycle, in two single-port banks named by a live-value table, and read through the APB
  (`lr_mon`).
- Demand estimates of traffic-monitored allocations from moving averages of used and granted
  words, with probe grants, updated by one pipeline shared by the ports and served by request,
  with forwarding to a younger update of the same entry (`lr_tme`).
- Event queue of 16 records per port in a register-file RAM per port, whose rows take a record
  from every source in the same cycle, with per-code enables, a sticky overflow flag and the
  interrupt (`lr_evq`).
- Single-port and one-read one-write RAM wrappers with behavioural models and the tiling onto
  ASAP7 fakeram and register-file macros of every array of 32 entries or 1,024 bits and more.

## Running the tests

```
bash .ci/run
```

This runs `make lint`, `make elab`, `make test COVERAGE=1` (the whole suite, collecting line,
branch and cover-point coverage as it runs), `make formal`, `make coverage` and `make mutants`.
The other targets are `make longrun` (the 2,000-frame no-fallback run), `make formal-long` (the
window proof of `lr_bpl`), `make synth` (cell count, cells per unit and slow-corner timing) and
`make pnr` (unit by unit layout and a gate-level run); `doc/build.rst` describes each. The Icarus
runs of the top level use 2 ports, 64 allocations, 16 ONUs, 64 grants and 32 bursts with
10,000-cycle frames, and Icarus runs skip the bound SVA checkers.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Map written after frame start, four ports loaded, drifting phases | 40,000 cycles | worst end-of-map offered 11,206 cycles after frame start (`top_build_time`) | `make test` |
| Fallback maps with a full table, every port oversubscribed 2:1 | none in 2,000 frames | none in 40 frames per port (`top_no_fallback`) | `make test` |
| Same, long run | none in 2,000 frames | not run to the end on this release (known issue) | `make longrun` |
| Share of saturated allocations over 64 DBA cycles, against the exact weighted max-min ideal | within 0.5% | 0.376% and 0.223% worst with index-patterned weights (`top_fair_share`); with random weights 13.4%, 21 of 1,024 allocations outside, 11 of them with an ideal that no whole number of words meets within 0.5% (`top_fair_share_random`); 0.576% (DBA cycle 4), 0.654% (DBA cycle 8), 6.7% (one frame), 13.3% (on-off) and 75% (capped) with idle, demand-limited and capped allocations (`top_share_*`); known issues | `make test` |
| Traffic-monitor estimate after a step from 125 to 2,000 words | 9 frames (Traffic monitoring) | 8 frames (`top_tme_step`) | `make test` |
| Engine cycles per map job | about 4,200 (plan) | 4,203 (`asg_directed_vl`) | `make test` |
| Line and branch coverage of the RTL, cover points of the test plan | 90%, every point hit | lines 3,774 of 3,774 (100.0%), branches 1,741 of 1,752 (99.4%), 42 of 43 cover points (known issue) | `make coverage` |
| Proofs of ordering, loss and ownership | every proof passes | all 8 proofs of the CI set pass in 94 s with 8 jobs: 6 unbounded (`lr_arb`, `lr_evq`, `lr_tln`, `lr_qwn`, the `lr_rpt` ingest FIFO and the release of its FS barrier within 4 cycles), `lr_bpl` to depth 22 and `lr_map` to depth 20; the `lr_bpl` window proof reached its depth of 24 at 8 grants and 8 bursts in 28 minutes in `make formal-long`, run on the planner before it passed the plan's bank on to `lr_map` | `make formal` |
| Mutants | every drawn row killed or proved equivalent | 26 of 30 rows killed; M010 proved equivalent from reset by a miter with abc pdr and M028 by eqy with k-induction on every partition; M180 and M181 waived (known issue); 18 control and 12 data rows | `make mutants` |
| Standard cells after synthesis, macros excluded | 120,000 | 217,769 with 301 macros (known issue) | `make synth` |
| Standard cells per unit, hierarchy kept | none | lr_asg 69,982; lr_csr 41,608; lr_qwn 22,246; lr_evq 20,988; lr_tme 19,018; lr_rpt 17,098; lr_bpl 15,264; lr_map 13,819; lr_mon 12,739; lr_tln 6,620; lr_arb 1,379; total 240,816 | `make synth` |
| Worst setup slack at 400 MHz, slow corner, before placement | 0 ps or more | +183.8 ps (lr_qwn); lr_asg +605.0 ps | `make synth` |
| Layout at 400 MHz, slow and fast corners, unit by unit | every net routed, no DRC, no negative slack | lr_arb: 1,366 cells, 1,778 of 1,778 nets routed, 0 router DRC violations, worst setup +313.2 ps, worst hold +16.6 ps; lr_tln as it was before its rebuild: 7,257 cells, 0 DRC violations, setup +1,050.4 ps, hold +1.4 ps; other units not run (known issue) | `make pnr` (`PNR_UNITS=lr_arb,lr_tln`) |
| Grant latency of the SRAM slice arbiters | a stated bound | 1,035 cycles at full size, proved at 2 ports and 8 allocations, with one owner per slice | `make formal` |

The synthesis figures come from a `make synth` run on the RTL of this release with the stock ABC
speed mapping. The test, coverage, proof and mutant figures come from `bash .ci/run` on a clean clone of this
release, which passed in 1,109 s (158 passed, 0 failed, 12 known issues failing) with the
compiler cache left by an earlier run on the same machine. That earlier run, on the same RTL
with a cold cache, took 2,346 s; it failed `top_evq_sources` and `top_cl_barrier_release`, now
listed as known issues, and its coverage step stopped on an exclusion whose line had moved.

## Known issues

- Cell count: `make synth` counts 217,769 standard cells against the 120,000 limit (it was
  284,341). Ingest and report updates (`lr_rpt`), emission and replay (`lr_map`) and the timeline
  (`lr_tln`) now run as one pipeline shared by the four ports, the map regions, timeline FIFOs and
  per-ONU tables of `lr_bpl` and `lr_asg` sit in RAM, and every array of 32 entries or 1,024 bits
  is a macro. Over their budgets are lr_asg (69,982 against 32,000: the phase balancer and group
  sums stay until the sharing rules are rebuilt), lr_csr (41,608 against 14,000: the port
  configuration of both banks stays in flops because eight units read `csr_pcfg`
  combinationally), lr_qwn (22,246 against 8,000), lr_evq (20,988 against 3,000), lr_tme (19,018
  against 6,000), lr_rpt (17,098 against 12,000), lr_bpl (15,264 against 12,000), lr_map (13,819
  against 12,000), lr_mon (12,739 against 8,000) and lr_tln (6,620 against 3,000). A shared event
  queue (5,614 cells) and a shared traffic-monitor pipeline (9,507 cells) were built and not
  taken: the first lost records while its queue had room (design review row 57), and the second
  drained a status flood too slowly (row 59).
- Shares: the sharing rules miss 0.5% with random weights (`top_fair_share_random`) and with idle,
  demand-limited, capped, mixed-class or on-off allocations (`top_share_*`), with block and model
  in agreement; the figures are in the results table (design review rows 30 to 44). The rebuilt
  rules of proportional, conserved and periodic credit with fixed phases were written and run on
  the reference model alone in two attempts. The second met 0.5% in 8 of 16 share tables
  (`top_fair_share` 0.140%, `top_share_mixed` at DBA cycles 4 and 8 0.440% and 0.204%, the
  capped table 0.236%) and missed 8: `top_fair_share_random` 1.657%, `top_share_mixed` 0.588%,
  `top_share_on_off` 1.074%, `top_share_classes` 5.300% with 175 best-effort queues past 16
  frames, the capped and demand-limited table 8.022%, and three more by under 1%, mostly
  allocations whose ideal is below 200 words and whose deficit fraction differs at the two ends
  of the window. The engine was therefore not rebuilt (rows 50 to 53 stay open). Whole-word
  grants also put a floor under the error: an allocation whose ideal over the window is 70.4
  words cannot come closer than 70 words, 0.57% off, and `top_fair_share_random` holds such
  allocations.
- Coverage (`make coverage`): lines and branches meet the 90% target, but `cp_wait_emission` (a
  complete map waiting at its cut-off for a fallback emission held by a stalled framer) is not
  hit. The framer must keep `grant_ready` high through a fallback map, so a fallback emission ends
  before the next map is built, and no test that keeps the interface requirements reaches it.
- `top_evq_sources` fails: it floods the ingest FIFO of one port and predicts one INGEST_FULL
  event, but the shared report pipeline drains the FIFO one record every 4 to 8 cycles while the
  framer model still offers the rest of the flood, so the FIFO is full again after each record
  and raises the event each time. This passed before the pipeline was shared.
- `top_cl_barrier_release` fails: at one record every 4 to 8 cycles its flood does not fill the
  ingest FIFO within the 8,000 cycles before its early cut-off, so the dropped job with a full
  FIFO is not reached.
- `top_cl_full_onus` fails: block and model agree on every map of the 256-ONU table, but the
  test's own check that each ONU receives its assured rate over 4 maps fails for all 256. The
  cause is not found.
- `top_cl_standby_stall` does not yet hold the standby fallback region in use at the flip, so the
  top-level case of design review row 15 is not covered.
- Timing of the shared pipelines: a port's emission and replay now advance one record every four
  cycles, its timeline two events every four cycles and its status stream one record every 4 to
  8 cycles. The build figure and `top_cl_slow_framer` (worst end-of-map 19,629 cycles with framers
  taking one descriptor in four cycles) stay inside the 40,000-cycle budget.
- Layout (`make pnr`, unit by unit): the port delays are now timed from the clock pin of one of
  the unit's own flops, so no false hold is repaired at the inputs; lr_arb and lr_tln (before its
  rebuild) are laid out clean at both corners. The other units, and lr_tln as rebuilt, have not
  been run.
- Gate-level run: with every array of 32 entries or 1,024 bits on macros, the netlist of the
  reduced lr_top (synthesized from the RTL before the shared pipelines) has 141,726 cells and 44
  macros and loads in Icarus, but its smoke test had not ended after more than two hours of
  simulation. Neither the gate-level test nor the check that the netlist leaves reset in a known
  state has been done, and the run was not repeated on this release's RTL; the same reset check
  passes on the RTL in every top-level test.
- `make longrun` was started on this release's RTL but not run to its end. At the rate of the
  40-frame run of `top_no_fallback` it takes about 100 minutes.
- CI time: `bash .ci/run` passed in 1,109 s with a warm compiler cache, but took 2,346 s with a
  cold one (on a new machine), over the half-hour aim; `make test COVERAGE=1` then took 1,753 s,
  about ten minutes of it the coverage compile of the top-level testbench, which most tests wait
  for.
- Mutants M180 and M181 (reset values of `lr_qwn_check` that no output shows) are waived: their
  reset-miter proofs gave no verdict within 25 and 29 minutes. The table has 18 control and 12
  data rows, not half and half, because rows are only ever added by draws.
- The top-level tests compare every event the model predicts, but window, PLOAM and INGEST_FULL
  events only in the tests written for them. A received verdict shows only as the absence of a
  MISSING or PROTOCOL event.
- Formal: the `lr_bpl` window proof runs at 8 grants and 8 bursts and only in `make formal-long`;
  the `lr_bpl` planner proof is bounded to depth 22 and the `lr_map` emission proof to depth 20,
  and the timeline proof runs at one port. The `lr_rpt` ingest proof assumes that a port holds at
  most two staged entries when a strobe arrives (checked only in simulation, by
  `a_stage_overflow`) and a gap of 16 cycles from cut-off to frame start where the interface asks
  for 1,000.
- The reference model's self-check `model_ploam_vl`, run with one more random draw per request
  (so a different random sequence), reports maps over CAPACITY by 1 to 13 words. The shipped
  self-check passes; the fault lies in the model's engine or in its framer's capacity check and
  is not found.
- A coverage build draws different random stimulus under the same seed in 12 unit tests of
  `lr_csr` and `lr_mon`, so their printed figures differ from a plain `make test`; the verdicts do
  not. The cause is not known.
- The `lr_map` unit testbench runs under Verilator only, and the unit testbenches of `lr_mon`,
  `lr_qwn`, `lr_evq` and `lr_tme` use models written by the designers from their documents; the
  top-level tests use the independent reference model.
- The report history of `lr_rpt` relies on the aging sweep visiting every entry within 12 frames,
  which was measured, not proved.
