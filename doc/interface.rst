=====================================
Bhavnagar-HNF Interface Specification
=====================================

1 Design
========

Bhavnagar-HNF is one fully coherent home-node slice (HN-F) of a 64-core mesh.
It is the point of coherence and the point of serialization for the lines that
the mesh hashes to it. It holds no data cache. A snoop filter tracks which
fully coherent requesters (RN-Fs) hold each line, reads go to memory with
direct memory transfer (DMT) or to a peer cache with direct cache transfer
(DCT), and the slice runs exclusives and far atomics at the point of coherence.
Memory is one SN-F behind a dedicated memory port. Every requester reaches the
slice through one requester port. The chip places 32 copies of the same
netlist. Everything that differs between copies arrives on straps.

The roles, channels, cache states and flows follow AMBA CHI as described in the
AMBA CHI overview article (Japanese), sections "Overview of CHI: layers and node
types" and "Coherency basics: the seven-state cache model". The flit layouts and
encodings are the project's own. The block claims compliance with no public
standard.

1.1 Parameters
--------------

The parameters below size the slice. The full size is the product. The reduced
size is the place-and-route configuration.

=============  ======  =======  ==================================================
Parameter      Full    Reduced  Meaning
=============  ======  =======  ==================================================
NUM_RNF        64      8        RN-Fs, with NodeIDs 0 to NUM_RNF-1
SF_SETS        4,096   64       snoop filter sets
SF_WAYS        16      16       snoop filter ways
SF_BANKS       4       1        filter banks, selected by the low set index bits
TRACKERS       96      16       request entries
BI_ENTRIES     24      4        back-invalidation entries
DATA_LINES     32      32       64-byte lines in the data buffer
=============  ======  =======  ==================================================

The following figures derive from the parameters.

==============================  =========  =========  =============================
Figure                          Full       Reduced    Rule
==============================  =========  =========  =============================
filter entries                  65,536     1,024      SF_SETS x SF_WAYS
tracker entries                 120        20         TRACKERS + BI_ENTRIES
CopyBack reserve (RSV_CB)       8          1          max(1, TRACKERS/12)
WriteUnique reserve (RSV_WA)    4          1          max(1, TRACKERS/24)
shared request entries          84         14         TRACKERS - RSV_CB - RSV_WA
logical processors              128        16         NUM_RNF x 2
data lines reserved for BI      2          2          fixed
free lines for an early read    16         16         DATA_LINES / 2
filter clear after reset        1,024      64         SF_SETS/SF_BANKS cycles
==============================  =========  =========  =============================

1.2 Straps
----------

Two inputs give the identity of the copy. They must be stable whenever rst_n
is high.

============  =====  =========================================================
Strap         Width  Meaning
============  =====  =========================================================
node_id       7      NodeID of this slice (H below), at least NUM_RNF
snf_node_id   7      NodeID of the SN-F (S below), at least NUM_RNF, not H
============  =====  =========================================================

1.3 Clock and reset
-------------------

The slice has one clock, clk, the 320 MHz mesh clock (3.125 ns), and one reset,
rst_n, which is synchronous and active low. Every input is sampled and every
output is driven on the rising edge of clk. There is no other clock or reset
domain. Section 13 gives what a reset does.

2 Ports
=======

Each channel of both ports has FLITPEND, FLITV, FLIT and LCRDV signals.
A flit is transferred in a cycle in which FLITV is high. RX names a channel
that the slice receives and TX one that it sends. Every output of the slice is
driven straight from a register, so no input reaches an output in the same
cycle.

2.1 Requester port
------------------

The requester port faces the mesh. RN-Fs, I/O-coherent requesters and
forwarding peers reach the slice through it. It has two RSP channels of equal
standing, RXRSP0 and RXRSP1. Any RSP opcode may arrive on either channel and the
sender picks the channel. No order holds between the two channels, as none
holds among the RSP flits of one channel. A sender must not leave an RSP flit
waiting for one channel while the other holds a credit. Section 4.4 describes
how RXRSP1 is turned off for a partner with one RSP channel.

The signals of the requester port are listed below.

=================  ===  =====  ==========================================
Signal             Dir  Width  Description
=================  ===  =====  ==========================================
rx_linkactivereq   in   1      partner requests the RX link
rx_linkactiveack   out  1      slice acknowledges the RX link
tx_linkactivereq   out  1      slice requests the TX link
tx_linkactiveack   in   1      partner acknowledges the TX link
txsactive          out  1      high while the slice is out of reset (section 13)
rxsactive          in   1      ignored
rxreq_flitpend     in   1      ignored
rxreq_flitv        in   1      request flit valid
rxreq_flit         in   128    REQ flit
rxreq_lcrdv        out  1      one REQ link credit
rxrsp0_flitpend    in   1      ignored
rxrsp0_flitv       in   1      response flit valid
rxrsp0_flit        in   59     RSP flit
rxrsp0_lcrdv       out  1      one RXRSP0 link credit
rxrsp1_flitpend    in   1      ignored
rxrsp1_flitv       in   1      response flit valid
rxrsp1_flit        in   59     RSP flit
rxrsp1_lcrdv       out  1      one RXRSP1 link credit, never while it is off
rxdat_flitpend     in   1      ignored
rxdat_flitv        in   1      data flit valid
rxdat_flit         in   387    DAT flit
rxdat_lcrdv        out  1      one DAT link credit
txrsp_flitpend     out  1      high in the cycle before every txrsp_flitv
txrsp_flitv        out  1      response flit valid
txrsp_flit         out  59     RSP flit
txrsp_lcrdv        in   1      one RSP link credit from the partner
txdat_flitpend     out  1      high in the cycle before every txdat_flitv
txdat_flitv        out  1      data flit valid
txdat_flit         out  387    DAT flit
txdat_lcrdv        in   1      one DAT link credit from the partner
txsnp_flitpend     out  1      high in the cycle before every txsnp_flitv
txsnp_flitv        out  1      snoop flit valid
txsnp_flit         out  108    SNP flit
txsnp_lcrdv        in   1      one SNP link credit from the partner
=================  ===  =====  ==========================================

2.2 Memory port
---------------

The memory port faces the SN-F. Its signals are listed below.

=====================  ===  =====  ==========================================
Signal                 Dir  Width  Description
=====================  ===  =====  ==========================================
mem_rx_linkactivereq   in   1      SN-F requests the RX link
mem_rx_linkactiveack   out  1      slice acknowledges the RX link
mem_tx_linkactivereq   out  1      slice requests the TX link
mem_tx_linkactiveack   in   1      SN-F acknowledges the TX link
mem_txsactive          out  1      high while the slice is out of reset (section 13)
mem_rxsactive          in   1      ignored
mem_txreq_flitpend     out  1      high in the cycle before every flitv
mem_txreq_flitv        out  1      request flit valid
mem_txreq_flit         out  128    REQ flit
mem_txreq_lcrdv        in   1      one REQ link credit from the SN-F
mem_txdat_flitpend     out  1      high in the cycle before every flitv
mem_txdat_flitv        out  1      write data flit valid
mem_txdat_flit         out  387    DAT flit
mem_txdat_lcrdv        in   1      one DAT link credit from the SN-F
mem_rxrsp_flitpend     in   1      ignored
mem_rxrsp_flitv        in   1      response flit valid
mem_rxrsp_flit         in   59     RSP flit
mem_rxrsp_lcrdv        out  1      one RSP link credit
mem_rxdat_flitpend     in   1      ignored
mem_rxdat_flitv        in   1      read data flit valid
mem_rxdat_flit         in   387    DAT flit
mem_rxdat_lcrdv        out  1      one DAT link credit
=====================  ===  =====  ==========================================

2.3 APB and interrupt
---------------------

Registers are reached over APB with a 12-bit byte address and 32-bit data.
The signals are listed below.

=========  ===  =====  =====================================================
Signal     Dir  Width  Description
=========  ===  =====  =====================================================
psel       in   1      slave select
penable    in   1      access phase
pwrite     in   1      write when high
paddr      in   12     byte address
pwdata     in   32     write data
prdata     out  32     read data, valid while pready is high in a read
pready     out  1      access phase complete (section 12.1)
pslverr    out  1      high with pready for an access to an unmapped address
irq        out  1      level interrupt, high while an enabled error is pending
=========  ===  =====  =====================================================

3 Flits
=======

Each flit is a packed structure whose first field is the most significant.
Fields that a message does not use are zero when the slice sends them and are
ignored when it receives them.

3.1 REQ flit
------------

The REQ flit is 128 bits wide.

================  =========  =====  ===============================================
Field             Bits       Width  Use
================  =========  =====  ===============================================
QoS               [127:124]  4      priority, higher is more urgent
TgtID             [123:117]  7      destination NodeID
SrcID             [116:110]  7      source NodeID
TxnID             [109:98]   12     transaction ID chosen by the source
ReturnNID         [97:91]    7      ReadNoSnp to the SN-F: where the data goes
ReturnTxnID       [90:79]    12     ReadNoSnp to the SN-F: TxnID of that data
Opcode            [78:72]    7      section 3.5
Size              [71:69]    3      log2 of the byte count
Addr              [68:17]    52     physical byte address
AllowRetry        [16]       1      the request may be answered with RetryAck
PCrdType          [15:12]    4      credit type of a resend or PCrdReturn
Order             [11:10]    2      ReadNoSnp to the SN-F: ReadReceipt request
LPID              [9]        1      logical processor within the RN-F
Excl              [8]        1      exclusive access
ExpCompAck        [7]        1      the requester will send CompAck
SnpMe             [6]        1      atomics: snoop the requester too
Endian            [5]        1      atomics: 1 for big-endian operands
DMTResp           [4:2]      3      ReadNoSnp to the SN-F: Resp of the CompData
DMTRespErr        [1:0]      2      ReadNoSnp to the SN-F: RespErr of the CompData
================  =========  =====  ===============================================

3.2 RSP flit
------------

The RSP flit is 59 bits wide.

================  =========  =====  ===============================================
Field             Bits       Width  Use
================  =========  =====  ===============================================
QoS               [58:55]    4      priority
TgtID             [54:48]    7      destination NodeID
SrcID             [47:41]    7      source NodeID
TxnID             [40:29]    12     transaction ID
Opcode            [28:24]    5      section 3.5
RespErr           [23:22]    2      response error
Resp              [21:19]    3      cache state
FwdState          [18:16]    3      SnpRespFwded: state forwarded to the requester
DBID              [15:4]     12     ID the recipient uses for data or CompAck
PCrdType          [3:0]      4      RetryAck and PCrdGrant: credit type
================  =========  =====  ===============================================

3.3 SNP flit
------------

The SNP flit is 108 bits wide.

