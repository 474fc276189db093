# Linarite-DBA

Linarite-DBA is the upstream dynamic bandwidth allocation and burst scheduler of a four-port
10-Gb/s symmetric PON OLT line card. One time-shared engine assigns the 1,024 allocations of each
port in four passes, plans the bursts and writes each port's bandwidth map into single-port SRAM
before the port's cut-off, on one 400 MHz clock. The downstream framer receives grant descriptors in
start-word order, and the upstream framer returns status records.

```
             APB4                        frame_start / cutoff (per port)
               |                                    |
          +---------+   fallback jobs   +---------+ |
          | lr_csr  |------------------>| lr_arb  |<+
          | config, |   frame state     | jobs,   |
          | commit  |------------------>| slices  |
          +---------+                   +---------+
               | config (pass 1)             | job
               v                             v
  status  +---------+  demand (pass 1)  +---------+ grant   +---------+ map      +---------+ grant
 -------->| lr_rpt  |------------------>| lr_asg  |-------->| lr_bpl  |--------->| lr_map  |------->
  records | ingest, |                   | 4 passes| records | bursts  | entries  | regions,| descriptors
          | reports |<-------------------------------------------------------------| replay  |
          +---------+            grant updates from the replay of the used map   +---------+
```

The specification is in `doc/` (start at `doc/index.rst`). `doc/interface.rst` describes everything
seen at the ports and registers, and the C register header is `sw/lr_regs.h`.

## Features

The list names only what runs in this release.

- Four ports, 1,024 allocations, 256 ONUs, 512 grants and 256 bursts per map, set by module
  parameters of `lr_top`; a build of 2 ports and 8 allocations elaborates and lints.
- APB4 register file with shadow and active configuration banks, an admission check at commit, the
  flip at a DBA-cycle boundary after the fallback map is built, and the post-commit copy (`lr_csr`).
- Status ingest FIFO per port with frame-start and cut-off barriers, report table with one
  read-modify-write pipeline and forwarding, aging, holdover, and the correction of reports by the
  grants of later used maps through frame tags (`lr_rpt`).
- Job queue with drop and abort at cut-off, barrier release, and SRAM slice arbiters with a proved
  grant-latency bound (`lr_arb`).
- Four-pass assignment engine at one allocation per cycle: fixed, assured, non-assured and
  best-effort words, maximum rate over the DBA cycle, 16.8 quanta with carried remainder,
  predicted-capped sharing, deficits, resume indexes, a power-of-two service period, polls, and
  two-phase state (`lr_asg`).
- Burst planner: one burst per ONU, anchored low-latency grants in evenly spaced eighths, packing
  and splitting around anchor clusters, descriptors in start-word order (`lr_bpl`).
- Map regions per port, early emission, the cut-off race with the fallback map, the ONU filter,
  and the replay of the used map (`lr_map`).
- Single-port RAM wrapper with a behavioural model and the tiling onto ASAP7 fakeram macros.

Not present yet, so their outputs are held idle: `lr_tme` (demand of traffic-monitored
allocations is zero), `lr_qwn` (no quiet windows or PLOAM grants, and the request registers answer
with PSLVERR), `lr_tln` (`timeline_valid` is low), `lr_mon` (burst records are accepted and
retired without verdicts, and the counter window answers with PSLVERR) and `lr_evq` (`irq` is low
and the event-queue registers answer with PSLVERR).

## Running the tests

```
bash .ci/run
```

