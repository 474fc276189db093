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
- APB4 register file with shadow and active configuration banks, the port configuration of both
  banks in a RAM that is read once per job for the units, register reads with one wait state, one
  admission scan shared by the ports that reserves an overhead and a descriptor for every served
  ONU and a burst for every ONU with fixed or assured words, hands the room left for quiet windows
  to `lr_qwn`, and rejects zero-overhead profiles, the flip at a DBA-cycle boundary after the
  fallback map is built, the post-commit copy, which also waits for the replay of the last map of
  the old bank, and a unit register bus to the quiet-window, event-queue and counter units
  (`lr_csr`).
- Status ingest FIFOs of the four ports in one two-bank RAM with frame-start and cut-off
  barriers, one report read-modify-write pipeline that serves the ports with work round robin,
  with forwarding between updates of one entry, so that one busy port is accepted at one record
  per cycle, aging, holdover, the correction of reports by the grants of later used maps through
  frame tags, INGEST_FULL armed again at half the FIFO depth, and used words and burst records
  handed on with backpressure (`lr_rpt`).
- Job queue with drop and abort at cut-off, barrier release, and SRAM slice arbiters with a proved
  grant-latency bound (`lr_arb`).
- Four-pass assignment engine at one allocation per cycle: fixed, assured, non-assured and
  best-effort words, maximum rate over the DBA cycle, polls (from the assured rate where the maximum
  leaves no excess room), PLOAM grants and the drop of PLOAM requests that cannot be granted, and
  sharing in rounds of a power-of-two number of frames: a credit once per round from 22.8 quanta of
  an iterative divider, a lap over the ONUs in bit-reversed order from a cursor carried between
  frames with a per-ONU want RAM and a scan of up to 256 ONUs, the cut ONU paid in the next frame,
  the shortfall spread, the every-frame set of capped and large allocations, an overhead reserve of
  the ONUs that a round can pay (those with a non-assured entry off the round words, the others off
  the best-effort share) and one of the ONUs that every-frame entries open in every frame, taken
  off once per frame of the round, round words that keep the every-frame overheads and, in rounds
  of two frames or more, take off only what a frame's split cost where one maximum overhead is over
  1% of the frame's class words, a longer round for a class with weight whose pool is below its
  weight (best effort beside non-assured caps included) and a hold of the period where half of it
  would leave such a class a zero quantum, late rounds
  after a bank change or a discarded map, and quiet windows taken in the first job of a round; the
  ONU enables of the frame start, per-job ONU flags and port state in RAM, and two-phase state
  (`lr_asg`).
- Burst planner: one burst per ONU, anchored low-latency grants in evenly spaced eighths, packing
  and splitting around anchor clusters and quiet windows, window grants, the report request on
  each allocation's last descriptor, descriptors in start-word order, and per-ONU tables in SRAM
  (`lr_bpl`).
- Quiet-window and PLOAM request queues per port, the window requests of all ports in one
  register-file macro with their window ends, a window held until the first job of a round, one
  window check against room, space and clusters, removal at a used cut-off (a PLOAM request
  when its grant was planned or it was dropped, with PLOAM_DROPPED and the reason) and re-offer
  after a discarded one, with events (`lr_qwn`).
- Map regions of a port in one RAM, each recording the bank that built it, one emission and one
  replay reader that serve the ports with work round robin at one descriptor per cycle for a lone
  port, early emission, the cut-off race with the fallback map, a fallback map held by a stalled
  framer stopped at the next cut-off and sent again, the ONU filter snapshots in a filter RAM
  (quiet-window entries pass the filter), and the replay of the used map (`lr_map`).
- Burst timeline of two frames per port from one builder and one reader that serve the ports
  with work round robin, one event per cycle for a lone port, the FIFO of each port in a RAM of
  its own whose output holds the event on offer, stamped with the profiles of the bank that
  built the map (`lr_tln`).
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
- A reference model written from the documents, which predicts the maps, descriptors, bursts,
  timeline event and event record at the pins with the sharing in rounds, and a share harness
  that runs the share tables on the model alone.
- Share tests at the top level and on the model alone, with the verdict of the rounds over a window
  of 64 DBA cycles that opens on a round and DBA-cycle boundary after 128 frames of warm-up (48
  frames, the flip frame counted as the first, in the `top_share_fail_limits`,
  `top_share_heavy_weights` and `top_share_full_credit` tests, so that a window of one-frame DBA
  cycles holds the maps of frames 49 to 112 counted from the flip frame): every saturated allocation
  whose ideal is 200 words or more within 0.5% of the exact weighted max-min ideal, those below 200
  words within one word and their mean signed error within 0.1 word, fixed, poll and PLOAM words
  left out, best effort given an ideal of zero and held to 0.5% of the sharing words while a
  saturated non-assured allocation is below 99.5% of its cap, and under 1% of the class words
  unused, the unused words being charged only up to the words that the saturated allocations could
  still have taken below their caps over the window. On the model alone the reports of demand-limited queues must be served within 2P frames.
  At the top level `top_share_starve` checks that bound, and the other share tests check only that
  a demand-limited queue holds at most 16 frames of its arrivals when the window closes. The class words of a frame are the words that CAPACITY leaves after passes 1 and 2,
  that is CAPACITY less the fixed, assured, poll and PLOAM grants, their burst overheads and the
  obstacle reserve. The unused words are those of CAPACITY that no grant or overhead takes once the
  map is built. Both are summed over the frames of the window on the model's prediction of each map,
  which the block's map must match, and block and model agree on every map of every top-level share
  test (`make test TESTS='top_share_*,top_fair*'`).
