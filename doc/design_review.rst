===========================
Bhavnagar-HNF Design Review
===========================

1 Findings
==========

The plan of the slice was checked before design work by working concrete cases
through it (operations that meet on the same state, full queues, errors and
resets in mid-operation) and by recomputing its budgets. Items R1 to R11 come
from the first pass over the plan. Items R12 to R16 come from a second pass
after the sizes and the error paths were settled. Item M1 is a counterexample
of the pipeline model. Items W1 to W5 come from the review of the widened
response path (a second RXRSP channel, flop-driven outputs and the budget with
a full filter). Every item was fixed in the plan, and the interface
specification states the result.

The findings are listed below with their covering test or run. Tests run in
make test and the models in make model. The status gives the result of each
covering test or run: passes, fails (listed in doc/known_issues.rst), or
planned (not written or not run yet).

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 30 15 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - R1
     - Two ReadShared lookups of one full set in consecutive cycles. The
       first picks way 3 as its victim while the second reads the pinned ways
       without that pin, hits way 3 and adds its requester. The
       back-invalidation snoops only the old holder, so the new holder keeps
       the line unlisted and a later ReadUnique grants UC beside it. Two
       misses can also take one way from a stale pseudo-LRU.
     - high
     - A lookup treats the ways chosen in the two cycles before it, and the
       ways in the bank write queue, as pinned, with their pseudo-LRU updates
       made.
     - top_r1_same_set_b2b, pipeline model (make model)
     - test passes, model passes
   * - R2
     - A back-invalidation linked behind a woken WriteBackFull of its victim
       line. The WriteBackFull waits on the pinned way, the miss waits on the
       back-invalidation, and the back-invalidation waits on the
       WriteBackFull.
     - high
     - The back-invalidation goes to the head of the chain of its victim
       line. Requests already on that line have not looked up, so they meet
       the pinned way and wait behind it.
     - top_r2_bi_cross_wb, protocol model (make model)
     - test passes, model passes
   * - R3
     - A back-invalidation of a line whose next read has been woken but has
       not looked up. Linked behind the read it deadlocks, and as the tail of
       the chain it lets a later read run beside the woken one, so Unique is
       granted twice.
     - high
     - The fix of R2. The woken read waits behind the back-invalidation and
       later reads link behind the woken read.
     - top_r3_bi_woken_read, protocol model (make model)
     - test passes, model passes
   * - R4
     - An exclusive ReadShared of a line that two other RN-Fs hold in SC goes
       to memory by DMT. The SN-F cannot know the grant is SC with EXOK, and
       answering UC leaves a Unique copy beside two shared ones.
     - high
     - A DMT ReadNoSnp carries the granted state and RespErr, and the SN-F
       copies them. Exclusive loads never use DCT.
     - top_r4_excl_shared_dmt
     - passes
   * - R5
     - At reduced size a tag of line address bits [45:12] drops bits [11:6].
       Two lines share set and tag, a snoop answers for the wrong line, and a
       back-invalidation cannot rebuild the victim address.
     - high
     - The tag is line address bits [45:log2(SF_SETS)], and the set hash folds
       slices of that tag.
     - top_rand_reduced_alias_s1, top_rand_reduced_alias_s2
     - passes
   * - R6
     - Eight QoS 15 requesters keep the pool full while a QoS 0 requester is
       retried five times. An age that restarts at each grant makes the fifth
       wait about 1,280 cycles, and an age that never restarts lets one record
       take every aged grant.
     - high
     - Aged records are served round-robin and stay aged until they drain,
       QoS decides below the threshold, and the selection is pipelined. The
       bound is shown at a stated saturation load.
     - top_retry_bound, top_retry_storm
     - passes
   * - R7
     - Filter writes that take the bank port as they arrive stall address-
       disjoint reads about one time in four, capping acceptance near 81%.
     - medium
     - Writes use only cycles in which the bank is not read, and a read stalls
       only on a full write queue. The pseudo-LRU RAMs follow the same rule.
     - top_accept_rate_empty, top_accept_rate_full_filter
     - empty filter passes, full filter fails (listed): RXRSP carries a
       SnpResp and a CompAck for every evicting read
   * - R8
     - At reduced size a filter column is below the macro threshold, so the
       filter would become about 55,000 flops, too large to place and route
       whole.
     - medium
     - Filter columns and the data buffer always sit in macros. At reduced
       size each way is one fakeregfile_64x64. The hazard CAM and the PoC
       monitor stay flops because they compare every entry in one cycle.
     - make pnr (cell count)
     - passes (20 fakeregfile_64x64 macros, every net routed, no router
       DRC violation)
   * - R9
     - A reset in mid-traffic while one RN-F holds a line in UD and is owed a
       credit, another holds an unused grant, and the mesh holds 15 RXREQ
       credits. The owed grant never comes, the unused grant is resent without
       a record, the old link credits overflow the new buffer, and a read of
       the UD line returns stale memory data.
     - high
     - A reset of the slice is a reset of the link layers of its partners
       too, and requesters drop every line, credit and request homed here. A
       resend without a recorded grant completes with NDERR and is never held.
     - top_reset_mid_traffic, top_no_grant_resend
     - passes
   * - R10
     - Two RN-Fs alternate ReadUnique on one line of a full set. Each
       completion wakes the next request on that line, which pins the way
       again, and a ReadShared of another line of the set never finds a free
       way.
     - medium
     - The first way of a full set to unpin is reserved for the oldest request
       waiting on that set.
     - top_r10_hot_set, top_set_wait_order, trk_full_set_order
     - passes
   * - R11
     - An AtomicStore ADD meets a UDP line, and the memory read for the rest of
       the line returns DERR without Poison, or NDERR. The bytes are filled,
       the add runs on them, and memory ends with wrong bytes and no poison.
     - medium
     - Granules filled from DERR data are poisoned, and so is any result built
       on them. An atomic whose read returns NDERR does no operation, writes
       only the snooped dirty bytes (WriteNoSnpPtl) and completes with NDERR.
       A merge that ends in a memory write without returning data
       writes the valid bytes with WriteNoSnpPtl instead of reading memory.
     - alu_directed, alu_random, top_err_atomic_udp, top_err_wuptl_udp
     - passes (top_err_wuptl_udp runs as top_err_wuptl_udp_derr and
       top_err_wuptl_udp_nderr)
   * - R12
     - ReadUnique of a line whose only holder is the owner, served with
       SnpUniqueFwd. If the home picks the forwarded state from its dirty hint
       and the hint is stale, a dirty owner forwards UC and the store is lost.
     - high
     - The forwarder chooses UC or UD_PD and reports it in FwdState. The home
       sets only the permission.
     - top_dct_dirty_forward
     - passes
   * - R13
     - A DMT read that fails at the SN-F. The CompData carries the OK or EXOK
       that the home chose, and bad data reaches the requester as good.
     - high
     - The RespErr in a DMT ReadNoSnp is the value for a successful read. The
       SN-F replaces it with DERR or NDERR when the access fails.
     - top_dmt_mem_error
     - passes
   * - R14
     - An exclusive sequence that starts with a load hitting in the cache
       sends only the exclusive CleanUnique. The monitor was never set, so the
       CleanUnique fails, and every later attempt fails the same way.
     - medium
     - A failing exclusive CleanUnique sets the monitor of the requesting
       logical processor for the line, so the next attempt can pass.
     - top_excl_hit_sc
     - passes
   * - R15
     - A reset while writes and DMT reads are open at the SN-F. Their late
       CompData and writes reach requesters and memory after the slice has
       restarted with no record of them.
     - high
     - The SN-F discards every transaction from the slice, unfinished writes
       and pending DMT returns included, before its links leave STOP.
     - top_reset_snf_write
     - passes
   * - R16
     - With the filter full, every miss needs a back-invalidation. Four
       back-invalidation entries and a snoop round trip of about 20 cycles cap
       reads near 0.2 per cycle.
     - medium
     - BI_ENTRIES (24 at full size) sit beside the 96 request entries, sized
       for 0.95 reads per cycle over the snoop round trip. A
       back-invalidation takes a data line only when the victim has an owner.
     - top_accept_rate_full_filter
     - passes with the second response channel (W1)
   * - M1
     - The pin of a lookup is registered only at the end of cycle 5. A lookup
       of the same set three cycles behind samples the pins in its cycle 2,
       sees neither that pin nor a way in cycles 4 and 5, and can take the
       same way.
     - high
     - The tracker registers the pin by the end of cycle 4 of the lookup.
     - pipeline model (make model, fails with PIN_STAGE 5),
       top_model_pin_register_stage
     - passes
   * - W1
     - 0.95 address-disjoint reads per cycle need 1.9 DMT data flits per
       cycle from the SN-F to the requesters. One SN-F data channel, or one
       requester, gives 0.5 reads per cycle, so the shared pool fills and
       acceptance halves whether the filter is warm or cold.
     - high
     - The specification states the partner rates of the acceptance test
       (sections 9, 10 and 14.1): the SN-F takes a read and delivers two DAT
       flits per cycle, each RN-F takes one DAT flit and sends one RSP flit per
       cycle, and at least four requesters take part. The testbench models
       enforce them. DMT off has no target.
     - top_accept_rate_empty, top_accept_rate_full_filter
     - passes
   * - W2
     - An RX entry frees in the cycle before the partner drops LINKACTIVEREQ,
       and LCRDV, now driven from a flop, is high in the partner's first
       DEACTIVATE cycle. A partner that ignores that credit returns one too
       few, and the slice never drops LINKACTIVEACK.
     - high
     - No LCRDV from the cycle after the slice first samples the request low.
       The partner counts a credit given in its first DEACTIVATE cycle and
       returns it (section 4.2).
     - link_deact_inflight, top_deact_credit_reduced,
       top_deact_credit_full, link proofs (make formal)
     - passes
   * - W3
     - A sender that steers by NodeID parity, or a partner with one RSP
       channel, puts every flit on RXRSP0 and halves the rate. With RXRSP1
       tied off the slice waits at deactivation for credits nobody holds.
     - medium
     - Senders are work-conserving across both channels. CTRL.RXRSP1_EN,
       taken while the RX link is in STOP, turns RXRSP1 off, and the slice
       then grants and counts no credit on it (section 4.4).
     - link_rsp1_off, top_rsp1_off_deact_credit, top_rsp1_off_link_deact,
       top_rsp1_off_rand_full, top_rand_8rnf_reduced_skew,
       top_rand_8rnf_full_skew
     - passes
   * - W4
     - With dirty victims a back-invalidation lives 60 to 80 cycles. A miss
       that finds every back-invalidation entry in use waits, and each freed
       entry goes to a newer lookup before it re-enters, so it can wait for
       ever.
     - medium
     - Waiters queue in the order of their decisions, a freed entry is held
       for the oldest, later misses join the queue while it is not empty, and
       only its head is woken. Section 5.10 states the bound.
     - trk_bi_queue, trk_full_bi_queue, top_bi_wait_dirty
     - passes
   * - W5
     - A back-invalidation of a line held SD by one RN-F and SC by two
       others. In one cycle two SnpResps arrive on RXRSP0 and RXRSP1 and the
       SD holder's data flit on RXDAT. An engine that applies two updates per
       cycle loses one, the count sticks and the way stays pinned.
     - medium
     - The snoop engine applies up to three updates to one context in a
       cycle and computes completion on the merged result.
     - snp_aligned, snp_aligned_red, top_snoop_three_updates,
       top_compack_same_cycle, snoop engine proof (make formal)
     - passes

