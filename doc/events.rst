Event queue and interrupt
=========================

lr_evq keeps one event queue per port. The units of the block offer event
records (the format and codes are given in the interface specification,
under Event records) and lr_evq queues every record whose code is enabled,
in the order the records arrive. You read the queue through three port
registers, and the port's ``irq`` output tells you when there is something
to read. lr_evq never stalls a source. When a port's queue is full, a new
event is dropped and a sticky overflow flag is set.

Each queue holds 16 records of 32 bits. The four queues are regions of
one RAM of 64 records (``lr_tpram``, a register-file macro in synthesis),
and one queuing path writes one record per cycle into it. Each source has
one holding slot per port, so that a record offered in a cycle in which
others are offered waits in its slot for the queuing path. Software sees a
record in the queue once it has been written.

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

Queueing
--------

A record offered in cycle t is taken into its slot at the rising edge that
ends cycle t when all of these hold:

* bit CODE of the EVENT_EN field of the port's active bank (``csr_bank[p]``
  in cycle t) is set;
* the queue has room for it;
* the slot is empty, or its record is written into the queue in cycle t.

lr_evq looks at no field of a record other than CODE, and at CODE only to
apply the enables, so a new code of an existing source needs no change
here. A record of a disabled code is discarded. It is not queued, and it
never sets the overflow flag.

The room is the queue depth (16) less the records held in the queue and
the records of the port waiting in slots, in cycle t. The offers of one
port in one cycle take the room in ascending source index. When the
enabled records of a cycle need more room than there is, the first ones
in source order are taken, the rest are dropped, and the overflow flag is
set at the same edge. A queue that is already full drops every enabled
record and sets the flag. A record read out in cycle t does not make room
for a record offered in that cycle.

In every cycle in which a slot is full, the queuing path writes the record
of one slot at the tail of its port's queue, where it is counted in LEVEL
from the next cycle. The slot is chosen as follows:

#. a full slot whose source offers a new enabled record in the same cycle,
   the lowest slot index (``p*6+s``) first, so that the new record can take
   the slot;
#. otherwise the first full slot at or after the slot that follows the
   last one written, in slot index order, wrapping from the last slot to
   slot 0.

A lone record is therefore written at the edge after the one that took it,
and a record waits at most 24 cycles (the number of slots) unless a slot
chosen by the first rule went ahead of it. Records of one source and port
keep their order. Records of different sources, even of one port offered
in one cycle, can reach the queue in another order than they were
offered.

A record offered while its slot still holds the previous record of the
same source, and that slot is not written in that cycle, is dropped and
sets the overflow flag, whatever the room. This happens only when two or
more sources of the block offer again in the same cycle while their
previous records still wait. The bound checker of lr_evq
(``a_no_overrun``) asserts that it never happens in the top-level tests.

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
while the handler runs keep ``irq[p]`` high. LEVEL counts the records
written into the queue, so a record still in its slot is not counted and
does not raise ``irq[p]`` until it is written.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Record written into the queue in the cycle of an EVQ_DATA read
     - The read returns the oldest record held before the edge. A read of
       an empty queue completes with PSLVERR even when a record is written
       at the same edge.
   * - OVF_CLR written in a cycle in which a record is dropped
     - The overflow flag stays set.
   * - Records offered in the cycle of a read while the queue is full
     - They are dropped and set the overflow flag. The read makes room from
       the next cycle.
   * - Record offered while the previous record of its source and port
       waits in its slot
     - When that slot is written in the same cycle, the new record takes
       the slot. Otherwise it is dropped and sets the overflow flag.
   * - Records offered while EVENT_EN changes at a flip
     - The enables of the bank active in the cycle of the offer apply.

Unit register bus
-----------------

lr_evq answers the ``LR_UR_EVQ`` target of lr_csr. A request is a one-cycle
pulse on ``csr_ur_req[LR_UR_EVQ]`` with ``csr_ur_write``, ``csr_ur_port``,
``csr_ur_addr`` (bits 7:0 the port register offset), ``csr_ur_wdata`` and
``csr_ur_strb``. lr_evq answers in the next cycle with a one-cycle pulse on
``evq_ur_done``, together with ``evq_ur_rdata`` and ``evq_ur_err``, which
are zero in every other cycle. The register access itself (the pop, the
write of EVQ_CTRL) takes effect at the edge that ends the request cycle,
and the read data are the values held in the request cycle.

Reset
-----

Reset empties every queue and slot, clears every overflow flag, sets
IRQ_EN and holds ``irq`` low. The queue RAM is not cleared, because only
written records are ever read. lr_evq needs no initialization, so it takes records and
register accesses from the first cycle after reset.

Verification
------------

The unit testbench (``dv/evq``) drives lr_evq alone with random records from
every source of two ports, random enables and bank flips, and random reads
and control writes on the unit register bus. A model written from this
document, slots and the choice of the written slot included, predicts
every read, every status value and ``irq`` in every cycle. The random
tests offer far more often than the block's sources, so they also lose
records to full slots, which the model predicts, and run with the
``+evq_overrun_ok`` plusarg that lifts ``a_no_overrun``. Every test checks ``irq`` of both ports and every register answer
against the model in every cycle, and the bound checkers in
``dv/sva/lr_evq_sva.sv`` run in the Verilator tests. You run them with
``make test UNIT=evq``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it covers
   * - evq_random_vl
     - random records from every source of two ports, in heavy phases that
       overflow the queues and light phases that drain them, random
       enables, bank flips, reads, control writes and unmapped accesses,
       and two resets in mid-traffic, each followed by a register access
       and a record in the first cycle after reset
   * - evq_order_vl
     - one record from each of the six sources in one cycle, read back in
       the order the queuing path wrote them
   * - evq_overflow_vl
     - a full queue with drops, overflow and ``irq``, filled one record per
       cycle, a port whose records are all disabled, the interrupt enable, a read of the empty queue, a
       clear without byte lane 0, and a drop in the cycle of a clear
   * - evq_first_vl
     - a register access and a record in the first cycle after reset, then
       traffic and a second reset with the same checks
   * - evq_collide_vl
     - one source offering in every cycle while other sources of the
       other port offer in between, with no record lost

Each test also runs under Icarus (names ending in ``_iv``), with a shorter
random run and without the bound checkers.