- Single-port and one-read one-write RAM wrappers with behavioural models and the tiling onto
  ASAP7 fakeram and register-file macros of every array of 32 entries or 1,024 bits and more.

## Running the tests

```
bash .ci/run
```

This runs `make lint`, `make elab`, `make test COVERAGE=1` (the whole suite, collecting line,
branch and cover-point coverage as it runs), `make formal` beside the test run, `make coverage`
and `make mutants`.
The other targets are `make longrun` (the 2,000-frame no-fallback run), `make formal-long` (the
window proof of `lr_bpl`), `make synth` (cell count, cells per unit and slow-corner timing) and
`make pnr` (unit by unit layout and a gate-level run); `doc/build.rst` describes each. The Icarus
runs of the top level use 2 ports, 64 allocations, 16 ONUs, 64 grants and 32 bursts with
10,000-cycle frames, and Icarus runs skip the bound SVA checkers.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Map written after frame start, four ports loaded, drifting phases | 40,000 cycles | worst end-of-map offered 13,107 cycles after frame start (`top_build_time`) | `make test` |
| Fallback maps with a full table, every port oversubscribed 2:1 | none in 2,000 frames | none in 40 frames per port (`top_no_fallback`) | `make test` |
| Same, long run | none in 2,000 frames | on commit 8248c12, before the timing and area changes of lr_asg, lr_csr, lr_arb, lr_rpt, lr_tme and the RAM wrappers, and not run again since: no fallback map, 2,001 to 2,063 maps compared with the model on each port, none mismatched, worst end-of-map 14,369 cycles after frame start, 5,811,490 checks, the same figures as on commit 281a8ea before this release's change of lr_asg (1,645.8 s of simulation and 181.8 s of compile, beside the layout of lr_asg) | `make longrun` |
| Share of saturated allocations over 64 DBA cycles, against the exact weighted max-min ideal, with the verdict of the rounds (fixed, poll and PLOAM words out; one word below 200 words of ideal, their mean signed error within 0.1 word; under 1% of the class words left unused after the laps, charged only up to the words that the saturated allocations could still have taken below their caps, the class words being CAPACITY less the anchor-cluster reserves and the fixed, assured, poll and PLOAM grants of passes 1 and 2 with their overheads, summed over the window's jobs) | within 0.5% | engine in rounds with the every-frame reserve and the period asks of this release, block and model equal on every map, and in every share window every allocation of 200 words or more within its bound (worst 0.365%): `top_fair_share`, `top_share_mixed_dba4`, `top_share_mixed_dba8`, `top_share_max_rate`, `top_share_on_off`, `top_share_starve`, `top_share_starve_small`, `top_share_capped_dba4`, `top_share_heavy_weights_small`, `top_share_fail_limits_dba4` (0.862% unused) and `top_share_binding_max` at 6,000, 8,000, 10,000 and 13,000 words pass; `top_fair_share_random`, `top_share_mixed` and `top_share_classes` miss the mean signed error below 200 words (0.140, -0.113, -0.235 words), and in `top_share_classes` best effort beside a non-assured allocation below its cap takes 0 of 2,391,446 sharing words; `top_share_fail_limits` (1.088%), `top_share_stale_quantum` (2.727%), `top_share_capped_dba4_small` (3.056%), `top_share_heavy_weights` (6.512%), `top_share_full_credit` and `_dba4` (1.833%), `top_share_binding_max_3000` (2.533%) and the reduced-build `top_share_binding_max_small` rows (3.637%, 2.332% and 1.287%) leave over 1% of the class words unused while allocations are below their caps, and `top_share_stale_quantum_small` puts its one allocation below 200 words 8.029 words off and leaves 6.461% unused; known issues | `make test` |
| Same, sharing in rounds on the reference model alone, with the verdict of the rounds (fixed, poll and PLOAM words out, one word below 200 words of ideal, mean signed error of those within 0.1 word) | within 0.5% from 200 words, reports served within 2P frames, under 1% of the class words unused | 22 of 45 share tables pass, among them `unfit_dba4` (0.865% unused), the four binding-maxima tables at 6,000 words and more, the reduced-build table whose weights exceed 256 times the words of a one-frame round, and `starve` and `stale_quantum`, whose 1.069% and 2.514% unused are printed but not checked at their small capacities; 8 miss only by the mean signed error (0.12 to 0.41 words, `max_rate` newly at -0.155) and `on_off` by it (0.26 words) and 21 reports served later than 2P, `max_above` puts 1,012 allocations outside, `cap_between` and `heavy_na` miss by polled allocations, and 11 others leave over 1% of their class words unused, among them `unfit` (1.098%), the remainder table (6.512%), the best-effort table paid its whole credit (1.833%) and the binding-maxima tables at 3,000 words and in the reduced build, which hold every allocation within its bound; known issues | `make test TESTS='model_share_*'` |
| Traffic-monitor estimate after a step from 125 to 2,000 words | 9 frames (Traffic monitoring) | 8 frames (`top_tme_step`) | `make test` |
| Engine cycles per map job | about 4,750 (plan) | 4,779 in a full-table job that starts a round, whose lap scan takes two cycles per ONU (`asg_directed_vl`) | `make test` |
| Status stream of a lone busy port, of each of four busy ports, while its ingest FIFO has room | one record per cycle; one in four cycles (interface specification) | 1,499 records in 1,499 cycles (1.000) and 0.502 records per cycle between barriers in a report flood (`top_cl_status_lone`); 0.251 to 0.252 per port (`top_cl_status_all`); 1.000 and 0.250 in the unit test `rpt_rate`, with 0.500 reports per cycle applied by a lone port from a full FIFO; 168,002 reports in 336,014 cycles between barriers over 14 flooded frames (`rpt_sweep_flood`) | `make test` |
| Emission, replay and timeline of a lone port | one descriptor or event per cycle | 512 descriptors and 512 replay records in 512 cycles (`map_full_rate_vl`), 1.000 timeline events per cycle (`mon_lone`) | `make test` |
| Line and branch coverage of the RTL, cover points of the test plan | 90%, every point hit | lines 4,771 of 4,773 (100.0%), branches 2,246 of 2,261 (99.3%), 43 of 43 cover points hit | `make coverage` |
| Compile of the slowest Verilator image of the suite with coverage, from an empty compiler cache and HOME | within the 1,200 s limit of a compile | 990.1 s (435.7 CPU s, two make jobs) for the full-size image of `top_core_win.f`, which now holds the four `top_ports_*` tests, in `bash .ci/run` on commit 3883311 beside the layout of lr_tln; 858.2 and 761.2 s for the other two full-size images; 990.9 s (337.2 CPU s) for the share image on commit f38f6bf beside `make synth`, the gate-level run and two layouts; 535.1 s (228.5 CPU s) for the same image in an earlier run with one layout beside it (known issue) | `make test COVERAGE=1` |
| Proofs of ordering, loss and ownership | every proof passes | all 8 proofs of the CI set pass: 6 unbounded (`lr_arb`, `lr_evq`, `lr_tln`, `lr_qwn`, the `lr_rpt` ingest FIFO and the release of its FS barrier in the cycle it is owed), `lr_bpl` to depth 22 and `lr_map` to depth 20 in seven tasks side by side; the set took 1,142 s beside the test run in `bash .ci/run` on a loaded machine (649 s in an earlier run) | `make formal` |
| Window proof of `lr_bpl` | its depth within an hour | depth 24 at 8 grants and 8 bursts in 43 minutes on a loaded machine | `make formal-long` |
| Mutants | every drawn row killed or proved equivalent | 32 of 37 rows killed; M010 proved equivalent from reset by a miter with abc pdr, M028 and M033 by eqy with k-induction on every partition; M180 and M181 waived (known issue); 24 control and 13 data rows | `make mutants` |
| Standard cells after synthesis, macros excluded | 120,000 | 133,286 with 277 macros, on commit f38f6bf, whose RTL is final (known issue; 160,051 at the start of this release) | `make synth` |
| Standard cells per unit, hierarchy kept | budgets of the Area section | lr_asg 51,695 (32,000); lr_csr 24,088 (14,000); lr_rpt 18,592 (12,000); lr_qwn 11,140 (8,000); lr_map 10,219 (12,000); lr_bpl 10,131 (12,000); lr_tme 8,771 (6,000); lr_mon 7,914 (8,000); lr_tln 4,377 (3,000); lr_evq 3,563 (3,000); lr_arb 1,270 (2,000); 151,815 in all, from the hierarchical run on commit f38f6bf (known issue: seven units over their budgets) | `make synth` |
| Worst setup slack at 400 MHz, slow corner, before placement, with the unit budgets, uncertainty, drive and load of the build guide | 0 ps or more | +179.1 ps flat on commit f38f6bf; each unit of the hierarchical netlist of that run alone with its port budgets: lr_rpt +9.7, lr_asg +19.8, lr_arb +28.8, lr_tme +48.9, lr_csr +50.8 ps, the others +125.1 ps or more | `make synth`, `make unit-timing UNIT=<unit> HIER=1` |
| Gate-level run of the reduced lr_top (93,862 standard cells and 60 macros, on commit f38f6bf, whose RTL is final) | every control output known after reset from X; one top-level test passes | reset check from X in Icarus passes, 83 checks; smoke test passes on the netlist in Verilator, 10 frames, 11 maps compared on each port, none mismatched, 997 checks; 1,024 s for the whole script beside the CI run; from X in Icarus over 2 frames with seeded power-up values in two never-cleared planner tables, 413 checks, on the previous release's RTL only (known issue) | `make pnr PNR_UNITS=gate` (`scripts/gate_sim.sh`) |
| Layout at 400 MHz, slow and fast corners, unit by unit | every net routed, no DRC, no negative slack | on the final RTL of this release, one or two units at a time: lr_arb passes (1,754 nets, setup +83.1 ps at the slow corner, hold +22.6 ps at the fast corner, commit f38f6bf), lr_qwn passes at the default pin spacing (11,629 nets, setup +242.7 ps, hold +8.0 ps) and lr_map passes with its rows started where the macro halo ends (15,842 nets, setup +51.3 ps, hold +10.1 ps, every power shape connected), both on commit e941c3f, whose RTL of these units is final; lr_tme (final RTL, commit 283e4d5) has no verdict: after the repair of global routing its setup slack is -7.1 ps at the output tme_used_ready, and its detailed routing was stopped for memory beside the CI run; lr_tln passed with its hold margin on its RTL before the change of the RAM wrappers (setup +428.7 ps, hold +18.1 ps at the fast corner); its run on the final RTL had no verdict at the last update of this file; lr_mon, lr_evq and lr_bpl passed in the previous run on their RTL before the change of the RAM wrappers and were not run again; lr_csr, lr_rpt, lr_asg and lr_top were not laid out on their final RTL (known issue) | `make pnr` (`PNR_UNITS=<unit>`) |
| Grant latency of the SRAM slice arbiters | a stated bound | 1,035 cycles at full size, proved at 2 ports and 8 allocations, with one owner per slice | `make formal` |

The synthesis figures come from the runs named in each row; `make synth` fails because the count
is over its limit, and every timing check of it passes. The test figures of this release come from
`bash .ci/run` on a clean clone of commit 3883311, the final tree but for this paragraph and the
layout text, with an empty HOME and an empty compiler cache, beside the layout of lr_tln. The run
passed in 3,364 s. All 313 tests ran in 3,357 s for `make test COVERAGE=1` (273 passed, 0 failed,
40 known issues failed, 0 known issues passed), with `make formal` (981 s), `make mutants`
(2,259 s), `make lint` (113 s) and `make elab` (101 s) beside it, and `make coverage` met every
target. An earlier run on commit f38f6bf, the same RTL without the four `top_ports_*` tests,
passed in 3,523 s beside `make synth`, the gate-level run and two layouts.

## Known issues

- Share tests, mean signed error below 200 words: every allocation of these tables lies within its
  bound, but the mean signed error of the allocations below 200 words passes a tenth of a word. At
  the top level (`make test`) `top_fair_share_random` gives 0.140, `top_share_mixed` -0.113 and
  `top_share_classes` -0.235 words, and in the unit tests of `lr_asg` `asg_stale_vl` gives +0.144
  and `asg_stale_small_vl` -0.253 words (worst 0.211% and 0.105% from 200 words). On the model alone
  (`make test TESTS='model_share_*'`) `model_share_asg_share_mixed`, `model_share_cap_between_dba3`,
  `model_share_capped_limited`, `model_share_classes`, `model_share_max_rate`,
  `model_share_mixed_dba4`, `model_share_mixed_onu256`, `model_share_on_off` and
  `model_share_ranging` give 0.12 to 0.41 words. With 6 to 42 allocations
  below 200 words in the top-level tables, each up to a word off, their mean can pass a tenth of a
  word while every one of them is within its bound. Whole-word grants also put a floor under the
  error: an allocation whose ideal over the window is 70.4 words cannot come closer than 70 words,
  0.57% off.
- Share tests, best effort beside non-assured caps (Sharing in rounds, section "Limits"): the
  rounds now rise to two frames, where the words above the caps pay the overheads of the ONUs that
  only best effort holds. `top_share_fail_limits_dba4` and `model_share_unfit_dba4` pass (0.862% and
  0.865% unused). `top_share_fail_limits` and `model_share_unfit` bring every non-assured allocation
  to its cap and hold every allocation within its bound (worst 0.341%), but leave 1.088% and 1.098%
  of the class words unused (1% allowed), the split reserve of both frames, the words in front of a
  cut ONU and the dropped remainder of the best-effort division. The same table at 4,800 words, and
  at 4,933 words with a DBA cycle of one frame, climbs step by step to 32 frames and falls back, and
  at 4,933 words and one frame 99 non-assured allocations end outside their bound (model alone, with
  `+capacity`; no registered test runs it).
- Share tests, dropped remainders: `top_share_heavy_weights` and `model_share_remainder` (400
  best-effort allocations of weight 255 at 430 words) give every allocation its equal share within a
  word, but the remainders of the quantum divisions leave 6.512% of the class words unused. The
  reduced-build tables of 64 allocations at 80 words pass. Spreading the remainder over the entries,
  by quantum units or by whole words, was measured on copies of the model and put allocations of
  other tables out of their bounds (Sharing in rounds, section "Limits"), so the rounds still drop it.
- Share tests, rounds of one frame: `top_share_full_credit` and `top_share_full_credit_dba4`, like
  `model_share_full_credit` and `model_share_full_credit_dba1`, hold every allocation within its
  bound (worst 0.313% and 0.000% at the top level) but leave 1.833% of the class words unused, about
  0.56% for the split reserve `H`, 0.43% for the dropped remainders and 0.8% for the reserve of the
  ONUs that the lap pays only every few rounds.
- Share tests, unused words of the stale-quantum and capped tables: `top_share_stale_quantum` holds
  every allocation within its bound but leaves 2.727% of the class words unused,
  `top_share_capped_dba4_small` leaves 3.056%, and `top_share_stale_quantum_small` puts one
  allocation below 200 words outside its bound and leaves 6.461% unused. Their unused words have not
  been broken down by cause.
- Share tests, drawn tables of non-assured allocations with maxima of 1 to 120 words at a DBA cycle
  of four frames, whose rounds run at one frame (`top_share_binding_max_*` and
  `model_share_binding_max_*`): block and model agree on every map and every allocation is within
  its bound. Where every allocation reaches its maximum (8,000, 10,000 and 13,000 words) no unused
  word is charged and the rows pass, and the row at 6,000 words passes with 0.663% unused. At 3,000
  words (2.533%) and in the reduced build at 1,000, 1,750 and 2,500 words (3.637%, 2.332% and
  1.287%) the words stay unused while 82, 36, 29 and 10 allocations are below their maxima, mostly
  the split reserve `H` that a round of one frame keeps in every frame (1% of 3,200 class words).
- Share tests on the model alone, poll words: the rounds charge a poll word of a sharing allocation
  to its deficit, while the verdict takes the poll word out of its words, so an allocation polled k
  times in the window lies k words below its ideal. 166 allocations of `model_share_cap_between` and
  300 of `model_share_heavy_na` lie outside their bounds.
- Share tests on the model alone, polls that take the descriptors: `model_share_heavy_poll8` leaves
  99.978% of its class words unused, 8 of its laps do not end and 4 allocations lie outside their
  bounds, because its polls alone take the descriptors of every frame. A lap payment polls its
  allocation as any grant does, but a poll grant does not carry the whole words of credit that
  the allocation holds, which design review row 93 proposes and this release does not do.
- Share tests on the model alone, reserve of ONUs that the lap does not pay in the round:
  `model_share_heavy_na` leaves 1.131% of its class words unused. `model_share_mixed_onu256`, whose
  every-frame ONUs the new every-frame reserve takes off only once per frame, now leaves 0.357%, but
  misses the mean signed error below 200 words (0.278 words), and `model_share_max_rate` now misses
  it at -0.155 words.
- Share tests on the model alone, a period of 8 frames: `model_share_max_above` rises to 8 frames,
  where most entries serve in every frame and take the descriptors of the lap, and 1,012 allocations
  lie outside their bounds.
- Share tests on the model alone, changing traffic: `model_share_period_swing` puts 12 allocations
  outside their bounds and leaves 3.191% of its class words unused, `model_share_assured_on_off` 12
  and 1.599%, and `model_share_on_off` serves 21 reports later than 2P frames.
- `asg_remainder_vl` fails: 400 allocations of weight 255 share 390 words. The class receives 7,590
  of the 15,600 words of 40 frames, 18 or 19 words for every allocation, but frames 1 to 3 grant no
  word and every odd frame from frame 5 grants only 10. The test holds every frame from the first to
  386 words or more, which the rounds do not promise, and does not apply their share verdict.
- Timing with the constraints of the build guide (one budget per unit connection that adds up to
  the period, 85 ps setup and 60 ps hold uncertainty before clock tree synthesis, a BUFx2 drive and
  a 2.04 fF load) now holds in `make synth` for the flat netlist and for every unit of the
  hierarchical netlist. The margins are small in five units (lr_rpt +9.7 ps at `rpt_init_done`,
  lr_asg +19.8 ps at `asg_p1_rd`, lr_arb +28.8 ps, lr_tme +48.9 ps and lr_csr +50.8 ps), and the
  per-unit figures of earlier runs moved by up to 80 ps with the synthesis of the rest of the
  block, so a later change elsewhere can bring a unit below zero again.
- Layout with these constraints (`make pnr PNR_UNITS=<unit>`, floorplan settings per unit in
  `syn/config.mk`). `make pnr` still fails, because not every unit has a passing layout of its
  final RTL. lr_arb, lr_qwn and lr_map pass on their final RTL (figures in the table above).
  lr_arb passes now that the configuration slice requests leave flops of lr_csr. lr_qwn places its
  pins at the default spacing of two tracks, which its 949 ports now fit. lr_map starts its rows
  where the macro halo ends, so that no row piece of 1 to 2 um is left between a macro and the
  core edge without a power via, which had left 768 edge cells without VSS (PSM-0069). lr_tln
  repairs hold to 20 ps above zero, because the read address of its FIFO macros, whose one Liberty
  view keeps its hold time at the fast corner, missed hold by 3.5 ps after a repair to zero. With
  that margin it passed on its RTL before the change of the RAM wrappers (setup +428.7 ps, hold
  +18.1 ps at the fast corner, 0 DRC), and its run on the final RTL had reached detailed routing
  (setup +503.1 ps and hold +21.5 ps after global routing) without a verdict at the last update of
  this file. lr_tme has no verdict on its final RTL: after the repair of global routing its setup
  slack is -7.1 ps at the output `tme_used_ready` (two endpoints below zero), and its detailed
  routing was stopped to keep memory for a CI run, so it may miss setup after routing. lr_mon,
  lr_evq and lr_bpl passed in the previous run on their RTL before the change of the RAM wrappers,
  which altered their netlists, and were not run again. lr_csr (24,088 cells), lr_rpt (18,592
  cells) and lr_top were not laid out on their final RTL, because the layouts ran one or two at a
  time beside the RTL work and took 20 to 80 minutes each. lr_asg at one port was not laid out on
  its final RTL either. Its detailed routing was killed by the out-of-memory killer at 24.4 GB in
  the previous release, and a lower thread count barely lowers the router's memory (about 6.0 GB
  on two threads and on four for lr_tln at the same point), so it needs a machine with more than
  23 GB unless lr_asg shrinks further. No ECO or metal change was made, so the tree holds no such
  scripts. The peak memory of a run reached 15.6 GB (lr_map).
