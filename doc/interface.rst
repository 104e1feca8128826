==========================================
Rockwood-CCB Interface Specification
==========================================

1. Design
=========

Rockwood-CCB joins the coherent fabric of one socket (L) to one
socket-to-socket link, which leads to the peer socket (P). A die carries
three identical instances (``rw_ccb``), one per link of a fully connected
four-socket system. Toward the local fabric an instance is one caching agent
standing for the whole peer socket (for lines homed in L) and the home of
every line homed in P. The protocol engine runs from a 1,024 x 64-bit
transition table that software loads over APB.

The block has one clock (``i_clk``, 533 MHz) and one synchronous active-low
reset (``i_rst_n``). Every port is synchronous to ``i_clk``. A line is
64 bytes, so the 40-bit line address is bits 45:6 of the physical address
and a line is two 256-bit beats.

The configuration is chosen for the whole build by the ``RW_REDUCED`` define
(``rw_cfg_pkg``). Both ends of a link and the testbench must use the same
set. The sizes seen at the ports are given in the following table.

=============================  ==============  ==============
Parameter                      Full            Reduced
=============================  ==============  ==============
Outbound trackers              128             32
Inbound request trackers       128             32
Snoop entries to the peer      8               4
Snoop entries from the peer    8               4
Snoop filter                   4,096 x 8 ways  512 x 8 ways
Data buffer slots              192             48
Tracker ID width               9               7
Transition table               1,024 x 64      1,024 x 64
=============================  ==============  ==============

Tracker IDs are global. Outbound trackers come first, then inbound request
trackers, snoop-to-peer entries and snoop-from-peer entries, as listed in
the following table.

=====================  ===========  ===========
Kind                   Full         Reduced
=====================  ===========  ===========
Outbound               0 to 127     0 to 31
Inbound request        128 to 255   32 to 63
Snoop to peer          256 to 263   64 to 67
Snoop from peer        264 to 271   68 to 71
=====================  ===========  ===========

2. Ports
========

2.1 Local fabric
----------------

The fabric port has four channels in each direction. Messages are
SystemVerilog packed structs from ``rw_pkg`` (section 3). The receive
direction carries messages into the bridge and the transmit direction out of
it. The ports are listed in the following table.

======================  ===  ===================  =============================
Port                    Dir  Type (bits)          Description
======================  ===  ===================  =============================
``i_fab_rx_req_vld``    in   logic                Request valid, one message a
                                                  cycle
``i_fab_rx_req``        in   rw_fab_req_t (72)
``o_fab_rx_req_crd``    out  logic                One request credit per cycle
                                                  high
``i_fab_rx_snp_vld``    in   logic                Snoop valid
``i_fab_rx_snp``        in   rw_fab_snp_t (98)
``o_fab_rx_snp_crd``    out  logic                Snoop credit
``i_fab_rx_rsp_vld``    in   logic                Response valid
``i_fab_rx_rsp``        in   rw_fab_rsp_t (63)
``o_fab_rx_rsp_crd``    out  logic                Response credit
``i_fab_rx_dat_vld``    in   logic                Data beat valid
``i_fab_rx_dat``        in   rw_fab_dat_t (325)   One beat with its header
                                                  fields
``o_fab_rx_dat_crd``    out  logic                Data credit, one beat
``o_fab_tx_req_vld``    out  logic                Request valid
``o_fab_tx_req``        out  rw_fab_req_t
``i_fab_tx_req_crd``    in   logic                Request credit from the fabric
``o_fab_tx_snp_vld``    out  logic                Snoop valid
``o_fab_tx_snp``        out  rw_fab_snp_t
``i_fab_tx_snp_crd``    in   logic                Snoop credit
``o_fab_tx_rsp_vld``    out  logic                Response valid
``o_fab_tx_rsp``        out  rw_fab_rsp_t
``i_fab_tx_rsp_crd``    in   logic                Response credit
``o_fab_tx_dat_vld``    out  logic                Data beat valid
``o_fab_tx_dat``        out  rw_fab_dat_t
``i_fab_tx_dat_crd``    in   logic                Data credit, one beat
======================  ===  ===================  =============================

2.2 Link
--------

The link port has a header lane and a data lane in each direction, each
carrying one 256-bit flit a cycle (section 4). The ports are listed in the
following table.

======================  ===  ===================  =============================
Port                    Dir  Type (bits)          Description
======================  ===  ===================  =============================
``o_lnk_tx_hdr_vld``    out  logic                Header flit valid
``o_lnk_tx_hdr``        out  rw_hflit_t (256)     Header flit
``i_lnk_tx_hdr_rdy``    in   logic                Link layer takes the header
                                                  flit
``o_lnk_tx_dat_vld``    out  logic                Data flit valid
``o_lnk_tx_dat``        out  logic [255:0]        Data flit payload
``o_lnk_tx_dtag``       out  rw_dtag_t (10)       Data flit tag
``i_lnk_tx_dat_rdy``    in   logic                Link layer takes the data flit
``i_lnk_rx_hdr_vld``    in   logic                Received header flit valid
``i_lnk_rx_hdr``        in   rw_hflit_t
``i_lnk_rx_dat_vld``    in   logic                Received data flit valid
``i_lnk_rx_dat``        in   logic [255:0]
``i_lnk_rx_dtag``       in   rw_dtag_t
``i_lnk_up``            in   logic                Link state from the link layer
======================  ===  ===================  =============================

2.3 APB and interrupt
---------------------

The register port is a 32-bit APB3 slave with a 12-bit byte address
(section 5). The ports are listed in the following table.

======================  ===  ===================  =============================
Port                    Dir  Type (bits)          Description
======================  ===  ===================  =============================
``i_psel``              in   logic                PSEL
``i_penable``           in   logic                PENABLE
``i_pwrite``            in   logic                PWRITE
``i_paddr``             in   logic [11:0]         PADDR, byte address
``i_pwdata``            in   logic [31:0]         PWDATA
``o_prdata``            out  logic [31:0]         PRDATA
``o_pready``            out  logic                PREADY
``o_pslverr``           out  logic                PSLVERR
``o_irq``               out  logic                Interrupt, level, active high
======================  ===  ===================  =============================

2.4 Trace
---------

The trace port exists only when ``RW_TRACE`` is defined (the verification
build). It is listed in the following table and described in section 10.

======================  ===  ===================  =============================
Port                    Dir  Type (bits)          Description
======================  ===  ===================  =============================
``o_trc_vld``           out  logic                One retired transition
``o_trc``               out  rw_trc_t             Trace record, 328 bits full,
                                                  309 reduced