================  =========  =====  ===============================================
Field             Bits       Width  Use
================  =========  =====  ===============================================
QoS               [107:104]  4      priority
TgtID             [103:97]   7      snooped RN-F
SrcID             [96:90]    7      H
TxnID             [89:78]    12     DBID of the snooping entry
FwdNID            [77:71]    7      forwarding snoops: the requester
FwdTxnID          [70:59]    12     forwarding snoops: TxnID of the request
Opcode            [58:54]    5      section 3.5
Addr              [53:2]     52     line address with bits [5:0] zero
RetToSrc          [1]        1      always 0
DoNotGoToSD       [0]        1      always 0
================  =========  =====  ===============================================

3.4 DAT flit
------------

The DAT flit is 387 bits wide and carries half a line.

================  =========  =====  ===============================================
Field             Bits       Width  Use
================  =========  =====  ===============================================
QoS               [386:383]  4      priority
TgtID             [382:376]  7      destination NodeID
SrcID             [375:369]  7      source NodeID
TxnID             [368:357]  12     transaction ID
HomeNID           [356:350]  7      CompData: where CompAck goes (H)
Opcode            [349:346]  4      section 3.5
RespErr           [345:344]  2      response error
Resp              [343:341]  3      cache state
FwdState          [340:338]  3      not used
DBID              [337:326]  12     CompData: TxnID for the CompAck
DataID            [325:324]  2      which half of the line
BE                [323:292]  32     byte enables, bit k for byte k of the flit
Data              [291:36]   256    byte k in bits [8k+7:8k]
DataCheck         [35:4]     32     bit k is odd parity of byte k
Poison            [3:0]      4      bit g marks bytes 8g to 8g+7 as bad
================  =========  =====  ===============================================

DataCheck bit k is set so that byte k and the bit together hold an odd number
of ones (bh_pkg::data_check_gen). Senders generate it for every byte, including
bytes whose BE bit is clear. Data bytes that the slice sends with BE clear are
zero. Poison and DataCheck follow the AMBA CHI overview article (Japanese),
section "Error reporting: RespErr, Poison and DataCheck".

3.5 Encodings
-------------

The opcodes below are those of the whole mesh, the DVM node included. The
DVM node is a separate block with its own datasheet (the Bhavnagar DVM Node
Datasheet), and the DVM rows name it as "the DVM node".

The REQ opcodes are listed below. Any value not listed is an unsupported opcode
(section 11).

=======  ===============  ===========================================
Value    Opcode           Sent by
=======  ===============  ===========================================
0x00     LCrdReturn       link layer, either direction
0x01     ReadShared       requester
0x02     ReadClean        requester
0x03     ReadOnce         requester
0x04     ReadNoSnp        requester, and slice to SN-F
0x05     PCrdReturn       requester
0x07     ReadUnique       requester
0x08     CleanShared      requester
0x09     CleanInvalid     requester
0x0A     MakeInvalid      requester
0x0B     CleanUnique      requester
0x0C     MakeUnique       requester
0x0D     Evict            requester
0x14     DVMOp            requester to the DVM node only
0x15     WriteEvictFull   requester
0x17     WriteCleanFull   requester
0x18     WriteUniquePtl   requester
0x19     WriteUniqueFull  requester
0x1B     WriteBackFull    requester
0x1C     WriteNoSnpPtl    slice to SN-F only
0x1D     WriteNoSnpFull   slice to SN-F only
0x28+op  AtomicStore      requester, op in opcode bits [2:0]
0x30+op  AtomicLoad       requester, op in opcode bits [2:0]
0x38     AtomicSwap       requester
0x39     AtomicCompare    requester
=======  ===============  ===========================================

The atomic operation op is encoded as follows. Endian selects the byte order of
the arithmetic operations (ADD and the four MAX and MIN).

=====  =====  ================================================
op     Name   New value written to memory
=====  =====  ================================================
0      ADD    old + operand, modulo the operand size
1      CLR    old AND NOT operand
2      EOR    old XOR operand
3      SET    old OR operand
4      SMAX   signed maximum of old and operand
5      SMIN   signed minimum of old and operand
6      UMAX   unsigned maximum of old and operand
7      UMIN   unsigned minimum of old and operand
=====  =====  ================================================

The RSP opcodes are listed below.

=====  ============  =========================================
Value  Opcode        Sent by
=====  ============  =========================================
0x00   LCrdReturn    link layer, either direction
0x01   SnpResp       RN-F to slice, DVM target to the DVM node
0x02   CompAck       requester to slice
0x03   RetryAck      slice or DVM node to requester
0x04   Comp          slice or DVM node to requester, SN-F to slice
0x05   CompDBIDResp  slice to requester, SN-F to slice
0x06   DBIDResp      slice or DVM node to requester, SN-F to slice
0x07   PCrdGrant     slice or DVM node to requester
0x08   ReadReceipt   SN-F to slice
0x09   SnpRespFwded  RN-F to slice
=====  ============  =========================================

The SNP opcodes are listed below. SnpNotSharedDirty is defined but not sent.
SnpDVMOp P1 and P2 are sent only by the DVM node, to the members of its DVM
domain, and carry the two parts of a DVM message in Addr.

=====  =================  =====  ===============
Value  Opcode             Value  Opcode
=====  =================  =====  ===============
0x00   LCrdReturn         0x09   SnpCleanInvalid
0x01   SnpShared          0x0A   SnpMakeInvalid
0x02   SnpClean           0x0D   SnpDVMOp P1
0x03   SnpOnce            0x0E   SnpDVMOp P2
0x04   SnpNotSharedDirty  0x11   SnpSharedFwd
0x07   SnpUnique          0x13   SnpUniqueFwd
0x08   SnpCleanShared
=====  =================  =====  ===============

The DAT opcodes are listed below. SnpRespDataFwded and NCBWrDataCompAck are
defined but not sent by the slice, and requesters must not send them.

=====  =================  ================================================
Value  Opcode             Sent by
=====  =================  ================================================
0x0    LCrdReturn         link layer, either direction
0x1    SnpRespData        RN-F to slice
0x2    CopyBackWrData     RN-F to slice
0x3    NonCopyBackWrData  requester to slice, slice to SN-F, and the
                          8-byte DVM payload from requester to DVM node
0x4    CompData           slice, SN-F or forwarding RN-F to requester,
                          and SN-F to slice
0x5    SnpRespDataPtl     RN-F to slice
0x6    SnpRespDataFwded   not used
0xC    NCBWrDataCompAck   not used
=====  =================  ================================================

Resp and FwdState share one encoding. Bit 2 is PassDirty and bits [1:0] give
the cache state. The same value names UC in a snoop response and in Comp, UD in
a snoop response that keeps a dirty line, and so on, as the table shows.

=====  ======================================================
Value  Name
=====  ======================================================
0b000  I
0b001  SC
0b010  UC, or UD in SnpRespData from a holder that keeps UD
0b011  SD
0b100  I_PD
0b101  SC_PD
0b110  UD_PD in CompData and FwdState, UC_PD in snoop responses
0b111  SD_PD
=====  ======================================================

The remaining fields are encoded as follows.

==========  =====  ==================================================
Field       Value  Meaning
==========  =====  ==================================================
RespErr     0b00   OK
RespErr     0b01   EXOK, exclusive access passed
RespErr     0b10   DERR, data error
RespErr     0b11   NDERR, non-data error
DataID      0b00   bytes 0 to 31 of the line
DataID      0b10   bytes 32 to 63 of the line
Order       0b00   no ReadReceipt
Order       0b01   ReadReceipt requested
PCrdType    0      reads, dataless requests and CMOs
PCrdType    1      CopyBacks and Evict
PCrdType    2      WriteUnique and atomics
PCrdType    3-15   not used (the DVM node uses type 0 only)
Size        n      2^n bytes (0 to 6), 7 not used
==========  =====  ==================================================

Every request except WriteUniquePtl and the atomics has Size 6 (64 bytes), and
its Addr[5:0] is ignored. WriteUniquePtl may have any Size from 0 to 6, and its
BE alone selects the bytes written. The slice sends every memory request with
Size 6 and Addr[5:0] zero. The legal Sizes of the atomics are listed below, and
the requester must align Addr as the table shows.

=====================================  ==========  ==================================
Request                                Legal Size  Addr aligned to
=====================================  ==========  ==================================
AtomicStore, AtomicLoad, AtomicSwap    0 to 3      Size (1, 2, 4 or 8 bytes)
AtomicCompare                          1 to 5      half of Size (1 to 16 bytes)
=====================================  ==========  ==================================

Size of AtomicCompare counts the compare value and the swap value together, and
each of them is 1 to 16 bytes. The two values fill the Size-aligned window that
holds Addr. The compare value sits in the half that holds Addr, and the swap
value sits in the other half.

3.6 DVM encodings
-----------------

DVM operations are served by the DVM node, never by the slice. A DVMOp has
Size 3 (8 bytes) and carries part 1 of a DVM message in Addr. Part 2 follows
in Data[51:0] of one NonCopyBackWrData flit with DataID 0b00. SnpDVMOp P1
carries part 1 in Addr and P2 carries part 2. The message layout (the
operation type in part 1 bits [2:0], with type 4 for Sync and 5 to 7 illegal,
and the VMID, ASID, stage, range and address fields) is fixed in the Bhavnagar
DVM Node Datasheet, section 3.3, and in bh_pkg (DVM_*).

The slice answers a DVMOp as an unsupported opcode: Comp with NDERR and no
entry, logged as ERR_BAD_REQUEST (section 11). It never sends SnpDVMOp.

Two error types exist only for the DVM node. They share the error log layout
and the type numbering of section 11, and the slice never raises them.

=====  ==================  ====================================================
Type   Name                Cause at the DVM node
=====  ==================  ====================================================
10     ERR_SNP_RESP_ERR    SnpResp from a DVM target with RespErr other than OK
11     ERR_STRAY_SNP_RESP  SnpResp whose context owes no answer to its source
=====  ==================  ====================================================

4 Link layer
============

4.1 Credits and FLITPEND
------------------------

Every channel uses link credits as the AMBA CHI overview article (Japanese),
section "Two kinds of credit: L-Credit and P-Credit", describes. A transmitter
sends one flit per credit, and the receiver returns a credit with a
one-cycle LCRDV pulse when it has room. A credit can be used from the cycle
after its LCRDV.

* Each RX channel of the slice grants one credit per free entry of its buffer,
  so its depth (table below) is the most credits it has outstanding.
* A partner that sends each flit no later than depth - 2 cycles after the LCRDV
  that gave it the credit (13 cycles on RXREQ, 6 on the other RX channels)
  keeps one flit per cycle flowing on that channel. A slower partner lowers
  the rate of that channel only.
* A flit that arrives on an RX channel with no credit outstanding is dropped and
  logged (ERR_LINK_PROTOCOL).
* Each TX channel of the slice holds at most 15 credits from its partner, and
  partners must not give more. A 16th credit is ignored and logged
  (ERR_LINK_PROTOCOL).
* Partners must return each credit no later than 8 cycles after the flit that
  used it arrives, and the slice then sends one flit per cycle on every TX
  channel.