- Cell count: `make synth` on commit f38f6bf counts 133,286 standard cells against the 120,000
  limit, with 277 macros, so `make synth` fails on its count alone. The RAM wrappers now merge the
  rows of a deep RAM with AND-OR gates on a one-hot register of the row read last (about 13,000
  cells less than the indexed multiplexer), and lr_asg, lr_csr and lr_rpt were cut by sharing
  multipliers, dropping pipeline fields that later stages do not use and reading the ONU enable
  words back from a small RAM. Per unit, hierarchy kept, the units over their budgets are lr_asg
  (51,695 against 32,000: the pass pipeline with 2,800 flops, the lap scan and the round
  arithmetic), lr_csr (24,088 against 14,000: the field flops of both banks in its store, the
  admission scan and the ONU enable flops of the four ports), lr_rpt (18,592 against 12,000: the
  read-ahead heads and two-record queues of the four ingests, the park and the bank write
  multiplexers), lr_qwn (11,140 against 8,000), lr_tme (8,771 against 6,000), lr_tln (4,377
  against 3,000) and lr_evq (3,563 against 3,000). Reaching the budgets needs changes of structure
  in these units, not trimming. This was the fourth attempt at the cell count; 133,286 is the
  best figure.
- ONU enable read-back: lr_csr keeps the ONU enable words of each port in flops, which the units
  use, and writes every enable word also into a 32-entry RAM, from which register reads return
  it, in place of a read multiplexer over the 1,024 enable flops. The Area section of the
  architecture allows the enables in flops and the copies that the ordering contract needs, so
  this read-back copy departs from it. A flop and its RAM word can disagree only if a write
  reached one and not the other, which the write path does not allow and no assertion checks.