======================  ===  ===================  =============================

3. Local Fabric
===============

3.1 Flow control
----------------

Every channel uses credits and has no ready signal. The receiver grants one
credit with each cycle in which its credit output is high. A sender's
counter is zero after reset, and a message (a data beat on the data channel)
is sent only with a credit in hand. A sender sends at most one message (one
beat) a channel each cycle.

The bridge receive credits are given in the following table. After reset
ends the bridge grants them one pulse a cycle on each channel, and then one
credit each time an entry is freed. A SnpRsp with dirty set frees its entry
when it arrives. The two beats of a data message free their entries when
the engine takes the message. The bridge transmitters start with no credit
and send only what the fabric model has granted.

==========  =================
Channel     Credits
==========  =================
Request     4 messages
Snoop       4 messages
Response    4 messages
Data        8 beats
==========  =================

The two beats of a data message are sent beat 0 first and are never
interleaved with the beats of another message on the same channel. The
beats need not be in consecutive cycles. Messages on different channels have
no order relative to each other.

The fabric may hold back request credits for any time, also while its home
waits for the bridge's answer to a snoop. The bridge takes and answers
snoops without any request credit, its own or the peer's, so a snoop never
waits for a request message to be sent.

3.2 Message formats
-------------------

In every struct the first field is the most significant. The request
(``rw_fab_req_t``) has the fields in the following table.

=========  =====  ============================================================
Field      Bits   Meaning
=========  =====  ============================================================
op         71:67  Opcode (``rw_op_e``)
addr       66:27  Line address
src        26:21  Requester node
id         20:1   Requester transaction ID
owned      0      WriteBack of a line held in O (0 for M)
=========  =====  ============================================================

The snoop (``rw_fab_snp_t``) has the fields in the following table.

=========  =====  ============================================================
Field      Bits   Meaning
=========  =====  ============================================================
op         97:93  Opcode
addr       92:53  Line address
src        52:47  Node of the snooping home (the bridge on transmit)
id         46:27  Snoop ID, echoed in the snoop response
req_vld    26     ``req_node`` is valid
req_node   25:20  Forwarding target on receive. On transmit, the agent that
                  the broadcast leaves out
req_id     19:0   Requester transaction ID for a forwarding snoop
=========  =====  ============================================================

The response (``rw_fab_rsp_t``) has the fields in the following table.

=========  =====  ============================================================
Field      Bits   Meaning
=========  =====  ============================================================
op         62:58  Opcode
tgt        57:52  Destination node, used for routing
src        51:46  Sending node
id         45:26  ID of the request or snoop being answered
dbid       25:6   Responder ID, echoed as ``id`` of the CompAck or WrData
cst        5:3    Granted or final line state (``rw_cst_e``)
dirty      2      Data follows (SnpRsp)
poison     1      Response carries an error
fwded      0      Data was forwarded to the requester (SnpRsp)
=========  =====  ============================================================

The data beat (``rw_fab_dat_t``) has the fields in the following table. The
header fields are the same in both beats of a message.

=========  =======  ==========================================================
Field      Bits     Meaning
=========  =======  ==========================================================
op         324:320  Opcode
tgt        319:314  Destination node
src        313:308  Sending node
home       307:302  Home that answers the CompAck of a CompData. A home
                    sets its own node, a forwarding agent the node of the
                    home that snooped it, and the bridge its own node.
id         301:282  ID of the transaction being answered
dbid       281:262  Responder ID (CompData), echoed in the CompAck
cst        261:259  Granted state (CompData) or final state (SnpRspData)
dirty      258      Data is dirty
poison     257      Beat is poisoned
beat       256      Beat number, 0 first
data       255:0    Payload, bytes 0 to 31 of the line in beat 0
=========  =======  ==========================================================

The opcodes (``rw_op_e``) and the channels they use in each direction are
given in the following table.

==================  =====  ============  =============================
Opcode              Value  Receive       Transmit
==================  =====  ============  =============================
RdShared            1      request       request
RdUnique            2      request       request
CleanUnique         3      request       request
WriteBack           4      request       request
Evict               5      request
SnpShared           8      snoop         snoop
SnpUnique           9      snoop         snoop
SnpFwdShared        10     snoop
SnpFwdUnique        11     snoop
Comp                16     response      response
WrGo                17     response      response
SnpRsp              18     response      response
CompAck             19     response      response
ErrRsp              22     response      response
CompData            24     data          data
SnpRspData          25     data          data
WrData              26     data          data
==================  =====  ============  =============================

Line states (``rw_cst_e``) are I 0, S 1, E 2, O 3 and M 4.

3.3 Nodes and IDs
-----------------

Every agent, home and bridge is one node with a 6-bit ID. The bridge's node
ID is CTRL.NODE_ID, and it is placed in ``src`` of every message the bridge
sends. Requests are routed to the line's home by address. Snoops from the
bridge are broadcast to every local caching agent except the one named by
``req_vld``/``req_node`` and except the other bridges of the socket.
Responses and data are routed by ``tgt``.

Transaction IDs are opaque 20-bit values that the receiver echoes. The
bridge's own ID is ``{slot, tracker}`` (``rw_pkg::bridge_id``), with the
tracker in the low bits and zeros above the slot. A fabric model must echo
it unchanged.

3.4 Fabric rules
----------------

The fabric models must keep the following rules, which the bridge relies on.

* Clean copies (S, E) can be dropped silently. Dirty copies (M, O) leave
  only by WriteBack, except after a reset of a bridge alone (section 8).
* A home does not snoop a requester for a line between sending it the data
  and receiving its CompAck.
* A home accepts a request from an agent that it records as a holder.
* A CleanUnique whose copy was invalidated while it was pending is answered
  with CompData instead of Comp.
* A RdShared is granted S, E or O. An O grant passes a dirty copy to the
  requester, which must later write it back. The bridge grants O when a
  local owner gives up its dirty data on a snoop that serves the request.
* A snoop sent by the bridge is broadcast, and the fabric returns exactly one
  combined SnpRsp to the bridge (``cst`` the highest final state left among
  the agents, ``dirty`` set if data follows) and at most one SnpRspData with
  the dirty data.

The order in which a home serves the requests of one line is given in
section 9.4. The message flows (RdShared, RdUnique, CleanUnique, WriteBack,
Evict, plain and forwarding snoops) are specified in the Rockwood-CCB
Protocol Specification, section 4.

