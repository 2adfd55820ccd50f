<!-- ====================================================================== -->
<!-- README.md : Bhavnagar-HNF slice overview                                -->
<!-- ====================================================================== -->

# Bhavnagar-HNF

Bhavnagar-HNF is one home-node slice (HN-F) of a 64-core coherent mesh. It is the point of
coherence and serialization for the lines that the mesh hashes to it, with a 65,536-entry snoop
filter tracking 64 RN-Fs, 96 requests in flight, direct memory transfer (DMT), direct cache
transfer (DCT), Request Retry with QoS, exclusives and far atomics. The same netlist is placed 32 times on the
chip, so the slice's own NodeID and its SN-F's NodeID come in on straps. The design is hand-written
SystemVerilog for one 320 MHz clock on ASAP7.

## Block diagram

```
        requester port (RXREQ RXRSP0 RXRSP1 RXDAT / TXRSP TXDAT TXSNP)
                                        |
                               +--------+--------+
                               |   bh_link_req   |  credits, FLITPEND, LINKACTIVE
                               +--+---+---+---+--+
                         RXREQ    |   |   |   ^ TXRSP/TXDAT/TXSNP
                                  v   |   |   |
                          +----------+|   |   |
                          | bh_admit ||   |   |   decode, pools, RetryAck,
                          +----+-----+|   |   |   P-credit ledger, PCrdGrant
                               |      |   |   |
                               v      v   |   |
          +------------+  +------------+  |   |  +---------------+
          | bh_sf      |<>| bh_tracker |<-+---+->| bh_snp_engine |--> TXSNP
          | 16 ways x  |  | 96+24 entr.|      |  | multicast,    |<-- SnpResp on
          | 4096 sets  |  | hazard CAM |      |  | collection    |    RXRSP0/1, RXDAT
          +------------+  +-----+------+      |  +---------------+
                                |  ^          |
          +-------------+       v  |          |
          | bh_excl_    |<-+------------------+-----+
          | monitor     |  | bh_datapath            |  ReadNoSnp (DMT), WriteNoSnp,
          +-------------+  | 32-line buffer, DataCk |  CompData, DataCheck, Poison
                           +-----------+------------+
                                       |
                               +-------+--------+
          bh_regs (APB, irq)   |  bh_link_mem   |
                               +-------+--------+
                                       |
                   memory port (TXREQ TXDAT / RXRSP RXDAT) to the SN-F
```

## Features

- AMBA CHI roles, channels, seven cache states and flows, with the project's own flit layouts and
  encodings (12-bit TxnID, 52-bit address, 64-byte lines in two 256-bit data flits).
- ReadShared, ReadClean, ReadUnique, ReadOnce, ReadNoSnp, CleanUnique, MakeUnique, Evict,
  CleanShared, CleanInvalid, MakeInvalid, WriteBackFull, WriteCleanFull, WriteEvictFull,
  WriteUniqueFull and WriteUniquePtl, with snoops through the home, DMT reads, DCT by
  SnpSharedFwd and SnpUniqueFwd with fallback through the home, CopyBacks and back-invalidation.
- Exclusives with a PoC monitor for 128 logical processors.
- Snoop filter of 16 ways by 4,096 sets in RAM macros, with a hashed index, presence vector, owner
  and dirty hints, pseudo-LRU victims and a busy-way mask for lookups in flight.
- Link layer with up to 15 credits per channel, FLITPEND and the four-state LINKACTIVE handshake.
  The requester port has two response channels (RXRSP0 and RXRSP1), so a warm filter, where every
  read evicts and costs a SnpResp and a CompAck, still takes a read in every cycle. RXRSP1 can be
  turned off for a partner with one response channel. Every output is driven from a flop.
- Far atomics (AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare, all eight operations) run
  next to the data buffer in a three-stage ALU, with the operand in a second buffer line of the
  entry.
- Request Retry with three credit types, QoS order and aging.
- DataCheck generation and checking, Poison, DERR and NDERR propagation, and an error log with an
  interrupt.