- Report issue: the report pipeline of lr_rpt picks its next port without looking at the
  used-word ready, which comes late in the cycle. A port whose used-word output is full can win
  the pick, and that cycle then issues nothing and the turn moves on. The rate tests
  (`rpt_rate`, `top_cl_status_lone`, `top_cl_status_all`) give the same figures as before, but
  no test measures the cycles lost that way under a full used-word output.
- Configuration RAM: lr_asg forms its setup limits in the setup cycle from the job row as the RAM
  presents it (largest of four overheads, count of anchor clusters, a 4 x 9 product and a 16-bit
  difference), and PSLVERR of a register write is formed from the row read in the setup cycle,
  with the range check run on that row and on the reset row side by side. `make synth` on commit
  f38f6bf times the flat netlist at the slow corner with `pslverr` at +475.7 ps, no lr_asg endpoint
  below +297.4 ps and no lr_csr endpoint below +260.7 ps. The admission write and the post-commit
  row copy wait while APB register writes take the RAM in every other cycle (design review row
  77), and no assertion checks that the job RAM is never read and written at one row in a cycle,
  which the job and copy order guarantee.
- A lone port's traffic-monitor updates of different entries run at one every second cycle, and
  its reports at one every second cycle, because each takes a read and a write of the port's
  single-port slice (interface specification, Performance).
