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

No test of the suite fails, and every target of section 14 is met. Full-size
synthesis misses the clock by a small margin in its final run (section 3). No
data corruption or hang is known. The other items below are runs that were
not made in full, and weaknesses that no test shows as a failure.

2 Failing tests
===============

None. dv/tests/known_failures.txt is empty.

3 Missed targets
================

The target below is missed after two attempts: the admission register stages
added earlier, and in this release the stage 4 decision register, the
three-stage atomic ALU, the registered response flit and the late-input split
of the back-invalidation queue. The clock is not relaxed.

.. list-table::
   :header-rows: 1
   :widths: 24 12 28 36

   * - Target
     - Required
     - Measured
     - Remaining paths
   * - full-size synthesis at 320 MHz, slow corner
     - no negative slack
     - -95 ps worst by the path report, 975 failing endpoints, +24 ps by the
       layout estimate, 501,210 cells (make synth on the final tree). The
       best figure of this release was +39 ps with no failing endpoint
       (estimate +59 ps), on a tree a few tracker commits older.
     - From the tracker's stage 4 slot into the exclusive monitor's line and
       valid registers (934 endpoints, -58 ps), the admission ledger's grant
       tournament from its registered type to its group winners (40
       endpoints, -95 ps) and one tracker owner flag (-22 ps). Each passed in
       an earlier run of the same logic, and the results of synthesis vary
       by up to a hundred picoseconds or more between runs. A register stage
       before the monitor update, or groups of eight in the ledger
       tournament, would give each path margin.

The pipeline also departs from the plan of the architecture in one place,
given below, while the latency target is met.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Item
     - Departure
     - Reason
   * - first flit of a request
     - The ReadNoSnp or the forwarded snoop leaves with FLITV in cycle 6,
       counted from the cycle of RXREQFLITV (cycle 0). The architecture plans
       it for cycle 5. top_latency_idle measures 6 cycles on both targets
       against a target of 6 cycles or less. Counted as the architecture
       counts (cycles 0 to 5 are six cycles), the flit is one cycle late.
     - The decision of cycle 4 fanned out to the snoop engine, the data path
       and both links and missed the clock by about 590 ps at full size. It
       is now registered (specification sections 6 and 15).

4 Not yet run in full
=====================

The runs below were made only in part, or not at all.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Item
     - State
     - Reason
   * - random soak (make soak)
     - 247 of the 4,500 runs of the full soak were made, on the tree before
       the last tracker and testbench fixes (dv/soak/README.rst gives seeds,
       lengths and results). Their failures came from two testbench faults
       in the poison rules of atomics and from the CleanShared owner fault,
       all fixed since and covered by top_rand_reduced_atomics_mem_err,
       top_rand_reduced_atomics_mem_err_no_dmt, top_rand_full_atomics_mem_err,
       top_clean_shared_sd and trk_clean_shared_sd.
     - The soak takes hours on this machine, and the Verilator builds alone
       took 19 and 36 minutes under load. The 50 seeds per row are still to
       be run on the current tree.
   * - unbounded proofs
     - The snoop engine (14 cycles), admission (9 cycles) and tracker
       (15 and 26 cycles) proofs are bounded. The admission depth does not
       reach a credit spent after its grant, which the simulator twin
       fv_admit_1 checks instead. The tracker completion bound of 16 cycles
       is argued, not proved (formal/README.rst).
     - PDR did not close on these units within 15 minutes.
   * - gate-level simulation with delays
     - The gate-level runs of make gls use no layout delays, leave out the
       unit checkers and the filter-superset check, and run one seed.
     - No SDF flow was set up.
   * - full-size layout
     - Only the reduced size is placed and routed. The full size is
       synthesized and timed (make synth).
     - Past 40,000 cells the layout runs at reduced size, as the
       requirements allow.

5 Weaknesses
============

The weaknesses below were found by probes or by reasoning. None fails a test.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Item
     - Weakness
     - Reason
   * - FLITPEND
     - Every TX FLITPEND is high whenever its link is in RUN or DEACTIVATE
       with a credit held, so a partner cannot use it to gate its clock.
     - FLITPEND comes from a flop and cannot look at the unit's valid in the
       same cycle. Section 4.1 allows it to stay high.
   * - TXSACTIVE after reset
     - TXSACTIVE rises one cycle after rst_n rises.
     - It is driven from a flop (section 13).
   * - TXRSP latency
     - Comp, DBIDResp and CompDBIDResp leave one cycle later than before,
       because the tracker registers its response flit. An entry retires
       only after its response has left.
     - Timing of the 120-entry read that builds the flit.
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
   * - merged read with an NDERR memory read
     - A ReadShared over UDP data whose home-bound memory read returns NDERR
       writes the full line with the NDERR fill bytes.
     - Section 11 allows it, because the requester is answered with NDERR.
   * - error address of the data path
     - The line address of a data path error is read from the tracker one
       cycle after the event, so it assumes the entry keeps its line for
       that cycle.
     - An entry holds its line until it retires, which takes longer.
   * - equivalence assumptions
     - The equivalence runs match registers freely and treat an unknown
       value in the RTL as don't-care, because two places reported against
       the top level without a name can give one.
     - syn/README.rst, equivalence section.
   * - hold buffers at the inputs
     - About 8,000 of the 22,000 hold buffers of the reduced layout form
       chains behind the input ports.
     - The 50 ps minimum input delay does not credit the clock tree of the
       crosspoint flop that launches the input.
   * - reference and RN-F models
     - The RN-F model accepts poisoned read data and old values whenever
       errors can be injected, without tracking which granules are poisoned,
       and leaves that check to the reference home. The reference allows the
       operand's poison on any granule of an atomic result. A DERR on one
       half of a memory read is modelled as poisoning the whole line.
     - Testbench limits, found while fixing the atomic poison rules.
   * - cover points
     - A silent store from UC to UD cannot be seen at the ports, so the cover
       point of MakeUnique against a UD peer counts only a UD known from a
       UD_PD grant or a completed MakeUnique. Seven error types are provoked
       only in unit tests, outside the top-level coverage build.
     - dv/cov/README.rst lists every cover point not hit, with its reason.