* FLITPEND of a TX channel is high in every cycle in which the TX link is in
  RUN or DEACTIVATE and the channel holds at least one credit. It is therefore
  high in the cycle before every FLITV, and it can be high with no flit
  following. RX FLITPEND is ignored.
* RSP and DAT flits on RX always drain. Their credits return within a few cycles
  and do not wait on any transaction.

The RX buffer depths are listed below.

=============================  =====
RX channel                     Depth
=============================  =====
rxreq                          15
rxrsp0, rxrsp1, rxdat          8
mem_rxrsp, mem_rxdat           8
=============================  =====

4.2 Link activation
-------------------

Each direction of each port has its own LINKACTIVEREQ and LINKACTIVEACK pair
and four states, as in the AMBA CHI overview article (Japanese), section
"Low-power control and the link handshake".

==========  ===  ===  =====================================================
State       REQ  ACK  Behaviour
==========  ===  ===  =====================================================
STOP        0    0    no flits and no credits
ACTIVATE    1    0    link coming up
RUN         1    1    flits and credits flow
DEACTIVATE  0    1    no new credits, remaining credits are returned
==========  ===  ===  =====================================================

The TX links of the slice behave as follows.

* After reset the slice raises TX LINKACTIVEREQ and enters RUN when the partner
  raises LINKACTIVEACK. Flits other than LCrdReturn are sent only in RUN.
* Setting CTRL.REQ_TX_DEACT (or CTRL.MEM_TX_DEACT) deactivates the TX link of
  that port. The slice stops taking new flits, sends any flit already in its
  output register, drops LINKACTIVEREQ, and then sends one LCrdReturn flit for
  every credit it holds or receives on every TX channel. A credit that the
  partner gives in the first cycle with LINKACTIVEREQ low is counted and
  returned like the others. The link reaches STOP when the partner drops
  LINKACTIVEACK.
* Pending traffic is held while the link is down. Clearing the bit raises
  LINKACTIVEREQ again and traffic resumes in RUN.
* A request to deactivate during ACTIVATE takes effect once RUN is reached,
  and clearing the bit during DEACTIVATE takes effect once STOP is reached.
  The four-phase handshake is always completed.

The RX links of the slice follow the partner as follows.

* When the partner raises LINKACTIVEREQ, the slice raises LINKACTIVEACK (RUN)
  two cycles after the first cycle in which it sees the request high. The
  first LCRDV follows one cycle after LINKACTIVEACK.
* When the partner drops LINKACTIVEREQ, the slice stops granting credits
  (DEACTIVATE), still accepts flits for credits already granted, and counts the
  credits that come back in LCrdReturn flits. Because LCRDV comes from a
  register, the slice sees the request fall one cycle late. It gives no LCRDV
  from the cycle after the first cycle in which the request is low. An LCRDV
  in that first cycle is a credit like any other, and the partner must count
  it and return it with the rest.
* The slice drops LINKACTIVEACK (STOP) once every credit granted on every RX
  channel of the port has come back. It falls in the second cycle after the
  later of the first cycle with the request low and the cycle of the last
  flit that spends a credit, whether an LCrdReturn flit or another.
* The partner raises LINKACTIVEREQ again only from STOP, no earlier than the
  cycle after the first cycle in which LINKACTIVEACK is low.
* LCrdReturn flits are consumed by the link layer and go no further. Only their
  opcode is meaningful, and DataCheck is not checked on them.

The txsactive and mem_txsactive outputs are high while the slice is out of
reset (section 13), and rxsactive and mem_rxsactive are ignored. STATUS shows
the state of all four links (section 12).

4.3 Request credits after reset
-------------------------------

After reset the snoop filter clears one set per bank per cycle, which takes
SF_SETS/SF_BANKS cycles (1,024 at full size, 64 at reduced size). No credit is
given on RXREQ before the clear ends. The first RXREQ credit follows within 16
cycles of the end of the clear when the RX link is in RUN. STATUS.SF_READY shows
that the clear has ended. Credits on RXRSP0, RXRSP1, RXDAT and the memory RX
channels are not held back.

4.4 Second response channel
---------------------------

RXRSP1 runs beside RXRSP0 under the one RX LINKACTIVE pair of the requester
port, with its own buffer and up to 8 credits. A partner with one RSP channel
needs CTRL.RXRSP1_EN cleared. While RXRSP1 is off, the slice grants no credit
on it and does not wait for its credits at deactivation. A flit that arrives
on it is a flit with no credit outstanding, and it is dropped and logged
(ERR_LINK_PROTOCOL).

The slice takes CTRL.RXRSP1_EN in every cycle in which the requester port's
RX link is in STOP, and keeps the value of the last STOP cycle until the link
is next in STOP. The bit must therefore be written while STATUS.REQ_RX_STATE
reads STOP and before the partner raises LINKACTIVEREQ. A write in any other
state takes effect at the next STOP, so the channel never changes while a
credit is out on it. CTRL.RXRSP1_EN is 1 after reset.

5 Transactions
==============

5.1 Identifiers
---------------

In the tables below R is the requester and T its TxnID, H is node_id, S is
snf_node_id, O is a snooped RN-F, and D is the index of the tracker entry that
serves the request. D is also the DBID that the slice issues. Request entries
use D = 0 to TRACKERS-1 and back-invalidations use D = TRACKERS to
TRACKERS+BI_ENTRIES-1. W is the DBID that the SN-F gives a write. The ID
hand-off follows the AMBA CHI overview article (Japanese), section "ID fields
that follow one transaction (TxnID, DBID, SrcID/TgtID)".

Every flit that the slice sends carries SrcID H and the QoS of the request it
serves. Flits of a back-invalidation carry the QoS of the request whose miss
caused it, and a PCrdGrant carries the QoS of the record it serves (section 8).

The messages and their ID fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 8 50

   * - Message
     - Path
     - TgtID
     - TxnID
     - Other fields
   * - request (REQ)
     - R to H
     - H
     - T
     - Addr, Size, QoS, AllowRetry, PCrdType, LPID, Excl, ExpCompAck, SnpMe,
       Endian
   * - RetryAck
     - H to R
     - R
     - T
     - PCrdType of the request class
   * - PCrdGrant
     - H to R
     - R
     - 0
     - PCrdType
   * - ReadNoSnp (DMT)
     - H to S
     - S
     - D
     - ReturnNID R, ReturnTxnID T, Size 6, line Addr, Order 0b01 when the
       request has ExpCompAck 0 and 0b00 otherwise, DMTResp the granted state,
       DMTRespErr OK or EXOK
   * - ReadNoSnp (to the home)
     - H to S
     - S
     - D
     - ReturnNID H, ReturnTxnID D, Size 6, line Addr, Order 0b00, DMTResp I,
       DMTRespErr OK
   * - CompData x2 (DMT)
     - S to R
     - R
     - T
     - HomeNID H, DBID D, Resp DMTResp, RespErr DMTRespErr or the error
   * - CompData x2 (memory to home)
     - S to H
     - H
     - D
     - HomeNID H, DBID D, Resp I, RespErr
   * - ReadReceipt
     - S to H
     - H
     - D
     -
   * - CompData x2 (from home)
     - H to R
     - R
     - T
     - HomeNID H, DBID D, Resp the granted state, RespErr, BE all ones
   * - CompAck
     - R to H
     - H
     - D
     -
   * - snoop
     - H to O
     - O
     - D
     - line Addr
   * - SnpSharedFwd, SnpUniqueFwd
     - H to O
     - O
     - D
     - line Addr, FwdNID R, FwdTxnID T
   * - CompData x2 (DCT)
     - O to R
     - R
     - T
     - HomeNID H, DBID D, Resp the forwarded state
   * - SnpRespFwded
     - O to H
     - H
     - D
     - Resp the final state of O, FwdState the forwarded state
   * - SnpResp
     - O to H
     - H
     - D
     - Resp the final state of O
   * - SnpRespData x2, SnpRespDataPtl x2
     - O to H
     - H
     - D
     - Resp the final state of O with PassDirty, BE the valid bytes
   * - CompDBIDResp (CopyBack)
     - H to R
     - R
     - T
     - DBID D
   * - CopyBackWrData x2
     - R to H
     - H
     - D
     - Resp the state of R when it sends the data, BE all ones (zero for I)
   * - DBIDResp (WriteUnique, atomic)
     - H to R
     - R
     - T
     - DBID D
   * - NonCopyBackWrData x2
     - R to H
     - H
     - D
     - BE the bytes written or the operand bytes
   * - Comp
     - H to R
     - R
     - T
     - DBID D, Resp, RespErr
   * - WriteNoSnpFull, WriteNoSnpPtl
     - H to S
     - S
     - D
     - Size 6, line Addr
   * - CompDBIDResp, or DBIDResp then Comp
     - S to H
     - H
     - D
     - DBID W, RespErr on the Comp
   * - NonCopyBackWrData x2
     - H to S
     - S
     - W
     - BE all ones for Full or the valid bytes for Ptl

A line travels in two DAT flits with DataID 0b00 and 0b10. The slice sends the
lower half first. Receivers accept the halves in either order and with gaps
between them.

ExpCompAck must be 1 for ReadShared, ReadClean, ReadUnique, CleanUnique and
MakeUnique. It may be 0 or 1 for ReadOnce and ReadNoSnp, and must be 0 for
every other request. When it is 1, the requester sends CompAck with TxnID D
after both CompData flits, or after Comp for a dataless request.

5.2 Filter view
---------------

The filter holds, for each tracked line, a presence vector P with one bit per
RN-F, an owner O with a valid bit, and a dirty hint. The owner is the single
holder in a Unique state (UC, UCE, UD, UDP) or the holder in SD. "Others" means
P without R. Because a read is issued only from I, an entry that lists R, or
names R as owner, is stale for R on a read and is treated as if R were absent.
A read that grants SC clears an owner hint that names R.

Requests that add R to the filter (ReadShared, ReadClean, ReadUnique,
CleanUnique, MakeUnique) allocate a way on a miss. A failing exclusive
CleanUnique (section 5.8) adds nothing and does not allocate, though its
lookup can still hold a way of its set (section 7). Other requests do not
allocate. An entry whose presence vector becomes empty is invalidated when its
transaction ends.
The presence bit of R is written by the filter write of the request's
decision. A DMT ReadNoSnp, a forwarding snoop, a CompData or a Comp that the
request sends later waits until that write is queued in the filter, whose
queued writes every later lookup sees. A DMT ReadNoSnp or forwarding snoop
that leaves in cycle 6 (section 6) goes ahead of the write, but only when no
other filter write waited in the cycle before, so that the write is queued a
few cycles later. Otherwise it waits for the write like any other.
Presence bits are cleared only after a snoop response, an Evict or a CopyBack
shows that the copy is gone.