This runs `make lint`, `make elab`, `make test` and `make mutants`. The other targets are
`make longrun` (the 2,000-frame no-fallback run), `make formal`, `make synth` and `make pnr`;
`doc/build.rst` describes each. The Icarus runs of the top level use 2 ports, 64 allocations,
16 ONUs, 64 grants and 32 bursts with 10,000-cycle frames, and Icarus runs skip the bound SVA
checkers.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Map written after frame start, four ports loaded, drifting phases | 40,000 cycles | worst end-of-map offered 10,883 cycles after frame start (`top_build_time`) | `make test` |
| Fallback maps with a full table, every port oversubscribed 2:1 | none in 2,000 frames | none in 40 frames per port (`top_no_fallback`) | `make test` |
| Same, long run | none in 2,000 frames | none in 8,025 maps, all equal to the model; the drifting phases gave the ports 2,000, 2,012, 1,976 and 2,037 frames; worst end-of-map 13,873 cycles after frame start (`top_no_fallback_2000`) | `make longrun` |
| Share of saturated allocations over 64 DBA cycles | within 0.5% | 0.000% and 0.055% worst with index-patterned weights (`top_fair_share`); 4.9% with random weights (`top_fair_share_random`, known issue) | `make test` |
| Engine cycles per map job | about 4,200 (plan) | 4,187 (`asg_directed_vl`) | `make test` |
| Standard cells after synthesis, macros excluded | 120,000 | 182,613, with 228 macros (known issue) | `make synth` |
| Grant latency of the SRAM slice arbiters | a stated bound | 1,035 cycles at full size, proved at 2 ports and 8 allocations | `make formal` |
| Mutants killed | every drawn row | 19 of the 21 rows drawn so far killed, 2 waived | `make mutants` |

## Known issues

- Cell count: `make synth` counts 182,613 standard cells against the 120,000 limit. A per-unit
  synthesis made outside the make targets ranks `lr_csr` first (the port configuration flops and
  the register read mux), then `lr_rpt` (the read-modify-write buffers), `lr_bpl` (the per-ONU
  tail table in flops), `lr_asg` and `lr_map`. No per-allocation state is in flops.
- Timing at 400 MHz is not shown: `make pnr` has not been run to completion, and no timing figure
  comes from a make target.
- Shares with random weights: `top_fair_share_random` fails (worst error 4.9%) because the phase
  groups of the service period have unequal weight sums (Assignment engine, "Service period").
  The model predicts the same grants.
- Small quanta: `asg_remainder_vl` fails two efficiency checks. With 400 allocations of weight 255
  sharing 390 words, shares are equal but only about half of the words are granted, because banked
  credit fractions and the carried remainder stay reserved.
- `make longrun` runs outside CI, and its drifting port phases left one port at 1,976 frames,
  short of the 2,000 the target names.
- The admission check reserves no burst overhead, descriptor or burst for ONUs that have only
  assured allocations, so pass 2 can cut assured words of an admitted table.
- A burst profile with zero overhead is not rejected by the admission check, although the
  interface specification forbids it for valid allocations (design review row 19).
- The report-request flag sits on an allocation's first descriptor, so a report can miss the words
  of later anchored or split grants of the same frame (design review row 18).
- The engine does not skip disabled ONUs; their grants are removed at emission and their capacity
  is unused until software removes the allocations with a commit (design review row 16).
- Mutants M010 and M022 survive and are waived: M010 was proved equivalent by a SymbiYosys miter
  on a scratch copy that the project does not keep, and M022 is believed equivalent but not
  proved.
- Formal: the `lr_bpl` planner proof is bounded to depth 22 and the `lr_map` emission proof to
  depth 20; several of their properties have no concurrent SVA twin in the unit checkers yet.
  Formal and coverage are not part of CI, and line and branch coverage has not been measured.
- Planned tests not written yet: the timed fallback-build order at the top level, the standby
  region with a stalled framer at the top level, strobe-edge APB writes as a test of their own,
  zero-overhead profiles, and a dropped job with a full ingest FIFO at the top level.
- The `lr_map` unit testbench runs under Verilator only.
- The report history of `lr_rpt` relies on the aging sweep visiting every entry within 12 frames,
  which was measured, not proved.
- A CI run takes longer than the ten-minute aim, mostly Verilator compile time of the testbenches.
