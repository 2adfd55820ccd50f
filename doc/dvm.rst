============================
Bhavnagar DVM Node Datasheet
============================

1 Design
========

The DVM node is the Miscellaneous Node (MN) of the mesh. It takes DVMOp
requests from every requester, broadcasts each operation as a pair of
SnpDVMOp snoops (P1 and P2) to every node of the DVM domain, collects one
SnpResp from each target and completes the requester with Comp. A Sync
completes only after every operation that the node accepted before it has
been answered by every target, so the Comp of a Sync tells software that those
invalidations are finished at every target other than the requester of the
Sync. The node keeps no copy of any TLB and reads no field of a message other
than its type.

The node is a second top level, bh_dvm, beside the HN-F slice in the same
repository. It uses the slice's mesh protocol, flit layouts, link rules,
P-credit ledger rules and register conventions, which the Bhavnagar-HNF
Interface Specification fixes. The flows follow the AMBA CHI overview article
(Japanese), section "DVM: delivering TLB invalidation to the whole system".
The chip places one node, on its own mesh crosspoint. It claims compliance
with no public standard.

The node is built from six units. Each owns the state listed below.

==========================  ====================================================
Unit                        State
==========================  ====================================================
link layer                  RXREQ, RXRSP and RXDAT buffers, TXRSP and TXSNP
                            credits, FLITPEND, the two LINKACTIVE pairs
domain                      one SYSCOREQ/SYSCOACK handshake per NodeID, the
                            enable mask, the member vector
admission and retry         DVMOp decode and legality, entry count, RetryAck,
                            the P-credit ledger, PCrdGrant, PCrdReturn
operation table             DVM_ENTRIES entries indexed by DBID, DBIDResp and
                            Comp on TXRSP, per-requester sticky error bits
broadcast and Sync unit     broadcast queue, target walker, snoop contexts,
                            the open Sync group and the Sync barrier
registers                   APB, identification, control, status, enable mask,
                            counters, error log and interrupt
==========================  ====================================================

1.1 Parameters
--------------

One parameter sizes the node. The full size is the product, and the reduced
size is the place-and-route configuration.

=============  ======  =======  ====================================================
Parameter      Full    Reduced  Meaning
=============  ======  =======  ====================================================
DVM_ENTRIES    32      8        operation entries, one snoop context each
=============  ======  =======  ====================================================

The following figures derive from it or are fixed.

==================================  ======  =======  ============================
Figure                              Full    Reduced  Rule
==================================  ======  =======  ============================
snoop contexts                      33      9        DVM_ENTRIES + 1
Sync context (snoop TxnID)          32      8        DVM_ENTRIES
NodeIDs covered (DVM_NODES)         128     128      2^7
P-credit types                      1       1        type 0
==================================  ======  =======  ============================

1.2 Straps
----------

Two inputs give the identity of the node and of its partners. They must be
stable whenever rst_n is high.

============  =====  ===========================================================
Strap         Width  Meaning
============  =====  ===========================================================
node_id       7      NodeID of the node (M below)
rn_strap      128    bit n set when NodeID n is an RN-F or an RN-D
============  =====  ===========================================================

Only a NodeID with its rn_strap bit set can become a member of the DVM domain
(section 6). The bit of node_id itself must be clear. Any NodeID may issue a
DVMOp, whether or not its strap bit is set.

1.3 Clock and reset
-------------------

The node has one clock, clk, the 320 MHz mesh clock (3.125 ns), and one reset,
rst_n, which is synchronous and active low. Every input is sampled and every
output is driven on the rising edge of clk, and every output comes straight
from a register. Section 12 gives what a reset does.

2 Ports
=======

2.1 Mesh port
-------------

The mesh port has one RX link with the RXREQ, RXRSP and RXDAT channels and one
TX link with the TXRSP and TXSNP channels. Its signals are listed below. The
flit widths are those of the slice.

=================  ===  =====  ==============================================
Signal             Dir  Width  Description
=================  ===  =====  ==============================================
rx_linkactivereq   in   1      partner requests the RX link
rx_linkactiveack   out  1      node acknowledges the RX link
tx_linkactivereq   out  1      node requests the TX link
tx_linkactiveack   in   1      partner acknowledges the TX link
txsactive          out  1      high while the node is out of reset
rxsactive          in   1      ignored
rxreq_flitpend     in   1      ignored
rxreq_flitv        in   1      request flit valid
rxreq_flit         in   128    REQ flit
rxreq_lcrdv        out  1      one REQ link credit
rxrsp_flitpend     in   1      ignored
rxrsp_flitv        in   1      response flit valid
rxrsp_flit         in   59     RSP flit
rxrsp_lcrdv        out  1      one RSP link credit
rxdat_flitpend     in   1      ignored
rxdat_flitv        in   1      data flit valid
rxdat_flit         in   387    DAT flit
rxdat_lcrdv        out  1      one DAT link credit
txrsp_flitpend     out  1      high in the cycle before every txrsp_flitv
txrsp_flitv        out  1      response flit valid
txrsp_flit         out  59     RSP flit
txrsp_lcrdv        in   1      one RSP link credit from the partner
txsnp_flitpend     out  1      high in the cycle before every txsnp_flitv
txsnp_flitv        out  1      snoop flit valid
txsnp_flit         out  108    SNP flit
txsnp_lcrdv        in   1      one SNP link credit from the partner
=================  ===  =====  ==============================================

2.2 System coherency interface
------------------------------

Each NodeID has one SYSCOREQ and SYSCOACK pair, carried as two 128-bit
vectors in which bit n belongs to NodeID n (section 6).

=========  ===  =====  ===========================================================
Signal     Dir  Width  Description
=========  ===  =====  ===========================================================
syscoreq   in   128    bit n: NodeID n asks to join the DVM domain
syscoack   out  128    bit n: NodeID n is connected, and receives snoops of every
                       broadcast that captures it
=========  ===  =====  ===========================================================

2.3 APB and interrupt
---------------------

Registers are reached over APB with a 12-bit byte address and 32-bit data, as
in the slice. The signals are listed below.