2 Model findings
================

The two Murphi models (model/README.rst) rely on the rules below, and the
interface specification states each of them. Both models pass make model.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Rule
     - Specification
   * - A hit on a way reserved for a waiting request waits like a hit on any
       pinned way.
     - section 7, pinned way
   * - A lookup that finds every way busy looks up again instead of waiting
       when a way of its set unpinned after its filter read.
     - section 7, full set
   * - The pin of a lookup is registered by the end of its cycle 4 (M1).
     - section 7, same set
   * - A victim way counts as pinned from cycle 3 of the lookup that chose it.
     - section 7, same set
   * - Requests waiting on a full set are served in the order in which they
       started to wait.
     - section 7, full set
   * - A request from an RN-F whose previous transaction on the line still
       waits for its CompAck or write data is accepted and linked behind it.
     - section 7, one line
   * - A filter entry whose presence vector becomes empty is invalidated when
       its transaction ends.
     - section 5.2
   * - A read that finds the owner hint naming its own requester clears the
       hint when it grants SC.
     - section 5.2

3 Cases without a fault
=======================

The following cases were traced and found correct: the DMT and DCT ID hand-off,
a CompAck that arrives before the SnpRespFwded of the forwarder, a CopyBack
crossing a snoop in either acceptance order, MakeUnique while a peer holds UD,
a full data buffer, TX deactivation, link credits at 15, and requests from
I/O-coherent nodes. The logic depths of cycles 1 and 3, tracker occupancy
(about 48 of the shared entries at a memory latency of 40 cycles) and data
buffer bandwidth close. The memory port reaches one request per cycle only
when the SN-F returns credits within a short round trip and pipelines its
latency, which the interface specification requires.

