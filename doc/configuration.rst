Configuration and commit
========================

lr_csr is the APB4 slave of Linarite-DBA. It holds the global and per-port registers, the allocation tables of every port in two banks, the ONU enables and the frame counters of each port. You write a new configuration into the shadow bank of a port, then request a commit. lr_csr checks the shadow configuration against the admission rules, has the fallback map of the new configuration built, flips the banks at a DBA-cycle boundary and copies the new active configuration back into the shadow bank, so that your next edit starts from what is in force.

APB interface
-------------

The slave has a 32-bit data bus and an 18-bit byte address. Address bits 1:0 are ignored and PPROT is accepted and ignored. Every access takes a setup cycle followed by at least one access cycle.

Writes to the registers that lr_csr holds (the global block and the per-port registers outside the unit ranges below) complete in the first access cycle, without wait states. Reads of them take exactly one wait state, so PREADY rises in the second access cycle. The shadowed registers (CAPACITY to TM_HIGH) and CLUSTER01 to CLUSTER67 return the value held in the setup cycle, because they are read from the configuration RAM in that cycle, and every other register returns the value held in the first access cycle. A register write takes effect at the end of the access cycle and honours the PSTRB byte lanes. Range checks are made on the value after the byte lanes are merged with the current contents.

Table accesses hold PREADY low until the port's configuration slice is granted to the APB requester. They also wait until initialization has finished (STATUS.INIT_DONE), and shadow-window reads of a port wait while that port's post-commit copy runs, and writes complete at once with PSLVERR because the commit is still pending. A table write completes one cycle after its grant and a table read two cycles after it.

An access that completes with PSLVERR changes nothing. Writes that lr_csr itself rejects complete in the first access cycle, reads of the register block that it rejects take the same wait state as any register read and accesses to a table or counter window that it rejects complete in the first access cycle, and the read data of an errored read is zero.

Unit registers
--------------

Some registers belong to other units: port offsets 0x68 to 0x7C to the quiet-window unit (lr_qwn), port offsets 0x80 to 0x8C to the event-queue unit (lr_evq), and the counter window to the counter unit (lr_mon). lr_csr checks the port number, and for the counter window the allocation index, then forwards the access to the unit on the unit register bus, one access at a time. PREADY stays low until the unit answers and rises in the cycle after the answer, with the unit's PSLVERR and, for a read without error, the unit's read data. Counter accesses also wait until initialization has finished, like table accesses. The unit decides which offsets it maps, which are writable and what a write does, and the fields are described with each unit (Quiet windows and PLOAM requests, Event queue and interrupt, Burst timeline and monitoring).

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - csr_ur_req
     - 3
     - out
     - one-cycle request to one unit (bit 0 lr_qwn, 1 lr_evq, 2 lr_mon)
   * - csr_ur_write
     - 1
     - out
     - the access is a write
   * - csr_ur_port
     - 2
     - out
     - port of the register block or of the counter
   * - csr_ur_addr
     - 16
     - out
     - byte address bits 15:0 (bits 7:0 the port offset, or bits 15:14 port, 13:4 allocation and 3:2 word of a counter)
   * - csr_ur_wdata, csr_ur_strb
     - 32, 4
     - out
     - write data and byte lanes as on the APB bus
   * - <unit>_ur_done
     - 1
     - in
     - one-cycle answer, at least one cycle after the request, exactly one per request
   * - <unit>_ur_rdata, <unit>_ur_err
     - 32, 1
     - in
     - read data and error, valid with done

The request fields leave flops that lr_csr loads in the setup phase of the APB access, one cycle before the earliest request, and hold from the request until the answer.

Address map
-----------

