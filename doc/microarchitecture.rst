==========================================
Rockwood-CCB Microarchitecture
==========================================

.. This file is the working contract between the units. Section headings are
   fixed; the text below each is kept in step with the RTL.

1. Units and Connections
========================

The bridge is built from eleven units around the protocol engine (rw_pe).
Every message that enters the bridge is decoded by rw_fab_if or rw_lnk_if
into one engine event (``rw_evt_t``). The engine looks up the transition,
writes the trackers, the filter and the CAM, and pushes up to two outgoing
messages (``rw_omsg_t``) into the output queues. Data never passes through
the engine. It is written into data buffer slots by the receivers and read
out by the transmitters.

The connections between the units are listed in the following table.

=============  ==============  ===============================================
From           To              Content
=============  ==============  ===============================================
rw_fab_if      rw_pe           Four event sources (request, snoop, response,
                               data), each ``vld``/``evt``/``pop``
rw_lnk_if      rw_pe           Four event sources (request, snoop, response,
                               data header), each ``vld``/``evt``/``pop``
rw_lnk_if      rw_pe           Fast release after transmission (``rw_rel_t``)
rw_lnk_if      rw_otrk/itrk    Response-arrived flag set, two ports
rw_pe          rw_fab_if       Four output queues (``rw_omsg_t``), almost
                               full back; parked CompAck from fast release
rw_pe          rw_vca          Four link output queues, almost full back
rw_vca         rw_lnk_if       Up to one header per VC for the next flit
rw_lnk_if      rw_vca          Credits returned by the peer, per VC
rw_pe          rw_otrk/itrk    Entry read (select), entry, state and free
                               writes (commit), allocation at select
rw_otrk/itrk   rw_pe           State, valid and flag arrays; timeout and
                               peer-lost events; escalation
rw_pe          rw_cfl          Compare (select), insert, wait, park,
                               release, wake-parked and resend (commit)
rw_cfl         rw_pe           Match and holder (lookup); wake events
rw_pe          rw_sf           Set read and lookup (select), way write
                               (commit)
rw_pe          rw_dbuf         Slot allocation at select, frees at commit
rw_fab_if      rw_dbuf         Data write (ingress) and read (egress)
rw_lnk_if      rw_dbuf         Data write (receive) and read (transmit)
rw_csr         rw_pe           Enable, node ID, quiesce step, table window
rw_pe          rw_csr          Error reports, busy
rw_pe          rw_trc          One record per retired transition
=============  ==============  ===============================================

2. Tracker IDs and Fabric IDs
=============================

Every tracker entry has one global ID. Outbound entries come first, then
inbound request entries, then snoop-to-peer entries, then snoop-from-peer
entries (``rw_cfg_pkg::OTRK_BASE`` and the following bases). The ID width is
``TRK_IDX_W`` inside the bridge and 9 bits on the link.

The bridge's own fabric ID for a transaction is ``{slot, tracker}``
(``rw_pkg::bridge_id``). The fabric echoes it in every response and data
message, so the receivers find both the tracker and the data slot without a
tracker read. The fabric treats IDs as opaque 20-bit values.

3. Engine Events
================

3.1 Sides and codes
-------------------

The table index is ``{state[3:0], code[5:0]}``. Codes 0 to 23 belong to the
home-proxy side (outbound trackers and snoop-from-peer entries, lines homed
in the peer). Codes 24 to 63 belong to the agent-proxy side (inbound request
trackers and snoop-to-peer entries, local lines). Each side has its own 16
states, and state 0 is idle on both.

The agent-side request codes (``EV_A_L_RDS`` to ``EV_A_L_EVICT``) and snoop
codes (``EV_A_F_SNPS``, ``EV_A_F_SNPU``) are bases. The engine adds the filter
state of the line (``rw_fst_e``: invalid 0, shared 1, owned 2, exclusive 3) to
form the code. Forwarding snoops use the same codes as their plain forms and
carry ``fwd`` in the event.

3.2 State field of the key
--------------------------

The state field is chosen as follows.

* An event for an existing tracker uses that tracker's state.
* A new event uses the state of the line's holder when the CAM reports one,
  and idle otherwise.
* A woken request uses its own tracker's state.
* A woken snoop uses the holder's state, or idle when it has none or is the
  holder itself.

3.3 Classes and admission
-------------------------

Responses (fabric response and data channels, link response and data VCs,
fast release excluded) are the response class. Snoops (fabric snoop channel,
link snoop VC, snoop wakes) are the snoop class. Requests (fabric request
channel, link request VC, request wakes, resends) are the request class.
Timeout and peer-lost events are response class. Select gives responses
priority over snoops and snoops over requests, with a starvation counter
that lets a lower class through after ``STARVE_LIMIT`` (8) consecutive losses.

An event is admitted only when the following hold.

* No output queue that its class can reach is almost full. A response-class
  event can reach the response and data queues of both ports and the fabric
  snoop queue. It never needs fabric or link request-queue space. Snoop and
  request classes can reach every queue.
* A new request or snoop has a free tracker of its kind and the slots its
  kind can need: one for an outbound request, a snoop to or from the peer,
  and two for an inbound request (its own data and a dirty victim).
* The engine is enabled and the quiesce step does not block the source
  (section 8).
* An escalated side blocks new requests from its own source (section 7).

Trackers and slots are taken at select and given back at commit when the
row does not keep them.

3.4 Interlocks
--------------

A younger event is held in lookup while an older event in table read,
execute or commit has the same tracker, the same filter set or the same line.
While lookup is held, the CAM compare, the tracker read and the filter read
are repeated every cycle for the held event. There are no bypasses.

Three cases are decided by hardware before the table is read.

* A new snoop whose line holder has its response-arrived flag set is parked
  on the holder (rule R2).
