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
- Status ingest FIFOs of the four ports in one RAM with frame-start and cut-off barriers, one
  report read-modify-write pipeline serving the ports in turn, aging, holdover, the correction of
  reports by the grants of later used maps through frame tags, and used words and burst records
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
- Quiet-window and PLOAM request queues per port, the window requests of all ports in one RAM,
  one window check against room, space and clusters, removal at a used cut-off (a PLOAM request
  when its grant was planned or it was dropped, with PLOAM_DROPPED and the reason) and re-offer
  after a discarded one, with events (`lr_qwn`).
- Map regions of a port in one RAM, each recording the bank that built it, one emission and one
  replay reader serving the ports in turn, early emission, the cut-off race with the fallback
  map, the ONU filter (quiet-window entries pass it), and the replay of the used map (`lr_map`).
- Burst timeline of two frames per port from one builder serving the ports in turn, the FIFOs
  in one RAM, stamped with the profiles of the bank that built the map (`lr_tln`).
- Expected bursts, verdicts matched on frame tag, ONU and start word, missing verdicts at the
  frame close, consecutive-miss alarms, rogue and protocol events, and 48-bit granted and used
  word counters per allocation, counted by one pipeline per counter kind and read through the
  APB (`lr_mon`).
- Demand estimates of traffic-monitored allocations from moving averages of used and granted
  words, with probe grants (`lr_tme`).
- Event queue of 16 records per port with per-code enables, a sticky overflow flag and the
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
| Map written after frame start, four ports loaded, drifting phases | 40,000 cycles | worst end-of-map offered 10,883 cycles after frame start (`top_build_time`) | `make test` |
| Fallback maps with a full table, every port oversubscribed 2:1 | none in 2,000 frames | none in 40 frames per port (`top_no_fallback`) | `make test` |
| Same, long run | none in 2,000 frames | not run on this release | `make longrun` |
| Share of saturated allocations over 64 DBA cycles, against the exact weighted max-min ideal | within 0.5% | 0.376% and 0.223% worst with index-patterned weights (`top_fair_share`); with random weights 13.4%, 21 of 1,024 allocations outside, 11 of them with an ideal that no whole number of words meets within 0.5% (`top_fair_share_random`); 0.576% (DBA cycle 4), 0.654% (DBA cycle 8), 6.7% (one frame), 13.3% (on-off) and 75% (capped) with idle, demand-limited and capped allocations (`top_share_*`); known issues | `make test` |
| Traffic-monitor estimate after a step from 125 to 2,000 words | 9 frames (Traffic monitoring) | 8 frames (`top_tme_step`) | `make test` |
| Engine cycles per map job | about 4,200 (plan) | 4,203 (`asg_directed_vl`) | `make test` |
| Line and branch coverage of the RTL, cover points of the test plan | 90%, every point hit | lines 3,402 of 3,402 (100.0%), branches 1,550 of 1,560 (99.4%), 41 of 43 cover points (known issue) | `make coverage` |
| Proofs of ordering, loss and ownership | every proof passes | all 7 proofs of the CI set pass in 192 s with 8 jobs: 5 unbounded (`lr_arb`, `lr_evq`, `lr_tln`, `lr_qwn`, `lr_rpt`), `lr_bpl` to depth 22 and `lr_map` to depth 20; the `lr_bpl` window proof to depth 24 is in `make formal-long` and was not run | `make formal` |
| Mutants | every drawn row killed or proved equivalent | 27 of 30 rows killed; M010 proved equivalent from reset by a miter with abc pdr, M028 and M033 by eqy with k-induction on every partition; none waived | `make mutants` |
| Standard cells after synthesis, macros excluded | 120,000 | 284,341 with 305 macros (known issue) | `make synth` |
| Standard cells per unit, hierarchy kept | none | lr_asg 81,503; lr_rpt 49,475; lr_csr 46,236; lr_map 33,116; lr_qwn 23,830; lr_evq 20,630; lr_bpl 18,833; lr_tme 18,356; lr_mon 13,648; lr_tln 7,507; lr_arb 1,379; total 314,568 | `make synth` |
| Worst setup slack at 400 MHz, slow corner, before placement | 0 ps or more | -234.1 ps in lr_asg (known issue) | `make synth` |
| Layout of lr_arb at 400 MHz, slow and fast corners | no DRC, no negative slack | 1,366 cells, 0 router DRC violations, worst setup +312.1 ps, worst hold +2.0 ps | `make pnr` (`PNR_UNITS=lr_arb`) |
| Grant latency of the SRAM slice arbiters | a stated bound | 1,035 cycles at full size, proved at 2 ports and 8 allocations, with one owner per slice | `make formal` |

The synthesis figures come from a `make synth` run on the RTL of this release.

## Known issues