.. list-table::
   :header-rows: 1

   * - Window
     - Byte address
     - Content
   * - Global registers
     - 0x00000 to 0x00FFF
     - identification, status and scratch
   * - Port registers
     - 0x01000 + p x 0x100
     - one block per port p
   * - Shadow tables
     - 0x10000 + p x 0x4000 + i x 16 + c x 4
     - allocation i of port p, column c, read and write
   * - Active tables
     - 0x20000 + p x 0x4000 + i x 16 + c x 4
     - allocation i of port p, column c, read only
   * - Counters
     - 0x30000 + p x 0x4000 + i x 16 + w x 4
     - granted and used word counters of allocation i of port p, answered by the counter unit

Global registers
----------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4C524442
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - release 1.0
   * - 0x008
     - PARAMS
     - RO
     - see fields
     - 3:0 ports, 15:4 allocations per port, 24:16 ONUs per port
   * - 0x00C
     - STATUS
     - RO
     - 0
     - 0 INIT_DONE, 4+p commit pending on port p, 8+p active bank of port p
   * - 0x010
     - SCRATCH
     - RW
     - 0
     - 31:0 free for software

STATUS.INIT_DONE is set when the initialization of every table in the block has finished. Other global offsets are unmapped.

Port registers
--------------

The first twelve registers are shadowed. You write and read the shadow copy, and the values take effect with the next commit. The other registers act directly. Fields not listed read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - CAPACITY
     - RW shadow
     - 0
     - 15:0 words per frame available for grants, at most 38,880
   * - 0x04
     - DBA_CYCLE
     - RW shadow
     - 1
     - 3:0 DBA cycle length in frames, 1 to 8
   * - 0x08 to 0x14
     - PROFILE0 to PROFILE3
     - RW shadow
     - 0
     - 7:0 guard, 15:8 preamble, 23:16 delimiter, in words
   * - 0x18
     - AGING
     - RW shadow
     - 0
     - 15:0 report aging limit in frames
   * - 0x1C
     - HOLDOVER
     - RW shadow
     - 0
     - 7:0 holdover limit for corrupted reports
   * - 0x20
     - ALARM
     - RW shadow
     - 0
     - 7:0 consecutive-miss alarm threshold
   * - 0x24
     - EVENT_EN
     - RW shadow
     - 0
     - 15:0 event enables, bit n for event code n
   * - 0x28
     - TM_PROBE
     - RW shadow
     - 0
     - 15:0 probe size in words, 19:16 probe period
   * - 0x2C
     - TM_HIGH
     - RW shadow
     - 0
     - 7:0 high-utilisation threshold
   * - 0x40
     - COMMIT
     - WO
     - 0
     - 0 write 1 to request a commit (reads zero)
   * - 0x44
     - COMMIT_STATUS
     - RO
     - 0
     - 0 PENDING, 3:1 PHASE, 5:4 RESULT
   * - 0x48
     - COMMIT_DETAIL
     - RO
     - 0
     - 3:0 RULE, 13:4 INDEX, 31:16 TOTAL
   * - 0x4C
     - FRAME
     - RO
     - 0
     - 15:0 frame number, 19:16 DBA cycle tag, 22:20 frame index in the DBA cycle
   * - 0x50
     - BANK
     - RO
     - 0
     - 0 active bank
   * - 0x54 to 0x60
     - CLUSTER01 to CLUSTER67
     - RO
     - 0
     - 15:0 anchor cluster length of eighth 2k, 31:16 of eighth 2k+1, active bank
   * - 0x68 to 0x7C
     - QW_START to REQ_STATUS
     - unit
     -
     - quiet-window and PLOAM requests, answered by the quiet-window unit
   * - 0x80 to 0x8C
     - EVQ_DATA to EVQ_CTRL
     - unit
     -
     - event queue, answered by the event-queue unit
   * - 0xA0 to 0xBC
     - ONU_EN0 to ONU_EN7
     - RW
     - 0
     - bit b of ONU_ENw enables ONU 32w+b

The meaning of AGING, HOLDOVER, ALARM, EVENT_EN, TM_PROBE and TM_HIGH is given with the unit that uses them. Register blocks of ports that the build does not have, and unlisted offsets of a block, are unmapped.