4. Link
=======

4.1 Flow control and order
--------------------------

The transmitter uses valid and ready on each lane. A flit is taken in a
cycle in which both are high. Once valid is raised, the flit and valid are
held until it is taken, except that peer loss withdraws valid. The receiver
has no ready, because credits guarantee space. The link layer must deliver
the flits of both lanes in the order in which they were taken. A flit taken
on either lane is delivered no earlier than any flit taken in an earlier
cycle on either lane, and flits taken in the same cycle are delivered in the
same cycle.

Credits are kept per virtual channel (VC) and count headers. The data VC
counts data headers, because the two data flits of a message are written
into a slot that the receiver reserved before the message was requested.
After reset each transmitter's counter for a VC starts at the peer's receive
capacity, given in the following table. A credit is returned when the
receiving engine takes the header.

==========  ====  ==========  =============
VC          Code  Full        Reduced
==========  ====  ==========  =============
Request     0     128         32
Snoop       1     128         64
Response    2     264         68
Data        3     192         64
==========  ====  ==========  =============

The response and data capacities cover every answer that a bridge can owe
its peer at one time, so a response or data message never waits for a
credit. A bridge receives at most one response for each of its outbound
trackers, snoop-to-peer entries and inbound request trackers (the last for a
BackInv), and at most one data message for each of its data slots. Because
no answer waits for a credit, answers drain from the output queues whatever
the peer's engine is doing, and two bridges that owe each other answers
cannot block each other's admission. The snoop capacity covers the credit
loop of a 200-cycle round trip at one BackInv for every line streamed at the
full data-lane rate.

4.2 Header flit
---------------

A header flit (``rw_hflit_t``) holds a credit field and three header slots,
laid out as in the following table.

============  =======  =======================================================
Field         Bits     Meaning
============  =======  =======================================================
crd           255:240  Credits returned for the reverse direction, 4 bits a
                       VC, the count for VC ``v`` at bits ``243+4v:240+4v``
hdr[2]        239:160  Header slot 2
hdr[1]        159:80   Header slot 1
hdr[0]        79:0     Header slot 0
============  =======  =======================================================

A flit carries at most one header of each VC, and up to 15 credits a VC.
When all four VCs have a header ready, the request VC is left out of the
flit unless it has been left out of 8 flits in a row, and then the snoop VC
is left out. A flit with no valid header may be sent to return credits
only. Any slot may hold any VC, and the receiver takes every valid slot.

A link header (``rw_lhdr_t``) has the fields in the following table.

=========  =====  ============================================================
Field      Bits   Meaning
=========  =====  ============================================================
vld        79     Slot holds a header
vc         78:77  Virtual channel (``rw_vc_e``)
op         76:72  Opcode
addr       71:32  Line address
src_trk    31:23  Sender's tracker
dst_trk    22:14  Receiver's tracker (responses and data headers)
slot       13:6   Request or snoop: sender's slot for the returned data.
                  WrGo: receiver's slot for the WrData
cst        5:3    Granted or final state
dirty      2      Data follows or data is dirty
poison     1      Error or poisoned data
nh         0      Request resent as not held after OwnedLocal
=========  =====  ============================================================

The opcodes on each VC are given in the following table.

========  ===================================================================
VC        Opcodes
========  ===================================================================
Request   RdShared, RdUnique, CleanUnique, WriteBack, Evict
Snoop     SnpShared, SnpUnique, BackInv (12)
Response  Comp, WrGo, SnpRsp, OwnedLocal (20), Stale (21), ErrRsp
Data      CompData, SnpRspData, WrData
========  ===================================================================

A request carries the sender's tracker and the slot reserved for its data.
A snoop carries the sender's tracker and slot in the same way. A BackInv
carries the victim line, the evicting tracker and its victim slot. Responses
and data headers carry the receiver's tracker in ``dst_trk`` and the
sender's in ``src_trk``. A dirty BackInv victim is returned as SnpRspData
with the BackInv response. The link flows are specified in the Rockwood-CCB
Protocol Specification, section 4.

4.3 Data flit
-------------

A data message is one header on the data VC plus two data flits. Each data
flit carries 256 bits of payload and a tag (``rw_dtag_t``) with the fields
in the following table. The tag names the receiver's slot, so a data flit
is written on arrival and never waits for its header.

=========  =====  ============================================================
Field      Bits   Meaning
=========  =====  ============================================================
slot       9:2    Receiver's data slot
beat       1      Beat number, 0 first
poison     0      Beat is poisoned
=========  =====  ============================================================

4.4 Order of header and data
----------------------------

The data of a message leads its header. The transmitter keeps the following
rules, which are seen at its ports.

* The two data flits of a message are taken beat 0 first, and no data flit
  of another message is taken between them. They need not be taken in
  consecutive cycles.
* Data messages are taken in the same order on both lanes. The n-th data
  header taken belongs to the n-th pair of data flits taken.
* The second data flit of a message is taken in an earlier cycle than its
  header. The header is carried by the first header flit that becomes valid
  after that cycle and after the flit that carried the previous data header.
  A header flit carries at most one data header.
* At most four data messages have their second data flit taken while their
  header is not yet taken. This is the largest lead of the data lane over
  the header lane, and it is reached when the header lane is held back by
  the link layer while the data lane is not.
* A snoop-VC header (SnpShared, SnpUnique, BackInv) is carried in a later
  header flit than the header of every data message that the bridge's
  engine sent before it. Headers of the other VCs may pass a data header
  that waits for its data.

The last rule keeps a BackInv behind the CompData, SnpRspData or WrData of
the same line that its engine sent earlier, so the peer never answers a
BackInv from a state that the data would change.

A link layer delivers a header in the same cycle as the second data flit of
its message when both were taken in the same cycle, and a receiver must
accept that. Because the link layer keeps the order of taking, a receiver
always has both data flits of a message by the cycle in which its header
arrives. The bridge therefore offers a data header to its engine as soon as
the header is received, and relies on the data being in its slot by then.
The inbound latency of a data message (section 11) is counted from the cycle
its header is valid at the link port.

After peer loss the transmitter discards every message that it still holds
or is given, with valid low on both lanes. It handles each discarded message
as if the link layer had taken it: the data of a data message is read, the
slot that the message frees after its read is freed, and a release on
transmission is applied.

4.5 Link state
--------------