=========  ===  =====  =====================================================
Signal     Dir  Width  Description
=========  ===  =====  =====================================================
psel       in   1      slave select
penable    in   1      access phase
pwrite     in   1      write when high
paddr      in   12     byte address
pwdata     in   32     write data
prdata     out  32     read data, valid while pready is high in a read
pready     out  1      access phase complete
pslverr    out  1      high with pready for an access to an unmapped address
irq        out  1      level interrupt, high while an enabled error is pending
=========  ===  =====  =====================================================

3 Flits
=======

3.1 Opcodes
-----------

The node uses the flit layouts of the Bhavnagar-HNF Interface Specification,
section 3, and the opcodes below, which that section lists with every other
opcode of the mesh.

=========  ======  =================  ============================================
Channel    Value   Opcode             Use at the node
=========  ======  =================  ============================================
REQ        0x14    DVMOp              received, part 1 in Addr
REQ        0x05    PCrdReturn         received
RSP        0x06    DBIDResp           sent, DBID the entry index
RSP        0x04    Comp               sent, completes an operation
RSP        0x03    RetryAck           sent
RSP        0x07    PCrdGrant          sent
RSP        0x01    SnpResp            received from a target
DAT        0x3     NonCopyBackWrData  received, part 2 in bytes 0 to 7
SNP        0x0D    SnpDVMOp P1        sent, part 1 in Addr
SNP        0x0E    SnpDVMOp P2        sent, part 2 in Addr
=========  ======  =================  ============================================

Every other REQ opcode except LCrdReturn is an unsupported opcode. An RSP
opcode other than SnpResp and LCrdReturn, and a DAT opcode other than
NonCopyBackWrData and LCrdReturn, names nothing that the node waits for
(section 10).

3.2 Field use
-------------

In the tables below R is the requester, T its TxnID, M is node_id, D is the
index of the entry that serves the operation, O is a target and C is a snoop
context: D for a non-sync operation and DVM_ENTRIES for the Sync broadcast.
Every flit that the node sends carries SrcID M, except LCrdReturn, whose
fields other than the opcode are zero. Fields that a message does not
list are zero when the node sends them and are ignored when it receives them,
TgtID included.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 8 52

   * - Message
     - Path
     - TgtID
     - TxnID
     - Other fields
   * - DVMOp
     - R to M
     - M
     - T
     - QoS, Opcode 0x14, Size 3 (8 bytes), Addr part 1, AllowRetry, PCrdType
       0 on a resend, Excl 0
   * - RetryAck
     - M to R
     - R
     - T
     - QoS of the request, PCrdType 0
   * - PCrdGrant
     - M to R
     - R
     - 0
     - QoS of the ledger record, PCrdType 0
   * - PCrdReturn
     - R to M
     - M
     - any
     - PCrdType 0
   * - DBIDResp
     - M to R
     - R
     - T
     - QoS of the request, DBID D, Resp 0, RespErr OK
   * - NonCopyBackWrData (one flit)
     - R to M
     - M
     - D
     - DataID 0b00, BE 0x000000FF, Data[51:0] part 2, Data[63:52] zero,
       DataCheck on every byte, Poison bit 0
   * - SnpDVMOp P1
     - M to O
     - O
     - C
     - QoS of the operation, Opcode 0x0D, Addr part 1
   * - SnpDVMOp P2
     - M to O
     - O
     - C
     - QoS of the operation, Opcode 0x0E, Addr part 2
   * - SnpResp
     - O to M
     - M
     - C
     - Resp I, RespErr
   * - Comp
     - M to R
     - R
     - T
     - QoS of the request, DBID D (0 for a bad request), Resp I, RespErr OK
       or NDERR

The node checks the payload flit as follows. DataCheck is checked on bytes 0
to 7 and Poison on bit 0, whatever BE holds. Bytes 8 to 31, Data[63:52],
DataID, BE, Resp and RespErr of the payload are ignored. The requester must
still send the values of the table.

The QoS of a Sync broadcast is the highest QoS among the Syncs of its group.
The Resp of a SnpResp is ignored.

3.3 DVM message
---------------

A DVM message is two parts of 52 bits. Part 1 travels in the Addr field of the
DVMOp and of P1, and part 2 in Data[51:0] of the payload and in the Addr field
of P2, unchanged. The node reads only the type field. The other fields are
fixed here for the requester and target models, which follow the message
fields of the AMBA CHI overview article (Japanese), section "DVM: delivering
TLB invalidation to the whole system".

The fields of part 1 are listed below (bh_pkg DVM_P1_*).

===========  =======  ==========================================================
Field        Bits     Meaning
===========  =======  ==========================================================
Type         [2:0]    operation type, table below
EL           [4:3]    exception level of the invalidation
Security     [6:5]    security state
VMIDValid    [7]      VMID is valid
VMID         [23:8]   virtual machine ID
ASIDValid    [24]     ASID is valid
ASID         [40:25]  address space ID
Stage        [42:41]  translation stage
Leaf         [43]     leaf entries only
Range        [44]     range operation
AddrValid    [45]     part 2 holds an address
Scale        [47:46]  range scale
Num          [51:48]  range count
===========  =======  ==========================================================

Part 2 holds bits [63:12] of the virtual or intermediate address in its bits
[51:0] (bh_pkg DVM_P2_ADDR_LSB is 12).

The operation types are listed below. Types 5 to 7 are illegal.

=====  ======  ================================================
Value  Type    Operation
=====  ======  ================================================
0      TLBI    TLB invalidate
1      BPI     branch predictor invalidate
2      PICI    physical instruction cache invalidate
3      VICI    virtual instruction cache invalidate
4      Sync    synchronization
=====  ======  ================================================

The Sync broadcast carries a message of its own, not one from a requester.
Its part 1 holds type Sync with every other field zero (P1 Addr 0x4), and its
part 2 is zero.

4 Link layer
============

The link layer follows the Bhavnagar-HNF Interface Specification, section 4,
for credits, FLITPEND, link activation, deactivation through CTRL.TX_DEACT,
LCrdReturn and the link errors. The RX buffer depths are 15 on RXREQ and 8 on
RXRSP and RXDAT. RSP and DAT flits always drain, because no answer and no
payload waits on anything in the node. The first RXREQ credit follows one
cycle after RX_LINKACTIVEACK rises.

While the TX link is not in RUN, broadcasts and responses wait. A P2 is the
next SNP flit after its P1. It leaves in the cycle after P1 unless TXSNP holds
no credit or the TX link leaves RUN, and it then leaves first once the channel
can send again.