ONU enables act on the next map emission as the interface specification describes. After reset every ONU is disabled. Bits of ONUs above the build's ONU count read as zero.

While the post-commit copy of a port runs, reads of its shadowed registers return the active values, which the copy also writes into the shadow copy.

Allocation table
----------------

Each entry takes 16 bytes in a window. Column 3 (offset 0xC) reads zero without waiting, and a write to it completes with PSLVERR.

.. list-table::
   :header-rows: 1

   * - Column
     - Offset
     - Bits
     - Field
   * - CTRL
     - 0x0
     - 0
     - valid
   * -
     -
     - 2:1
     - class (0 fixed, 1 assured, 2 non-assured, 3 best-effort)
   * -
     -
     - 3
     - traffic-monitored (no reports)
   * -
     -
     - 11:4
     - ONU
   * -
     -
     - 13:12
     - burst profile
   * -
     -
     - 15:14
     - spread of the fixed grant (0 none, 1 two, 2 four, 3 eight)
   * -
     -
     - 23:16
     - weight
   * -
     -
     - 31:24
     - report polling interval
   * - RATES
     - 0x4
     - 15:0
     - fixed rate in words per frame
   * -
     -
     - 31:16
     - assured rate in words per frame
   * - MAX
     - 0x8
     - 15:0
     - maximum rate in words per frame
   * -
     -
     - 31:16
     - reserved, reads zero

Every table entry of both banks is zero after initialization, so every allocation starts invalid. Table writes must set all four PSTRB bits. Each column is a separate word, so you can write one column of an entry without touching the other two.

PSLVERR cases
-------------

.. list-table::
   :header-rows: 1

   * - Access
     - Condition
   * - any
     - unmapped offset, a port the build does not have, or an allocation index beyond the build's table (counter window included)
   * - any
     - a unit register or counter that its unit answers with an error, or whose unit is absent from the build
   * - write
     - a read-only register, the active window, or column 3 of an entry
   * - write
     - a table write whose PSTRB is not 4'b1111
   * - write
     - a shadowed register or the shadow window of a port whose commit was pending in the setup cycle
   * - write
     - COMMIT with bit 0 set while the port's commit is pending
   * - write
     - CAPACITY above 38,880, DBA_CYCLE outside 1 to 8, or a profile whose guard, preamble and delimiter add up to more than 255 words

A COMMIT write with bit 0 clear, or with PSTRB bit 0 clear, does nothing and completes without error.

Commit
------

Writing 1 to COMMIT makes the port's commit pending. The commit stays pending until the new configuration is in force and copied back into the shadow bank, or until it is rejected. COMMIT_STATUS.PHASE shows where it is.

.. list-table::
   :header-rows: 1

   * - PHASE
     - Name
     - Meaning
   * - 0
     - IDLE
     - no commit pending
   * - 1
     - QUEUED
     - waiting for the admission scan, which serves one port at a time, lowest port first
   * - 2
     - SCAN
     - the admission scan reads the shadow slice
   * - 3
     - BUILD
     - the fallback map of the new configuration is being built
   * - 4
     - FLIP
     - waiting for the next DBA-cycle boundary
   * - 5
     - COPY
     - flipped, copying the new active bank into the new shadow bank

COMMIT_STATUS.RESULT is 0 before the first scan result, 1 when the last scan admitted the configuration and 2 when it rejected it. It is cleared when a new commit is accepted. COMMIT_DETAIL holds the rule and index of a rejection and the admission total of the last scan, which is the left side of the capacity rule below, saturated at 65,535.

The scan always reads the whole slice, one entry per slice grant. Its result (COMMIT_STATUS and COMMIT_DETAIL, the reject event or the fallback-build request) appears eight cycles after the slice grant of the last entry. A rejected commit is no longer pending from that cycle. An admitted commit writes the anchor cluster lengths and the room into the shadow copy of the port configuration and requests a fallback-build job once the cluster lengths are in the configuration RAM, two cycles after the result at the earliest, because the job reads them when it starts. Before the scan starts, lr_csr reads CAPACITY and the profiles of the shadow row, which adds at least three cycles between the start of SCAN and the first slice request. A rejected commit ends there and leaves the shadow bank as it was, so you can correct it and commit again.

