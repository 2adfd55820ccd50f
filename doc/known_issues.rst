==========================
Bhavnagar-HNF Known Issues
==========================

1 Status
========

The slice is measured against doc/interface.rst and the targets of its section
14, and the DVM node against doc/dvm.rst and the figures of its section 13.
Every item below stands against the current tree, and results come from make
test unless an item names another run. An item leaves the list when the test
or run that shows it passes. Failing tests stay in the suite and are named in
dv/tests/known_failures.txt, so that make test reports them without failing.

No test of the suite fails, and dv/tests/known_failures.txt names none. Every
target of the slice's section 14 and every figure of the node's section 13 is
met.
Full-size synthesis meets the clock for both blocks by the path report and the
layout estimate, but the placed-wire timing run of the slice misses it
(section 3). No data corruption or hang is known while the partners keep the
obligations of the datasheets. The other items below are runs that were not
made in full, and weaknesses that no test shows as a failure.

2 Failing tests
===============

No test fails. A test that fails is named here and in
dv/tests/known_failures.txt, so that make test reports it without failing.

3 Targets and departures
========================

The full size of the slice has three setup figures (syn/README.rst, sections
4.1 and 5). On the RTL of commit 6c1e6d2, make synth gives +139.1 ps worst
slack by the path report and +33 ps by the layout estimate, with no failing
endpoint, 521,502 cells. make sta, the placed-wire timing run of that
netlist, gives -1,037.9 ps worst slack, -369,030 ps total negative slack and
1,005 failing endpoints, so the 320 MHz target is missed by that run. Release
1.1.1 gave -431.8 ps and 1,482 endpoints, and the netlists of this change
gave between -462.2 ps and -1,037.9 ps. The failing groups are listed below,
with the worst slack of each.

.. list-table::
   :header-rows: 1
   :widths: 34 14 12 40

   * - Start to end
     - Slack (ps)
     - Endpoints
     - Cause
   * - rst_n to the address, enable and data pins of the filter RAMs
     - -1,037.9
     - 723
     - The reset input carries the 625 ps port budget and gates the
       filter's lookup and update ready, so it crosses the die to every
       filter RAM. Taking rst_n off that ready breaks the rule that no unit
       takes a transfer in reset, which the filter's unit tests check.
   * - paddr to the error log and read data of u_regs
     - -603.4
     - 84
     - The APB address carries the 625 ps port budget and selects the
       register that a read returns or a write clears, across the die.
   * - filter RAM outputs to the tracker's stage 4 slot and the filter's
       history registers
     - -448.6
     - 150
     - The run places the RAM macros without a floorplan of its own, so
       their read data crosses the die to the tag compare.
   * - u_tracker.u_issue.s5_valid to u_link_req.u_txsnp.flit_q
     - -366.3
     - 6
     - The registered decision of the stage 4 bypass reaches the TXSNP
       flit register through the snoop engine's empty-queue bypass. A
       further register would add a cycle to the 6-cycle latency.
   * - rst_n to the RXREQ buffer of u_link_req
     - -215.5
     - 42
     - The same reset fan-out through the accept term of the buffer.

The path named in release 1.1, from u_link_req.u_rxdat.head_valid to the
data buffer's poison bits, failed by -461.6 ps in make sta on the release 1.1
netlist and has +640.0 ps on commit 6c1e6d2, because every line computes its
own poison from its own registers and the RXDAT and memory flits are looked up in
parallel. The run places the ports and the RAM macros without a floorplan of
its own, and its figures for paths into the macros move by up to about a
nanosecond between netlists that differ little. A full-size layout has not
been made (section 4).

The DVM node meets the clock at full size with +368 ps by the path report
and +181 ps by the layout estimate (make synth FLOW_TOP=bh_dvm). make sta
times the slice only.