``i_lnk_up`` is high while the link layer carries traffic. A fall of
``i_lnk_up`` after it has been high since reset is peer loss (section 7.3).
The link model must report a reset of either end as the link going down at
both ends, and must discard traffic in both directions once the link is
down. After peer loss the bridge transmits no flit and ignores received
flits until its own reset. Valid is low on both lanes from the second cycle
after ``i_lnk_up`` falls.

5. Registers
============

5.1 Access
----------

A write takes effect at the end of the access cycle in which PSEL, PENABLE
and PREADY are high. A read returns the register value of the setup cycle.
PREADY is high in the first access cycle (no wait state), with the
following exceptions.

* A read of TBL_DATA_LO has one wait state for the table RAM.
* An access whose setup cycle the bridge did not see has one wait state.
  This is an access with PSEL and PENABLE already high in the first cycle
  after reset (section 8).
* PREADY is low while reset is asserted.

PSLVERR is raised with PREADY for an offset that is not in the map
(including an offset that is not a multiple of 4), for a write to a
read-only register, and for a write of TBL_DATA_HI while the table window is
closed. An access with PSLVERR has no effect, and its read data is zero.
Bits not listed in a register are reserved, ignored on write and read as
zero.

5.2 Register map
----------------

The registers are listed in the following table. Access types are RO (read
only), RW (read and write) and W1C (write one to clear).

=======  ============  ======  ===========  ==================================
Offset   Name          Access  Reset        Content
=======  ============  ======  ===========  ==================================
0x000    ID            RO      0x52434342   Identification ("RCCB")
0x004    VERSION       RO      0x00000100   Version and size set (0x00010100
                                            reduced)
0x008    CTRL          RW      0x00000000   Enable, table valid, peer
                                            absent, node ID
0x00C    QSC           RW      0x00000000   Quiesce step
0x010    STATUS        RO      inputs       Idle, link and window status
0x014    SLOT_USED     RO      0x00000000   Data buffer slots in use
0x020    TO_EPOCH      RW      0x00001000   Cycles per age tick
0x024    TO_LIMIT      RW      0x0000020F   Timeout and escalation limits
0x040    TBL_ADDR      RW      0x00000000   Table window index
0x044    TBL_DATA_LO   RW      0x00000000   Entry bits 31:0 (held for write)
0x048    TBL_DATA_HI   RW      0x00000000   Entry bits 63:32
0x04C    TBL_STAT      W1C     0x00000000   Refused row and its index
0x060    ERR_STAT      W1C     0x00000000   Error status and log valid
0x064    ERR_IRQ_EN    RW      0x00000000   Interrupt enables
0x068    ERR_INFO      RO      0x00000000   First error: type, code, index,
                                            tracker
0x06C    ERR_ADDR_LO   RO      0x00000000   First error: line address 31:0
0x070    ERR_ADDR_HI   RO      0x00000000   First error: line address 39:32
0x074    ERR_CNT       RO      0x00000000   Errors after the first
=======  ============  ======  ===========  ==================================

5.3 Fields
----------

The fields of every register with more than one field, or with a field
narrower than the register, are given in the following table.

=============  =========  ===================================================
Register       Bits       Field and meaning
=============  =========  ===================================================
VERSION        7:0        MINOR, 0
VERSION        15:8       MAJOR, 1
VERSION        16         REDUCED, 1 in the reduced size set
CTRL           0          EN, engine enable
CTRL           1          TBL_VLD, table valid. The engine runs only while EN
                          and TBL_VLD are both set and TBL_STAT.REFUSED is
                          clear
CTRL           2          PEER_ABSENT, every local snoop is answered with
                          poisoned data (section 8). The bridge clears it at
                          the first clock edge at which ``i_lnk_up`` is high
                          after reset, and from that edge a write of 1 has
                          no effect
CTRL           13:8       NODE_ID, the bridge's fabric node ID
QSC            1:0        STEP, quiesce step 0 to 3 (section 6.3)
STATUS         0          OTRK_IDLE, no outbound tracker active
STATUS         1          ITRK_REQ_IDLE, no inbound request tracker active
STATUS         2          ALL_IDLE, no tracker active and the engine empty
STATUS         3          SF_INIT_BUSY, filter sweep after reset in progress
STATUS         4          LNK_UP, ``i_lnk_up``
STATUS         5          PEER_LOST, peer loss seen since reset
STATUS         6          EN, engine running (CTRL.EN and CTRL.TBL_VLD set,
                          TBL_STAT.REFUSED clear)
STATUS         7          TBL_WIN, table window open
SLOT_USED      8:0        COUNT
TO_EPOCH       15:0       CYCLES, cycles per age tick, 0 stops ageing. A
                          write applies to the running tick period, which
                          ends once it has lasted the new value, at once if
                          it already has
TO_LIMIT       3:0        TO, age in ticks at which a tracker times out, 0
                          disables timeouts
TO_LIMIT       11:8       ESC, age in ticks at which a request tracker
                          escalates its side, 0 disables escalation
TBL_ADDR       9:0        INDEX, entry index ``{state, code}``
TBL_STAT       0          REFUSED, an entry was refused at load since this
                          bit was last cleared (section 6.2). Write 1 to
                          clear it and INDEX.
TBL_STAT       25:16      INDEX, index of the first refused entry, zero
                          while REFUSED is clear
ERR_STAT       0          PROTO, protocol error
ERR_STAT       1          TIMEOUT, tracker timeout
ERR_STAT       2          PEER_LOST, peer loss
ERR_STAT       3          TBL, table entry refused at load
ERR_STAT       8          LOG_VLD, ERR_INFO and ERR_ADDR hold an error
ERR_IRQ_EN     3:0        Enables for ERR_STAT bits 3:0
ERR_INFO       2:0        TYPE: 0 none, 1 protocol, 2 timeout, 3 peer loss,
                          4 table entry refused
ERR_INFO       7:4        CODE, the row's err field, or 15 for a row that is
                          not valid or not defined for its event
ERR_INFO       17:8       TIDX, table index of the transition or of the
                          refused entry
ERR_INFO       28:20      TRK, tracker
ERR_ADDR_HI    7:0        Line address bits 39:32
ERR_CNT        15:0       COUNT, saturating at 0xFFFF
=============  =========  ===================================================

The idle bits of STATUS (OTRK_IDLE, ITRK_REQ_IDLE, ALL_IDLE) read as zero
for 8 cycles after each write of QSC, so that a request already taken by
the engine is counted before software sees idle. STATUS is sampled one cycle
before it is read.