Admission rules
---------------

Only valid entries take part. In the rules below, the overhead of a profile is its guard plus preamble plus delimiter, the maximum overhead H is the largest overhead of the port's four shadow profiles, and a spread allocation is one whose spread code is not 0, with a spread count S of 2, 4 or 8.

The entry rules are checked on every valid entry.

.. list-table::
   :header-rows: 1

   * - RULE
     - Name
     - The entry fails when
   * - 1
     - RATE
     - its fixed rate or its assured rate exceeds its maximum rate
   * - 2
     - CLASS
     - it has the fixed class and a non-zero assured rate
   * - 3
     - SPREAD
     - it is a spread allocation and its fixed rate is below S
   * - 4
     - PROFILE
     - an earlier valid entry of the same ONU names a different burst profile
   * - 5
     - ONU
     - its ONU is not below the build's ONU count
   * - 10
     - OVERHEAD
     - its burst profile has an overhead of zero

Rule OVERHEAD keeps two bursts of one ONU from touching, because the framer, the timeline and the expected bursts could not tell them apart.

The scan then forms the guaranteed load of the frame from the valid entries:

* W, the sum of fixed and assured rates;
* the served ONUs, which are the ONUs below the build's ONU count with at least one valid entry of any class;
* N(o), for a served ONU o, the number of its valid entries that either are non-spread with a non-zero fixed rate or have a non-zero assured rate;
* O, one overhead for every served ONU, that of the profile of its lowest-index valid entry, plus S overheads of its own profile for every spread allocation;
* G, max(1, N(o)) descriptors for every served ONU o, plus S for every spread allocation;
* B, one burst for every served ONU o with N(o) above zero, plus S for every spread allocation.

Every served ONU thus has its overhead and at least one descriptor reserved, assured-only ONUs and ONUs with only sharing allocations included, every ONU that can receive regular fixed or assured words has its burst reserved, and every allocation that can receive regular fixed or assured words has a descriptor of its own. An admitted table therefore leaves room in every frame for the fixed rate and the full assured rate of every allocation, together with the overhead, descriptor and burst of the regular burst of every ONU that receives them. An ONU with only sharing or spread allocations has no regular burst reserved, so a frame whose bursts run out serves its sharing words later (Assignment, section "Frame budget and limits"). The GRANTS and BURSTS rules keep nothing for quiet windows, so a port can admit as many ONUs with fixed or assured words as a map has bursts. What an admitted table leaves, ``NGRANT`` - G - C descriptors and ``NBURST`` - B - C bursts, is its room. The room flips with the bank, and the window check of each job takes two descriptors and two bursts of it for every window that it accepts (Quiet windows, section "Window check").

A spread allocation with fixed rate F places S anchored grants in the eighths e = k x 8 / S for k = 0 to S-1. The grant in eighth k x 8 / S has floor(F / S) words, plus one word when k is below F mod S. The anchor cluster length L(e) of eighth e is the sum, over the anchored grants placed in it, of their words plus the overhead of their profile. An eighth with L(e) above zero holds an anchor cluster, and C is the number of such eighths.

The aggregate rules are then checked in this order.

.. list-table::
   :header-rows: 1

   * - RULE
     - Name
     - The commit fails when
   * - 6
     - CAPACITY
     - W + O + C x (H + 1) exceeds CAPACITY
   * - 7
     - EIGHTH
     - L(e) exceeds 4,860 words for some eighth e
   * - 8
     - GRANTS
     - G + C exceeds ``NGRANT``
   * - 9
     - BURSTS
     - B + C exceeds ``NBURST``