"Memory" in the tables means a ReadNoSnp to the SN-F. When CTRL.DMT_EN is 1
and the data goes to the requester unchanged, the read is a DMT read and the
SN-F sends CompData to R. Otherwise the data comes to the home and the home
sends CompData with the same Resp and RespErr. A read that takes a valid victim
can read through the home while CTRL.DMT_EN is 1 (section 5.10). A read that
grants a Unique state is issued only after every invalidating snoop has been
answered.

The home chooses the granted state and RespErr of every CompData, DMT included,
with one exception. For SnpUniqueFwd the forwarder chooses UC or UD_PD and
reports it in FwdState.

The filter set of a line is given by bh_sf_index. With the line address
L = Addr[51:6] and n = log2(SF_SETS), the tag is L[45:n], zero-extended to a
whole number of n-bit slices. The set is L[n-1:0] XOR every n-bit slice of the
tag. A line with tag t therefore falls in set s when L[n-1:0] is s XOR the fold
of t, which is how tests build lines of one set. The bank is the low
log2(SF_BANKS) bits of the set. The split at each size is listed below.

=======  ==  ===========  ==========
Size     n   Tag          Tag slices
=======  ==  ===========  ==========
full     12  L[45:12]     3
reduced  6   L[45:6]      7
=======  ==  ===========  ==========

5.3 Reads
---------

Reads that an RN-F may issue are listed below. RespErr is OK unless section 5.8
or section 11 says otherwise. "Memory, merged" means a home-bound read whose
data fills only the bytes that SnpRespDataPtl did not supply.

.. list-table::
   :header-rows: 1
   :widths: 16 20 20 22 10 22

   * - Request
     - Filter at lookup
     - Snoops and answer
     - Data source
     - Granted
     - Filter after
   * - ReadShared, ReadClean
     - no others
     - none
     - memory
     - UC
     - P = {R}, owner R, clean
   * - ReadShared, ReadClean
     - others, no owner
     - none
     - memory
     - SC
     - R added
   * - ReadShared, ReadClean (DCT_EN = 1, Excl = 0)
     - owner O among others
     - SnpSharedFwd to O only, SnpRespFwded Resp SC or SD
     - DCT from O
     - SC
     - R added, owner O kept dirty if O answered SD, owner cleared if SC
   * -
     -
     - SnpSharedFwd, SnpResp_I
     - memory
     - SC if other holders remain, else UC
     - O removed, R added, owner R if UC
   * -
     -
     - SnpSharedFwd, SnpRespDataPtl_I_PD
     - memory, merged, then WriteNoSnpFull of the merged line
     - SC if other holders remain, else UC
     - O removed, R added, owner R if UC
   * - ReadShared, ReadClean (DCT_EN = 0 or Excl = 1)
     - owner O among others
     - SnpShared (ReadShared) or SnpClean (ReadClean) to O, SnpRespData_SD
     - snoop data through the home
     - SC
     - R added, owner O, dirty
   * -
     -
     - same snoop, SnpResp_SC
     - memory
     - SC
     - R added, owner cleared
   * -
     -
     - same snoop, SnpResp_I
     - memory
     - SC if other holders remain, else UC
     - O removed, R added, owner R if UC
   * -
     -
     - same snoop, SnpRespDataPtl_I_PD
     - memory, merged, then WriteNoSnpFull
     - SC if other holders remain, else UC
     - O removed, R added
   * - ReadUnique
     - no others
     - none
     - memory
     - UC
     - P = {R}, owner R, clean
   * - ReadUnique (DCT_EN = 1)
     - owner O is the only other holder
     - SnpUniqueFwd to O, SnpRespFwded Resp I
     - DCT from O
     - UC or UD_PD, chosen by O and reported in FwdState
     - P = {R}, owner R, dirty if FwdState is UD_PD
   * -
     -
     - SnpUniqueFwd, SnpResp_I
     - memory after the response
     - UC
     - P = {R}, owner R, clean
   * -
     -
     - SnpUniqueFwd, SnpRespDataPtl_I_PD
     - memory, merged
     - UD_PD
     - P = {R}, owner R, dirty
   * - ReadUnique
     - any other case with others
     - SnpUnique to every other holder
     - full dirty data through the home, or memory merged for partial data,
       or memory after the last response when no data comes back
     - UD_PD with data from a snoop, else UC
     - P = {R}, owner R, dirty with data from a snoop
   * - ReadOnce
     - owner O other than R
     - SnpOnce to O, SnpRespData (O keeps UD or SD)
     - snoop data through the home
     - I
     - unchanged
   * -
     -
     - SnpOnce, SnpRespDataPtl_I_PD
     - memory, merged, then WriteNoSnpFull
     - I
     - O removed
   * -
     -
     - SnpOnce, SnpResp
     - memory
     - I
     - O removed if it answered I
   * - ReadOnce
     - no owner, or owner R
     - none
     - memory
     - I
     - unchanged
   * - ReadNoSnp
     - not used
     - none
     - memory
     - I
     - unchanged

ReadOnce and ReadNoSnp do not add R to the filter. ReadNoSnp is meant for memory
that no requester caches, and the slice does not check that.

5.4 Dataless requests
---------------------

Dataless requests end with one Comp from the home, sent only after every snoop
response and after the Comp of any memory write that the request needed.
Partial snoop data from a UDP holder is written with WriteNoSnpPtl of the valid
bytes, and full dirty data with WriteNoSnpFull.

.. list-table::
   :header-rows: 1
   :widths: 16 30 30 10 24

   * - Request
     - Snoops
     - Memory
     - Comp Resp
     - Filter after
   * - CleanUnique
     - SnpCleanInvalid to every other holder
     - dirty snoop data written, Comp waited for
     - UC
     - P = {R}, owner R, dirty only if R was the dirty owner
   * - MakeUnique
     - SnpMakeInvalid to every other holder (dirty data discarded)
     - none
     - UC
     - P = {R}, owner R, dirty
   * - Evict
     - none
     - none
     - I
     - R removed, owner cleared if R
   * - CleanShared
     - SnpCleanShared to the owner when it is not R
     - dirty snoop data written, Comp waited for
     - I
     - owner in UD becomes UC and clean, owner in SD cleared, owner that
       answered I removed
   * - CleanInvalid
     - SnpCleanInvalid to every holder except R
     - dirty snoop data written, Comp waited for
     - I
     - entry invalidated
   * - MakeInvalid
     - SnpMakeInvalid to every holder except R
     - none
     - I
     - entry invalidated

An RN-F in I that receives Comp_UC for CleanUnique holds the line in UCE. After
MakeUnique the RN-F writes the whole line and holds it in UD.

The owner keeps its owner hint only when its snoop response reports a Unique
state or SD. A response in SC (SnpRespData_SC_PD included) or I clears the
hint, for CleanShared as for every read of section 5.3.

5.5 CopyBacks
-------------

A CopyBack (WriteBackFull, WriteCleanFull, WriteEvictFull) takes a data line,
gets CompDBIDResp, and receives CopyBackWrData. CompDBIDResp is sent only after
the CopyBack has looked up the filter. A hit then pins the way until the entry
completes, so no back-invalidation of the line can start between CompDBIDResp
and the data. A back-invalidation that started earlier heads the line's chain,
so its SnpCleanInvalid reaches R before the CompDBIDResp, and R answers it as
the line's current holder (section 9). When the Resp of the data is I,
or R was not listed in the filter at lookup, the data is discarded, the filter
is not touched and the entry completes. Otherwise the request acts as below.
Data with PassDirty is written with WriteNoSnpFull and the entry completes at the
Comp of the SN-F. Clean data is not written.

=================  ==================================================================
Request            Filter after
=================  ==================================================================
WriteBackFull      R removed, owner cleared if R
WriteCleanFull     R kept. Data in UD_PD or UC leaves R owner and clean. Data in
                   SD_PD or SC clears the owner.
WriteEvictFull     R removed, owner cleared if R
=================  ==================================================================

5.6 WriteUnique
---------------

WriteUniqueFull and WriteUniquePtl get DBIDResp once a data line is allocated.
The slice sends SnpMakeInvalid (Full) or SnpCleanInvalid (Ptl) to every holder
except R. Requester bytes overwrite the line and snoop data fills only the bytes
that the requester did not write. When every byte is valid the line is written
with WriteNoSnpFull, otherwise the valid bytes are written with WriteNoSnpPtl,
without a memory read. Comp (Resp I) is sent after DBIDResp and the last snoop
response, and can come before the write data arrives. DBIDResp and Comp can
reach R in either order. The entry completes at the Comp of the SN-F, and the
filter entry is invalidated.

5.7 Atomics
-----------

The atomics follow the AMBA CHI overview article (Japanese), section "Request
types: Read, Dataless, Write, Atomic and others". An atomic sends
SnpCleanInvalid to every holder, including R only when SnpMe is 1, and sends
DBIDResp once a data line is allocated. The requester sends two
NonCopyBackWrData flits whose BE marks the operand bytes. The line comes from
dirty snoop data or from memory (merged when the snoop data is partial). The
slice runs the operation, answers, and writes the whole line back with
WriteNoSnpFull. The filter entry is invalidated. A line read that fails is
handled as section 11 states.

==============  ======================================================  ============================
Request         New value                                               Answer
==============  ======================================================  ============================
AtomicStore     op(old, operand)                                        Comp, Resp I
AtomicLoad      op(old, operand)                                        CompData, Resp I, old value
AtomicSwap      operand                                                 CompData, Resp I, old value
AtomicCompare   swap value if old equals the compare value, else old    CompData, Resp I, old value
==============  ======================================================  ============================

The answer is sent after the write data has arrived and the operation has been
performed. The old value returns in the byte lanes of the operand (of the
compare value for AtomicCompare), and the other bytes of the CompData are
undefined. Operands are little-endian unless Endian is 1. ExpCompAck is 0 for
every atomic.

5.8 Exclusives
--------------

The slice keeps one PoC monitor per logical processor, number NodeID x 2 +
LPID. Each monitor holds a valid bit and one line address.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Effect
   * - ReadShared or ReadClean with Excl = 1
     - No DCT. The monitor of the LP is set to the line, and RespErr is EXOK.
   * - CleanUnique with Excl = 1 whose monitor holds the line
     - EXOK and a normal CleanUnique.
   * - CleanUnique with Excl = 1 whose monitor does not hold the line
     - Comp with Resp SC and RespErr OK, no snoop and no filter change. The
       monitor of the LP is set to the line.
   * - ReadUnique, CleanUnique that passes or has Excl = 0, MakeUnique,
       WriteUniqueFull, WriteUniquePtl, atomic
     - Every monitor on the line is cleared except the one of the requesting
       LP (all of them for a requester that is not an RN-F).

A failed exclusive CleanUnique leaves R in the state it had and expects CompAck.
Because it sets the monitor, an exclusive sequence that began with a load that
hit in the cache passes at its next attempt unless another write comes between.
Excl is ignored on every other request.

5.9 Requester classes
---------------------

NodeIDs 0 to NUM_RNF-1 are RN-Fs. Every other NodeID is treated as an
I/O-coherent requester, which is not snooped and is not tracked in the filter.
The requests that each class may issue are listed below. Any other request from
an I/O-coherent requester completes with NDERR (section 11).