5 Operations
============

5.1 Non-sync operation
----------------------

A non-sync operation (TLBI, BPI, PICI or VICI) runs as follows.

1. R sends DVMOp with TxnID T. The type in part 1 tells the node at once that
   the operation is not a Sync.
2. The node allocates entry D and sends DBIDResp with DBID D, or RetryAck when
   it cannot accept the request (section 8).
3. R sends one NonCopyBackWrData flit with TxnID D, carrying part 2.
4. The node takes the members of the domain other than R as the targets. With
   no target the operation completes now (section 5.4). Otherwise it joins the
   broadcast queue, which is served in order of payload arrival.
5. When the operation reaches the head of the queue, the broadcast captures
   the member vector again, leaves R out, and sends P1 and then P2 to each
   target in ascending NodeID order, with TxnID D.
6. Each target answers once with SnpResp and TxnID D.
7. When every captured target has answered, the node sends Comp to R and the
   entry is free.

A broadcast to K targets takes 2K TXSNP flits. Broadcasts leave one after
another in queue order and keep TXSNP busy (section 13). DBIDResp, Comp,
RetryAck and PCrdGrant share TXRSP, which sends one flit per cycle, and never
wait on a broadcast.

5.2 Early Comp
--------------

With CTRL.EARLY_COMP set, a non-sync operation gets its Comp as soon as its
payload has arrived and passed its checks. The entry stays allocated until
every captured target has answered, and only then is it free. The Comp carries
RespErr OK. An error that a target reports later reaches the requester through
a Sync (section 7.4).

Each entry takes the value of CTRL.EARLY_COMP in the cycle in which its
payload arrives, and records when its Comp has been sent. A write to
CTRL.EARLY_COMP therefore changes only operations whose payload arrives after
the write. Each operation gets exactly one Comp. CTRL.EARLY_COMP has no effect
on a Sync.

5.3 Sync operation
------------------

A Sync is accepted and gets its payload like any other operation, and its
entry is marked as a Sync from allocation. With its payload in it joins the
open Sync group instead of the broadcast queue. Section 7 gives the barrier.

1. R sends DVMOp (type Sync), gets DBIDResp with DBID D and sends its payload.
2. The Sync joins the open group.
3. When no Sync broadcast is in flight, the group closes and takes its
   snapshot of the non-sync entries.
4. When every entry of the snapshot is free, the Sync broadcast joins the
   broadcast queue with context DVM_ENTRIES and the Sync message of
   section 3.3.
5. When every captured target has answered, every Sync of the group gets its
   own Comp, with its own TxnID and DBID, and frees its entry.

5.4 Operations and groups with no target
----------------------------------------

A non-sync operation whose requester is the only member, or that finds no
member at all, has no target. This is decided when its payload arrives. Such
an operation sends no snoop and gets its Comp at once, in either Comp mode,
and its entry is free with the Comp. An operation in the queue whose broadcast
captures no target when it starts completes in the same way at that point.

A Sync group whose broadcast captures no target completes when its barrier
clears, without a broadcast. It is not counted in SYNC_BCAST.

5.5 Requests that meet
----------------------

The outcome of every place where operations can meet is given below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Where operations meet
     - Outcome
   * - two non-sync operations from any requesters
     - No order. They are broadcast in order of payload arrival, and their
       answers and Comps come in any order. A target may finish them in any
       order.
   * - an entry index used again
     - An entry is free only after every target captured by its broadcast has
       answered and its Comp has been sent. A target answers only after
       holding both parts. No part or answer of an earlier use of an index can
       therefore still be in the mesh when it is used again, provided the
       partners keep the rules of section 9 and the reset contract of
       section 12.
   * - the Sync context used again
     - The next Sync group closes only after every answer to the previous
       Sync broadcast has arrived, so the same argument holds.
   * - payloads arriving in another order than their DVMOps
     - The snapshot holds every allocated non-sync entry, payload in or not,
       so a Sync whose payload overtakes an earlier operation's payload still
       waits for that operation.
   * - Syncs of several requesters
     - They share one group when they wait together, and one broadcast to
       every member serves them all. Their Comps leave in any order.
   * - a Sync and operations of other requesters
     - The Sync covers every operation allocated before its group closed,
       from any requester. Operations allocated later may be broadcast before
       or after the Sync broadcast. At the requester of the Sync, a covered
       operation of another requester may still be unfinished at the Comp
       (section 9.1). The Syncs of that operation's requester cover it there.
   * - a Sync allocated while its group is not yet closed, payload missing
     - The Sync is in no group until its payload arrives. It does not hold up
       the group that closes meanwhile, and it is not in that group's
       snapshot.
   * - SYSCOREQ falling during a broadcast
     - A broadcast that captured the node still sends it both parts and waits
       for its answer. SYSCOACK falls only afterwards (section 6.1).
   * - an ENABLE bit cleared during a broadcast
     - A broadcast that captured the node still sends it both parts and waits
       for its answer, and SYSCOACK is unaffected. Later non-sync broadcasts
       leave the node out. Later Sync broadcasts reach it while it owes a
       Sync answer (section 7.3).
   * - CTRL.EARLY_COMP written while operations are in flight
     - Each entry keeps the value taken when its payload arrived (section 5.2).
   * - DBIDResp, Comp and PCrdGrant at one requester
     - A requester may get the Comp of an operation before it sees the
       DBIDResp of a later one, and PCrdGrant before or after the RetryAck
       that made the credit owed. Requesters accept every order.
   * - an answer for a context that owes nothing to its source
     - Logged (ERR_STRAY_SNP_RESP) and dropped. It does not count as an
       answer of any later use of the context.
   * - answers, payloads and requests crossing a reset of the node
     - Every operation is lost. The partners drop their own state of it under
       the contract of section 12, so no flit of it reaches the node after
       the reset. One that does is handled as section 12 states.
   * - a target leaving the domain with operations in hand
     - It finishes them before it drops SYSCOREQ, and answers later pairs
       only after finishing them (section 9.2). It owes no Sync answer once
       SYSCOREQ is sampled low, and a Sync broadcast that leaves it out still
       covers them.

6 DVM domain
============