- The wait of a fallback build on `map_standby_busy` cannot be reached at the pins, because the
  post-commit copy waits for every map of the old bank; `top_cl_standby_stall` holds the old
  fallback region in emission across the flip and sees the commit wait in its copy, and the unit
  tests of `lr_map` cover the wait itself (design review row 15).
- The emission proof of `lr_map` grew from about a minute of processor time to about 30 minutes
  when its readers began to serve the ports by request, because a port now sends and replays a
  map in fewer cycles and 20 cycles hold more of a frame. It now runs as six bounded tasks and a
  cover side by side, and the tasks that check the properties assume two lemmas that the other
  tasks prove to the same depth. Its longest task took 9 min 4 s at a load of 41 to 68 (`make
  formal JOBS=4`, 545 s for the set), but 19 min 46 s in a run at a load of 85 to 112 with the
  machine short of memory, nearly all of it in building the model. The seven tasks used 26 min
  29 s of process time together, more than the 20 min 10 s of the single task and its cover
  before, so the split saves wall time, not processor time. The lemmas have no twin in the bound checkers, and the two planted bugs were run only
  against the tasks that rest on the reader.
- Gate-level run: the smoke test runs its full 10 frames only in Verilator, on the netlist
  flattened onto generic gates from random initial state. From all X in Icarus it passes over 2
  frames (`LR_GATE_X_FRAMES=2`, 38,750 cycles, 413 checks, about 90 minutes), with the 240 flops of
  two planner tables that are never cleared given seeded power-up values for the first clock
  edge. Without them a synthesized comparison of an unwritten entry gives X where every 0/1
  value gives the same answer, and the unknown spreads to the commit state; the build guide,
  section on the gate-level run, traces it. The 10 frames would take about five hours in Icarus.
  `scripts/gate_sim.sh` on commit 815fdc1 ran the reset check and the Verilator smoke test on the
  final RTL, but the smoke test from X ran on the previous release's RTL only and was not run
  again, because its 2 frames take about 90 minutes.