``o_irq`` is high while any ERR_STAT bit 3:0 is set together with its enable.

6. Transition Table
===================

6.1 Entry layout
----------------

A table entry (``rw_tent_t``) is 64 bits and indexed by ``{state[3:0],
code[5:0]}``. Its fields are given in the following table. The meaning of
each field is given in the Rockwood-CCB Microarchitecture Specification,
section 4.

=========  =====  ==================================
Field      Bits   Content
=========  =====  ==================================
vld        63     Row valid
nxt        62:59  Next state
nxt_vic    58:55  Next state when a victim was taken
msg0       54:41  Message 0: dst 54:51, op 50:46,
                  st 45:43, var 42:41
msg1       40:27  Message 1: dst 40:37, op 36:32,
                  st 31:29, var 28:27
sf_op      26:23  Filter operation
sf_pin     22     Pin bit
t_alloc    21     Allocate tracker
t_free     20     Free tracker
t_wait     19     Wait on the holder
t_park     18     Park on the holder
t_hold     17     Write the holder's state
slot_op    16:15  Slot operation
frel       14:13  Fast release
resend     12     Resend
wake       11     Wake parked entries
save       10     Save message fields
err        9:6    Error code
rsvd       5:0    Zero
=========  =====  ==================================

6.2 Window
----------

The table is reached through TBL_ADDR, TBL_DATA_LO and TBL_DATA_HI.

* A write of TBL_DATA_LO holds bits 31:0. A write of TBL_DATA_HI writes
  ``{TBL_DATA_HI, TBL_DATA_LO}`` to entry TBL_ADDR and then increments
  TBL_ADDR.
* A read of TBL_DATA_LO reads entry TBL_ADDR and returns bits 31:0. It
  never returns the value held for a write. A following read of
  TBL_DATA_HI returns bits 63:32 of that entry and then increments
  TBL_ADDR.
* TBL_ADDR wraps from 1,023 to 0.

Reads are allowed at any time. A write of TBL_DATA_HI is allowed only while
the window is open (STATUS.TBL_WIN). The window is open while the engine is
not running (STATUS.EN clear) or while QSC.STEP is 3 and STATUS.ALL_IDLE is
set. Outside it the write is refused with PSLVERR and TBL_ADDR is unchanged.

Each entry written in the open window is checked against the load rule of
the Rockwood-CCB Microarchitecture Specification, section 4.5. An entry that
the rule refuses is not written, and entry TBL_ADDR keeps its previous
value. The write completes without PSLVERR and TBL_ADDR is incremented as
for an accepted entry. The first refused index is held in TBL_STAT, and each
refused entry is logged as a table error (section 7.1). While
TBL_STAT.REFUSED is set the engine does not run, whatever CTRL and QSC
hold, and the window stays open. TBL_STAT names only the first refused
entry, so software clears TBL_STAT, writes the whole corrected table again
and checks TBL_STAT.REFUSED once more before it starts the engine.

6.3 Load procedure
------------------

At boot, software writes CTRL.NODE_ID, loads the 1,024 entries from index 0
(TBL_ADDR = 0, then TBL_DATA_LO and TBL_DATA_HI for each entry), reads them
back if it wishes, checks that TBL_STAT.REFUSED is clear, and then sets
CTRL.EN and CTRL.TBL_VLD with CTRL.PEER_ABSENT clear. After a reset of the
bridge alone, CTRL.PEER_ABSENT is set in the same write (section 8). The
engine admits nothing until the filter sweep after reset has ended
(STATUS.SF_INIT_BUSY clear).

A table is reloaded under traffic in three quiesce steps, which stop new
events at the engine's admission. The steps are given in the following
table.

====  ================================================  =====================
Step  New events stopped                                Reported by
====  ================================================  =====================
1     Fabric requests                                   STATUS.OTRK_IDLE
2     Fabric requests and link requests                 STATUS.ITRK_REQ_IDLE
3     Every request and snoop, fabric and link          STATUS.ALL_IDLE
====  ================================================  =====================

Steps 1 and 2 are system-wide. Every bridge of the system is taken to the
step, and every bridge must report it, before any bridge is taken to the
next. Snoops keep running at step 2, because a home in any socket can be
waiting on one.

Step 3 is then taken by one bridge at a time. Software writes QSC.STEP =
3, waits for STATUS.ALL_IDLE, loads and checks the table (entries and
TBL_STAT), and writes QSC.STEP = 2 before the next bridge is taken to
step 3. Software never leaves step 3 with TBL_STAT.REFUSED set, because a
bridge with it set stays stopped after that write and its snoops would
then wait without a bound. If the corrected table is not at hand,
software writes the previous table again, clears TBL_STAT and then leaves
step 3, all within the time limit of this step. A bridge at step 3
drains, because the only bridge it can wait on is its peer, which is at
step 2 and admits the snoops that it forwarded. The broadcast of a link
snoop reaches the agents of its socket only (section 3.3). The two
bridges of one link at step 3 together would each hold a snoop that the
other must admit, so neither would drain. Snoops that reach a bridge at
step 3 wait in its receive queues, so its window stays open for the whole
load. Such a snoop ages in the bridge that sent it, so one bridge's step
3 must end well within the timeout (TO_LIMIT.TO ticks of TO_EPOCH.CYCLES
cycles).

When every bridge has been loaded, software writes QSC.STEP = 0 to every
bridge, in any order. No bridge is released earlier, because its new
requests would wait at peers held at step 2 and could time out there.

7. Errors
=========

7.1 Error log
-------------

Four kinds of error are logged. A protocol error is reported by the engine
for a transition whose row is not valid, is not defined for its event, or
carries a nonzero error code. A valid row is not defined for an event when
it uses a tracker action, filter operation, victim slot message or queue
that the event does not support (Rockwood-CCB Microarchitecture
Specification, section 4.5). A timeout is reported when the engine takes a
tracker's timeout event. Peer loss is reported once, when it is detected. A
table error is reported for each entry refused at load (section 6.2). Each
sets its ERR_STAT bit. The timeout and peer-lost transitions of the table
carry no error code, so neither sets ERR_STAT.PROTO or counts again in
ERR_CNT. A late answer to a tracker that has timed out is a protocol error
(Rockwood-CCB Protocol Specification, section 7.1).

