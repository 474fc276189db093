============
Linarite-DBA
============

Linarite-DBA is the upstream dynamic bandwidth allocation and burst
scheduler of a four-port 10-Gb/s symmetric PON OLT. In every frame it
recomputes the grants of every allocation of every port with one engine
shared by the four ports, merges each ONU's grants into bursts, and sends
each port's map to the downstream framer before the port's cut-off. When a map is late, the block sends a fallback map of fixed
grants instead. After the cut-off it sends the burst timeline of the map
that was used to the burst-mode receiver, and it takes reports and burst
verdicts back from the upstream framer. You configure it over APB4, with
a shadow configuration that is committed at a DBA-cycle boundary after an
admission check.

The block is written in Verilog-2005 for a single clock, with every
per-allocation word in single-port SRAM.

Documents
=========

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Document
     - Content
   * - `Interface <interface.rst>`_
     - ports, stream rules, formats, frame numbering, ordering contract,
       reset, concurrent requests, and the registers, commit and admission
       rules of `Configuration and commit <configuration.rst>`_
   * - `Microarchitecture <microarchitecture.rst>`_
     - units, tables, passes, job queue, barriers, internal interfaces
       and budgets
   * - `Assignment engine <assignment.rst>`_
     - the four passes, sharing, service period and grant records
   * - `Sharing in rounds <rounds.rst>`_
     - the rounds, the lap over the ONUs and the every-frame set that
       replace the phase groups, followed by the engine and the reference
       model
   * - `Burst planning <planning.rst>`_
     - anchor clusters, regular bursts, obstacles and quiet windows
   * - `Quiet windows and PLOAM requests <quiet_windows.rst>`_
     - window and PLOAM request queues, the window check, removal at the
       cut-off and events
   * - `Status ingest and report table <reports.rst>`_
     - ingest FIFO, barriers, report updates and demand
   * - `Event queue and interrupt <events.rst>`_
     - per-port event queues, their registers and the interrupt
   * - `Map regions, emission and job arbitration <maps.rst>`_
     - map regions, cut-off, fallback, ONU filter, replay and the job
       queue
   * - `Burst timeline and monitoring <monitoring.rst>`_
     - the timeline FIFO, expected bursts, verdicts, miss alarms, rogue
       events and the word counters
   * - `Traffic monitoring <traffic_monitor.rst>`_
     - demand estimates of traffic-monitored allocations and probe grants
   * - `Design review <design_review.rst>`_
     - the faults found in review, their fixes, covering tests and status,
       and for the sharing faults what the rounds do with them
   * - `Test plan <test_plan.rst>`_
     - every registered test with what it checks, corner cases, targets,
       formal proofs and cover points
   * - `Build and verification flow <build.rst>`_
     - make targets, the test runner, mutants, formal and synthesis

The register header for software, ``sw/lr_regs.h``, is generated from the
RTL include files by ``scripts/gen_regs_h.py``.