The blocks depart from the plans of their architectures in the places given
below.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Item
     - Departure
     - Reason
   * - first flit of a request
     - For a request that takes no valid victim, the ReadNoSnp or the
       forwarded snoop leaves with FLITV in cycle 6, counted from the cycle of
       RXREQFLITV (cycle 0). The architecture plans it for cycle 5.
       top_latency_idle measures 6 cycles on both targets against a target of
       6 cycles or less. Counted as the architecture counts (cycles 0 to 5 are
       six cycles), the flit is one cycle late.
     - The decision of cycle 4 fanned out to the snoop engine, the data path
       and both links and missed the clock by about 590 ps at full size. It
       is now registered (specification sections 6 and 15).
   * - first response of a request
     - A Comp, CompDBIDResp or DBIDResp from the tracker that is the first
       outbound flit of a request leaves later than the six cycles that the
       architecture plans for every first outbound flit, and the specification
       leaves its cycle free (section 6). An entry retires only after its
       response has left. No requirement sets the latency of these responses,
       and no test of the suite measures it.
     - The stage 4 bypass carries the ReadNoSnp or snoop but not the
       response, and the arbiters skip an entry in the cycle that the bypass
       offers it. The response is then picked from the tracker's entry table,
       and its flit is registered, for the timing of the read over every entry
       that builds it (120 at full size), before it joins the RetryAck and
       PCrdGrant stream of admission.
   * - Syncs merged into two broadcasts (DVM node)
     - The plan of the node asks for 64 Syncs from 64 requesters completed by
       at most two Sync broadcasts. With 32 entries at most 32 operations are
       allocated at once, and 64 Syncs took four broadcasts. The datasheet
       (section 13) states the figure for at most DVM_ENTRIES Syncs sent
       together, which dvm_perf_sync_merge meets with two.
     - The figure of the plan cannot hold at the node's size.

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
     - A fourth batch on release 1.1.1 ran seeds 1018 to 1037 of all 40
       rows at both sizes in the simulator and most of seed 1038, 1,643
       runs, all passed. The DVM node's soak list ran twice on release
       1.1.1 (78 runs) and 332 runs on release 1.1, with no failure
       (dv/dvm/README.rst, section 6). A third batch on release 1.1 ran
       seeds 1012 to 1017 and part of seed 1018 in the simulator, 510 runs,
       with one failure (the WriteUniquePtl opcode, mended in release 1.1.1
       and covered by top_wuptl_full_cover_s1014).
       A first batch ran seeds 1001 to 1009 of every row, size and simulator,
       and seed 1010 of four rows: 1,077 of the 5,900 runs, on a tree that
       held neither the write-data queue fix nor the NDERR merge fix. Its 8
       failures were one slice fault (memory RXRSP held while the memory TX
       link is down), fixed and covered by mem_wdata_held. A second batch on
       the final RTL of release 1.0.1 ran the simulator only: seeds 1010 and 1011 of all 39
       rows at both sizes and part of seed 1012, 178 runs, all passed.
       dv/soak/README.rst gives seeds, lengths and results of every batch.
     - The full soak takes many hours on this machine. Seeds 1039 to 1050
       in the simulator, and Verilator on the RTL of release 1.1.1, are
       still to be run.
   * - unbounded proofs
     - The snoop engine (14 cycles), admission (9 cycles) and tracker
       (15 and 26 cycles) proofs are bounded. The DVM node's completion
       bound of 28 cycles is proved by BMC to depth 40, at two entries only;
       PDR did not close on it, and at four entries neither method finished
       in 9 minutes. The admission depth does not
       reach a credit spent after its grant, which the simulator twin
       fv_admit_1 checks instead. The tracker completion bound of 16 cycles
       is argued, not proved (formal/README.rst).
     - PDR did not close on these units within 15 minutes.
   * - gate-level simulation with delays
     - The gate-level runs of make gls use no layout delays, leave out the
       unit checkers and the filter-superset check, and run one seed. That
       seed makes no back-invalidation, so the early read ran at gate level
       only in three runs outside the target (syn/README.rst).
     - No SDF flow was set up.
   * - full-size layout
     - make pnr places and routes the reduced size of both blocks. The full
       size of the slice is synthesized and timed (make synth). The full
       size of the DVM node was placed and routed once by hand with the same
       targets and passed (syn/README.rst, section 6), but make pnr does not
       run it.
     - Past 40,000 cells the layout runs at reduced size, as the
       requirements allow. The DVM node is 55,674 cells even at its reduced
       size, because its P-credit ledger keeps a record for each of the 128
       NodeIDs whatever DVM_ENTRIES is.