- APB register block (see `include/bh_hnf_regs.h` for software).

The interface, the protocol and the registers are specified in `doc/interface.rst`. The review of
the plan is in `doc/design_review.rst`, and open items are listed in `doc/known_issues.rst`.

## DVM node

The repository holds a second top level, bh_dvm, the mesh's DVM node (Miscellaneous Node). It
takes DVMOp requests from every requester, broadcasts each operation as a pair of SnpDVMOp
snoops (P1 and P2) to the nodes of the DVM domain, collects one SnpResp from each and
completes the requester with Comp. A Sync completes only after every operation accepted before
it has been answered by every target. The node shares the slice's package, flit layouts, link
units, P-credit ledger and register conventions, and is placed once per chip. Its datasheet is
`doc/dvm.rst`, and `include/bh_dvm_regs.h` is its register header.

```
                mesh port (RXREQ RXRSP RXDAT / TXRSP TXSNP)
                                   |
                          +--------+--------+
                          |   bh_dvm_link   |  credits, FLITPEND, LINKACTIVE
                          +--+----+----+----+
                      RXREQ  |    |    |   ^ TXRSP, TXSNP
                             v    |    |   |
                   +--------------+|   |   |
                   | bh_dvm_admit ||   |   |   decode, RetryAck, P-credit ledger,
                   +------+-------+|   |   |   PCrdGrant, NDERR Comp
                          | alloc  |   |   |
                          v        v   v   |
   syscoreq  +------------+  +-----------------------------+
   --------->| bh_dvm_    |  | bh_dvm_core                 |--> DBIDResp, Comp
   <---------| domain     |<>|  table   32 entries by DBID |
   syscoack  | 128 pairs  |  |  resp    33 contexts x 128  |
             +------------+  |  bcast   queue, walker      |--> SnpDVMOp P1, P2
                             |  sync    group, barrier     |
                             +-----------------------------+
        bh_dvm_regs (APB, irq): ID, CTRL, ENABLE, MEMBER, counters, error log
```

- DVM_ENTRIES operation entries (32, reduced 8), indexed by DBID, each typed Sync or not from
  part 1 of its message when it is allocated.
- One SYSCOREQ/SYSCOACK pair per NodeID, an RN strap and an enable mask. A broadcast captures
  its targets when it starts. A non-sync broadcast captures the members, and a Sync broadcast
  also every connected node that owes a Sync answer. SYSCOACK falls only once no captured
  broadcast owes the node a part or waits on its answer.
- One TXSNP flit per cycle with no bubble between broadcasts, and answers that never wait on a
  broadcast.
- Sync groups: any number of Syncs that wait together cost one Sync broadcast, which leaves only
  after every non-sync operation allocated before its group closed has been answered everywhere.
- Early Comp for non-sync operations, latched per entry, with per-requester sticky error bits that
  a later Sync reports.
- Request Retry with one credit type, QoS order and aging, on the slice's ledger.
- DataCheck and Poison checks on the payload, the slice's error log and interrupt.

The node's results below are measured by `make test` (`dv/tests/cases/dvm.list`), with cycle 0 the
cycle of the input flit's FLITV.