=============================================================  =====  ============
Request                                                        RN-F   I/O-coherent
=============================================================  =====  ============
ReadShared, ReadClean, ReadUnique, CleanUnique, MakeUnique     yes    no
Evict, WriteBackFull, WriteCleanFull, WriteEvictFull           yes    no
ReadOnce, ReadNoSnp, WriteUniqueFull, WriteUniquePtl           yes    yes
CleanShared, CleanInvalid, MakeInvalid                         yes    yes
AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare             yes    yes
PCrdReturn                                                     yes    yes
=============================================================  =====  ============

5.10 Back-invalidation
----------------------

A request that allocates and misses takes an invalid way of its set or, if none
is free, the pseudo-LRU choice among ways that no live transaction pins. A valid
victim starts a back-invalidation, which takes one of the BI_ENTRIES entries.
It sends SnpCleanInvalid to every holder of the victim line, takes a data line
only when the victim has an owner, and writes dirty data to memory
(WriteNoSnpFull, or WriteNoSnpPtl for partial data) before the way is reused.
When every holder has answered and the memory has returned Comp, the way is
rewritten for the new line and handed to the request. When every way of the set
is pinned, the request waits (section 7).

A read (ReadShared, ReadClean or ReadUnique) that takes a valid victim does
not wait for the way before it reads memory. It takes a data line and sends a
home-bound ReadNoSnp at once, on an idle slice in the same cycle as the first
snoop of the back-invalidation (section 6). Under load the ReadNoSnp can wait
for the memory port or a data line, and the snoop for TXSNP, independently of
each other. The data waits in the buffer, and CompData leaves only after the
way has been handed over and the filter write that lists R in it has been
queued, so R never holds the line before the filter lists it. While
CTRL.DMT_EN is 1, a read reads through the home in this way only when at least
16 data lines (DATA_LINES / 2) were free in the cycle before its decision.
Otherwise it waits for the way and then sends a DMT ReadNoSnp, as a read into
an invalid way does. The limit keeps data lines and the memory read data
channel for the back-invalidations and DMT reads of a warm filter, whose
acceptance rate home-bound reads alone would halve (section 14.1). CleanUnique
and MakeUnique read no memory and send their Comp after the way has been
handed over.

A miss that needs a back-invalidation entry while none is free joins a queue
of such misses in the order of their decisions. Whenever an entry is free and
not held for an earlier waiter, the head of the queue is woken and the entry is
held for it until its lookup returns to the decision. A miss that finds the
queue non-empty joins its tail even when an entry is free, and only woken
waiters take held entries. A woken waiter that no longer needs a victim (its
line now hits, or its set became fully pinned) releases the held entry to the
next waiter.

The wait is bounded as follows. Let L_BI be the longest life of a
back-invalidation (from its decision until its entry is free again) and R the
time from a wake to the waiter's decision (4 cycles without contention, at most
8 in the unit tests). At most TRACKERS - 1 request entries wait ahead of a
miss, and every entry that frees goes to them in order, so the miss starts its
back-invalidation within

   ceil(TRACKERS / BI_ENTRIES) x L_BI + TRACKERS x R

cycles of joining the queue. The second term covers waiters that release their
held entry and is reached only if each of them does so in turn. With dirty
victims, 40-cycle memory and 4-cycle mesh delays, L_BI is 60 to 80 cycles, so
the bound is 4 x 80 + 96 x 8 = 1,088 cycles at full size and 4 x 80 + 16 x 8 =
448 cycles at reduced size. The unit tests trk_bi_queue and trk_full_bi_queue
(make test) measure L_BI and check every wait against the bound.

5.11 Completion
---------------

A transaction completes, and lets the next request on its line start, only when
it has every snoop response, its CompAck if one is expected, the Comp of every
memory write it issued, a ReadReceipt for a DMT read without CompAck, and has
sent all of its own data flits.

The slice takes one CompAck on each of RXRSP0 and RXRSP1 in every cycle, for
the same or different entries. A CompAck may arrive in the same cycle as the
last snoop response of its own transaction, and both count towards
completion. A CompAck whose TxnID is not an entry waiting for one is logged as
ERR_UNKNOWN_DBID and changes nothing. Two such CompAcks in one cycle are two
error events, and so is the second of two CompAcks for one entry in one cycle.

5.12 Message sequences
----------------------

The messages that a requester sees for each request are listed below. Any
request with AllowRetry 1 can instead get RetryAck, later PCrdGrant, and is then
resent with AllowRetry 0. A bad request gets only Comp with NDERR.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Request
     - Messages after the request, in order
   * - ReadShared, ReadClean, ReadUnique
     - CompData x2 from S, O or H, then CompAck from R
   * - ReadOnce, ReadNoSnp
     - CompData x2 from S or H, then CompAck from R when ExpCompAck is 1
   * - CleanUnique, MakeUnique
     - Comp, then CompAck from R
   * - Evict, CleanShared, CleanInvalid, MakeInvalid
     - Comp
   * - WriteBackFull, WriteCleanFull, WriteEvictFull
     - CompDBIDResp, then CopyBackWrData x2 from R
   * - WriteUniqueFull, WriteUniquePtl
     - DBIDResp and Comp in either order, and NonCopyBackWrData x2 from R
       after DBIDResp
   * - AtomicStore
     - DBIDResp, NonCopyBackWrData x2 from R, then Comp
   * - AtomicLoad, AtomicSwap, AtomicCompare
     - DBIDResp, NonCopyBackWrData x2 from R, then CompData x2 from H
   * - PCrdReturn
     - none

6 Request pipeline
==================

On an idle slice, a request that meets no hazard and takes no valid victim
sends its ReadNoSnp or first snoop in cycle 6, counting the cycle in which
RXREQFLITV is high as cycle 0. A miss that takes a valid victim sends the first
snoop of its back-invalidation in cycle 6. A read that reads through the home
for it (section 5.10) sends its ReadNoSnp in cycle 6 as well, and every other
flit of such a miss waits until the way has been handed over to it. The
cycle of a response that is the first outbound flit of a request is free.

=====  ========================================================================
Cycle  Work
=====  ========================================================================
0      flit captured in the RXREQ input register
1      decode, legality, pool check, hazard compare, entry allocation, or
       RetryAck, or Comp with NDERR for a bad request
2      filter bank read, pinned ways of the set
3      tag compare of every way, hit way or victim way, owner and presence
4      decision, registered at the end of the cycle
5      action queued for the memory port or the snoop engine
6      FLITV of the ReadNoSnp or of the first snoop
=====  ========================================================================

The decision register of cycle 4 is not in the plan of the architecture, which
has the flit in cycle 5. It was added because the decision fans out to the
snoop engine, the data path and both links, and that path missed the clock by
about 590 ps at full size (section 15).

Admission takes one request per cycle. Only a full bank write queue stalls
cycle 2, and a stall holds back RXREQ credits. Requests that leave a hazard
chain and requests replayed after a wait re-enter at cycle 2 ahead of new
requests. Snoops to several targets leave at one per cycle.

7 Ordering
==========

The outcome of every place where requests can meet is given below. The
serialization order of a line is the order in which its requests are accepted,
counting a retried request at the acceptance of its resend.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Where requests meet
     - Outcome
   * - two requests to one line
     - Served one after the other in acceptance order. The later one starts its
       lookup only after the earlier one completes (section 5.11). Every read
       returns the last write serialized before it. This holds also for a
       request from an RN-F whose previous transaction on the line still
       waits for its CompAck or write data.
   * - lookups of one set in consecutive cycles
     - Each lookup sees the ways chosen by the lookups in the two cycles before
       it, and the ways in the bank write queue, as pinned and their
       pseudo-LRU updates as made. A victim way counts as pinned from cycle 3
       of the lookup that chose it, and the pin is registered by the end of
       cycle 4. Two misses cannot take the same way, and a request cannot
       join a way that is being taken as a victim. The lookup of an exclusive
       CleanUnique that misses counts as choosing a way, even when the
       CleanUnique then fails and allocates nothing. No pin is registered for
       that way, so only the lookups of the next two cycles see it. A
       CleanUnique that was handed a way while it waited on a full set and
       then fails keeps that way pinned until it completes.
   * - a hit on a way pinned by another entry
     - The request waits for that entry to complete and then looks up again.
       A hit on a way reserved for a waiting request (next row) waits in the
       same way.
   * - a full set (every way pinned)
     - The request waits. Requests waiting on a set are served in the order in
       which they started to wait, and the first way of the set to unpin is
       reserved for the first of them, so a miss in a hot set is served in
       bounded time. A lookup that finds every way pinned looks up again
       instead of waiting when a way of its set unpinned after its filter
       read.
   * - a back-invalidation and requests to the victim line
     - The back-invalidation goes to the head of the victim line's chain.
       Requests to that line accepted earlier wait behind it at lookup, and
       later ones join the tail of the chain. They find the line gone.
   * - all BI_ENTRIES in use
     - A miss that needs a victim waits for a free back-invalidation entry.
       Waiters are served in the order of their decisions (section 5.10).
   * - data buffer lines
     - A line is allocated before DBIDResp or CompDBIDResp, before a snoop
       that can return data, and before a home-bound read. Two lines are kept
       for back-invalidations. An entry without a line waits, and the order
       among waiters is free. Incoming RSP and DAT flits do not wait.
   * - request entries and retry credits
     - Section 8. While a credit of a type is owed, new requests of that type
       with AllowRetry set are retried even when entries are free.
   * - memory requests to one line
     - Only the entry that owns the line sends memory requests for it, and
       the next request on the line starts only after the Comp of every write
       and after the ReadReceipt or CompAck of a DMT read. The SN-F keeps
       same-line order from there (section 10).
   * - a snoop and a CopyBack from the snooped RN-F
     - The RN-F answers from its current state, and its CopyBackWrData carries
       the state left after the snoop (section 9). A CopyBack accepted after
       the snooping request sees the filter that the snoop left.
   * - CompAck and SnpRespFwded of one DCT read
     - Either order. The entry completes when both have arrived.
   * - responses of several snoop targets, two halves of a line
     - Any order.
   * - DBIDResp and Comp of one WriteUnique
     - Either order at the requester.
   * - PCrdGrant and the RetryAck it answers
     - The slice sends the PCrdGrant after the RetryAck that made the credit
       owed. The mesh can reorder them, so requesters accept either order.
   * - requests to different lines
     - No order. They complete in any order, and responses to one requester
       come in any order.

8 Retry
=======

Request Retry follows the AMBA CHI overview article (Japanese), sections "Two
kinds of credit: L-Credit and P-Credit" and "QoS (Quality of Service)".

8.1 Pools and credit types
--------------------------

Request entries fall into three pools. A request of a class with a reserve
takes a reserve entry while one is free and a shared entry otherwise.
Back-invalidation entries are separate and are not granted. The shared pool
and BI_ENTRIES are sized for the acceptance target with a full filter
(section 14.1).