The domain is set by the system coherency interface, as the AMBA CHI overview
article (Japanese), section "Low-power control and the link handshake",
describes. Each NodeID with its rn_strap bit set has a four-phase SYSCOREQ and
SYSCOACK handshake. The SYSCOREQ of a NodeID outside the strap is ignored, and
its SYSCOACK stays low.

6.1 Handshake
-------------

The handshake of one NodeID has four states.

=============  =========  =======  ==============================================
State          SYSCOACK   Member   Leaves when
=============  =========  =======  ==============================================
OFF            0          no       SYSCOREQ is sampled high
CONNECT        0          no       SYSCOACK rises
ON             1          yes      SYSCOREQ is sampled low
DISCONNECT     1          no       SYSCOACK falls
=============  =========  =======  ==============================================

The rules are as follows.

* SYSCOACK rises one to three cycles after the first cycle in which the node
  samples SYSCOREQ high in OFF. The node then moves to ON if SYSCOREQ is still
  high and to DISCONNECT if it has fallen meanwhile.
* In ON the node is connected, and it is a member while its ENABLE bit is
  set (section 6.2).
* When SYSCOREQ is sampled low in ON, the node leaves the connected and
  member vectors at once (DISCONNECT). SYSCOACK falls once the node has been
  out of the connected vector for two cycles and no broadcast that captured it
  still owes it a part or waits for its answer. It falls no later than five
  cycles after the later of the SYSCOREQ fall and the arrival of the last
  answer owed by that node.
* A SYSCOREQ that rises again in DISCONNECT is held. SYSCOACK still falls and
  then rises again as from OFF.
* ENABLE does not take part in the handshake. SYSCOACK rises and falls for a
  NodeID whose ENABLE bit is clear.

After reset every NodeID is in OFF with SYSCOACK low. A SYSCOREQ that is high
when reset ends is answered as a new request.

6.2 Membership and capture
--------------------------

NodeID n is connected while it is in ON and its rn_strap bit is set,
whatever its ENABLE bit. It is a member while it is connected and its bit of
ENABLE0 to ENABLE3 is set. MEMBER0 to MEMBER3 show the member vector. A
change of SYSCOREQ, SYSCOACK or ENABLE reaches the connected and member
vectors within two cycles.

Each broadcast captures its targets once, when it starts, and walks that copy.
A non-sync broadcast captures the members. A Sync broadcast captures the
members and every connected node that owes a Sync answer (section 7.3). Each
context keeps the set of captured targets that still owe an answer. The
capture falls no earlier than the arrival of the payload (for a Sync
broadcast, the clearing of its barrier) and no later than the cycle before
the first SnpDVMOp FLITV of the broadcast. A node whose membership,
connection and owed Sync answer stay the same from two cycles before that
interval to its end is captured exactly when its broadcast's rule names it.
For a node where one of them changes in that time the outcome is free, but
the node receives both parts or neither, and SYSCOACK stays high until an
answer that it owes has arrived.

Clearing the ENABLE bit of a node stops the non-sync broadcasts that start
after the write has reached the member vector. The node still receives the
pairs of broadcasts that captured it before, and the pairs of Sync broadcasts
while it owes a Sync answer. Software may clear or set an ENABLE bit at any
time.

A node is never sent a snoop while its SYSCOACK is low. It is never sent the
snoop of a non-sync broadcast that started while it was not a member, nor the
snoop of a Sync broadcast that started while it was neither a member nor a
connected node that owed a Sync answer.

7 Sync barrier
==============

7.1 Groups
----------

A Sync whose payload has arrived joins the open group. The group closes in a
cycle in which it holds at least one Sync and no Sync broadcast is in flight.
A Sync broadcast is in flight from the close of its group until every Sync of
the group has had its Comp. Syncs whose payload arrives while a Sync broadcast
is in flight join the next group, so any number of Syncs that wait together
cost one broadcast. STATUS.SYNC_OPEN shows that the open group holds a Sync,
and STATUS.SYNC_BCAST that a Sync broadcast is in flight.

7.2 Snapshot and barrier
------------------------

When a group closes, it takes a snapshot of every allocated entry that holds a
non-sync operation, whether or not its payload has arrived, whether or not
its broadcast has started, and whether or not an early Comp has been sent. A
snapshot bit clears when that operation frees its entry, and never on a later
use of the index. An entry allocated in the cycle of the close may or may not
be in the snapshot.

The barrier clears when every snapshot bit is clear. The Sync broadcast then
joins the broadcast queue behind the operations already in it. It never
enters the queue before its barrier clears.

7.3 Targets of a Sync broadcast
-------------------------------

The Sync broadcast goes to every node that is a member, or connected and
owing a Sync answer, when it starts (section 6.2). When every Sync of the
group comes from one requester, that requester is left out. When the group
holds Syncs of two or more requesters, no node is left out.

NodeID n owes a Sync answer from the cycle after the node takes a SnpResp from
n that a non-sync context (TxnID below DVM_ENTRIES) owed. It owes one until
either of the following happens:

* The node takes n's SnpResp to a Sync broadcast that captured n after n's
  last such non-sync answer. A non-sync answer taken in the cycle of that
  capture, or later, keeps n owing.
* n stops being connected, that is, SYSCOREQ is sampled low in ON.

A non-sync answer taken while n is not connected does not make n owe a Sync
answer. A node whose ENABLE bit is clear therefore still receives the Sync
pairs that cover every non-sync operation it has answered.

7.4 Errors reported by a Sync
-----------------------------

The Comp of every Sync of a group carries NDERR when a target answers the Sync
broadcast with RespErr other than OK, and the Comp of a Sync whose own payload
failed its checks carries NDERR (section 10).

The node keeps one sticky error bit per requester NodeID. It is set when a
non-sync operation of that requester frees its entry after an early Comp and
one of its answers carried RespErr other than OK. An operation that frees
while the barrier of a group is pending and is not in that group's snapshot
sets the bit only when that barrier clears. When the barrier of a group
clears, the group samples the bits of the requesters of its Syncs and clears
them. Every Sync of a requester whose bit was set completes with NDERR. An
error is thus reported by the first Sync of that requester whose group covers
the operation, and never by a Sync that does not cover it.

7.5 Why the barrier holds
-------------------------

Let Y be a non-sync operation of requester R, and S a Sync of R sent after R
had the DBIDResp of Y. The argument runs as follows.