* A new agent-side request or snoop whose line is in a pending way (a
  back-invalidation victim) is parked on the way's owner and woken when the
  back-invalidation completes.
* A new agent-side request whose set has no unpinned way is given a tracker
  and put back as a resend, so it is retried later without blocking its
  queue.

4. Table Entry
==============

The 64-bit entry (``rw_tent_t``) has the fields in the following table.

==========  ====  ============================================================
Field       Bits  Meaning
==========  ====  ============================================================
vld         1     Row is valid. An invalid row gives the error completion.
nxt         4     Next state of the event's tracker (holder if ``t_hold``)
nxt_vic     4     Next state instead of ``nxt`` when ``SF_ALLOC`` took a
                  victim
msg0, msg1  14    Outgoing messages: queue, opcode, state source, variant
sf_op       3     Filter update
sf_pin      1     Pin bit written with ``SF_SET_*``
t_alloc     1     Allocate a tracker of the event's kind; it takes the line
                  lock when the line has no holder
t_free      1     Free the tracker and release the line
t_wait      1     Allocate and append to the holder's retry queue
t_park      1     Allocate and park on the holder
t_hold      1     Write ``nxt`` to the holder instead of the own tracker
slot_op     2     Keep the preallocated slot, free the slot, or free the
                  victim slot
frel        2     Arm fast release on local CompAck or on transmission
resend      1     Raise a request-class resend event for the tracker
wake        1     Wake parked entries without releasing the line
save        1     Store the event's message fields in the tracker entry
err         4     Error code logged with the transition (0 for none)
rsvd        7     Zero
==========  ====  ============================================================

4.1 Message variants
--------------------

Each message names a queue, an opcode, a state source (``rw_mst_e``) and a
two-bit variant. The builder fills every other field from the event and the
tracker entry as listed below.

==========  =======  =========================================================
Queue       Variant  Fields
==========  =======  =========================================================
FAB_REQ     0        Tracker line, ID ``{slot, tracker}``
FAB_REQ     1        Victim line, ID ``{vslot, tracker}``
FAB_SNP     0        Tracker line, names nobody
FAB_SNP     1        Tracker line, names the requester (excluded from the
                     broadcast)
FAB_RSP     0        To the requester (``req_node``, ``req_id``), DBID
                     ``{slot, tracker}``
FAB_RSP     1        To the home that snooped (``req_node``, ``req_id``)
FAB_RSP     2        CompAck to the home, ID from the event's DBID
                     (``aux_id``) or the stored one
FAB_DAT     0        To the requester, data from ``slot``
FAB_DAT     1        To the home after its WrGo, data from ``slot``
FAB_DAT     2        To the forwarding target (``aux_node``, ``aux_id``)
FAB_DAT     3        To the home after its WrGo, data from ``vslot``
LNK_REQ     0        Tracker line, own slot for the response data
LNK_REQ     1        As 0, marked not held
LNK_SNP     0        Tracker line, own slot for snoop data
LNK_RSP     0        To the peer tracker
LNK_RSP     1        To the peer tracker, carrying the own slot (WrGo)
LNK_DAT     0        To the peer tracker and its slot, data from ``slot``,
                     slot freed after the read
LNK_DAT     1        As 0, slot kept
==========  =======  =========================================================

The back-invalidation for a victim is built by the hardware when
``SF_ALLOC`` takes a victim. It goes on the link snoop VC with the victim's
line, the evicting tracker and the victim slot.

4.2 Filter operations
---------------------

``SF_ALLOC`` picks an invalid unpinned way or, when none is left, a valid
unpinned victim, pins it and records it in the tracker. A victim way keeps
its tag and state, is marked pending and names the tracker as owner.
``SF_SET_I`` to ``SF_SET_E`` write the line's tag and that state at the
line's way (the hit way, or the tracker's way), with ``sf_pin`` as the pin
bit. ``SF_SET_EV`` takes the state from the event (shared for S, exclusive
for E or M, owned for O). ``SF_VICDONE`` turns the tracker's pending way into
the tracker's own line, invalid and pinned, and wakes entries parked on the
tracker.

5. Commit
=========

Commit writes, in one cycle, the tracker state and entry, the CAM operation,
the filter way, slot keeps and frees, and up to two messages. Every retired
transition produces one trace record.

6. Fast Release
===============

A row with ``frel`` set arms its tracker. For ``FREL_ON_ACK`` the next
CompAck from the local requester, and for ``FREL_ON_TX`` the end of
transmission of the row's link message, frees the tracker, releases the line
and sends the parked message, without a transition. The parked message is
carried with the outgoing message (``park_*``), so the release needs no
tracker read. A fast release waits while any event in lookup, table read,
execute or commit names the tracker as its own or as the line's holder, and
select does not take a new event for a line that has a release waiting.

7. Retry Queue, Parking and Escalation
======================================

rw_cfl keeps a holder bit per CAM entry. A request that waits is appended
to the holder's retry queue. At release the lock passes to the oldest
waiter in the same cycle, and the waiter is woken. Parked entries are woken
before it. Wakes are kept as one pending bit per tracker, so they never
overflow.

Every tracker has a coarse age counter that advances on the timeout epoch
and restarts on every transition. A request tracker whose age passes the
escalation threshold puts its side into escalation, which blocks new
requests from its own source only (fabric for outbound, link for inbound).

8. Quiesce
==========

Quiesce has three steps, each applied to every bridge before the next
begins. Step 1 stops new fabric requests and reports when the outbound
trackers are idle. Step 2 also stops new link requests and reports when the
inbound request trackers are idle. Step 3 also stops new fabric snoops and
reports when every tracker is idle and the engine is empty. Link snoops are
admitted in every step.