- Coverage (`make coverage`): lines and branches meet the 90% target, but two of the 43 cover
  points of the test plan are not hit, `cp_wait_emission` (a complete map waiting at its cut-off
  for a fallback emission held by a stalled framer) and `cp_reset_traffic` (a reset while a
  descriptor and a status record are both on offer).
- Cell count (the miss stands after two attempts): `make synth` counts 284,341 standard cells
  against the 120,000 limit, with every unit present. The best count was 277,385, before the
  engine took the PLOAM grants and the window reserve; before lr_qwn, lr_tln, lr_mon, lr_evq and
  lr_tme were added it was 182,613. The largest share of lr_asg is the per-port active-weight
  accumulators of the phase groups (128 accumulators per job in flops) and the balancer. No
  per-allocation state is in flops.
- Timing: `make synth` finds a worst setup slack of -234.1 ps at the slow corner before placement
  (it was +102.2 ps before the PLOAM grants). The failing paths run in one cycle of lr_asg from
  the stage-5 record of pass 2 through the PLOAM and poll fit, the grant and the room check into
  the remaining-word counter (`pr_q`), and need one more pipeline stage there.
- Layout (`make pnr`, unit by unit): only lr_arb has been laid out to the end (see the results).
  lr_tln and lr_tme stop in clock tree synthesis because hold repair reaches the flow's buffer
  limit: the 50 ps minimum input delay is timed against the unit's own clock insertion delay,
  which leaves about 200 ps of hold to repair at every flop fed from an input. lr_mon stops in the
  power grid step (PDN-0233) on the grid of one macro. The other units have not been run. With the
  40% port budgets of lr_top, lr_arb missed setup by 36.4 ps on its combinational job fields; the
  unit runs now use 30% (Build and verification flow, "Synthesis and layout").
- Gate-level run: at the reduced sizes of the Icarus testbench every RAM is under 4,096 bits and
  becomes flops, so the netlist of lr_top has 489,054 cells, and Icarus had not finished loading it
  after 17 minutes. The gate-level smoke test and the check that the netlist leaves reset in a
  known state have therefore not been done; the same reset check passes on the RTL in every
  top-level test.
- Shares: the sharing rules miss 0.5% with random weights (`top_fair_share_random`) and with idle,
  demand-limited, capped, mixed-class or on-off allocations (`top_share_*`), with block and model
  in agreement; the figures are in the results table. The review of the sharing rules found the
  faults behind most of this (design review rows 30 to 44), and their fixes are not in this
  release. Whole-word grants also put a floor under the error: an allocation whose ideal over the
  window is 70.4 words cannot come closer than 70 words, 0.57% off, and `top_fair_share_random`
  holds such allocations, so that test cannot pass as written whatever the rules.
- A PLOAM request for an invalid or disabled allocation, or for one without 12 words of excess
  room, stays queued and is offered to every job, holding a queue slot, with no event.
- Admission keeps four descriptors and four bursts for two quiet windows even when none is
  requested, so at most 252 ONUs with fixed or assured words are admitted and a map holds at most
  252 regular bursts; `top_mon_timeline_full` now fills the timeline with maps of 252 bursts.
- The top-level tests compare every event the model predicts, but window, PLOAM and INGEST_FULL
  events only in the tests written for them. A received verdict shows only as the absence of a
  MISSING or PROTOCOL event.
- `make longrun` has not been run on this release.
- Formal: `lr_bpl_window_bmc24` runs only in `make formal-long`, because it took over an hour on a
  loaded machine (it had reached depth 21 of 24). The `lr_bpl` planner proof is bounded to depth
  22 and the `lr_map` emission proof to depth 20, the timeline proof runs at 2 bursts, and the
  release of the FS barrier of `lr_rpt` within a bound is not proved.
- The mutant table has 20 control and 10 data rows, not half and half, because rows are only ever
  added by draws and the early draws leaned to control.
- A coverage build draws different random stimulus under the same seed in 12 unit tests of
  `lr_csr` and `lr_mon`, so their printed figures differ from a plain `make test`; the verdicts do
  not. The cause is not known.
- Planned tests not written yet: the standby region with a stalled framer at the top level,
  strobe-edge APB writes as a test of their own, and a dropped job with a full ingest FIFO at the
  top level.
- The `lr_map` unit testbench runs under Verilator only, and the unit testbenches of `lr_mon`,
  `lr_qwn`, `lr_evq` and `lr_tme` use models written by the designers from their documents; the
  top-level tests use the independent reference model.
- The report history of `lr_rpt` relies on the aging sweep visiting every entry within 12 frames,
  which was measured, not proved.
- A CI run takes longer than the half-hour aim: 2,361 s for `bash .ci/run` on the tree before the
  last test and documentation fixes of this release, of which `make test COVERAGE=1` took 1,660 s,
  mostly Verilator compile time of the testbenches. That run failed only `top_mon_timeline_full`,
  whose table the narrower burst reserve no longer admitted; the fixed test passes on its own.