1. Y is allocated before S is sent, so Y is allocated before S is allocated
   and before S joins a group. Y is therefore in the snapshot of S's group, or
   freed before it closed.
2. The Sync broadcast joins the queue only after every snapshot entry is free,
   and an entry is free only after every captured target has answered it. A
   target answers only after holding both parts of Y.
3. Every target of Y therefore held both parts of Y before it received
   either part of the Sync. By the target rule of section 9.2 it finishes Y
   before it answers the Sync.
4. S gets Comp only after every target of the Sync broadcast has answered.
   A target of Y that is still connected either owes a Sync answer, so the
   Sync broadcast captures it unless it is the requester left out
   (section 7.3), or it has answered a Sync pair captured after its answer to
   Y and so finished Y first. A target of Y that has left the domain
   meanwhile finished Y before it dropped SYSCOREQ, or before it answered Y
   (section 9.2).

This holds with early Comp and with a Sync sent before the Comp of Y. The
barrier waits only on answers that targets give without waiting on anything,
so it cannot deadlock.

The same steps hold for an operation of another requester that is allocated
before the group of S closes, at every target of it other than R. The Sync
broadcast leaves R out when the group holds Syncs of R only (section 7.3).

8 Retry
=======

Request Retry follows the Bhavnagar-HNF Interface Specification, section 8,
with one pool and one credit type.

8.1 Acceptance
--------------

The DVM_ENTRIES entries form one pool with PCrdType 0. Syncs and non-sync
operations take entries from it alike. A legal DVMOp with AllowRetry 1 is
accepted when an entry is neither in use nor promised to a granted credit and
no credit is owed to any requester. Otherwise the node answers RetryAck with
PCrdType 0 and owes R one credit.

A DVMOp with AllowRetry 0 consumes a credit granted to R and takes its
promised entry. The PCrdType field is ignored. With no grant on record it is
logged (ERR_NO_GRANT), answered with Comp and NDERR, and not held.

PCrdReturn gives one granted credit back and releases the promised entry. A
PCrdReturn with no credit granted to R, or with PCrdType other than 0, is
logged (ERR_STRAY_PCRD) and dropped.

Legality is checked before room, so a bad request is never retried. A bad
DVMOp with AllowRetry 0 uses up a credit granted to R if there is one.

8.2 Ledger and grants
---------------------

The ledger keeps one record per NodeID (128 records) with an owed count, a
granted count, the highest QoS among the requests retried since the record
last became owed, and an age. The age counts cycles from the moment the
record first owes a credit and clears when its owed count is zero. A record is
aged when its age has reached AGING.THRESHOLD (256 after reset).

Whenever an entry is free and unpromised and a credit is owed, the node grants
one. Aged records are served first, round-robin by NodeID, one credit per
record per turn, and stay aged until their owed count drains. With no aged
record the highest QoS wins and ties go round-robin. Both round-robin orders
start after the NodeID last granted, whether that grant was aged or not. A
grant sends PCrdGrant, moves one credit from owed to granted and promises one
entry. The node grants at most one credit every two cycles, and a PCrdGrant
that waits for TXRSP can leave in the cycle after another.

8.3 Grant bound
---------------

Every retried DVMOp is granted a credit within 1,024 cycles of its RetryAck,
whatever its QoS, at the saturation load below. The bound is the aging
threshold plus the grants that can come ahead of the request once it is aged,
counted in entry lifetimes::

  bound = AGING.THRESHOLD + ceil(G / DVM_ENTRIES) x L + P

Here G is the number of grants that can precede the request after it is aged,
L the longest entry lifetime from a grant until the entry is free again, and P
the delay of the grant pipeline and TXRSP. At saturation every entry is freed
and granted again at least once in every L cycles, so at least DVM_ENTRIES
grants are made in every L cycles.

The saturation load is the following, at full size with AGING.THRESHOLD 256
and CTRL.EARLY_COMP clear.

* Eight requesters (NodeIDs 0 to 7, all in rn_strap) each keep 8 non-sync
  DVMOps outstanding with AllowRetry set, 64 in all against 32 entries.
* QoS is drawn from 0 to 15 for each request, except that NodeID 0 always
  uses QoS 0.
* NodeIDs 0 to 3 hold SYSCOREQ high and ENABLE is at its reset value, so an
  operation has 3 targets when its requester is a member and 4 otherwise.
* The mesh delays every flit by 1 to 8 cycles, drawn uniformly, and may
  reorder flits. Requesters send the payload within 4 cycles of DBIDResp and
  resend within 8 cycles of a PCrdGrant. Targets answer 4 to 20 cycles after
  they hold both parts. Link credits return within 8 cycles.

The longest entry lifetime at this load is summed below.

===============================================================  ======
Step                                                             Cycles
===============================================================  ======
PCrdGrant through the mesh                                       8
resend                                                           8
DVMOp through the mesh                                           8
DVMOp to DBIDResp                                                3
DBIDResp through the mesh, payload sent, payload through mesh    20
payload to the first P1 with an empty queue                      4
wait behind at most 31 broadcasts of at most 8 TXSNP flits       248
own broadcast                                                    8
P2 through the mesh, answer, SnpResp through the mesh            36
last SnpResp to Comp and free entry                              3
L                                                                346
===============================================================  ======

The bound then follows from these steps.

1. Aged records are served in turns of at most 8 grants, one per requester.
   A requester owes at most 8 credits and spends them oldest first, so an
   aged request is granted within 8 turns, G = 64 grants.
2. The record of a retried request is aged at most 256 cycles after the
   retry.
3. ceil(64 / 32) x 346 = 692 cycles cover those grants, and P is 8 cycles.

The worst grant latency is therefore 256 + 692 + 8 = 956 cycles, within the
1,024-cycle target. In steady state the broadcasts average 7 TXSNP flits, the
grant rate is about 1/7 per cycle, and 64 grants take about 448 cycles, so a
test should see about 256 + 448 + 8 = 712 cycles at worst. More targets per
operation lower the grant rate in proportion. With 15 targets, for example,
the same formula exceeds the target, and no bound is claimed.

9 Partner obligations
=====================

The node relies on the rules below. The testbench models follow them, and a
violation leaves the behaviour of the node undefined unless section 10 gives
an action.