=================================  =========  ==============  ===========  ========
Class                              PCrdType   Reserve         Full size    Reduced
=================================  =========  ==============  ===========  ========
reads, dataless requests, CMOs     0          none            shared only  shared
CopyBacks and Evict                1          RSV_CB          8            1
WriteUnique and atomics            2          RSV_WA          4            1
shared by every class              none       none            84           14
=================================  =========  ==============  ===========  ========

8.2 Acceptance
--------------

A request with AllowRetry 1 of type t is accepted when its reserve or the shared
pool has an entry that is neither in use nor promised to a granted credit, and
no credit of type t is owed to anyone. Otherwise the slice answers RetryAck with
PCrdType t and the ledger owes R one credit of type t.

A request with AllowRetry 0 must carry the PCrdType of its class. The slice
takes the type from the opcode and ignores the field. The request is accepted
and consumes one credit of that type granted to R, taking the promised entry.
With no such credit on record it is a bad request (ERR_NO_GRANT). It is answered
with Comp and NDERR and is not held in admission.

PCrdReturn gives one granted credit of its PCrdType back and releases the
promised entry. A PCrdReturn with no credit of that type granted to R, or with
PCrdType 3 or more, is logged (ERR_STRAY_PCRD) and dropped.

8.3 Ledger and grants
---------------------

The ledger keeps one record per NodeID (128 records). A record holds an owed
count and a granted count per type, the highest QoS among the requests retried
since the record last became owed, and an age. The age counts cycles from the
moment the record first owes a credit and clears when every owed count of the
record is zero. A record is aged when its age has reached AGING.THRESHOLD (256
after reset).

Whenever a pool entry usable by an owed type is free and unpromised, the slice
grants one credit. The type rotates round-robin among the types that are owed
and have room. Among the records owed that type, aged records are served first
in round-robin order by NodeID. With no aged record, the highest QoS wins and
ties go round-robin. Both round-robin orders start after the NodeID last
granted that type, whether that grant was aged or not. The grant sends
PCrdGrant, moves one credit from owed to granted, and promises one entry. The
selection takes a few pipelined cycles. The slice grants at most one credit
every two cycles, and a PCrdGrant that waits for TXRSP can leave in the cycle
after another.

8.4 Grant bound
---------------

The target of section 14 is measured at the following saturation load, at full
size and with AGING.THRESHOLD at 256.

* 16 RN-Fs (NodeIDs 0 to 15) each keep 8 requests outstanding with AllowRetry
  set. The requests are ReadShared, ReadUnique and ReadOnce in equal parts to
  random lines of a pool of 65,536 lines.
* QoS is drawn from 0 to 15 for each request, except that NodeID 0 always uses
  QoS 0.
* Memory latency is 60 cycles, and the mesh delays each DMT and DCT data flit
  by 1 to 40 cycles, drawn uniformly. Requesters answer snoops within 8 cycles
  and resend within 8 cycles of a PCrdGrant, oldest retried request first.

The mesh delay is part of the load. Without it an entry is held for about 70
cycles, the 84 shared entries turn over faster than RXREQ brings requests, and
no request is retried.

The bound follows from these steps.

1. The 128 outstanding requests are all of type 0 and share the 84 shared
   entries, counting promised ones. At most 128 - 84 = 44 credits are owed at
   once.
2. The grant rate cannot exceed 0.5 per cycle, because the slice grants at
   most one credit every two cycles and each retried request crosses RXREQ
   twice. At this load it is 0.41 per cycle (table below).
3. The record of a retried request is aged at most 256 cycles after the retry.
4. Aged records are served first and in turns, one credit per record per turn.
   A turn is at most 16 grants. The requester owes at most 8 credits and spends
   them oldest first, so the request is served within 8 turns, that is within
   128 grants or 128 / 0.41 = 312 cycles.
5. The grant pipeline and TXRSP add at most 8 cycles.

The worst grant latency is therefore 256 + 312 + 8 = 576 cycles, within the
1,024-cycle target for every QoS. The target holds for any grant rate of 0.17
per cycle (128 / 760) or more. Note that the backlog of 44 alone does not bound
one request, because round-robin between records lets later requests of other
requesters pass it.

The figures measured at this load are listed below. Both tests run in make
test.

=================================  ==========  ==================
Figure                             Measured    Test
=================================  ==========  ==================
grant rate                         0.41/cycle  top_retry_bound
worst RetryAck to PCrdGrant        266 cycles  top_retry_bound
worst for QoS 0, others at QoS 15  262 cycles  top_retry_storm
=================================  ==========  ==================

9 RN-F obligations
==================

The slice relies on the RN-Fs for the rules below. The testbench RN-F models
follow them, and a violation leaves the behaviour of the slice undefined.

The answer to each snoop from each state is fixed as follows. "fwd X" means
CompData with Resp X sent to FwdNID, and the second part is the response to the
home. UCE answers as I.

.. list-table::
   :header-rows: 1
   :widths: 8 13 13 13 11 14 14 14

   * - State
     - SnpShared, SnpClean
     - SnpOnce
     - SnpUnique, SnpCleanInvalid
     - SnpMakeInvalid
     - SnpCleanShared
     - SnpSharedFwd
     - SnpUniqueFwd
   * - I, UCE
     - SnpResp_I
     - SnpResp_I
     - SnpResp_I
     - SnpResp_I
     - SnpResp_I
     - SnpResp_I
     - SnpResp_I
   * - SC
     - SnpResp_SC
     - SnpResp_SC
     - SnpResp_I
     - SnpResp_I
     - SnpResp_SC
     - fwd SC, SnpRespFwded SC
     - fwd UC, SnpRespFwded I
   * - UC
     - SnpResp_SC
     - SnpResp_UC
     - SnpResp_I
     - SnpResp_I
     - SnpResp_UC
     - fwd SC, SnpRespFwded SC
     - fwd UC, SnpRespFwded I
   * - UD
     - SnpRespData_SD, to SD
     - SnpRespData_UD, keeps UD
     - SnpRespData_I_PD
     - SnpResp_I
     - SnpRespData_UC_PD, to UC
     - fwd SC, SnpRespFwded SD
     - fwd UD_PD, SnpRespFwded I
   * - SD
     - SnpRespData_SD
     - SnpRespData_SD
     - SnpRespData_I_PD
     - SnpResp_I
     - SnpRespData_SC_PD, to SC
     - fwd SC, SnpRespFwded SD
     - fwd UD_PD, SnpRespFwded I
   * - UDP
     - SnpRespDataPtl_I_PD
     - SnpRespDataPtl_I_PD
     - SnpRespDataPtl_I_PD
     - SnpResp_I
     - SnpRespDataPtl_I_PD
     - SnpRespDataPtl_I_PD
     - SnpRespDataPtl_I_PD

The other obligations are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Topic
     - Obligation
   * - snoops
     - Every snoop is answered, also while the RN-F has its own requests to
       the line outstanding. A clean holder returns data only by forwarding.
       Snoop responses carry RespErr OK, or DERR on data known to be bad.
   * - CopyBack crossing a snoop
     - A snoop that meets a CopyBack in flight (request sent, data not yet
       sent) is answered from the state the line has. The CopyBackWrData then
       carries the state left after the snoop (I after an invalidating snoop).
   * - CompAck
     - Sent after both CompData flits, or after Comp for a dataless request.
       Never sent in answer to a Comp with NDERR.
   * - CompData with NDERR
     - The data is undefined. The requester installs no line from it, and its
       copy stays in I.
   * - initial states
     - ReadShared, ReadClean, ReadUnique, ReadOnce and ReadNoSnp from I.
       CleanUnique from SC or SD. MakeUnique from I, SC or SD. Evict from UC,
       UCE or SC. WriteBackFull and WriteCleanFull from UD or SD.
       WriteEvictFull from UC. CleanShared from I, UC, UCE or SC. CleanInvalid,
       MakeInvalid and WriteUnique from I. An atomic from I, or from any state
       with SnpMe set.
   * - silent transitions
     - Only UC to UD (a store), UC to I, SC to I and UCE to I.
   * - stores
     - Only in UC, UCE, UD and UDP. A partial store into UCE makes UDP and a
       full one makes UD. A UDP line becomes UD when every byte is written,
       and otherwise leaves the cache only through a snoop.
   * - IDs
     - A TxnID is not reused while its request is outstanding. A requester
       keeps at most 4,096 requests outstanding to the slice, and a request
       answered with RetryAck stays outstanding until it is resent with its
       granted credit or the credit is given back with PCrdReturn.
   * - atomics
     - Addr aligned as section 3.5 requires, and BE of the write data marking
       exactly the operand bytes.
   * - retry
     - A granted credit is used for a resend with AllowRetry 0 and the PCrdType
       of its class, or given back with PCrdReturn.
   * - write data
     - Two flits. CopyBackWrData and WriteUniqueFull data have BE all ones
       (zero for CopyBackWrData in I). Bad data is marked with Poison, or
       sent with RespErr DERR, which the slice handles as section 11 gives.
       Any other RespErr is OK.
   * - link
     - Credits returned within 8 cycles (section 4.1).
   * - rates
     - Each RN-F takes one DAT flit and sends one RSP flit per cycle, and an
       RSP flit that waits takes either RXRSP channel that holds a credit.
       The acceptance target (section 14) assumes reads from at least four
       RN-Fs, so that no requester's own channels limit the rate.

10 SN-F obligations
===================

The SN-F must meet the rules below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Topic
     - Obligation
   * - CompData
     - One rule for every ReadNoSnp. Two CompData flits go to ReturnNID with
       TxnID ReturnTxnID, HomeNID the SrcID of the request, DBID the TxnID of
       the request, BE all ones, Resp DMTResp and RespErr DMTRespErr.
   * - read errors
     - When the access fails, DERR (data bad, Poison set on the bad granules)
       or NDERR (address does not decode) replaces DMTRespErr. The data of an
       NDERR response is undefined.
   * - ReadReceipt
     - Sent to the SrcID with TxnID of the request when Order is 0b01, once the
       read is ordered ahead of every later request to the line.
   * - writes
     - CompDBIDResp, or DBIDResp and later Comp, with TxnID of the request
       and DBID the ID of the SN-F. Write data arrives with TxnID that DBID.
       Comp means that every later request to the line sees the write. A
       failed write answers Comp with DERR or NDERR.
   * - same-line order
     - Requests to one line are performed in the order they arrive.
   * - throughput
     - One request accepted per cycle, with its latency pipelined. No retry,
       because every request from the slice has AllowRetry 0. For DMT the
       SN-F delivers two DAT flits per cycle towards the requesters, which
       the acceptance target (section 14) assumes.
   * - data checks
     - DataCheck generated on every flit sent, and Poison kept with the data.
   * - link
     - Credits returned within 8 cycles (section 4.1).
   * - reset
     - Section 13.

11 Errors
=========