- Compile time: the slowest coverage image compiled in 990.1 s of its 1,200 s limit from an
  empty compiler cache in the landing-style run above (the full-size image of `top_core_win.f`,
  which the four `top_ports_*` tests enlarged, beside a layout), and in 535.1 s for the share
  image in an earlier release's run with one layout beside it. A loaded machine brings a compile
  near the limit, so a CI run needs the machine to itself.
  The reduced-build top-level images now hold one test group each, and every Verilator image of
  the reduced build (`LR_TB_SMALL`) is compiled with a loop unroll limit of 16, because Verilator
  unrolled the loops over the 64 allocations of a port. The top-level image of both groups took
  1,074.3 s (601.4 CPU s) and the reduced-build `lr_asg` unit image 518.6 s (490.8 CPU s) in
  earlier runs.
- CI time: `make test COVERAGE=1` took 3,357 s in `bash .ci/run` on commit 3883311 from an empty
  compiler cache, and the whole run passed in 3,364 s beside a layout, over the half hour that CI
  aims at (2,044 s in an earlier release's run).
- Mutants M180 and M181 (reset values of `lr_qwn_check` that no output shows) are waived: their
  reset-miter proofs gave no verdict within 25 and 29 minutes. The table has 24 control and 13
  data rows, not half and half, because rows are only ever added by draws.
- The top-level tests compare every event the model predicts, but window, PLOAM and INGEST_FULL
  events only in the tests written for them. A received verdict shows only as the absence of a
  MISSING or PROTOCOL event.
- Formal: the `lr_bpl` window proof runs at 8 grants and 8 bursts and only in `make formal-long`;
  the `lr_bpl` planner proof is bounded to depth 22 and the `lr_map` emission proof to depth 20,
  and the timeline proof runs at one port. The order, replay and cut-off tasks of the emission
  proof assume a region lemma and a reader lemma, which its `region` and `reader` tasks prove to
  depth 20, the first under the input rules alone and the second on top of the first. The `lr_rpt` ingest proof assumes that no strobe finds
  two staged entries without a record (checked only in simulation, by `a_strobe_staging`) and a
  gap of 16 cycles from cut-off to frame start where the interface asks for 1,000.
- A map with quiet windows can exceed CAPACITY in grant and overhead words by the overheads of
  bursts split at windows, which the interface specification places outside CAPACITY with the
  windows; grant words never exceed it (`model_window_split_vl`, `top_cap_window_split`, design
  review row 63).
- Verilator may reorder or merge `$urandom` calls, and the coverage counters block some of those
  optimizations, so a coverage image can draw a shared random stream in another order than a
  plain one. The unit testbenches of `lr_csr` and `lr_mon`, where this changed the stimulus, now
  draw from a seeded stream per process and give the same figures in both images. The other unit
  testbenches, the share harness and the strobe model still draw from `$urandom`, so their printed
  figures can differ between a coverage run and a plain run under one seed.
- The `lr_map` unit testbench runs under Verilator only, and the unit testbenches of `lr_mon`,
  `lr_qwn`, `lr_evq`, `lr_tme` and `lr_map` use models of their own written from the unit
  documents; the top-level tests use the independent reference model.
- Testbench and runner weaknesses found by reading them: the runner counts any line that
  starts with `ERROR` as a failed check, a tool's own included, so a tool's error message could
  count as the kill of a mutant, and it cannot tell a known test's real failure
  from a mistyped argument, because an unknown test name is itself a failed check; a row whose
  arguments end a test early with a few passing checks would pass. The top-level polling loops
  that wait for the commit and drain the event queue stop without a message on an unknown
  status, and only the checks after them catch it. In the `lr_csr` and `lr_mon` unit testbenches
  two processes still meet in one time step (the reader and build threads on the pass-1
  handshake, the main process and the driver on `drive_en`) in an order the language does not
  fix.
- Weaknesses found in this release by reading and probing: the mean signed error check of the
  share verdict cannot fail for a class whose allocations below 200 words are all saturated and
  uncapped, because the ideal splits exactly the words they were granted, so it would not catch a
  truncated quantum there. For the same reason the bound and best-effort rules cannot see a class
  that receives no word while the other class is at its caps, so only the unused rule would report
  such a starved class, as it did in `top_share_fail_limits` before this release's rules. The
  unused rule in turn charges no word where every saturated allocation is at its cap, so a table
  whose caps all bind is judged by the bound rules alone. `scripts/share_audit.py` also holds the
  charged words under 1% of the sharing words, which the testbench does not, so it fails
  `top_share_fail_limits_dba4` (1.266% of the sharing words, 0.862% of the class words) where
  `make test` passes it. The unused line of the testbenches prints "below 1%" as its target even
  where the figure is above it, and the `lr_asg` unit testbench keeps an under-1% check of its own
  without the headroom charge. No test reaches the PLOAM branch of the every-frame prediction of
  `lr_asg` or a late round with an every-frame reserve. The backlog check of the top-level share
  tests looks only at demand-limited allocations, so it checks nothing in `top_share_on_off`,
  whose on-off allocations are the ones that `model_share_on_off` serves later than 2P. `top_evq_sources` picks its flood frame by reading the job start and
  port inside `lr_top` and gives up after 10 frames. `top_apb_copy_write` writes 2 to 3 cycles
  after COMMIT_STATUS shows the copy, not in the first cycle of it, and the interface
  specification says both that shadow accesses wait during the copy and that a write while a
  commit is pending completes at once with PSLVERR; the block and the test follow the second.
  `top_apb_read_wait` holds the waits of quiet-window, event-queue and counter reads to its own
  limit, not to the fourth and eighth access cycle that the interface specification now gives. The unit testbenches of the units whose
  configuration inputs changed model what `lr_csr` presents with a task of their own,
  and the `lr_asg` unit testbench does not check the fault counter of the model. The lemmas of
  the `lr_map` proof name signals inside the unit, so a rename stops the proof from building.
  The exponent check of `lr_model_tb` accepts a change of `P` only at a round start on time,
  where Sharing in rounds also lets a late round at an aligned frame change it, so the check can
  fail on a correct job (a late round after a discarded first map while `XF` is above `E`); no
  present seed reaches that case. The widths of `POOL` (42 bits) and `ER` (27 bits) of `lr_asg`
  were set from the bounds of Sharing in rounds, section "Integer widths", and no test reaches
  the ranges that needed them. Neither the share verdict nor the share audit looks at the words
  of a sharing allocation of weight 0, which only the map comparison with the model checks.
- No test covers design review rows 35, 36, 38 and 87 (the end of a replay against the stated
  cut-off spacing), the word counters after an early cut-off, or a DBA cycle of 8 frames with
  binding maxima or a flip to it, and the Assignment document still claims that every phase move
  lowers the sum of the squared group weights (row 43).
- The report history of `lr_rpt` relies on the aging sweep visiting every entry within 12 frames.
  The bound of a sweep round (528,384 cycles, 10.6 frames of 50,000 cycles) is checked by the
  assertion `a_sweep_round` in every Verilator test, but not proved. No test makes a port owe
  the 1,024 visits after which its sweep goes ahead of its reports, so that path runs in no test;
  the longest round seen is 143,998 cycles (`rpt_sweep_flood`).
