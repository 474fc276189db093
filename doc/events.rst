Event queue and interrupt
=========================

lr_evq keeps one event queue per port. The units of the block offer event
records (the format and codes are given in the interface specification,
under Event records) and lr_evq queues every record whose code is enabled,
in the order the records arrive. You read the queue through three port
registers, and the port's ``irq`` output tells you when there is something
to read. lr_evq never stalls a source. When a port's queue is full, a new
event is dropped and a sticky overflow flag is set.

Each queue holds 16 records of 32 bits in a register-file RAM of its
port. A cycle in which records of the port are queued writes one row of
the RAM, with a lane for each source, so the port takes a record from
every source in the same cycle and no record waits for a write. The
microarchitecture document gives the row format and the offers that this
sizing covers, in its section Event queues.

Sources
-------

Each source offers at most one record per port in a cycle, as a one-cycle
pulse with no ready. lr_evq takes every record in the cycle it is offered.

.. list-table::
   :header-rows: 1
   :widths: 10 14 24 52

   * - Index
     - Name
     - Unit
     - Codes
   * - 0
     - ``LR_EVS_CSR``
     - lr_csr
     - COMMIT_DONE, COMMIT_REJECT
   * - 1
     - ``LR_EVS_MAP``
     - lr_map
     - FALLBACK
   * - 2
     - ``LR_EVS_QWN``
     - lr_qwn
     - QW_REJECT, QW_DONE, PLOAM_DONE, PLOAM_DROPPED
   * - 3
     - ``LR_EVS_MON``
     - lr_mon
     - MISSING, ROGUE, PROTOCOL
   * - 4
     - ``LR_EVS_ALARM``
     - lr_mon
     - ALARM
   * - 5
     - ``LR_EVS_RPT``
     - lr_rpt
     - INGEST_FULL

lr_rpt offers INGEST_FULL once each time a port's ingest queue fills, and
not again until the queue has drained to half its depth (Reports, section
"Ingest-full event"), so a flood that keeps the queue near full offers one
record.

Queueing
--------

A record offered in cycle t is queued at the rising edge that ends cycle t
when all of these hold:

* bit CODE of the EVENT_EN field of the port's active bank (``csr_bank[p]``
  in cycle t) is set;
* the queue has room for it.

A record of a disabled code is discarded. It is not queued, and it never
sets the overflow flag.

Records of one port offered in the same cycle are queued in ascending
source index, so a COMMIT_DONE from lr_csr goes ahead of a FALLBACK from
lr_map offered in the same cycle. Records of one source keep their order
because a source offers one record per cycle.

The room is the queue depth (16) less the number of records held in cycle
t. A record read out in cycle t does not make room for a record offered in
that cycle. When the enabled records of a cycle need more room than there
is, the first ones in source order fill the queue, the rest are dropped,
and the overflow flag is set at the same edge. A queue that is already
full drops every enabled record and sets the flag.

Interrupt
---------

``irq[p]`` is registered. It is high in every cycle in which IRQ_EN of the
port is set and the port's queue holds a record or its overflow flag is
set. IRQ_EN is 1 after reset, so by default ``irq[p]`` follows the rule of
the interface specification: high while the queue holds an event or the
overflow flag is set. Reading the last record out of the queue, or
clearing the overflow flag, drops ``irq[p]`` in the cycle after the access
completes inside lr_evq, provided that nothing new is queued.

Registers
---------

The registers sit at the offsets below in each port register block.
lr_csr forwards an APB access to them on the unit register bus and
completes it after lr_evq has answered, so these accesses take wait
states that plain register accesses of lr_csr do not.
Every field not listed reads as zero.

.. list-table::
   :header-rows: 1
   :widths: 10 14 10 10 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x80
     - EVQ_DATA
     - RO, pop
     - 0
     - 31:0 the oldest queued record
   * - 0x84
     - EVQ_STATUS
     - RO
     - 0
     - 4:0 LEVEL, records queued (0 to 16); 8 OVERFLOW; 9 PENDING, the
       queue holds a record or OVERFLOW is set; 10 IRQ, the value of
       ``irq[p]``
   * - 0x88
     - EVQ_CTRL
     - RW
     - 0x1
     - 0 IRQ_EN; 1 OVF_CLR, write 1 to clear OVERFLOW (reads zero)