The first error after reset, or after LOG_VLD is cleared, is captured in
ERR_INFO and ERR_ADDR and sets LOG_VLD. For a timeout only TYPE and TRK are
captured, for peer loss only TYPE, and for a table error TYPE and TIDX. The
other fields read zero. Every later error increments ERR_CNT. When errors
arrive in the same cycle, they are captured in the order protocol error,
timeout, peer loss, table error, and the rest are counted. Writing 1 to
LOG_VLD clears ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI and ERR_CNT. A status bit
set and cleared in the same cycle stays set, and an error in the cycle
LOG_VLD is cleared is captured.

A row that is not valid, or not defined for its event, completes its event
with the class's error response, so that no requester or home waits forever.
A request gets an error completion with poisoned data. A snoop gets a
poisoned response if it hits an owned or exclusive filter entry and an
invalid response otherwise. A response on such a row is dropped, and its
tracker keeps its state and waits for the answer it still needs, for its
timeout or for peer loss (Rockwood-CCB Microarchitecture Specification,
section 4.4). A link response or data header on such a row, or one that
names a free tracker, still counts as taken for the peer-loss order of
section 7.3.

7.2 Timeouts and escalation
---------------------------

Every tracker has an age that restarts on each of its transitions and
advances by one on every tick (TO_EPOCH.CYCLES cycles). Ticks are global,
so a tracker reaches age ``n`` between ``(n-1)`` and ``n`` tick periods
after its last transition. A tracker reaching TO_LIMIT.TO raises a timeout
event. The table completes the local side with poisoned data or an error
response, but the tracker keeps its ID and slot until the late response
arrives or the peer is lost, so that late data never lands in a reused slot.
Late data is written back to the peer before the tracker is freed.

An event of an existing tracker whose row is not valid or not defined for
it is dropped without a state write (section 7.1), so it does not restart
the age, and in this section the last transition of a tracker is the last
one that wrote its state. A
peer that keeps sending headers that are dropped therefore cannot hold off
the timeout.

The timeout transition of a tracker is made within a window after its last
transition. With E for TO_EPOCH.CYCLES, L for TO_LIMIT.TO and N for the
number of entries in the tracker's bank, the window runs from (L - 1) x E to
L x E + N x 191 + 19 cycles. The outbound trackers form one bank, and the
inbound request trackers and both kinds of snoop entry form the other.

The upper end allows for a bank whose entries all come due at once. The age
reaches L at most L x E cycles after the last transition, and the bank's
sweep reads one entry a cycle, so the entry is found due within N cycles.
Due entries are offered one at a time, so the last one waits for N - 1 takes
before its own. Select takes the bank's offer within 10 selections of the
take before it, because the response class rotates over eight sources and
a starved snoop and a starved request can each take one selection.

An event is committed at most 19 cycles after it is taken. It can wait 7
cycles in the skid entry behind an event held in lookup and is then held
itself for at most 8 cycles: 5 behind an older event of the same tracker,
filter set or line, 2 more for a wake or resend, and 1 for a snoop that
reads its holder's entry after a repeated compare. The take and the three
stages to commit add 4 (Rockwood-CCB Microarchitecture Specification,
sections 3.1, 3.3 to 3.5). Select is stopped only by a full skid entry or a
waiting fast release, and both wait for events already taken, so it makes a
selection at least every 19 cycles. Each entry thus costs 1 cycle of sweep
and 10 x 19 = 190 cycles of offer, and the last timeout needs 19 cycles more
to commit.

The upper end of the window for each bank is given in the following table,
beyond L x E.

======================================  ===  ================
Bank                                    N    Upper end
======================================  ===  ================
Outbound, reduced size set              32   6,131 cycles
Inbound and snoop, reduced size set     40   7,659 cycles
Outbound, full size set                 128  24,467 cycles
Inbound and snoop, full size set        144  27,523 cycles
======================================  ===  ================

The window holds while the engine is enabled and the response class is
admitted, that is, while no output queue that a response can reach is
almost full. A timeout comes later by the time that either condition is
not met. Fast releases that pass locks to waiters one after another stop
select for 2 cycles each beyond this, while each waits for the list job of
the one before.

Ages are kept as 8-bit epoch stamps, so a sweep pass that lasts more than
256 - L epochs can read an entry's age after it has wrapped and pass it by
for one more pass. The window therefore holds for E x (256 - L) greater
than N x 191 + 19, which the reset values meet in every bank (for the full
inbound bank and L = 15, E of 115 or more). With a smaller E, and when a
sweep stays stopped for more than 240 epochs, a timeout can come up to 256
epochs late (Rockwood-CCB Microarchitecture Specification, section 7.5).

A timeout event whose tracker makes a transition after the event was taken
is dropped, because the transition restarted the age. The timeout stays
logged.

A request tracker whose age reaches TO_LIMIT.ESC puts its side into
escalation until it completes. An escalated outbound tracker stops new
fabric requests, and an escalated inbound tracker stops new link requests.
The other side is never held back.

7.3 Peer loss
-------------

Peer loss is detected when ``i_lnk_up`` falls after it has been seen high
since reset. It is sticky until reset (STATUS.PEER_LOST). A low ``i_lnk_up``
that has not been high since reset is not peer loss, and local snoops are
then answered as section 8 gives. Every tracker that is active at the loss,
or becomes active later, then receives exactly one
peer-lost event and completes its local side, so that no local home or
requester is left waiting (CompAck sent, data dropped). A request that
waits behind another transaction of its line receives its event once it
has started. A link response or data header received before the loss is
taken by its tracker ahead of the tracker's peer-lost event, whether or
not its row is valid. New local
requests for free peer-homed lines are completed with poisoned data or an
error response. A request of a line held by an older transaction waits for
the line lock (section 9.1), then starts its transaction and is completed
by its peer-lost event, so a WriteBack gets WrGo and its data is dropped.
Local snoops that hit an owned or
exclusive filter entry are answered with poisoned data, and other hits with
a clean invalid response. Poisoned data sent on the fabric after the loss
carries two zero beats, because the peer's data may never have reached the
slot. The messages used in each case are given in the Rockwood-CCB Protocol
Specification, section 7.2.

Once every transaction of the local socket has completed, STATUS.ALL_IDLE
is set. Link flits received after the loss are discarded.

8. Reset
========

Reset clears every tracker, queue, credit counter and line lock, and returns
every register to its reset value (section 5.2). The error log, table-valid
and enable are therefore cleared. The table RAM keeps its contents, and a
table loaded before the reset is used again once software sets CTRL.EN and
CTRL.TBL_VLD. That holds only for a load that ended with TBL_STAT.REFUSED
clear before the reset. A reset during a load, or while REFUSED is set,
clears TBL_STAT although entries may be missing or refused, so software
loads the whole table again before it sets CTRL.TBL_VLD. The load rule is
checked at load only, and entries that were never written hold power-up
contents, which is why the boot procedure writes all 1,024 entries.