| Target                                                  | Goal           | Measured                          | Measured by |
|---------------------------------------------------------|----------------|-----------------------------------|-------------|
| DVMOp to DBIDResp (also RetryAck, bad-request Comp)      | cycle 3        | cycle 3                           | `make test` (dvm_perf_latency) |
| Payload to the first P1                                  | cycle 4        | cycle 4                           | `make test` (dvm_perf_latency) |
| Last SnpResp to Comp, operations and Syncs               | cycle 3        | cycle 3                           | `make test` (dvm_perf_latency) |
| TXSNP busy while a queued operation's snoops are due     | 95% of cycles  | 16,800 of 16,803 cycles           | `make test` (dvm_perf_txsnp_busy) |
| Syncs sent together from as many requesters as entries, every payload in before the first Sync broadcast completes | 2 Sync broadcasts | 2 (32 at full size, 8 reduced) | `make test` (dvm_perf_sync_merge, dvm_perf_sync_merge_red) |
| Retried DVMOp granted at the datasheet's saturation load | 1,024 cycles   | 364 cycles worst, 419 with every other node at QoS 15 | `make test` (dvm_perf_retry_bound, dvm_perf_retry_storm) |
| Full-size synthesis at 320 MHz, slow corner              | no negative slack | +368 ps worst, no failing endpoint, +181 ps by the layout estimate, 91,938 cells | `make synth FLOW_TOP=bh_dvm` |
| Reduced-size place and route (8 entries), WC and BC      | routed, no DRC, no negative slack | 57,140 cells; routed, 0 DRC; setup +1,133 and +1,836 ps, hold +47.3 and +11.1 ps; delays on all 1,236 port bits | `make pnr FLOW_TOP=bh_dvm` |
| Routed reduced-size netlist against the RTL              | equal           | equal                             | `make equiv FLOW_TOP=bh_dvm` |
| Gate-level runs of the reduced-size netlist              | known outputs after reset from X, random test passes | 141 control outputs known in 297 samples, seed 11 passed (492 operations) | `make gls FLOW_TOP=bh_dvm` |
| Line and branch coverage of rtl/dvm                      | 90%            | 100% lines (635), 100% branches (283), no waiver; 175 of 175 cover bins hit | `make coverage` |
| Proofs at 2 entries                                      | unique DBIDs, answers conserved, completion bound, Sync barrier, SYSCOACK | four unbounded, completion within 28 cycles bounded at depth 40 | `make formal` |
| Mutants over rtl/dvm                                     | 12 rows, each killed or proved equivalent | 12 killed | `make mutants` |

The node is past 40,000 cells at both sizes (the P-credit ledger keeps a record for each of the
128 NodeIDs), so `make pnr` lays out the reduced size, as the slice does. The full size was also
placed and routed by hand with the same settings: setup +1,094 and +1,812 ps, hold +42.4 and
+7.7 ps, routed with no DRC violation (`syn/README.rst` section 6). That layout was not checked
for equivalence in this release.

The plan's figure of 64 Syncs from 64 requesters in two broadcasts cannot hold with 32 entries,
because at most 32 operations are allocated at once; 64 took four. The datasheet states the
figure for at most DVM_ENTRIES Syncs. The Sync rule is model-checked by `make model`
(`model/dvm_sync.m`).

## Layout of the repository

| Folder      | Contents                                                         |
|-------------|------------------------------------------------------------------|
| rtl/        | RTL with `.f` file lists (`rtl/bh_hnf.f` is the shipped design)   |
| dv/         | testbench, reference model, unit tests, test lists and mutants    |
| doc/        | specification, design review, known issues                        |
| model/      | Murphi protocol and pipeline models (`make model`)                |
| formal/     | SymbiYosys proofs (`make formal`)                                 |
| syn/        | timing constraints and synthesis settings                         |
| include/    | C register header                                                 |
| tools/      | everything that names the simulator, synthesis, place-and-route and equivalence tools |

## Running

The test command is:

```
make ci
```