A read of EVQ_DATA returns the oldest record and removes it from the
queue. A read of EVQ_DATA while the queue is empty completes with PSLVERR,
returns zero and changes nothing, because every 32-bit value is a valid
record. A write to EVQ_DATA or EVQ_STATUS is ignored. Writes to EVQ_CTRL
honour the PSTRB byte lanes, and both of its fields sit in byte lane 0.
Offset 0x8C is unmapped, so an access to it completes with PSLVERR.

The usual handler reads EVQ_STATUS, reads EVQ_DATA LEVEL times, and, when
OVERFLOW was set, writes 0x3 to EVQ_CTRL to clear it. Records that arrive
while the handler runs keep ``irq[p]`` high.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Record queued in the cycle of an EVQ_DATA read
     - The read returns the oldest record held before the edge. A read of
       an empty queue completes with PSLVERR even when a record is queued
       at the same edge.
   * - OVF_CLR written in a cycle in which a record is dropped
     - The overflow flag stays set.
   * - Records offered in the cycle of a read while the queue is full
     - They are dropped and set the overflow flag. The read makes room from
       the next cycle.
   * - Records offered while EVENT_EN changes at a flip
     - Either bank's EVENT_EN may apply to a record whose cause precedes or
       is the flip FS, and the order is free. A record whose cause follows
       the flip FS meets the new bank's.

Unit register bus
-----------------

lr_evq answers the ``LR_UR_EVQ`` target of lr_csr. A request is a one-cycle
pulse on ``csr_ur_req[LR_UR_EVQ]`` with ``csr_ur_write``, ``csr_ur_port``,
``csr_ur_addr`` (bits 7:0 the port register offset), ``csr_ur_wdata`` and
``csr_ur_strb``. lr_evq answers in the next cycle with a one-cycle pulse on
``evq_ur_done``, together with ``evq_ur_rdata`` and ``evq_ur_err``, which
are zero in every other cycle. The register access itself (the pop, the
write of EVQ_CTRL) takes effect at the edge that ends the request cycle,
and the read data are the values held in the request cycle. Two requests
must be at least two cycles apart, because a read of EVQ_DATA completes
the removal of the record in the cycle after the request. lr_csr issues a
request only after the answer to the previous one.

Reset
-----

Reset empties every queue, clears every overflow flag, sets IRQ_EN and
holds ``irq`` low. lr_evq needs no initialization, so it takes records and
register accesses from the first cycle after reset.

Verification
------------

The unit testbench (``dv/evq``) drives lr_evq alone with random records from
every source of four ports, random enables and bank flips, and random reads
and control writes on the unit register bus. A model written from this
document predicts every read, every status value and ``irq`` in every
cycle. Every test checks ``irq`` of both ports and every register answer
against the model in every cycle, and the bound checkers in
``dv/sva/lr_evq_sva.sv`` run in the Verilator tests. Among them,
``a_no_loss`` checks in every cycle that each enabled record that fits in
the room is written, and ``a_model_order`` that every read returns the
record that a reference queue of the checker holds. You run them with
``make test UNIT=evq``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it covers
   * - evq_random_vl
     - random records from every source of four ports, in heavy phases that
       overflow the queues and light phases that drain them, random
       enables, bank flips, reads, control writes and unmapped accesses,
       and two resets in mid-traffic, each followed by a register access
       and a record in the first cycle after reset
   * - evq_order_vl
     - one record from each of the six sources in one cycle, read back in
       source order
   * - evq_overflow_vl
     - a full queue with drops, overflow and ``irq``, a port whose records
       are all disabled, the interrupt enable, a read of the empty queue, a
       clear without byte lane 0, and a drop in the cycle of a clear
   * - evq_first_vl
     - a register access and a record in the first cycle after reset, then
       traffic and a second reset with the same checks
   * - evq_aligned_vl
     - every source of all four ports offering in the same cycle, in runs
       of one to four consecutive cycles with gaps of up to six cycles, with
       reads to any port and drains that empty the queues between bursts,
       and at the end every queued record read back

Each test also runs under Icarus (names ending in ``_iv``), with a shorter
random run and without the bound checkers.