9.1 Requesters
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Topic
     - Obligation
   * - Sync order
     - A requester sends a Sync only after every earlier DVMOp of its own
       (same NodeID, either logical processor) has had its DBIDResp. A
       DVMOp that was retried and not yet resent and accepted has not. A
       Sync sent earlier may not cover that operation.
   * - payload
     - Exactly one NonCopyBackWrData per DBIDResp, with TxnID the DBID and the
       fields of section 3.2, sent without waiting on any other transaction.
   * - DVMOp fields
     - Size 3, Excl 0, Addr part 1. A Sync should have every field of part 1
       other than its type zero and a zero part 2. The node does not check
       this.
   * - completion
     - The Comp of a Sync means that every operation it covers is finished at
       every target other than the requester of the Sync. The Comp of a
       non-sync operation means only that its snoops were answered, or, with
       early Comp, that the node holds it.
   * - retry
     - Resend with AllowRetry 0 after a PCrdGrant, or give the credit back
       with PCrdReturn. Requesters accept PCrdGrant and RetryAck in either
       order.
   * - domain
     - A requester need not be a member to issue DVMOps. A member drops
       SYSCOREQ only when it no longer needs DVM snoops, and keeps answering
       until SYSCOACK falls.

9.2 Targets
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Topic
     - Obligation
   * - parts
     - Pair P1 and P2 by SrcID and TxnID. Accept P2 before P1, because the
       mesh can reorder them. Take SnpDVMOp flits without waiting on its own
       answers, for up to DVM_ENTRIES + 1 contexts of the node at once.
   * - non-sync answer
     - Exactly one SnpResp (Resp I) per pair, after holding both parts,
       without waiting on any other operation or Sync. It may answer before
       the invalidation is finished.
   * - Sync answer
     - Exactly one SnpResp per Sync pair, sent only after it has finished
       every non-sync operation whose both parts it held before it received
       the first part of the Sync, whichever part that is. A target may also
       wait for more, for example for what it holds when the second part
       arrives. Operations received later need not be finished first.
   * - errors
     - RespErr NDERR when the operation cannot be performed. The node reports
       it to the requester (section 10).
   * - leaving the domain
     - A target drops SYSCOREQ only after it has finished every non-sync
       operation that it holds. From then until SYSCOACK falls it still
       answers every pair that it receives, and it answers a non-sync pair
       only after finishing that operation. A Sync broadcast that starts
       after SYSCOREQ falls leaves the node out, so nothing else would wait
       for those operations.
   * - link
     - Credits returned within 8 cycles, as in the slice.

10 Errors
=========

Errors are reported in the response where one exists and logged in the error
registers (section 11) where the table says so. The error types are those of
the slice. Types 10 and 11 are used only by the node, and types 2, 7 and 8 are
never raised by it.

.. list-table::
   :header-rows: 1
   :widths: 5 22 33 15 25

   * - Type
     - Name
     - Cause
     - ERR_ADDR
     - Action
   * - 1
     - ERR_BAD_REQUEST
     - REQ opcode other than DVMOp and PCrdReturn, or a DVMOp with type 5 to
       7, Size other than 3 (8 bytes), or Excl set
     - Addr of the request
     - Comp with NDERR, no entry
   * - 3
     - ERR_NO_GRANT
     - DVMOp with AllowRetry 0 and no credit granted to its source
     - Addr of the request
     - Comp with NDERR, no entry
   * - 4
     - ERR_STRAY_PCRD
     - PCrdReturn with no credit granted, or PCrdType other than 0
     - Addr of the request
     - dropped
   * - 5
     - ERR_UNKNOWN_DBID
     - payload whose TxnID names no entry waiting for a payload from its
       SrcID, or an RSP or DAT opcode that the node never waits for
     - 0
     - dropped
   * - 6
     - ERR_REQ_DATA_CHECK
     - payload with Poison bit 0 set or a DataCheck mismatch on bytes 0 to 7
     - part 1 of the entry
     - A non-sync operation is not broadcast and gets Comp with NDERR at
       once. A Sync stays in its group, and its Comp carries NDERR.
   * - 9
     - ERR_LINK_PROTOCOL
     - flit on an RX channel with no credit outstanding, or a 16th credit on
       a TX channel
     - Addr of a REQ flit, else 0
     - flit or credit dropped
   * - 10
     - ERR_SNP_RESP_ERR
     - SnpResp with RespErr other than OK
     - part 1 of the context (0x4 for the Sync context)
     - Counted as an answer. The Comp of the operation carries NDERR, or,
       after an early Comp, the sticky bit of its requester is set when the
       entry frees. On the Sync context every Sync of the group gets NDERR.
   * - 11
     - ERR_STRAY_SNP_RESP
     - SnpResp whose TxnID is above DVM_ENTRIES, or whose context owes no
       answer to its SrcID
     - 0
     - dropped

The source NodeID logged is the SrcID of the offending flit, and 0 for an
excess credit. A payload that carries both Poison and a DataCheck mismatch is
one event. A bad request gets exactly one Comp with NDERR, Resp I, TxnID T
and DBID 0, and its requester sends no payload. Types 1 and 3 are checked in
that order, and only the first that fails is logged.

The node takes one flit on each of RXREQ, RXRSP and RXDAT per cycle, so
admission, answer collection and the payload path each raise at most one
event per cycle, beside the link events.

11 Registers
============

11.1 Access
-----------

APB access follows the Bhavnagar-HNF Interface Specification, section 12.1:
no wait state except for an access whose setup phase fell in reset, pslverr
with pready for an offset not listed (reads zero, writes nothing), writes to
read-only registers ignored without error, and unlisted bits read zero. The
registers are listed below.