It runs `make lint` (Verilator -Wall and slang at full and reduced size, for bh_hnf and bh_dvm),
`make test` (every unit and top-level test list in `dv/tests/cases`, the DVM node's included),
`make elab` (no latch, combinational loop, undriven or multiply driven net, both top levels at
both sizes), `make coverage` (line and branch coverage and the test plan's cover points, under
Verilator), `make formal` (SymbiYosys proofs) and `make mutants` (the one-line faults of
`dv/mutants/mutants.tsv`, deliberate test bugs applied to a copy of the tree). Each of these
covers both top levels.

The targets below run outside CI.

| Target        | What it does                                                                 |
|---------------|------------------------------------------------------------------------------|
| `make synth`  | full-size synthesis and timing at the slow corner (`syn/README.rst`)          |
| `make pnr`    | reduced-size synthesis, place and route, and the check of both corners        |
| `make equiv`  | equivalence of the routed reduced-size netlist with the RTL                   |
| `make gls`    | gate-level runs of the reduced-size netlist: reset from X and one random test |
| `make sta`    | timing of the full-size slice netlist with wires from a placement (`syn/README.rst`) |
| `make soak`   | top-level random tests over many seeds, both sizes, two simulators            |
| `make model`  | Murphi protocol and pipeline models of the slice, and the DVM node's Sync model |

Each flow target other than `make sta` takes the slice by default and the DVM node with
`FLOW_TOP=bh_dvm`, for example `make pnr FLOW_TOP=bh_dvm`.

The simulator, synthesis and the other flow tools are named only in `tools/`, whose README lists
their versions and the step each runs.

## Measured results

The figures below are the targets of the requirements and what the named make target measured.
Missed targets and failing tests are listed in `doc/known_issues.rst`.

| Target                                                      | Goal            | Measured                         | Measured by |
|-------------------------------------------------------------|-----------------|----------------------------------|-------------|
| Accepted ReadShared to ReadNoSnp, filter miss, idle          | 6 cycles or less | 6 cycles from the RXREQ flit to MEM_TXREQFLITV, in sets with an invalid way, and 6 cycles at both sizes in full sets whose victim is in UC at one RN-F or in SC at two | `make test` (top_latency_idle, top_latency_victim, top_latency_victim_red) |
| Accepted ReadShared to forwarded snoop, single-owner hit, idle | 6 cycles or less | 6 cycles from the RXREQ flit to TXSNPFLITV | `make test` (top_latency_idle) |
| New request accepted, address-disjoint reads, memory latency 40, filter empty | 95% of cycles | 100% (four requesters) | `make test` (top_accept_rate_empty) |
| The same with every filter way valid                         | 95% of cycles   | 100%, 1.0 evicting reads completed per cycle | `make test` (top_accept_rate_full_filter) |
| Retried request granted a P-credit at the saturation load    | 1,024 cycles    | 266 cycles worst, 262 for QoS 0 under a storm | `make test` (top_retry_bound, top_retry_storm) |
| Full-size synthesis at 320 MHz, slow corner                  | no negative slack | +139.1 ps worst, no failing endpoint, +33 ps by the layout estimate, 521,502 cells | `make synth` |
| The same netlist with wires from a placement                 | no negative slack | missed: -1,037.9 ps worst, 1,005 failing endpoints, from rst_n into the filter RAMs, from paddr into the error log and from the filter RAMs into the tracker's stage 4 (`doc/known_issues.rst`) | `make sta` |
| Reduced-size place and route at 320 MHz, WC and BC corners   | routed, no DRC, no negative slack | routed, 0 DRC; setup +719 and +1,630 ps, hold +29.1 and +8.0 ps | `make pnr` |
| Routed reduced-size netlist against the RTL                   | equal           | equal                            | `make equiv` |
| Gate-level runs of the reduced-size netlist                  | known outputs after reset from X, random test passes | 25 control outputs known in 284 samples, seed 11 passed (2,703 requests) | `make gls` |
| Line and branch coverage of the RTL                          | 90%             | 99.0% lines, 98.1% branches; 306 of 370 cover bins hit, 64 waived as impossible by the specification | `make coverage` |

The acceptance figures assume the partner rates of section 14.1 of the specification: the SN-F
takes a read and delivers two DAT flits per cycle, and each RN-F takes one DAT flit and sends one
RSP flit per cycle over both response channels. The latency is counted from the cycle of the
RXREQ flit, and the flit leaves one cycle later than the plan of the architecture, which has
it in cycle 5 (`doc/known_issues.rst`). The protocol and pipeline models run with `make model`
(outside CI), and the proofs with `make formal`.

## Release notes

The tree after release 1.1.1 changes the slice only, and VERSION still reads 0x00010101.

- A ReadShared, ReadClean or ReadUnique that takes a valid victim reads memory through the home
  beside its back-invalidation, so its ReadNoSnp leaves in cycle 6 on an idle slice
  (specification section 5.10). The data buffer has a second allocation and a second release
  port for it.
- A DMT ReadNoSnp, a forwarding snoop, a CompData or a Comp waits until the request's filter
  write is queued, except the flit that the stage 4 bypass sends, whose write is picked first
  (specification section 5.2).
- The slice was synthesized, timed, laid out at reduced size, checked for equivalence and run at
  gate level again on this RTL (`syn/README.rst`).

Release 1.1.1 (VERSION reads 0x00010101 in both blocks) repairs faults found in release 1.1 and
adds no feature.

- DVM node: a Sync broadcast also reaches every connected node that owes a Sync answer, whatever
  its ENABLE bit (datasheet section 7.3). A Sync therefore no longer completes while a node whose
  ENABLE bit was cleared still holds an operation that it answered unfinished. The ENABLE
  obligation of section 6.2 is withdrawn.
  SYSCOACK falls only once the node has been out of the connected vector for two cycles.
- DVM datasheet: the Comp of a Sync promises that the operations it covers are finished at every
  target other than the Sync's own requester, and the own-Sync obligation is withdrawn. Grant
  spacing at the port, the start of the grant round robins, the condition of the Sync grouping
  figure and the cycles that count for TXSNP busy are stated.
- Slice: a failing exclusive CleanUnique that misses allocates no filter way and starts no
  back-invalidation. A WriteUniquePtl whose bytes cover the line, its own or together with
  snooped bytes, is written with WriteNoSnpFull, and the write-data event of the data buffer now
  reaches the tracker one cycle later. Write data to the SN-F carries HomeNID zero. Every line
  of the data buffer computes its own poison, which takes the requester's RXDAT head off the
  buffer's poison path.
- Specification: a link credit can be used from the cycle after its LCRDV, a partner raises
  LINKACTIVEREQ again only from STOP, and grant spacing and the round robins are stated as in the
  datasheet.
- Checkers: the link checker takes a credit given with a TX flit after that flit, and no checker
  compares values across a reset edge. New tests cover both, at the unit and at both top levels.
- Flow: `make sta` times the full-size slice netlist with wires from a placement.

Release 1.1 (VERSION 0x00010100) signed off the DVM node as the slice was signed off, and carried
the slice of release 1.0.1 with no change to its logic: coverage, proofs and mutants of the node,
its full-size synthesis, layout, equivalence and gate-level runs, its first soak, and flow targets
that take `FLOW_TOP=bh_dvm`.

For release 1.1.1 `.ci/run` was run on a clean clone with an empty HOME (commit c21afa6, whose
later commits change documents only) and passed in 1,735 seconds while the layout runs went on
beside it: lint, test (349 passed, 0 failed, no known failure), elab, coverage (the slice 98.8%
lines and 97.2% branches with 297 of 361 bins hit and 64 waived, the DVM node 100% of 635 lines
and 283 branches with 175 of 175 bins), formal (all proofs and covers passed) and mutants (41 of
44 rows killed, 3 waived as proved equivalent). `make synth`, `make pnr`, `make equiv` and
`make gls` were run for both top levels on the RTL of this release, and `make sta` for the
slice, as `syn/README.rst` records. The slice's soak ran 1,643 simulator runs on this
release with no failure, and the node's soak list ran twice (`dv/soak/README.rst`,
`dv/dvm/README.rst`).

Release 1.0.1 of the slice (VERSION 0x00010001) closed the sign-off gaps of release 1.0 and added
the DVM node as a second top level. A merged ReadShared, ReadClean, ReadOnce or ReadUnique over
UDP data whose memory read returns NDERR writes only the snooped bytes, the data buffer's
write-data queue holds one job per data line, and full-size synthesis meets the clock by the
path report and the layout estimate.