Errors are reported in the response where one exists and logged in the error
registers (section 12) where none does. The error types are listed below.
ERR_ADDR is the line address (offset zero) wherever the column says line Addr.

.. list-table::
   :header-rows: 1
   :widths: 5 20 35 14 26

   * - Type
     - Name
     - Cause
     - ERR_ADDR
     - Action
   * - 1
     - ERR_BAD_REQUEST
     - unsupported opcode, illegal Size, ExpCompAck violation
     - Addr of the request
     - Comp with NDERR, no entry
   * - 2
     - ERR_NON_RNF_CACHING
     - request of section 5.9 not allowed for an I/O-coherent requester
     - Addr of the request
     - Comp with NDERR, no entry
   * - 3
     - ERR_NO_GRANT
     - AllowRetry 0 with no credit of the type granted
     - Addr of the request
     - Comp with NDERR, no entry
   * - 4
     - ERR_STRAY_PCRD
     - PCrdReturn with no credit of the type granted
     - Addr of the request
     - dropped
   * - 5
     - ERR_UNKNOWN_DBID
     - CompAck, snoop response, write data or memory response whose TxnID
       names no entry waiting for it
     - line Addr of the entry for a DAT flit or memory response whose TxnID
       names an entry holding a data buffer line, else 0
     - dropped
   * - 6
     - ERR_REQ_DATA_CHECK
     - DataCheck mismatch on an enabled byte of an RXDAT flit
     - line Addr of the entry
     - granules of the bad bytes poisoned
   * - 7
     - ERR_MEM_DATA_CHECK
     - DataCheck mismatch on a memory RXDAT flit
     - line Addr of the entry
     - granules of the bad bytes poisoned
   * - 8
     - ERR_MEM_WRITE
     - Comp with DERR or NDERR from the SN-F on a write
     - line Addr
     - transaction completes normally
   * - 9
     - ERR_LINK_PROTOCOL
     - flit on an RX channel with no credit outstanding, or a 16th credit on
       a TX channel
     - Addr of a REQ flit, else 0
     - flit or credit dropped

The source NodeID logged is the SrcID of the offending flit, and 0 for an
excess credit. The data buffer takes one DAT flit per cycle, from the requester
port ahead of the memory port, so it finds at most one error of types 5 to 7 in
a cycle. A memory response with an unknown TxnID in the same cycle is a second
event, and both are counted (section 12.3). The tracker raises up to four
events in a cycle (a bad request, an unknown CompAck on each RSP channel and a
failed memory write), and each is counted, so a failed write in the cycle of
a bad request or an unknown CompAck is a second event. Legality is checked
before pool room, so a bad request is never retried. Types 1, 2 and 3 are checked in that order, and only the first that
fails is logged. A bad request with AllowRetry 0 and a supported opcode uses up
a credit of its class granted to R, if there is one, and the promised entry is
released. A bad request of types 1 to 3 gets exactly one RSP Comp with NDERR,
Resp I, TxnID T and DBID 0, whatever its opcode. A write answered this way gets
no DBIDResp and its requester sends no data.

The slice takes one flit on each of RXRSP0, RXRSP1 and RXDAT in every cycle.
A SnpResp or SnpRespFwded on either RSP channel answers one snoop of the entry
named by its TxnID, and so do the two flits of a SnpRespData, SnpRespDataPtl
or SnpRespDataFwded together, counted when the second arrives. Answers to one
entry that arrive in the same cycle on all three channels are all taken, and
the entry's snoops are complete (section 5.11) once every snoop it sent has
been answered, in any order and on any channel. A flit is taken only while
its entry still waits for an answer beyond those taken ahead of it in the
same cycle, in the order RXRSP0, RXRSP1, RXDAT. A first data flit holds the
answer it belongs to until its second flit arrives.

A snoop response or snoop data flit that is not taken is an ERR_UNKNOWN_DBID
event. Its TxnID is above TRACKERS+BI_ENTRIES-1, or names an entry that has
no snoop waiting for an answer. Each such flit is one event, so both flits of
an unknown SnpRespData are logged. Up to three events can arrive in one
cycle, and each is counted in ERR_COUNT (section 12.3). The SOURCE captured
for them is the SrcID of the first in the order RXRSP0, RXRSP1, RXDAT.

The data errors behave as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Behaviour
   * - DataCheck
     - Generated on every DAT flit the slice sends, on both ports. Checked on
       every DAT flit received, on the enabled bytes for the requester port and
       on every byte for the memory port. A mismatch poisons the 64-bit
       granules of the bad bytes and is logged.
   * - Poison
     - Travels with its data into the buffer and out on CompData and memory
       writes. It is not logged. A 64-bit granule that the requester writes
       in full takes the Poison of the new flit. Every other write into a
       granule, fills included, can only add poison.
   * - DERR on a received DAT flit
     - The granules that the flit writes are poisoned. NDERR poisons nothing.
   * - DERR on a home-bound read
     - The CompData to the requester carries DERR.
   * - NDERR on a home-bound read
     - The CompData to the requester carries NDERR, and its data is undefined.
       The NDERR data fills no byte of the line. A merged read that plans a
       memory write (WriteNoSnpFull in section 5.3) sends WriteNoSnpPtl of
       the snooped bytes instead, and its failure is logged as ERR_MEM_WRITE.
       A merged ReadUnique also writes the snooped bytes with WriteNoSnpPtl,
       because a requester installs no line from a CompData with NDERR. Its
       Resp and the filter are as section 5.3 gives them.
   * - DERR or NDERR on a DMT read
     - Sent by the SN-F straight to the requester. The slice does not see it.
   * - DERR on snoop data
     - Treated like DERR on memory data.
   * - CopyBack written to memory
     - A failed write is logged (ERR_MEM_WRITE). The requester already has its
       CompDBIDResp.
   * - merge that ends in a memory write with no data returned
     - The valid bytes are written with WriteNoSnpPtl instead of reading
       memory.
   * - atomic whose line read returns DERR
     - The operation runs, the result is poisoned in the granules built on
       poisoned data, the line is written with that poison, and the answer
       carries DERR.
   * - atomic whose line read returns NDERR
     - No operation. The NDERR data fills no byte of the line. When a snoop
       returned partial dirty data (SnpRespDataPtl), those bytes are written
       with WriteNoSnpPtl, as for a merge with no data returned. Otherwise
       nothing is written. The answer (Comp or CompData) carries NDERR.
   * - operand with Poison
     - The result granules built on it are poisoned. An AtomicSwap of 8 bytes
       replaces its granule, which then takes only the operand poison. An
       AtomicCompare whose compare value or swap value has a poisoned granule
       poisons every granule of its result, whether the compare passes or not,
       because the result is chosen by the compare.
   * - failed write of any other transaction
     - Logged (ERR_MEM_WRITE). The requester is not told.

12 Registers
============

12.1 Access
-----------

The registers sit on APB at the offsets below. Every access completes with
pready high in its access phase, except that an access whose setup phase fell
in reset gets one wait state. The address is decoded and the read data is
registered in the setup phase, so prdata, pready and pslverr all come from
registers. An access to an offset not listed returns
pslverr high with pready, reads zero and writes nothing. A write to a read-only
register is ignored without an error. Bits not listed read zero.

==========  ============  ======  ============  ============================================
Offset      Register      Access  Reset         Content
==========  ============  ======  ============  ============================================
0x000       ID            RO      0x42484E46    block identifier
0x004       VERSION       RO      0x00010101    release 1.1.1
0x008       CONFIG0       RO      parameters    sizes, see below
0x00C       CONFIG1       RO      parameters    filter geometry, see below
0x010       NODE_ID       RO      straps        node_id and snf_node_id
0x020       CTRL          RW      0x00000007    transfer and link controls
0x024       AGING         RW      0x00000100    retry aging threshold
0x028       STATUS        RO      0x00000000    filter and link state
0x030       ERR_INFO      RO      0x00000000    first logged error
0x034       ERR_ADDR_LO   RO      0x00000000    address of the first error, bits [31:0]
0x038       ERR_ADDR_HI   RO      0x00000000    address of the first error, bits [51:32]
0x03C       ERR_CLEAR     WO      0x00000000    clears the error log
0x040       IRQ_ENABLE    RW      0x00000000    interrupt enable per error type
0x044       IRQ_STATUS    W1C     0x00000000    pending error per error type
0x048       ERR_COUNT     RO      0x00000000    number of logged errors
==========  ============  ======  ============  ============================================

12.2 Fields
-----------

The fields of each register are listed below.

============  =======  =============  ======  =========  ========================================
Register      Bits     Field          Access  Reset      Meaning
============  =======  =============  ======  =========  ========================================
VERSION       [7:0]    PATCH          RO      1          patch release number
VERSION       [15:8]   MINOR          RO      1          minor release number
VERSION       [31:16]  MAJOR          RO      1          major release number
CONFIG0       [7:0]    NUM_RNF        RO      param      64 at full size, 8 reduced
CONFIG0       [15:8]   TRACKERS       RO      param      96, 16
CONFIG0       [23:16]  BI_ENTRIES     RO      param      24, 4
CONFIG0       [31:24]  DATA_LINES     RO      param      32, 32
CONFIG1       [15:0]   SF_SETS        RO      param      4,096, 64
CONFIG1       [23:16]  SF_WAYS        RO      param      16, 16
CONFIG1       [31:24]  SF_BANKS       RO      param      4, 1
NODE_ID       [6:0]    NODE_ID        RO      strap      node_id
NODE_ID       [14:8]   SNF_NODE_ID    RO      strap      snf_node_id
CTRL          [0]      DMT_EN         RW      1          memory reads use DMT
CTRL          [1]      DCT_EN         RW      1          forwarding snoops are used
CTRL          [2]      RXRSP1_EN      RW      1          RXRSP1 grants credits, taken in STOP (4.4)
CTRL          [4]      REQ_TX_DEACT   RW      0          deactivate the requester port TX link
CTRL          [5]      MEM_TX_DEACT   RW      0          deactivate the memory port TX link
AGING         [15:0]   THRESHOLD      RW      256        age at which a retry record is served first
STATUS        [0]      SF_READY       RO      0          filter clear after reset has ended
STATUS        [5:4]    REQ_TX_STATE   RO      0          requester port TX link state
STATUS        [7:6]    REQ_RX_STATE   RO      0          requester port RX link state
STATUS        [9:8]    MEM_TX_STATE   RO      0          memory port TX link state
STATUS        [11:10]  MEM_RX_STATE   RO      0          memory port RX link state
ERR_INFO      [0]      VALID          RO      0          an error is logged
ERR_INFO      [1]      OVERFLOW       RO      0          a further error came while VALID was set
ERR_INFO      [7:4]    TYPE           RO      0          error type (section 11)
ERR_INFO      [14:8]   SOURCE         RO      0          source NodeID
ERR_ADDR_LO   [31:0]   ADDR_LO        RO      0          ERR_ADDR bits [31:0]
ERR_ADDR_HI   [19:0]   ADDR_HI        RO      0          ERR_ADDR bits [51:32]
ERR_CLEAR     [0]      CLEAR          WO      0          write 1 to clear the log, reads 0
IRQ_ENABLE    [15:0]   ENABLE         RW      0          bit t enables error type t
IRQ_STATUS    [15:0]   STATUS         W1C     0          bit t set by an error of type t
ERR_COUNT     [15:0]   COUNT          RO      0          logged errors, saturating at 0xFFFF
============  =======  =============  ======  =========  ========================================