==========  ============  ======  ============  ============================================
Offset      Register      Access  Reset         Content
==========  ============  ======  ============  ============================================
0x000       ID            RO      0x4244564D    block identifier ("BDVM")
0x004       VERSION       RO      0x00010101    release 1.1.1
0x008       CONFIG0       RO      parameters    entry and node counts
0x010       NODE_ID       RO      strap         node_id
0x020       CTRL          RW      0x00000000    early Comp and link control
0x024       AGING         RW      0x00000100    retry aging threshold
0x028       STATUS        RO      0x00000000    busy entries, Sync state, links
0x030       ERR_INFO      RO      0x00000000    error log
0x034       ERR_ADDR_LO   RO      0x00000000    ERR_ADDR bits [31:0]
0x038       ERR_ADDR_HI   RO      0x00000000    ERR_ADDR bits [51:32]
0x03C       ERR_CLEAR     WO      0x00000000    clears the error log
0x040       IRQ_ENABLE    RW      0x00000000    interrupt enable per error type
0x044       IRQ_STATUS    W1C     0x00000000    pending error per error type
0x048       ERR_COUNT     RO      0x00000000    number of logged errors
0x050       ENABLE0       RW      0xFFFFFFFF    enable mask, NodeIDs 0 to 31
0x054       ENABLE1       RW      0xFFFFFFFF    enable mask, NodeIDs 32 to 63
0x058       ENABLE2       RW      0xFFFFFFFF    enable mask, NodeIDs 64 to 95
0x05C       ENABLE3       RW      0xFFFFFFFF    enable mask, NodeIDs 96 to 127
0x060       MEMBER0       RO      0x00000000    members, NodeIDs 0 to 31
0x064       MEMBER1       RO      0x00000000    members, NodeIDs 32 to 63
0x068       MEMBER2       RO      0x00000000    members, NodeIDs 64 to 95
0x06C       MEMBER3       RO      0x00000000    members, NodeIDs 96 to 127
0x070       OP_COUNT      RO      0x00000000    non-sync operations completed
0x074       SYNC_COUNT    RO      0x00000000    Syncs completed
0x078       SYNC_BCAST    RO      0x00000000    Sync broadcasts started
==========  ============  ======  ============  ============================================

11.2 Fields
-----------

The fields of each register are listed below.

============  =======  =============  ======  =========  ========================================
Register      Bits     Field          Access  Reset      Meaning
============  =======  =============  ======  =========  ========================================
VERSION       [7:0]    PATCH          RO      1          patch release number
VERSION       [15:8]   MINOR          RO      1          minor release number
VERSION       [31:16]  MAJOR          RO      1          major release number
CONFIG0       [7:0]    ENTRIES        RO      param      DVM_ENTRIES, 32 at full size, 8 reduced
CONFIG0       [15:8]   NODES          RO      128        NodeIDs covered by the domain vectors
NODE_ID       [6:0]    NODE_ID        RO      strap      node_id
CTRL          [0]      EARLY_COMP     RW      0          Comp of a non-sync operation at payload
CTRL          [4]      TX_DEACT       RW      0          deactivate the TX link
AGING         [15:0]   THRESHOLD      RW      256        age at which a retry record is served first
STATUS        [7:0]    BUSY           RO      0          entries allocated
STATUS        [8]      SYNC_OPEN      RO      0          the open Sync group holds a Sync
STATUS        [9]      SYNC_BCAST     RO      0          a Sync broadcast is in flight (7.1)
STATUS        [12]     TX_RUN         RO      0          TX link in RUN
STATUS        [13]     RX_RUN         RO      0          RX link in RUN
ERR_INFO      [0]      VALID          RO      0          an error is logged
ERR_INFO      [1]      OVERFLOW       RO      0          a further error came while VALID was set
ERR_INFO      [7:4]    TYPE           RO      0          error type (section 10)
ERR_INFO      [14:8]   SOURCE         RO      0          source NodeID
ERR_ADDR_LO   [31:0]   ADDR_LO        RO      0          ERR_ADDR bits [31:0]
ERR_ADDR_HI   [19:0]   ADDR_HI        RO      0          ERR_ADDR bits [51:32]
ERR_CLEAR     [0]      CLEAR          WO      0          write 1 to clear the log, reads 0
IRQ_ENABLE    [15:0]   ENABLE         RW      0          bit t enables error type t
IRQ_STATUS    [15:0]   STATUS         W1C     0          bit t set by an error of type t
ERR_COUNT     [15:0]   COUNT          RO      0          logged errors, saturating at 0xFFFF
ENABLEk       [31:0]   ENABLE         RW      all ones   bit i enables NodeID 32k+i
MEMBERk       [31:0]   MEMBER         RO      0          bit i: NodeID 32k+i is a member (6.2)
OP_COUNT      [31:0]   COUNT          RO      0          non-sync entries freed, wraps
SYNC_COUNT    [31:0]   COUNT          RO      0          Sync Comps sent, wraps
SYNC_BCAST    [31:0]   COUNT          RO      0          Sync broadcasts started, wraps
============  =======  =============  ======  =========  ========================================

CONFIG0 reads 0x00008020 at full size and 0x00008008 at reduced size. An
ENABLE bit of a NodeID outside rn_strap can be written and read and has no
effect. OP_COUNT counts every non-sync operation whose entry frees, whatever
its RespErr. SYNC_BCAST counts the Sync broadcasts whose first SnpDVMOp has
left. The three counters wrap at 2^32 and are cleared only by reset.

11.3 Error log and interrupt
----------------------------

The error log, IRQ_STATUS, IRQ_ENABLE, irq and ERR_COUNT behave as in the
Bhavnagar-HNF Interface Specification, section 12.3. Of several events in one
cycle the one with the lowest type is captured, and between events of equal
type the first in the order link, RXREQ, RXRSP, RXDAT.

A write to CTRL.EARLY_COMP applies to every payload whose FLITV falls in the
access phase of the write or later, and not to one received earlier. A write to ENABLE applies as section 6.2 states, and a
change of AGING.THRESHOLD from the next cycle. CTRL.TX_DEACT behaves as
CTRL.REQ_TX_DEACT of the slice.

12 Reset
========

A reset of the node frees every entry and snoop context, empties the open
Sync group and the broadcast queue, clears the sticky error bits, the ledger
(owed and granted credits), the link credits and the counters, puts every
handshake in OFF with SYSCOACK low, and returns every register to its reset
value. Nothing of an operation survives.

The outputs behave as the slice's do at reset (the Bhavnagar-HNF Interface
Specification, section 13). The LCRDV, LINKACTIVEACK, LINKACTIVEREQ, FLITV,
FLITPEND, TXSACTIVE, SYSCOACK, pready, pslverr and irq outputs fall at the
first rising edge of clk that samples rst_n low and stay low while rst_n is
low, and prdata reads zero from that edge. The flit buses come from registers
without reset and hold their last value, or an unknown one after power-up,
until a flit is sent, so they are valid only with their FLITV. A flit, APB access or SYSCOREQ change presented in a cycle whose closing
edge samples rst_n low is ignored, so no port accepts a transfer while the
node is in reset. In the first cycle after reset every link is in STOP. A flit
presented in it finds no credit outstanding and is dropped and logged
(ERR_LINK_PROTOCOL), an APB access whose setup phase falls in it is taken,
and a SYSCOREQ sampled high in it starts a handshake. TXSACTIVE and TX
LINKACTIVEREQ rise in the next cycle. The first flit that a partner sends on
a credit given after reset is taken, in the first cycle that the credit
allows.