No port accepts a transfer while reset is asserted. The fabric credit
outputs stay low, PREADY is low and received link flits are ignored. The
initial fabric credits are granted only after reset ends (section 3.1), the
link credit counters restart at the peer's capacities, and the filter is
swept invalid before the engine admits its first event. An APB access may
start in the first cycle after reset, the first cycle in which ``i_rst_n``
is high.

A reset of one instance alone is seen by its partner as peer loss, because
the link layer reports the link down at both ends. The partner completes
the transactions of its own socket (section 7.3) and stays in peer-lost
mode until its own reset, so both ends of a link are reset to resume
traffic. Software should wait for the partner's STATUS.ALL_IDLE before it
resets the partner.

After a reset of the bridge alone the peer may still hold a local line
modified, and the filter has just been swept invalid, so it cannot vouch for
any line. Software then sets CTRL.PEER_ABSENT together with CTRL.EN, which
opens a window in which the bridge answers every local snoop with poisoned
data, in the messages of a snoop that hits an owned or exclusive filter
entry after peer loss (Rockwood-CCB Protocol Specification, section 7.2).
Such a snoop sends nothing on the link and keeps no snoop-to-peer entry.
This is not peer loss, so STATUS.PEER_LOST stays clear and nothing is
logged. The bridge clears CTRL.PEER_ABSENT at the first clock edge at which
``i_lnk_up`` is high after reset, and the window does not open again before
the next reset, because a later write of 1 has no effect. Software may also
close the window by writing 0. Each snoop is decided when the engine looks
it up (Rockwood-CCB Microarchitecture Specification, section 3.4), so a snoop
that is received before the edge and looked up after it is answered from the
filter. An answer from the filter after the link is up relies on the partner
socket having dropped its copies of this socket's lines before traffic
resumes over the link.

At a system reset software leaves CTRL.PEER_ABSENT clear. No socket holds a
line of another yet, so every local snoop is answered from the filter and
none with poison, also on an instance whose link trains late or never comes
up (an unused link of the die, or one that fails to train).

The engine takes no event while CTRL.EN or CTRL.TBL_VLD is clear, so a snoop
of the bridge waits in its receive queue, and every later transaction of
its line waits at the home behind it. After a reset of the bridge alone,
software therefore writes CTRL.NODE_ID, checks the table or loads it again
(as given above), and sets CTRL.EN, CTRL.TBL_VLD and CTRL.PEER_ABSENT before
the homes start duty 2 below. It runs these steps from code and data that
the peer socket cannot have held, because a read of a line that the peer
held can wait behind the homes' snoops of the bridge. Software does not take
the bridge to quiesce step 3 (section 6.3) until duty 2 is complete,
because step 3 holds those snoops in the same way.

The socket has no record of the lines that the peer held when one bridge
alone is reset, so the system settles them before traffic resumes over the
link. Both ends of the link are reset by then, and the following duties
apply to each of the two bridges.

1. A home ends every transaction of a request that the bridge sent before
   the end of its reset without waiting for the bridge. A read ends as if
   its CompAck had arrived, so the bridge stays recorded as a holder in the
   granted state. A WriteBack whose WrData has not arrived ends with memory
   unchanged and the line poisoned. A snoop that the bridge took and had
   not answered is ended by the fabric with poisoned data.
2. A shared copy is clean, so memory holds the newest value of a line that
   the bridge held only shared. The home drops every record of the bridge
   holding a line shared, without a snoop, before the bridge grants its
   first snoop credit after the reset, and a transaction that ends later
   under duty 1 leaves no shared record of the bridge. Before the link is
   brought up again, the home resolves every other line that it shows the
   bridge holding by a snoop to the bridge, which the bridge answers with
   poisoned data. These are the lines that the home granted the bridge in
   E, M or O, or that an owner forwarded to the bridge dirty. The home
   cannot tell whether an exclusive copy was written, so memory of such a
   line is then poisoned rather than stale. A poisoned answer from the
   bridge to a snoop of any other line, judged by the home's record when
   it sent the snoop, leaves memory unchanged and not poisoned. This
   covers a line that the bridge held only shared and every snoop that the
   record does not call for, so a home that snoops every node loses no data
   by the window. It holds for a snoop that the bridge took before its
   reset and the fabric ended, and for one that reached the bridge after
   its reset.
3. Before the link is brought up again, each of the two sockets drops its
   copies of the lines homed by the other, clean or dirty. A dirty copy of
   the reset socket's lines has already been marked by poison under duty 2.
   From the loss of the link until this duty is met, these copies are
   outside coherence, because the other socket's home grants the lines to
   its own agents without them. They must not be read or written in that
   time. For a planned reset of a bridge alone, software of both sockets
   drops them before the reset, writing back the dirty ones while the link
   is still up, and takes no new copies across the link after that.

Software holds the link down until both sockets have met duties 2 and 3. A
home keeps poison with a line until a dirty WrData or SnpRspData without
poison writes it, and answers a read of a poisoned line with poisoned
CompData. A read issued after duty 3 of a line that a reset alone affected
therefore returns the newest value of the line or poisoned data, never an
older value. A line that the bridge held only shared is not poisoned by
the reset, so a read of it returns the newest value.

The bridge keeps none of its transactions through a reset, so the fabric
settles them. A request or snoop that the bridge took and had not answered
is ended by the fabric. Every response and data message addressed to the
bridge that answers a message sent by the bridge before the end of its
reset is discarded by the fabric. This holds for a message queued for the
bridge, for one in flight and for one that an agent or home sends after
the reset ends, such as the CompAck of data that the bridge sent in its
last cycles before the reset. Requests and snoops that wait for the bridge
are delivered after the reset with its new credits (section 3.1).

Fabric egress sends beat 1 of a data message at least one cycle after beat
0 (Rockwood-CCB Microarchitecture Specification, section 8.1), so a reset
can fall between the two beats. The fabric discards a data message whose
beat 1 the bridge had not sent before the reset, and ends its transaction
as one that the bridge had not answered, as given in the following table.

==========  ==========================================================
Message     Transaction ended by the fabric
==========  ==========================================================
CompData    The requester's read, as a request that the bridge took
            and had not answered
WrData      The WriteBack, with memory unchanged and the line poisoned
            (duty 1)
