# Linarite-DBA

Linarite-DBA is the upstream dynamic bandwidth allocation and burst scheduler of a four-port
10-Gb/s symmetric PON OLT line card. One time-shared engine assigns the 1,024 allocations of each
port in four passes, plans the bursts and writes each port's bandwidth map into single-port SRAM
before the port's cut-off, on one 400 MHz clock. The downstream framer receives grant descriptors in
start-word order, and the upstream framer returns status records.

```
             APB4                       frame_start / cutoff (per port)
               |                                   |
          +---------+   jobs   +---------+         |
          | lr_csr  |--------->| lr_arb  |<--------+
          | config, |          | queue,  |
          | commit  |          | slices  |
          +---------+          +---------+
               |                    |
               v                    v
  status  +---------+  demand  +---------+ grants +---------+ descriptors +---------+  grant
 -------->| lr_rpt  |--------->| lr_asg  |------->| lr_bpl  |------------>| lr_map  |-------->
  records | ingest, |          | 4 passes|        | bursts  |             | regions,|  descriptors
          | reports |<---------------------------------------------------| replay  |
          +---------+                 grant updates (replay)              +---------+
```

## Features

The list below names only what runs in this release.

- Shared definitions: record, descriptor and register formats in `rtl/include`, and the C register
  header `sw/lr_regs.h`.
- Single-port RAM wrapper with a behavioural model and the mapping onto ASAP7 fakeram macros.

## Running the tests

```
bash .ci/run
```

This runs `make lint`, `make elab`, `make test` and, once units have drawn them, `make mutants`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|

## Known issues