An answer or payload from before the reset could otherwise meet an index in
use again, and a target could pair an old part with a new one. The node is
therefore reset only together with the DVM state of every requester and
target, by a chip or DVM-domain reset. The partners must meet the contract
below.

=================  ===========================================================
Partner            Contract
=================  ===========================================================
link partners      Reset their link layers with the node, so that every link
                   starts in STOP with no credit held on either side.
requesters         Treat the reset as the loss of every DVMOp, P-credit and
                   owed retry outstanding to the node, Syncs included, and
                   send no payload for a DBID given before it. A Sync lost in
                   the reset guarantees nothing.
targets            Discard every part held from the node and send no answer
                   to a snoop received before the reset. Treat SYSCOACK as
                   low. A SYSCOREQ held high across the reset is answered as
                   a new request (section 6.1).
=================  ===========================================================

An answer from before the reset that still reaches the node is logged as
ERR_STRAY_SNP_RESP and dropped when its context owes nothing to its source.
When a new broadcast in the same context owes that source an answer, the stale
answer is taken in its place, which the contract exists to prevent.

13 Performance targets
======================

The targets below are measured at full size with the links in RUN, link
credits returned within 8 cycles and nothing else in flight, from the cycle of
the input flit's FLITV (cycle 0). FLITPEND of each output is high one cycle
before its FLITV.

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Path
     - Output FLITV by
     - Conditions
   * - DVMOp to DBIDResp, RetryAck, or Comp of a bad request
     - cycle 3
     - an entry free, or none for RetryAck
   * - payload to the first P1
     - cycle 4
     - broadcast queue empty, at least one target
   * - payload to the Comp of an operation with no target, an early Comp,
       or the Comp after a payload error
     - cycle 4
     -
   * - last SnpResp to Comp
     - cycle 3
     - every Comp of a Sync group one per cycle after the first
   * - TXSNP busy
     - 95% of cycles
     - cycles in which TXSNP holds a credit and some non-sync operation that
       is broadcast had its payload in an earlier cycle and has not yet sent
       its last SnpDVMOp. Eight members each keep up to four non-sync
       operations outstanding, with no mesh delay, payloads sent at once and
       answers within 8 cycles.
   * - Sync grouping
     - two broadcasts
     - at most DVM_ENTRIES Syncs from different requesters sent together,
       every entry free before, every payload in before the first Sync
       broadcast completes
   * - retry grant bound
     - 1,024 cycles
     - the saturation load of section 8.3

A figure of 64 Syncs from 64 requesters in at most two Sync broadcasts cannot
hold at 32 entries, because only 32 Syncs can be allocated at once. The first
group closes as soon as one payload is in, the next group closes the moment
the first completes, and Syncs granted after a retry wait for a third group.
With no more Syncs than entries, and every payload in before the first Sync
broadcast completes, the first group and the one waiting behind it hold every
Sync, so two broadcasts suffice. A payload that arrives later joins a third
group.

14 Protocol model
=================

The Sync rule was model-checked in Murphi before the RTL was written. The
model holds two entries and the Sync context, two requesters with one
non-sync operation and one Sync each, and two targets that join and leave the
domain through SYSCOREQ and SYSCOACK at any time. Payloads, SnpDVMOp pairs
and SnpResps are delivered in any order. Requests are retried and resent
with granted credits, grants go to any owed requester, and each entry latches
either value of CTRL.EARLY_COMP. Every message that a state does not expect
is an error.

The model checks that the Comp of a Sync reaches its requester only after
every operation that it covers has been performed by every target that
operation's broadcast captured, that each target answers each context once,
that no pair reaches a target whose SYSCOACK is low, and that the node can
always return to idle without deadlock. It passes with 1,013,263 states in
about a minute.

Each rule below was then removed in turn, and each removal gave a
counterexample within seconds.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule removed
     - Counterexample
   * - the snapshot takes entries without their payload (section 7.2)
     - R sends X and has its DBIDResp, then sends a Sync S. The payload of S
       arrives first. The group closes without X, and S completes before X
       is broadcast.
   * - a Sync waits for the DBIDResp of earlier operations (section 9.1)
     - Both entries are busy. X of R is retried, then S of R is retried. The
       first grant goes to R, S is resent with it, and S completes while X
       waits for a credit.
   * - a leaving target finishes an operation before answering it
       (section 9.2)
     - The group of S closes with X in its snapshot. T1 joins the domain, X
       is broadcast to T1 alone, and T1 answers X without finishing it. The
       barrier clears, T1 drops SYSCOREQ, the Sync broadcast captures no
       member, and S completes while T1 has not finished X.
   * - a target finishes earlier operations before answering a Sync
       (section 9.2)
     - A target holds X unfinished when the Sync pair arrives and answers
       the Sync at once. S completes before X is finished there.
   * - the Sync broadcast waits for its barrier (section 7.2)
     - The Sync broadcast leaves before X is broadcast, and S completes.

The third case is a fault of the architecture, which lets a node leave the
domain with operations answered but not finished, and which leaves a node
that has dropped SYSCOREQ out of every later Sync broadcast. It is closed by
the target rule of section 9.2, so the node itself is unchanged.

Writing the model also settled four rules that this datasheet states: the
least set of operations that the Sync answer of a target waits for (section
9.2), that a Sync without its payload is in no group while an operation
without its payload is in the snapshot (sections 5.5 and 7.2), that a Sync
broadcast is in flight from the close of its group to its last Comp so that
no second group closes during a barrier (section 7.1), and that the result
holds for any grant order (section 8.2).

The model leaves out the enable mask, a SYSCOREQ that changes before its
acknowledge, requesters that are also targets, errors and the sticky error
bits, reset, and more than one outstanding operation per requester and
TxnID class. Those are left to the directed tests and the proofs.