SnpRspData  The home's snoop, answered with poisoned data
==========  ==========================================================

The bridge cannot tell a late answer from a current one, which is why the
fabric must discard them. A late CompAck or WrGo names a tracker that is
free or already serves a new transaction under the same ID, and a data
message is written into the slot that its ID names before its tracker is
looked up. A response or data message that reaches a free tracker has no
valid row in the shipped table, so it is dropped as section 7.1 gives and
logged as a protocol error.

9. Conflicts and Order
======================

9.1 Requests on one line
------------------------

A bridge receives requests for a line from one source only, which is the
fabric for peer-homed lines and the link for local lines. Requests for one
line are served in the order in which they arrive at the bridge. A request
that finds the line locked waits in the line's retry queue, and the lock
passes to the oldest waiter. Requests for different lines, and messages of
different classes, are served in any order. Between sockets, the order of
requests for one line is set by its home.

9.2 Snoop and request on one line
---------------------------------

A snoop never waits for a request to be granted. It is answered from the
state of the transaction holding the line, with the outcomes given in the
following table.

==================================  ==========================================
Case                                Outcome
==================================  ==========================================
Peer snoop, local request to a      Answered from the local socket's current
peer-homed line whose link          state. The snoop is ordered before the
response has not arrived            request.
Peer snoop, link response of that   Waits until the transaction completes
request already arrived             (local CompAck). The snoop is ordered
                                    after the request.
Local snoop, peer request active    Answered from the transaction's state.
on a local line                     The local home orders the two.
Snoop on a line with an active      Waits until the back-invalidation is
back-invalidation or snoop to the   answered or the snoop completes. A
peer                                victim answered with dirty data gives
                                    that data to the snoop, and the
                                    victim's WriteBack is not sent or ends
                                    stale.
==================================  ==========================================

A waiting snoop is woken before any waiting request on every release of the
transaction it waits for.

9.3 Writeback crossing a snoop
------------------------------

A snoop that finds the line under a pending writeback is answered from the
writeback's data, waiting for that data if it is still on its way. The
writeback is then completed as Stale without moving data or, when it already
waits at the home for WrGo, with WrData in state I that leaves the home's
memory unchanged. A back-invalidation victim's WriteBack that crosses a
snoop of the victim ends in the same way, and the grant of the request that
took the victim is sent without waiting for its WrGo. A home side that
receives a writeback for a line its filter no longer shows held answers
Stale.

9.4 Filter eviction racing an upgrade
-------------------------------------

A request whose filter set is full evicts a valid unpinned way chosen by a
rotating pointer and sends BackInv for the victim. A dirty victim is
written back to the home after the home has answered the request's own
read. A snoop of the victim line is held until the BackInv response
arrives. A request of the victim line waits, keeping its line lock, until a
clean BackInv response has arrived or the victim's data has reached the
home, by its WrData or by the answer of a local snoop that took it
(Rockwood-CCB Protocol Specification, section 4.5). A peer CleanUnique that
finds its line pending is therefore served after the back-invalidation
and, finding the filter invalid, is answered with CompData (as RdUnique)
instead of Comp. A request whose set has no unpinned way is retried later
without blocking its queue.

When a local snoop takes the victim's data while the victim's WriteBack
waits at the home, the request's grant is sent at once, and the WriteBack
is answered later with WrData in state I. A request of the victim line
that the bridge sends meanwhile must be served after that WriteBack, and
the bridge relies on the following rule for it. A home serves the requests
of one line one at a time, in the order in which they reach it, and the
requests of one requester reach the home in the order in which they were
sent.

9.5 Shared resources
--------------------

Every data message sinks on arrival, because its slot is reserved before
the request or snoop that asks for it is sent, and the response class never
needs request-queue space. Snoop entries are separate from request
trackers, so snoops are served while every request tracker is busy. A
message whose tracker kind has no free entry waits in its receive queue and
holds back the credits of that queue. Headers of different VCs in one link
flit, and fabric messages on different channels, have no order.

10. Trace Port
==============

The trace port reports one record for every transition the engine retires,
one cycle after its commit. A fast release is reported in the record of the
commit of its cycle (``rel_vld``), or in a record of its own with ``frel``
set when nothing commits in that cycle. A CompAck that a row sends on
transmission while its tracker is kept (``FREL_ACK_TX``) is not a release
and is not reported. ``seq`` counts records from 0 after reset and
increments by exactly one a record. No record is reported while reset is
asserted. The record (``rw_trc_t``) has the fields in the following table,
widths given for the full set.

==============  =====  =======================================================
Field           Bits   Meaning
==============  =====  =======================================================
seq             32     Retire sequence number
trk             9      Tracker of the transition
holder          9      Line holder found in the CAM
holder_vld      1      ``holder`` is valid
tidx            10     Table index ``{state, code}``
tent            64     Table entry used
addr            40     Line address
sf_wr           1      Filter way written
sf_set          12     Filter set
sf_way          3      Filter way
sf_old_vld      1      ``sf_old`` holds the way before the write
sf_old          39     Way before the write (``rw_sfway_t``)
sf_new          39     Way after the write
trk_alloc       1      Tracker allocated
trk_free        1      Tracker freed
slot_alloc      1      Slot allocated
slot            8      Slot allocated
slot_free       1      Slot freed
slot_freed      8      Slot freed
vslot_alloc     1      Victim slot allocated
vslot           8      Victim slot allocated
vslot_free      1      Victim slot freed
vslot_freed     8      Victim slot freed
frel            1      Record of a fast release alone, no transition
bad_row         1      Row was not valid, or not defined for its event
rel_vld         1      A fast release is applied in this record's cycle
rel_trk         9      Tracker released
rel_slot_free   1      The release frees ``rel_slot``
rel_slot        8      Slot freed by the release
rel_vslot_free  1      The release frees ``rel_vslot``
rel_vslot       8      Victim slot freed by the release
==============  =====  =======================================================

11. Performance
===============

The targets that the tests measure are given in the following table.
Latency is counted from the cycle the message is valid at the input port to
the cycle its first flit or message is valid at the output port, without
contention and with credits available.

==========================================  ==================================
Measure                                     Target
==========================================  ==================================
Outbound request, fabric to link            10 cycles
Inbound response, link to fabric            8 cycles
Streaming remote reads, lines not held,     90% of the data lane
free filter ways, 200-cycle link round
trip, with a home that answers in 20
cycles
==========================================  ==================================
