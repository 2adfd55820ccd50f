==========================
Bhavnagar-HNF Known Issues
==========================

1 Status
========

The slice is measured against doc/interface.rst and the targets of its section
14. Every item below stands against the current tree, and results come from
make test unless an item names another run. An item leaves the list when the
test or run that shows it passes. Failing tests stay in the suite and are named
in dv/tests/known_failures.txt, so that make test reports them without failing.

2 Failing tests
===============

The tests below fail and stay in the suite.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Test
     - Failure
     - Reason
   * - top_accept_rate_full_filter
     - The acceptance target is missed with every filter way valid.
     - See section 3.
   * - trk_clean_shared_sd
     - After a CleanShared whose snoop finds the owner in SD, the filter still
       names that RN-F as owner. A later ReadOnce snoops it and a ReadUnique
       sends it SnpUniqueFwd, where section 5.3 of the specification asks for
       no snoop and for SnpUnique.
     - The tracker keeps the owner when the SD holder answers
       SnpRespData_SC_PD, against the CleanShared row of section 5.4 (owner in
       SD cleared). The same fault stops top_rand_reduced_all_ops under
       Verilator (make coverage).

3 Missed targets
================

The first target below is missed after two attempts (the tracker as first built, and
again with back-invalidations started from the stage 4 bypass). The other
targets of section 14, and the acceptance rate with the filter empty, are met
in make test (top_latency_idle, top_accept_rate_empty, top_retry_bound,
top_retry_storm).

.. list-table::
   :header-rows: 1
   :widths: 24 12 28 36

   * - Target
     - Required
     - Measured
     - Reason
   * - acceptance rate with every filter way valid
     - 95%
     - 0.62% of cycles accept a new request on its first try (124 of 20,000,
       9,722 retried); the slice completes 0.48 evicting reads per cycle,
       top_accept_rate_full_filter
     - Every read that evicts needs a SnpResp for its back-invalidation and a
       CompAck, and both arrive on the one RXRSP channel of the requester
       port at one flit per cycle, so such reads are capped at 0.5 per cycle.
       About 34 of 96 request entries and 7 of 24 back-invalidation entries
       are in use, so neither pool is the limit. Once the rate is exceeded,
       the retry rule of section 8.2 retries every new read while a credit is
       owed. Meeting the target needs a wider RSP path at the home or a target
       stated for an empty filter.
   * - full-size synthesis at 320 MHz, slow corner
     - no negative slack
     - -486 ps worst, 2,197 failing endpoints, 500,928 cells (make synth)
     - Every failing path starts at the tracker's stage 4 flags
       (u_tracker.u_table.phase and flags) and ends in the snoop engine's job
       queue, the filter, the links or the data path's input registers. The
       atomic ALU, which missed by 598 ps before its merge and its 64-bit add
       were restructured, has no failing endpoint. Before the far atomics the
       full size missed by 140 ps in admission, now closed (admission has no
       failing endpoint). The clock is not relaxed; the tracker paths need
       another register stage in the RTL.

4 Not yet built or run
======================

The runs below have not been made or do not pass yet.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Item
     - State
     - Reason
   * - random atomics with memory errors
     - Not in the suite. A probe of top_rand_reduced_atomics with +DMT=0
       +MEM_DERR_PCT=3 +MEM_NDERR_PCT=3 (seed 15) ends with 6 testbench
       errors. The same probe with NDERR alone (+MEM_NDERR_PCT=5, seeds 15
       and 16) passes.
     - The reference home expects the granule of an 8-byte AtomicSwap to stay
       poisoned after a DERR line read, where section 11 has the swap replace
       it. The RN-F model rejects a poisoned old value answered with RespErr
       OK, which section 11 allows for a line stored with Poison.
   * - make coverage
     - Measures 95.8% of lines and 92.0% of branches over rtl/ (62 runs), but
       fails, so it is not part of CI.
     - Four runs fail under Verilator. In top_rand_reduced_all_ops (seed 14)
       the reference home expects SnpUnique for a ReadUnique at cycle 12096
       and the slice sends SnpUniqueFwd to RN-F 7: one of them breaks rule 5,
       not yet triaged. trk_random_1, trk_random_home and trk_random_dct end
       with 13 transactions not released under Verilator (a hang or a
       testbench race, not yet triaged). The test plan's cover points are not
       collected.
   * - equivalence of the routed netlist, gate-level simulation from X
     - Not run.
     - make pnr stops after the layout checks. These release steps have no
       target yet.

5 Weaknesses
============

The weaknesses below were found by probes or by reasoning. None fails a test.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Item
     - Weakness
     - Reason
   * - LCRDV timing path
     - Every LCRDV output has a combinational path from the rx_linkactivereq
       input of its port.
     - A credit decided in the last RUN cycle is withdrawn when the partner
       drops its request, to keep LCRDV out of DEACTIVATE. The path needs a
       timing exception or a registered fix.
   * - reset timing paths
     - TXSACTIVE is driven from rst_n, and rst_n gates every LCRDV,
       LINKACTIVEACK, LINKACTIVEREQ, FLITV, FLITPEND, pready, pslverr and irq
       output without a register.
     - The outputs are low in the first cycle of reset, as section 13 asks,
       at the cost of paths from a pin to pins.
   * - one error event per unit and cycle
     - Two errors of one unit in the same cycle are logged and counted once,
       except in the data path, which counts both.
     - Each error interface carries one event per cycle, where section 12.3
       counts every event.
   * - snoop engine error queue
     - Snoop responses with an unknown DBID can go unlogged.
     - The engine queues these events 4 deep and drops new ones while the
       queue is full, against section 12.3.
   * - atomic throughput
     - The buffer runs one atomic at a time, in about 13 cycles from its first
       read to its last write.
     - The specification sets no atomic rate, and other flows keep their
       buffer ports except for those cycles.
   * - saturation load of section 8.4
     - The grant bound is shown only with DMT and DCT data delayed 1 to 40
       cycles in the mesh.
     - 16 RN-Fs with 8 requests outstanding and 60-cycle memory gave no
       RetryAck, because entries were freed faster than RXREQ brought
       requests.