``NGRANT`` and ``NBURST`` are the build's descriptors and bursts per map (interface specification, section "Clock and sizes"). The left side of the CAPACITY rule is the admission total shown in COMMIT_DETAIL.TOTAL. Each anchor cluster is an obstacle, and C x (H + 1) with the C extra grants and bursts is its reserve. The budget that the assignment engine starts a frame with is formed from the same terms, so every fixed grant and its overhead fits in every frame, fallback frames included.

A rejection reports the first failure. When any entry fails an entry rule, INDEX is the lowest such entry and RULE the lowest rule that entry fails. Otherwise RULE is the first aggregate rule that fails in the order above, and INDEX is the lowest failing eighth for EIGHTH and zero for the others. An admitted commit reports RULE 0 and INDEX 0.

Flip
----

When an admitted commit's fallback-build job has been planned, lr_bpl reports the end of a fallback-kind plan of the port. If the plan did not finish correctly, lr_csr requests the fallback build again. lr_bpl never aborts a fallback-kind plan, so this path is a safeguard that only the unit testbench exercises. Otherwise the commit enters FLIP in the next cycle, and the banks flip at the first DBA-cycle boundary that arrives while it is in FLIP. A DBA-cycle boundary is a frame-start strobe (FS) at which the port's frame index in its DBA cycle wraps to 0. The exact cycle rules are these:

* an FS in the same cycle as the plan's end does not flip, and the flip takes the next boundary;
* a COMMIT write that completes in the cycle of a boundary FS is accepted normally, and its flip comes at a later boundary, after its scan and fallback build;
* the job started by the flip FS already uses the new configuration, and the new DBA cycle length counts from that FS.

The frame state of a port changes at every FS. FRAME and BANK take their new values at the first rising edge after the one that samples frame_start, so a read whose first access cycle starts at that edge or later returns them. The frame number is then one higher (the first FS after reset begins frame 1), the frame index is 0 at a boundary and one higher otherwise, and the DBA cycle tag (the DBA cycle count modulo 16) is one higher at a boundary. The first FS after reset is always a boundary. The frame index uses the DBA cycle length of the active configuration, which is 1 after reset.

The flip raises LR_EV_COMMIT_DONE on the port's event output in the cycle after the flip FS. A rejection raises LR_EV_COMMIT_REJECT in the cycle that COMMIT_STATUS shows the result.

.. list-table::
   :header-rows: 1

   * - Event field
     - COMMIT_DONE
     - COMMIT_REJECT
   * - frame tag
     - frame number modulo 16 in the cycle the event is raised
     - frame number modulo 16 in the cycle the event is raised
   * - index
     - 0
     - INDEX
   * - aux
     - new active bank
     - RULE

Post-commit copy
----------------

After the flip, lr_csr waits until no job of the port that latched the new shadow bank is still in pass 1 and no map of the port built from that bank is waiting to be emitted, being emitted, waiting for its replay or being replayed. It then copies every entry of the new active slice into the new shadow slice, one entry per slice grant. The shadowed registers of the new shadow copy are overwritten with the active values a few cycles after the table copy starts, in the configuration RAM, which holds the register values and the cluster lengths and whose row is read and written while the APB leaves the RAM free, and in the same cycle in the flops of the fields that the units read. The commit stays pending, in phase COPY, until the last entry and the row have been written. The copy takes one more slice grant than the slice has entries, and PENDING reads zero from the second cycle after the last of them, unless APB register writes keep the configuration RAM busy in every other cycle until then, which delays the row and the end of the phase.

While the copy phase lasts, shadow-window reads of the port wait and shadow writes complete with PSLVERR. A shadow read granted between the flip and the start of the table copy returns the active value, which is the value the copy will write. Active-window reads of the port are served during the copy.

Initialization and reset
------------------------

After reset, lr_csr clears every entry of both banks of every port in parallel, which takes one cycle per allocation. Table accesses wait until initialization has finished, and a commit requested earlier waits in QUEUED. Register accesses are served from the first cycle after reset.

Reset returns every register to its reset value, both banks to bank 0 active, every frame counter to frame 0 and every pending commit to IDLE.