4 DVM node findings
===================

The plan of the DVM node was checked in the same way before its design work,
against the requirements, the plan of the slice and the DVM section of the
AMBA CHI overview article (Japanese). Items D1 to D5 and N1 to N3 come from
that review. Items S1 and S2 were found while the datasheet of the node was
written, and item S3 is a counterexample of the Sync model. Items C1 and C2
come from a later case-by-case review of the node's RTL against its
datasheet, by a reviewer who had no part in the design. The datasheet
(the Bhavnagar DVM Node Datasheet) states every fix. The tests named below
are in the node's test lists (dv/tests/cases/dvm*.list) and pass in make
test. The proofs run in make formal (formal/README.rst). The Sync model runs
in make model, outside CI, and does not model the ENABLE mask.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 30 15 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - D1
     - Syncs of A and B are allocated. The payload of A's Sync arrives and its
       group closes while B's entry has no type yet. Counting B in the
       snapshot deadlocks, because B waits behind A's broadcast and A's
       broadcast waits on B. Leaving it out lets a Sync whose payload
       overtook the payload of an earlier operation complete before that
       operation is broadcast.
     - high
     - The type is in part 1, so an entry is typed when it is allocated. The
       snapshot takes every allocated non-sync entry, payload in or not, and
       a snapshot bit clears when that operation frees its entry, never on a
       later use of the index (datasheet sections 3.3 and 7.2).
     - dvm_d1_payload_order, Sync model (make model, fails with
       SNAPSHOT_ALL false), the Sync barrier proof (make formal-dvm_sync)
     - test passes, model passes, proof passes
   * - D2
     - R sends X and then a Sync without waiting. The mesh, or the retry
       order when X is retried and the Sync spends R's PCrdGrant, puts the
       Sync in first. Its group closes without X, and the Sync completes
       before X leaves the node.
     - high
     - A requester sends a Sync only after every earlier DVMOp of its own has
       had DBIDResp (datasheet section 9.1).
     - dvm_d2_sync_after_dbid, Sync model (make model, fails with
       SYNC_WAITS_DBID false)
     - test passes, model passes
   * - D3
     - X completes early with Comp OK. A target then answers X with RespErr,
       and R's covering Sync completes OK, so software believes that X
       finished everywhere.
     - high
     - A sticky error bit per requester is set when such an operation frees
       with an error, and a group samples and clears the bits of its
       requesters when its barrier clears. Their Syncs complete with NDERR
       (datasheet section 7.4). S2 below shows a case that this fix misses.
     - dvm_d3_early_comp_err
     - test passes
   * - D4
     - The node is reset while SnpResps of entry 3 are in the mesh and a
       target holds P1 of entry 3. A new operation takes entry 3, the stale
       answer completes it early, and the target pairs the old P1 with the
       new P2.
     - high
     - The node is reset only together with the DVM state of every requester
       and target, as the slice states for its SN-F, and an answer whose
       context owes nothing to its source is logged and dropped (datasheet
       section 12).
     - dvm_d4_reset_mid
     - test passes
   * - D5
     - The member vector holds 64 RN-Fs at reset but only core 0 is powered.
       Its first TLBI is broadcast to 63 nodes that never answer, and the
       entry and every later Sync wait for ever. A core that powers down is
       never removed.
     - high
     - Membership comes from a SYSCOREQ and SYSCOACK pair per RN NodeID (a
       strap marks which), ANDed with an enable mask. SYSCOACK falls only
       after every broadcast that captured the node has its answer, and
       every SYSCOACK is low after reset (datasheet section 6).
     - dvm_d5_sysco_traffic, dvm_sysco_rejoin, the SYSCOACK proof
       (make formal-dvm_sysco, unbounded) and its simulator twin, bound
       into every top-level test of the node
     - test passes, proof passes
   * - N1
     - An operation whose requester is the only member, or a Sync group that
       captures no target, has no answer to wait for and never completes.
     - low
     - Such an operation completes once its payload is in, and such a group
       once its barrier clears (datasheet section 5.4).
     - dvm_minor_no_target
     - test passes
   * - N2
     - CTRL.EARLY_COMP is changed while an operation waits for its answers.
       A Comp is lost if the bit is cleared after an early Comp was due, or
       sent twice if it is set after a normal Comp was due.
     - low
     - Each entry latches the bit with its payload and records a Comp
       already sent (datasheet section 5.2).
     - dvm_minor_early_toggle, Sync model (either value latched)
     - test passes, model passes
   * - N3
     - A NodeID that is not an RN raises SYSCOREQ, is made a member and is
       sent snoops that it never answers.
     - low
     - NodeIDs outside rn_strap are never members, and their SYSCOREQ is
       ignored (datasheet section 6).
     - dvm_minor_strap
     - test passes
   * - S1
     - 64 Syncs from 64 requesters are sent together at full size. Only 32
       can hold entries, the first group closes with the first payload, the
       second closes when the first completes, and Syncs granted after their
       retry need a third group. The plan's figure of two Sync broadcasts
       cannot be met.
     - low
     - The datasheet states the figure for at most DVM_ENTRIES Syncs sent
       together (section 13). No design change.
     - dvm_perf_sync_merge, dvm_perf_sync_merge_red
     - test passes
   * - S2
     - R sends Sync S1, then TLBI Y with early Comp, then Sync S2 covering Y.
       Y is allocated after the group of S1 closed, a target answers Y with
       RespErr, and Y frees before that group's barrier clears. The group
       samples and clears R's sticky bit, so S1 completes with NDERR and S2,
       the Sync that covers Y, completes OK.
     - medium
     - An operation that frees while a barrier is pending and is outside
       that group's snapshot sets a second bit per requester, which joins
       the sticky bits when the barrier clears, so the error goes to the
       first Sync that covers the operation (datasheet section 7.4).
     - dvm_core_late_error, dvm_d3_early_comp_err (case with the error
       after the Sync)
     - fixed
   * - S3
     - The group of Sync S of R closes with X of R in its snapshot. T1 joins
       the domain, X is broadcast to T1 alone, and T1 answers X before
       finishing it, as a non-sync answer may. T1 then drops SYSCOREQ, the
       Sync broadcast captures no member and completes at once, and R sees
       the Comp of S while T1 has not finished X.
     - high
     - A target drops SYSCOREQ only after finishing every operation that it
       holds, and until SYSCOACK falls it answers a non-sync pair only after
       finishing that operation (datasheet section 9.2).
     - dvm_s3_leave_domain, dvm_d5_sysco_traffic (leaving target), Sync
       model (make model, fails with LEAVE_PERFORMS false)
     - test passes, model passes
   * - C1
     - Nodes 0 and 2 are members. Node 1 sends a TLBI and a Sync. After the
       TLBI's broadcast has captured node 0, software clears node 0's ENABLE
       bit, which the rule of that time allowed because node 0 held nothing.
       Node 0 answers the TLBI before finishing it, the Sync broadcast leaves
       node 0 out, and the Sync completes while node 0 still holds the
       translation.
     - high
     - A Sync broadcast also captures every connected node that owes a Sync
       answer, whatever its ENABLE bit (datasheet section 7.3). The ENABLE
       rule is withdrawn. This also covers an operation whose entry was free
       before the Sync was sent.
     - dvm_review_enable_edge, dvm_review_enable_sync (and its reduced
       variant), dvm_review_enable_held, dvm_review_enable_churn, and the
       Sync proof (make formal, property a_sync_targets)
     - fixed, tests pass
   * - C2
     - Node 1 sends X to nodes 0 and 2. Node 0 answers X before finishing it
       and then sends a Sync of its own. The group holds node 0's Sync only,
       so the broadcast leaves node 0 out, and the Comp reaches node 0 while
       X is unfinished there.
     - medium
     - The Comp of a Sync promises that the operations it covers are
       finished at every target other than the Sync's own requester
       (datasheet section 9.1), as the reference overview defines a Sync.
       Operations of other requesters are covered at node 0 by their own
       requesters' Syncs, whose broadcasts reach node 0. The own-Sync rule is
       withdrawn, and a Sync broadcast still leaves out the requester of a
       group of its own Syncs.
     - dvm_review_self_sync checks that promise
     - datasheet corrected, test passes