The link state fields use the encoding STOP 0, ACTIVATE 1, RUN 2 and
DEACTIVATE 3. CONFIG0 reads 0x20186040 at full size and 0x20041008 at reduced
size. CONFIG1 reads 0x04101000 and 0x01100040.

12.3 Error log and interrupt
----------------------------

Every error event increments ERR_COUNT and sets bit t of IRQ_STATUS for its type
t. ERR_COUNT saturates at 0xFFFF. When ERR_INFO.VALID is 0 the event is
captured in ERR_INFO and ERR_ADDR and VALID is set. When VALID is 1 only
OVERFLOW is set.

Several events can come in one cycle, from one unit or from several. Each is
counted, every one of their type bits is set in IRQ_STATUS, the one with the
lowest type is captured, and OVERFLOW is set. Between events of equal type the
unit listed first below is captured: requester link, memory link, admission,
tracker, snoop engine, data path.

Every dropped flit and every excess credit is an event of its own. The
requester port can therefore report up to seven events in one cycle (four RX
and three TX channels), and the memory port up to four. When a link port's
event is captured, SOURCE and ERR_ADDR come from the first flit dropped in
that cycle in RXREQ, RXRSP0, RXRSP1, RXDAT order (RSP before DAT on the memory
port), and they are 0 when only excess credits came. Admission raises at most
one event per cycle, because it takes at most one request per cycle.

Writing 1 to ERR_CLEAR bit 0 clears ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI and
ERR_COUNT. An event in the same cycle as the clear is logged after it.

Writing 1 to a bit of IRQ_STATUS clears it, and a set in the same cycle wins.
The irq output follows the OR of IRQ_STATUS AND IRQ_ENABLE with at most one
cycle of delay. Bits of IRQ_STATUS for types that do not exist are never set.

Changes to CTRL.DMT_EN and CTRL.DCT_EN apply to requests that reach their
decision (cycle 4) after the write. A change of AGING.THRESHOLD applies from the
next cycle. CTRL.RXRSP1_EN is taken only while the requester port's RX link is
in STOP (section 4.4).

13 Reset
========

The slice has one clock domain and one reset. A reset of that domain loses every
transaction, owed and granted credit, link credit, exclusive monitor and filter
entry of the slice, and returns every register to its reset value. Nothing
survives in the slice. The reset is therefore a reset of the slice together with
the link layers of its partners.

Every output comes from a register (section 2). The LCRDV, LINKACTIVEACK,
LINKACTIVEREQ, FLITV, FLITPEND, TXSACTIVE, pready, pslverr and irq outputs fall
at the first rising edge of clk that samples rst_n low, and prdata reads zero
from that edge. They stay low while rst_n stays low. In the cycle in which
rst_n first goes low they can still show the values of the cycle before. A flit or APB access presented in a cycle whose closing edge
samples rst_n low is ignored, and an APB write that completes in such a cycle
has no effect. No port accepts a transfer while the logic behind it is in
reset.

The first cycle after reset is the first cycle whose closing edge samples
rst_n high. In it every link is in STOP and every output is still low. The APB
port accepts an access whose setup phase falls in it, and a flit presented in
it finds no credit outstanding, so it is dropped and logged (ERR_LINK_PROTOCOL).
TXSACTIVE and TX LINKACTIVEREQ on both ports rise in the next cycle. An RX
LINKACTIVEREQ is answered as in section 4.2. RXREQ credits wait for the filter
clear (section 4.3).

The partners must meet the following contract.

=================  ===========================================================
Partner            Contract
=================  ===========================================================
link partners      Reset their link layers with the slice, so that every link
                   starts in STOP with no credit held on either side.
requesters         Treat the reset as the loss of every line homed here, dirty
                   data included, and of every request, P-credit and owed
                   retry outstanding to the slice. Data or responses of a lost
                   transaction that arrive later are dropped.
SN-F               Discard every transaction from this slice, unfinished
                   writes, pending DMT CompData and ReadReceipts included,
                   before its links leave STOP. Memory content of lines with a
                   transaction in flight at the reset is undefined.
=================  ===========================================================

14 Performance targets
======================

The targets of the specification are listed below. The tests measure them at
full size with DMT and DCT enabled, link credits returned within 8 cycles and
snoops answered within 8 cycles. The filter-miss latency is measured in sets
that have an invalid way, and at both sizes in full sets, whose victim is held
in UC by one RN-F or in SC by two.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Target
     - Definition
     - Conditions
   * - idle latency, filter miss
     - The ReadNoSnp leaves with MEM_TXREQFLITV high no more than 6 cycles
       after the cycle in which RXREQFLITV carried the ReadShared
     - idle slice, links in RUN, credits held
   * - idle latency, single-owner hit
     - The SnpSharedFwd leaves with TXSNPFLITV high no more than 6 cycles
       after the cycle in which RXREQFLITV carried the ReadShared
     - idle slice, one other RN-F owns the line
   * - acceptance rate
     - A new request is accepted (not retried) on at least 95% of 20,000
       consecutive cycles
     - address-disjoint ReadShared offered every cycle, memory latency 40
       cycles, measured once with the filter empty and once with every way of
       every set valid
   * - retry grant bound
     - Every retried request is granted a P-credit within 1,024 cycles of its
       RetryAck, whatever its QoS
     - the saturation load of section 8.4

14.1 Budget with a full filter
------------------------------

With every way valid, each address-disjoint ReadShared misses, takes a victim
way and back-invalidates its line. In the acceptance test the victim has one
holder, which got UC from an earlier read and is therefore the owner. The cost
of one such read at the ports is listed below, with the rate that 0.95 reads
per cycle need.

==========================================  ====================  ==========  ==========
Resource                                    Per read              Needed      Provided
==========================================  ====================  ==========  ==========
RXREQ                                       1 request             0.95        1
TXSNP                                       1 SnpCleanInvalid     0.95        1
RXRSP0 and RXRSP1                           1 SnpResp, 1 CompAck  1.9         2
memory TXREQ                                1 ReadNoSnp (DMT)     0.95        1
DMT data, SN-F to requesters                2 CompData flits      1.9         2 (sec. 10)
filter bank port, spread over 4 banks       1 read, 1 write       0.48        1 per bank
==========================================  ====================  ==========  ==========

The entries and data lines are held for the lifetimes below, counted at the
conditions of the acceptance test (mesh delay 4 cycles each way, memory
latency 40 cycles, one RSP flit per cycle from each RN-F). A back-invalidation
lives from its decision in cycle 4 until its entry is free again.

==============================================  ======
Back-invalidation step                          Cycles
==============================================  ======
decision to SnpCleanInvalid FLITV               2
mesh to the holder, and its answer              5
mesh back                                       4
SnpResp to snoop summary at the tracker         2
summary to free entry                           3
L_BI                                            16
==============================================  ======

At this rate the back-invalidations of owner victims hold about 14 data
lines, so fewer than 16 lines are free as a read decides, and the read waits
for its back-invalidation and then sends a DMT ReadNoSnp (section 5.10). Only
when the stream starts or thins out do some reads go through the home. A read
lives from its allocation in cycle 1 until its entry is free again.

==============================================  ======
Read step                                       Cycles
==============================================  ======
allocation to decision                          3
back-invalidation                               16
way handed over to filter write queued          2
filter write queued to ReadNoSnp FLITV          3
memory latency                                  40
mesh to the requester                           4
CompAck sent and mesh back                      5
CompAck to free entry                           3
read life                                       76
==============================================  ======

At 0.95 reads per cycle the pools then need the following, so no size has to
change.

=======================  ===========================  ======  =========
Resource                 Need at 0.95 per cycle       Need    Size
=======================  ===========================  ======  =========
back-invalidation        0.95 x 16                    15.2    24
shared request entries   0.95 x 76                    72.2    84
data lines               0.95 x 14 (owner victims)    13.3    32 (2 kept for back-invalidations)
=======================  ===========================  ======  =========

The unit test trk_full_stream_mesh4 (make test) runs the tracker at full size
with these delays and one read per cycle into full sets, and measured 77
request entries, 15 back-invalidation entries and 19 data lines in use, within
every pool. The arithmetic gives 76, 16 and 14 at a rate of 1.0. The extra data
lines are held by the reads that go through the home whenever 16 lines are
free. top_accept_rate_full_filter accepts a read in every cycle with these
partner rates.

A victim with several holders costs one SNP flit and one SnpResp per holder. A
dirty victim adds a SnpRespData (two DAT flits on RXDAT), a WriteNoSnpFull
with two DAT flits on the memory TXDAT and a Comp, and L_BI grows to 60 to 80
cycles. BI_ENTRIES then allow about 24 / 70 = 0.34 such misses per cycle, and
further misses wait in order (section 5.10). These cases carry no target.

15 Design decisions
===================

Eight decisions change or complete the architecture after its second review.
The design review document holds the failing cases.

=====  ========================================================================
Item   Decision
=====  ========================================================================
1      For SnpUniqueFwd the forwarder, not the home, chooses UC or UD_PD and
       reports it in FwdState. The home sets only the permission, so a stale
       dirty hint cannot lose a store.
2      The RespErr of a DMT ReadNoSnp is the value for a successful read. The
       SN-F replaces it with DERR or NDERR when the access fails.
3      A failing exclusive CleanUnique sets the monitor of the requesting
       logical processor for the line, so a sequence that starts with a cache
       hit can pass.
4      The SN-F discards every transaction from the slice on reset, before its
       links leave STOP.
5      Back-invalidations have their own BI_ENTRIES (24 at full size) beside
       the 96 request entries, and a back-invalidation takes a data line only
       when the victim has an owner.
6      The decision of cycle 4 is registered before it reaches the snoop
       engine, the data path and the links, so a request that meets no hazard
       and takes no valid victim sends its ReadNoSnp or first snoop in cycle
       6, not in cycle 5 as planned. The idle latency is then six cycles from
       the cycle of RXREQFLITV (section 14).
7      The atomic ALU has three stages: the operand and old value, the 64-bit
       add and compare, then the operation select and the merge into the line.
8      A read that takes a valid victim reads through the home while half of
       the data lines are free, and its CompData waits in the buffer for the
       way. The plan has every allocating miss wait for the way before its
       ReadNoSnp, which put that ReadNoSnp 12 or more cycles after the
       6-cycle target. A DMT read cannot start earlier, because the SN-F could
       deliver the line before the filter lists the requester.
=====  ========================================================================