5 Weaknesses
============

The weaknesses below were found by probes, by reviews or by
reasoning. None fails a test.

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
   * - owner after an NDERR ReadUnique
     - After a merged ReadUnique whose memory read returns NDERR, the filter
       still names the requester as the dirty owner, although it installed
       nothing. A later snoop to it is answered from I.
     - The filter stays a superset of the caches, so no data is lost.
   * - memory RXRSP after a write
     - The memory RXRSP channel waits one cycle for each write whose data has
       just left the buffer. The wait is bounded by the write-data queue of
       one job per data line, but no proof states the bound.
     - Found while fixing the soak failure of the write-data queue.
   * - error address of the data path
     - The line address of a data path error is read from the tracker one
       cycle after the event, so it assumes the entry keeps its line for
       that cycle.
     - An entry holds its line until it retires, which takes longer.
   * - hold slack of the reduced layouts
     - The first layout of the slice on release 1.1 failed the fast corner
       by -0.45 ps on one macro write-data pin. With a hold repair margin of
       10 ps in syn/config.mk the layout of commit 6c1e6d2 passes with
       +7.99 ps, and hold repair after clock tree synthesis stopped at its
       limit on the number of buffers. The DVM node's fast
       corner has +11.1 ps, with no margin set in its config.
     - Detailed-route extraction moves repaired paths by a few picoseconds,
       and the repair runs before it.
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
       half of a memory read is modelled as poisoning the whole line. A
       failed memory write still stores its data in the SN-F model, and the
       reference treats those bytes as unknown.
     - Testbench limits.
   * - error injection
     - DataCheck and DERR errors are injected only on CopyBack and WriteUnique
       data and on memory data, not on snoop data or atomic operands. In
       random runs the check of ERR_INFO only confirms that it names one of
       the injected errors. Random runs reach about 20 to 35 UDP lines each.
     - Testbench limits of the new knobs.
   * - error-log cases not tested
     - A nonzero ERR_ADDR for an unknown DBID that names an entry holding a
       data line, a bad request with AllowRetry 0 that uses a granted credit,
       and an event in the same cycle as ERR_CLEAR or as its IRQ_STATUS
       clear are not tested.
     - Not reached by the directed error tests.
   * - cover points
     - A silent store from UC to UD cannot be seen at the ports, so the cover
       point of MakeUnique against a UD peer counts only a UD known from a
       UD_PD grant or a completed MakeUnique. The full-size top level is not
       part of the coverage build.
     - dv/cov/README.rst lists every cover point not hit, with its reason.
   * - DVM error report of several Syncs
     - Syncs of one requester in one group share one sample of its sticky
       error bit, so all of them complete with NDERR. An error is reported
       only through a later Sync of the same NodeID, so two processors that
       share a NodeID share reports. An operation allocated in the cycle its
       Sync group closes counts as not covered by that group.
     - Datasheet section 7.4 states these outcomes.
   * - DVM testbench checks
     - Membership at capture is judged with two cycles of slack on SYSCOREQ
       and SYSCOACK and four on register writes. The Sync RespErr check of
       random runs is loose, and exact only in the directed tests. The
       checks of the leaving obligation trust the target models' own
       records. PCrdGrant QoS order and aging are checked only in the
       directed grant tests (dvm_grant_order, dvm_cover_retry_qos), not in
       random runs. AGING changes and STATUS during traffic are not checked
       at the node's ports.
     - A Sync group cannot be seen at the ports.
   * - DVM proofs and checkers
     - The proofs tie every NodeID above 2 off and start registers without
       reset at zero. They and the simulator twins read internal nets of
       bh_dvm_core by name. The SYSCOACK proof assumes that targets answer
       only after both parts, and borrows the snoop order that the Sync
       proof shows.
     - Kept small so that PDR closes within minutes (formal/README.rst,
       section 6).
   * - DVM coverage
     - Verilator puts no line points on continuous assignments, so the 100%
       line figure of rtl/dvm says nothing of assign-only logic. Toggle
       coverage is not measured. Several cover points are judged at the
       ports with margins of a few cycles (dv/dvm/README.rst, section 5).
     - Limits of the coverage tool and of sampling at the ports.
   * - DVM payload buffer
     - The node's RXDAT buffer keeps bytes 0 to 7 of each payload flit only.
     - The node reads no other byte (datasheet section 3.2).
   * - full lines written as partial
     - A dataless request, a back-invalidation or an NDERR merge whose
       SnpRespDataPtl bytes alone cover the line writes it with
       WriteNoSnpPtl and every byte enabled. Specification section 5.4 asks
       for WriteNoSnpPtl there, while the reference model predicts
       WriteNoSnpFull. The RN-F model never reaches the case, because its
       UDP lines always miss a byte.
     - The specification and the reference disagree on a case that no test
       reaches.
   * - failing exclusive CleanUnique
     - Its lookup still counts as allocating in the filter's stage 3, so the
       chosen way is busy and its pseudo-LRU update counted as made for two
       cycles, though nothing is written. A CleanUnique that passes its first
       decision, waits on a full set and fails when decided again keeps the
       pin it was handed until it retires.
     - The pin is kept so that the next waiter on the set is woken.
       Specification section 7 states the two-cycle hold and the kept pin.
   * - line full report in the proofs
     - The tracker proofs tie the data buffer's line full report to 0, so
       they do not cover the WriteUniquePtl opcode choice.
     - The report is checked by mem_line_full and the top-level tests.
   * - loaded latency of a read with a valid victim
     - While DMT is enabled, a read that takes a valid victim with fewer than
       16 data lines free waits for its back-invalidation, so its ReadNoSnp
       leaves after cycle 6. At the acceptance rate of a warm filter nearly
       every read does so (specification section 14.1). No target sets the
       latency of a loaded slice, and no test measures it.
     - Reading through the home for every such miss costs a data line and
       two memory DAT flits per read, which would halve the acceptance rate.
   * - filter write behind a bypassed flit
     - A DMT ReadNoSnp or forwarding snoop that the stage 4 bypass sends in
       cycle 6 goes ahead of its decision's filter write when no other filter
       write waited in cycle 5 (specification section 5.2). The write then
       takes its round-robin turn among writes that ask from cycle 6 on, so
       it is queued a few cycles later, but no bound is stated. Only the
       filter-superset check of the top-level tests, which allows a grace of
       some cycles, looks at the order.
     - Holding the bypassed flit for the write would add a cycle to the
       6-cycle latency. Picking such writes first broke the tracker's
       completion bound (make formal, trk_done).
   * - DVM one-cycle reset test
     - dvm_d4_reset_one_cycle does not raise LINKACTIVEREQ in the first cycle
       after its reset, because the node's link comes up later in that test.
     - The case is covered by link_reset_one_cycle and top_reset_one_cycle.
   * - DVM owed-Sync checks
     - The scoreboard judges whether a node owes a Sync answer with two
       cycles of slack between an answer at the port and the node taking
       it. Near a capture window the verdict is left open, so random runs
       check less there, and the directed ENABLE tests check it exactly.
     - A capture cannot be seen at the ports.
   * - repeated logic in the DVM node
     - The node's register block repeats the slice's error-log and
       interrupt logic (about 100 lines). One shared error-log module would
       serve both blocks.
     - Left as is, so that the slice's sign-off runs stand on the final RTL.