5 Early read findings
=====================

A read that takes a valid victim reads memory through the home beside its
back-invalidation instead of waiting for the way (specification sections
5.10 and 15, item 8). This departs from rule 8 of the architecture, under
which the request continues only once the way is handed over, so the change
was reviewed in the same way by a reviewer who had no part in it, against the
specification, the architecture and the RTL. Items E1 to E8 come from that
review, E9 from the unit tests of the change and E10 from a second review of
the fixes. The protocol model (make
model) holds the early read as a choice beside the DMT read after the
handover, and a copy of it that sends the early CompData before the handover
fails its filter-superset invariant.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 30 15 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - E1
     - With DMT enabled, every top-level test that makes a back-invalidation
       fails in the reference model with a home-bound ReadNoSnp, 31 of the
       94 top-level tests.
     - high
     - The reference pairs a home-bound miss read with a back-invalidation
       of its set and accepts it, and checks that its CompData follows every
       answer and write Comp of that back-invalidation.
     - make test (top.list), ref_early_reads
     - passes
   * - E2
     - Full-size synthesis misses the clock by 11.2 ps from the stage 4 slot
       through the back-invalidation start, after the exclusive monitor's
       override, into every entry's copy of the filter state, because the
       early-read choice loads that net.
     - medium
     - The choice is taken from the select before the override, which
       differs only for a CleanUnique.
     - make synth
     - passes
   * - E3
     - At one read per cycle into full sets, the retirements of the first
       early reads, each freeing a line, push eleven back-invalidation
       retirements back, and with one retirement of each kind per cycle the
       backlog never drains: 83 request entries, 19 back-invalidation entries
       and 18 data lines against 72, 15 and 14.
     - medium
     - A back-invalidation frees its line on a second release port of the
       data buffer.
     - trk_full_stream_mesh4 (77, 15 and 19)
     - passes
   * - E4
     - The tracker property testbench leaves the second allocation ready and
       the spare-line flag unconnected, and fv_trk_1 and fv_trk_2 fail.
     - medium
     - Both are driven at random.
     - fv_trk_1, fv_trk_2
     - passes
   * - E5
     - Section 14 says that the filter-miss latency is measured in full sets
       at both sizes, and no test does it.
     - medium
     - Two tests measure it.
     - top_latency_victim, top_latency_victim_red
     - passes
   * - E6
     - Four misses into full sets in consecutive cycles: the ReadNoSnps leave
       in consecutive cycles and the first snoops four cycles apart, so the
       ReadNoSnp and the first snoop do not leave together as specified.
     - low
     - Section 5.10 says that they leave together on an idle slice only.
     - top_early_slow_snoop_full, top_latency_victim
     - passes
   * - E7
     - An early read with an owner victim decides two cycles after another
       that took two lines from 16 and still reads early with 14 free,
       because the free count is registered twice.
     - low
     - Section 5.10 counts the free lines in the cycle before the decision.
     - trk_early_spare, trk_full_early_spare
     - passes
   * - E8
     - Section 5.10 says that CompData waits until the way is rewritten,
       while the tracker waits until the filter write is queued.
     - low
     - Section 5.10 names the queued write, which every later lookup sees.
     - trk_early_hold and the early-read checker of the tracker unit tests
     - passes
   * - E9
     - After the handover the Comp of a CleanUnique or MakeUnique and a DMT
       ReadNoSnp can leave before the request's filter write is queued, as
       for a miss into an invalid way.
     - low
     - Fixed with E10.
     - trk_full_early_random counts the cases
     - passes
   * - E10
     - A ReadShared hit with DCT sends its SnpSharedFwd while its filter
       write waits its round-robin turn behind some 35 writes of
       back-invalidations that handed their ways over together. The
       requester holds the line for more than 32 cycles unlisted. The write
       lagged its decision by up to 78 cycles before the early read as well.
     - medium
     - A DMT ReadNoSnp or forwarding snoop from the arbiters, a CompData and
       a Comp wait until the filter write is queued. The stage 4 bypass sends
       a DMT ReadNoSnp or forwarding snoop ahead of its write only when no
       filter write waited in the cycle before (specification section 5.2).
       The remaining window is listed in doc/known_issues.rst.
     - top_early_line_short_full
     - passes
