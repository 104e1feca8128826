==========================================
Rockwood-CCB Microarchitecture
==========================================

1. Units and Connections
========================

The bridge is built from eleven units, with the protocol engine (rw_pe) at
the center. Every message that enters the bridge is decoded by rw_fab_if or
rw_lnk_if into one engine event (``rw_evt_t``). The engine looks up the
transition, writes the trackers, the filter and the CAM, and pushes up to
two outgoing messages (``rw_omsg_t``) into the output queues. Data never
passes through the engine. It is written into data buffer slots by the
receivers and read out by the transmitters.

The connections between the units are listed in the following table.

=============  ==============  ===============================================
From           To              Content
=============  ==============  ===============================================
rw_fab_if      rw_pe           Four event sources (request, snoop, response,
                               data), each ``vld``/``evt``/``pop``
rw_lnk_if      rw_pe           Four event sources (request, snoop, response,
                               data header), each ``vld``/``evt``/``pop``
rw_lnk_if      rw_pe           Fast release after transmission, or the
                               CompAck of a kept tracker (``rw_rel_t``)
rw_lnk_if      rw_otrk/itrk    Response-arrived flag set, two ports
rw_pe          rw_fab_if       Four output queues, almost full back, parked
                               CompAck from fast release
rw_pe          rw_vca          Four link output queues, almost full back
rw_vca         rw_lnk_if       Up to one header per VC for the next flit
rw_lnk_if      rw_vca          Credits returned by the peer, per VC
rw_pe          rw_otrk/itrk    Entry read (select), entry, state and free
                               writes (commit), allocation at select
rw_otrk/itrk   rw_pe           State, valid and flag arrays, timeout and
                               peer-lost events, escalation
rw_pe          rw_cfl          Compare (select), insert, wait, park,
                               release, wake-parked and resend (commit)
rw_cfl         rw_pe           Match and holder (lookup), wake events
rw_pe          rw_sf           Set lookup (select), way write (commit)
rw_pe          rw_dbuf         Slot allocation at select, frees at commit
rw_fab_if      rw_dbuf         Data write (ingress) and line read (egress)
rw_lnk_if      rw_dbuf         Data write (receive) and line read (transmit)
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
tracker read. A tracker that holds no slot in a slot field stores the
all-ones value, which is never a slot index at either size.

3. Engine Pipeline
==================

3.1 Stages
----------

The engine retires one transition a cycle through five stages, listed in the
following table.

===========  ===============================================================
Stage        Work
===========  ===============================================================
Select       Class arbitration and admission, tracker and slot preallocation,
             CAM compare, tracker entry read and filter lookup issued
Lookup       Lookup entry and skid entry. CAM, tracker and filter results
             arrive, interlocks, hardware cases, 10-bit table index formed
Table read   Table RAM returns the 64-bit entry
Execute      Messages built, filter update and victim, slot and tracker
             actions decided
Commit       Tracker, CAM, filter and slot writes, messages pushed, trace
             record
===========  ===============================================================

Lookup has two entries in two registers that are used in turn. A flop
names the register of the lookup entry, and the other register is the skid
entry. Select takes an event whenever the skid entry is free at the start of
the cycle. The event goes to the lookup entry when lookup is empty, and to
the skid entry otherwise. When the lookup entry leaves, the flop turns and
the skid entry becomes the lookup entry.

The CAM compare and the tracker and filter reads share one port. It is
given, from flops, to the lookup entry when that entry repeats its reads,
otherwise to the skid entry when it is full, and otherwise to the select
candidate. For the candidate the CAM and the filter are read for select's
pick (section 3.6). An event for an existing tracker takes its line address
from the tracker entry in lookup. A wake or a resend replay needs the CAM
and the filter with that address, so it spends two extra cycles in lookup.

3.2 Sides and codes
-------------------

The table index is ``{state[3:0], code[5:0]}``. Codes 0 to 23 belong to the
home-proxy side (outbound trackers and snoop-from-peer entries, lines homed
in the peer). Codes 24 to 63 belong to the agent-proxy side (inbound request
trackers and snoop-to-peer entries, local lines). Each side has its own 16
states, and state 0 is idle on both.

The agent-side request codes (``EV_A_L_RDS`` to ``EV_A_L_EVICT``) and snoop
codes (``EV_A_F_SNPS``, ``EV_A_F_SNPU``) are bases. The engine adds the filter
state of the line (``rw_fst_e``: invalid 0, shared 1, owned 2, exclusive 3) to
form the code. A new fabric snoop that leaves lookup while CTRL.PEER_ABSENT
is set (section 3.4) adds the exclusive state whatever the filter shows,
unless its line is in a pending way.
Forwarding snoops use the same codes as their plain forms and carry ``fwd``
in the event.
WrData is split by its state before select, into ``EV_H_F_WRDATA`` when dirty,
``EV_H_F_WRDATA_O`` when dirty in state O and ``EV_H_F_WRDATA_C`` when clean.

A link response or data header is keyed by its opcode and by the kind of
tracker that ``dst_trk`` names. A header that only a faulty peer sends takes
the error code of a side. A request with an undefined opcode takes
``EV_A_F_ERR`` and a snoop with an undefined opcode ``EV_H_L_ERR``. A
response or data header whose opcode does not fit its tracker takes
``EV_H_L_ERR`` for an outbound tracker or snoop-from-peer entry and
``EV_A_F_ERR`` for an inbound tracker or snoop-to-peer entry. A misfit header
of the home side runs the row of ``EV_H_L_ERR`` in the tracker's state, as
the peer's own ErrRsp does. The rows of ``EV_A_F_ERR`` are written for the
local fabric's error responses, so the engine tells a link header of that
code apart by its source (link response or data VC) and executes it as a
row that is not valid. A new event with either error code is executed that
way too (section 4.4).

The state field is chosen as follows.

* An event for an existing tracker uses that tracker's state.
* A new event uses the state of the line's holder when the CAM reports one,
  and idle otherwise.
* A woken request uses its own tracker's state. This includes an inbound
  request woken from its park, which comes on the parked wake port. That
  port carries snoops too, so lookup tells a woken snoop by the kind of its
  tracker, never by the port.
* A woken snoop uses the holder's state, or idle when it has none or is the
  holder itself.
* A new or woken snoop whose line is in a pending way uses the state of the
  way's owner, which it takes as its holder. This key is formed in the same
  way after peer loss and while the peer is absent, and neither of the
  completions of section 3.4 replaces it. The owner can hold the victim's
  dirty data or owe the home its WriteBack, and only its rows can answer
  the snoop from the victim slot and end that WriteBack stale. A snoop with
  an undefined opcode is not keyed on the owner (section 4.4).
* A resend of a tracker in the idle state replays its stored request with
  the filter state added to the code. A resend marked as moved (section
  7.4) uses EV_H_RESEND with state 0. Any other resend uses the side's
  resend code with the tracker's own state.

3.3 Classes and admission
-------------------------

Responses (fabric response and data channels, link response and data VCs)
and the timeout and peer-lost events are the response class. Snoops (fabric
snoop channel, link snoop VC, parked wakes) are the snoop class. Requests
(fabric request channel, link request VC, lock handoff wakes, resends) are
the request class. Select gives responses priority over snoops and snoops
over requests. Sources of one class take turns. A class that has lost
``STARVE_LIMIT`` (8) consecutive selections is taken next. When both lower
classes are starved the snoop class goes first, so a starved request can
wait one selection more than the limit.

An event is admitted only when the following hold.

* No output queue that its class can reach is almost full (fewer than
  ``OUT_Q_AFULL`` free entries, which covers one message a queue for every
  event in flight). A response-class event can reach the response and data
  queues of both ports and the fabric snoop queue. It never needs
  request-queue space, so responses always sink. A snoop can reach every
  queue except the fabric and link request queues. A request, and an inbound
  request tracker woken from its park (which replays its request on the
  snoop source), can reach every queue.
* A new request or snoop has a free tracker of its kind and the slots its
  kind can need: one for an outbound request, a snoop to or from the peer,
  and two for an inbound request (its own data and a dirty victim).
* The engine is enabled. A low enable blocks everything except fast release.
* The quiesce step does not block the source. Step 1 blocks fabric requests,
  step 2 adds link requests and step 3 adds fabric and link snoops.
  Responses, wakes, resends and internal events are never blocked.
* The escalation of the home side blocks new fabric requests, and that of
  the agent side new link requests.

Trackers and slots are taken at select and given back at commit when the
row does not keep them. The availability flags of the trackers and the data
buffer come from flops, so a freed slot counts as available one cycle after
its free.

A snoop never waits for a resource that a request can hold while it waits
for request credit, because a home may hold back that credit until its
snoops are answered (interface specification, section 3.1). The fabric and
link request queues drain only on request credit, so snoop admission leaves
them out. The data buffer is one pool, but each class keeps the minimum
given in the following table, and a class takes slots only while the free
slots still cover the unused minimums of the other classes. The snoop
minimums equal the snoop entries, so a snoop that finds a free entry also
finds its slot.

==================  ===============  ====  =======
Class               Minimum          Full  Reduced
==================  ===============  ====  =======
Outbound request    ``N_SLOT`` / 6   32    8
Inbound request     ``N_SLOT`` / 6   32    8
Snoop to peer       ``N_SNP_OUT``    8     4
Snoop from peer     ``N_SNP_IN``     8     4
==================  ===============  ====  =======

A snoop-class or response-class row that sends a request message, and a
response-class row that sends a link snoop, are executed as rows that are
not valid (section 4.5).

3.4 Interlocks
--------------

A younger event is held in lookup while an older event in table read,
execute or commit has the same tracker, the same filter set or the same
line. The CAM, tracker and filter reads return the state before the clock
edge, so lookup also compares against the event that committed in the
previous cycle and against the fast release of the previous cycle. An
event whose holder is released by a fast release in the same cycle is held
too (section 3.5). A compare result that the conflict unit marks stale
(section 7.2) is not current either. A held event repeats its reads, so a
hold costs at least two cycles. There are no bypasses. The skid entry is not
checked until it becomes the lookup entry.

A timeout is checked against the tracker state writes of commit in both
entries, because the skid entry can wait there while an older event of its
tracker commits. A resend is checked in the same way against the moves that
commit sends to the conflict unit (section 7.4), and an entry that sees a
move of its tracker is marked as moved. The interlock holds the resend until
the last older commit of its tracker has been seen, so the mark is set
before the table index is formed.

The following cases are decided by hardware before the table is read, in
this order.

* After peer loss, a new fabric request whose line has no holder, and every
  new fabric snoop whose line is not in a pending way, is completed at once
  (section 4.4). A request of a held line takes the cases below and waits
  for the line lock, so that it is never answered while an older request
  of the line can still snoop the local agents. A snoop of a pending way
  goes to the table with the way's owner as its holder, as before the loss.
  Its rows park it on A_RD_V or A_DV until the owner's peer-lost event
  wakes it, and answer it from the victim slot in A_RD_VR, A_DV_R and
  A_DV_G, poisoned when that event gave the slot back. The owner then
  moves to A_RD_VX or A_DV_X, or from A_DV_G is granted in the same row
  and moves to A_GR_X, where its WriteBack already at the home ends with
  WrData in state I.
* While the peer is absent, every new fabric snoop whose line is not in a
  pending way is completed at once as after peer loss, keyed as an
  exclusive filter hit, so it is answered with poisoned SnpRspData and
  sends nothing on the link. The filter was swept
  by the reset and cannot vouch for any line that the peer may still hold,
  and the snoop writes no way.
  The peer is absent while CTRL.PEER_ABSENT is set, which software sets
  with the enable after a reset of the bridge alone, and which the register
  block clears at the first clock edge at which ``i_lnk_up`` is high
  (Rockwood-CCB Interface Specification, section 8). Lookup reads the
  register in the cycle in which the snoop leaves lookup, and that cycle
  alone decides. A snoop that leaves lookup before the edge is completed
  with poison even when ``i_lnk_up`` has risen meanwhile, and a
  snoop that leaves after it is keyed on its filter state. No agent-side
  tracker can exist before the link is first up, so such a snoop never
  meets a holder, and it keeps neither its snoop-to-peer entry nor its
  slot.
* A new request whose line holder is in state 0 or has a pending wake is
  entered in the holder's retry queue, because the table reads state 0 as a
  free line. A pending wake is a lock handoff or a parked wake that select
  has not yet taken (section 7.4).
* A new snoop, or a woken snoop, whose line holder has a pending wake is
  parked on the holder until select takes that wake (rule R1). It is then
  woken again and keyed on the state that the holder's event has written.
  A holder that is a request tracker in state 0 is not waited for when
  its pending wake is a lock handoff, or when it is an inbound request
  whose line the filter shows invalid and not pending. Such a holder has
  not yet run and has done nothing to the line, and its wake needs room in
  every output queue (section 3.3), so a park on it would make the snoop
  wait for request credit. The snoop is keyed on state 0 with the filter
  state of the line instead, in one of two ways.

  * When the holder is an inbound request tracker and the filter shows
    the line invalid and not pending, the peer holds no copy of the line
    (rule R5). The snoop is keyed with the request as its holder, and the
    rows of state 0 answer it at once without keeping its tracker.
  * Otherwise the wake is a lock handoff, and the snoop claims the line
    lock. It is keyed as on a line without a holder. When its row keeps
    its tracker, the snoop is entered as holder in its commit, the
    request's lock handoff is withdrawn, and the request, with the waiters
    behind it, becomes the head of the snoop's retry queue (section 7.2).
    The lock passes back to the request when the snoop's tracker is
    released. When the row does not keep the tracker, the request keeps
    the lock and its handoff.

  The handoff flag counts a handoff in the skid entry as the woken flag
  does (section 3.5). A snoop that meets a woken parked request finds its
  line either out of the filter, and is keyed past it, or still in a
  pending way, and takes the way's owner as its holder. No snoop therefore
  claims a parked wake. The request replays after the snoop, because the
  line interlock holds it. A
  lock handoff that select took after the snoop's compare reaches lookup
  behind the snoop. When the snoop has claimed the lock, the handoff finds
  that its tracker no longer holds the lock and is retired without a
  transition, as for a released tracker.
* A new snoop whose line holder has its response-arrived flag set is parked
  on the holder (rule R2).
* A new agent-side request whose line is in a pending way (a
  back-invalidation victim) is parked on the way's owner and woken when the
  back-invalidation completes. A parked request takes the line lock when
  the line has no holder, so that later requests of the line wait behind
  it in arrival order and it replays as the holder of its line. The row of
  a dirty victim answer, and the peer-lost row of a victim without its
  answer, wake the parked entries before the victim is finished, so a
  woken request can find its way still pending. It is then
  parked on the owner again, keeps its line lock and is keyed on its own
  state, and the owner is never taken as its holder. The commit that
  finishes the victim, or that grants the owner's read over the way after
  a snoop took the victim data, wakes it once more. The one exception is
  the row that grants the owner's read from A_DV_G (protocol
  specification, section 4.5). It clears the pending mark without a wake,
  so the parked requests keep the victim line's lock and stay parked until
  the owner is freed at its stale WriteBack's WrGo or ErrRsp. A snoop of
  such a line is not parked here. It goes to the table with the way's
  owner as its holder. The back-invalidation takes the line out of the
  filter, so a snoop that meets the woken request is keyed past it as
  described above.
* A new RdShared, RdUnique or CleanUnique (plain or not held) on a filter
  miss whose set has no unpinned way is given its tracker in the idle state,
  with the event saved, and marked for a resend, so it is retried without
  blocking its queue.
* A peer request that runs as its line's holder, new on a line without a
  holder or replayed, and hits a way that is pinned and not pending is put
  back in the same way. Such a pin belongs to a snoop-to-peer entry that
  does not hold the line lock, which happens when a snoop is forwarded past
  a granted tracker in A_GR_X whose stale WrGo then frees it. The snoop's
  answer writes the way and clears its one pin bit, so a request that pinned
  or judged the way meanwhile would leave the line outside the filter
  (rule R5). The request replays once the answer has written the way and is
  keyed on the state that the answer left.

A new request that finds a holder goes to the table, which decides whether
it waits. A woken snoop that finds no holder and is kept by its row takes
the line lock.

3.5 Hold timing
---------------

The hold of lookup is decided late in the cycle, from the CAM result, the
filter way and the tracker entry. It therefore drives only narrow flops:
the flop of the lookup register, the valid bits of both entries, the port
flop, the read-current flags and the valid bit of table read. Select sees
only whether the skid entry is free, so its admission, pops, preallocation
and wake takes never wait for the hold. The table RAM is read in every
cycle that lookup holds an event and no window read takes its port, and the
table read registers load in every cycle, so neither depends on the hold.
Every RAM address and every CAM compare operand of the read port comes
from a register (the address copy of a lookup entry, the registered holder)
or from select's pick, never from the hold (section 3.6).

The table index is formed in lookup from the filter state of the hit way,
the holder that the CAM encode gives and that holder's tracker state, in
one stage. Lookup keeps no other path from a read result to a read port.
A snoop that meets a holder reads the holder's tracker entry with the
holder taken from a register, in the cycle after the compare.

A fast release does not wait for the holder of the lookup entry. It waits
for an event that names its tracker as the own tracker of either entry of
lookup, or as the own tracker or holder of an event in table read, execute
or commit. The holders of those stages and every own tracker come from
registers, so the release and its block of select never depend on a read
result. A lookup entry keyed on the tracker that is released in the same
cycle is held and repeats its reads, as it would after a release in the
previous cycle.

Select can take an event while the lookup entry is held, which it could
not do without the skid entry. Such a take changes two kinds of state that
lookup reads, and lookup corrects both from the skid entry.

* The woken flag of section 7.4. A wake taken into the skid entry has left
  its offer register but has not yet run. Lookup therefore also counts the
  holder as woken while the skid entry holds its parked wake or its lock
  handoff, so that no event is keyed on a holder whose woken event is
  behind it (rule R1).
* The valid bit of a tracker. Select preallocates a tracker to a new event,
  and a tracker freed by a commit is offered again one cycle later (section
  3.3). The tracker of a held wake, resend, timeout or peer-lost event can
  therefore be given to a new event in the skid entry, and the held event
  then reads it as valid. Lookup retires such an event without a
  transition, as for a tracker that is no longer valid (section 7.4),
  whenever the skid entry holds a new event with the same tracker, because
  that allocation shows that the tracker was freed while the event waited.

The stamp of a timeout is read with its tracker entry, for the event that
the read port serves (section 7.5). The skid entry can hold a second
timeout of the same bank, so a timeout in the lookup or skid entry is read
at its own tracker. Only the read for select's candidate, which is the
offer itself, takes its address from the bank's offer register.

The costs of this structure are given in the following table, in cycles
beyond those of a pipeline without a skid entry.

====================================================  ====================
Case                                                  Cost
====================================================  ====================
Event taken while lookup is empty or its entry        None
leaves
Skid entry whose reads were issued in the cycle the   None
lookup entry left
Skid entry whose reads were not issued in that        2, the reads are
cycle                                                 repeated
Lookup entry keyed on a holder released in the same   2, the reads are
cycle                                                 repeated
Snoop that meets a holder after a repeated compare    1
====================================================  ====================

The uncontended latencies of section 10.1 do not change, because an event
that finds lookup free passes as before.

3.6 Read port timing
--------------------

Placement adds the most wire delay to the nets that reach many macros or
CAM entries. At full size the address and enable of the filter reach the
eight macros of a bank, and the CAM compare operand reaches 272 entries of
40 bits. Every path that ends at a RAM macro pin or at a compare result
flop of the conflict unit (``grp_hit_r``, ``grp_woke_r``, ``grp_stale_r``,
``grp_idx_r``) must therefore keep at least a tenth of the clock period
(188 ps) of setup slack in ``make synth`` at full size. ``make synth``
reports the worst path of each of these two endpoint classes apart from
the other register and port paths, and fails when a class is below the
margin or missing from the report.

The rule that keeps this margin is that a read address, chip enable or
compare operand comes from flops through no more than one two-way select.
A port that cannot meet the rule takes its late signal from select's
arbitration as a grant or a value decoded ahead of the grant, never from
a compare or decode placed after it. The read ports are built as given in
the following table.

==============  ======================================  ===========================
Port            Address or operand                      Valid
==============  ======================================  ===========================
CAM compare     Address copy of the lookup or skid      Lookup entry's needs, the
                entry, or the address of select's pick  skid entry's kind, or the
                among the four new-event sources        pick's source
Filter read     Same as the CAM compare                 Same as the CAM compare
Tracker entry   Own tracker of the lookup or skid       Per bank, from the tracker
                entry, the registered holder, or the    of the lookup or skid
                tracker of select's pick                entry, or from the pick's
                                                        bank decoded per source
Tracker stamp   Bank's offer register for the           Every cycle, reset included
                candidate's timeout, otherwise the
                lookup or skid entry's own tracker for
                its timeout, otherwise the sweep
Table read      Index formed in lookup (section 3.5)    Lookup valid, or the window
==============  ======================================  ===========================

Each lookup register keeps a copy of its line address. The copy is loaded
when select takes the event and again when the event's own tracker entry
arrives. A flop of its own names the register that the port serves, which
is the lookup entry when the port flop is set and the skid entry
otherwise. An entry's CAM operand and filter address therefore pass only
the choice between the two copies and the choice between a copy and the
pick, both made by flops. The skid entry's read needs, and the tracker
reads of the lookup entry, are decoded from the register that this flop
names. The lookup register flop is used neither here nor in the compares
of fast release, which take the two registers in their own order, because
it reaches every field of both registers through a long buffer chain.

The pick is the winner of select's class arbitration among the eligible
sources while the engine is enabled. The fast release block of section 6
stops only the take, and the winner does not depend on it, so the pick
equals the candidate whenever an event is taken. The CAM compare and the
filter read of the candidate are issued for the pick, and a read that is
not taken is dropped by the current-read flags of lookup. Such a read still
takes its filter bank from the write-buffer drain for that cycle, and its
result can move the victim pointer of section 4.3. The release compares
against every stage therefore never reach a read address, chip enable or
compare operand. The pick's address is taken from the four new-event
sources alone, because no other source reads the CAM or the filter for
itself, and the pick's tracker from the other ten. The tracker read of the
candidate is still issued only for an event that can be taken, because a
timeout's read takes the stamp port of its tracker bank from the sweep
(section 7.5).

The pick's tracker ID is the late net of the tracker ports, because it
leaves the arbitration and reaches both tracker banks. It drives only the
entry address, which is the ID less the bank's first ID. Select decodes the
bank of every source's tracker ahead of the grant, so each bank's entry read
enable is an AND-OR of the grants. The stamp read of the candidate is always
for the timeout in its bank's offer register, and select flags a timeout
pick per bank, so the stamp address is that register or the lookup-side
address, chosen by the flag. A timeout in the lookup or skid entry was taken
earlier and is no longer in the offer register, so its stamp is read at its
own tracker, which passes the choice of the register that the port serves.

The following ports do not meet the rule in full, and each keeps the
margin with its late signal placed as described.

* The CAM operand and the filter address of the candidate are the pick's
  address, an AND-OR of the four new-event sources by their grants. The
  candidate is read in the cycle it is picked, and a registered pick would
  add a cycle to every event.
* The tracker entry address of the candidate is the pick's tracker, an
  AND-OR of ten sources by their grants, for the same reason. On the
  lookup side the address passes the choice of the holder as well as the
  choice of the register.
* The stamp address on the lookup side passes the choice of the register,
  the choice against the sweep and the choice against the offer register.
  All three start at flops, and only the last select depends on the grants.
* The table read index is formed in lookup from the CAM, filter and tracker
  results, as described below.

A hold, kill or replay decided in lookup, a fast release and a read result
never reach a read address, chip enable or compare operand of the read port
in the same cycle. The table read address is the exception, because the
table index is formed in lookup from the CAM, filter and tracker results.
To keep its margin, the filter's result stage chooses the RAM of every way
from a flop of that way, so the bank choice needs no buffer tree ahead of
the way compare.

4. Table Entry
==============

4.1 Fields
----------

The 64-bit entry (``rw_tent_t``) has the fields in the following table.

==========  ====  ============================================================
Field       Bits  Meaning
==========  ====  ============================================================
vld         1     Row is valid. An invalid row gives the error completion.
nxt         4     Next state of the event's tracker (holder if ``t_hold``)
nxt_vic     4     Next state instead of ``nxt`` when ``SF_ALLOC`` took a
                  victim
msg0, msg1  14    Outgoing messages: queue, opcode, state source, variant
sf_op       4     Filter update
sf_pin      1     Pin bit written with ``SF_SET_*``
t_alloc     1     Allocate a tracker of the event's kind. It takes the line
                  lock when the line has no holder.
t_free      1     Free the tracker and release the line
t_wait      1     Allocate and append to the holder's retry queue
t_park      1     Allocate and park on the holder
t_hold      1     Write ``nxt`` to the holder instead of the own tracker
slot_op     2     Keep the preallocated slot, free the slot, or free the
                  victim slot
frel        2     Fast release (section 6). ``FREL_ON_ACK`` (1) arms it on
                  the local CompAck, ``FREL_ON_TX`` (2) on transmission, and
                  ``FREL_ACK_TX`` (3) sends the home's CompAck on
                  transmission and keeps the tracker
resend      1     Raise a request-class resend event for the tracker
wake        1     Wake parked entries without releasing the line
save        1     Store the event's message fields in the tracker entry
err         4     Error code logged with the transition (0 for none)
rsvd        6     Zero
==========  ====  ============================================================

A new event that is kept stores its whole message (node and ID as the
requester, the base code and the line). A save on an existing tracker
stores the state, dirty, poison, not-held and forward bits, the node and
DBID of a fabric response as the home, and the peer tracker and slot of a
link response. It never overwrites the line, the code or the requester.

4.2 Message variants
--------------------

Each message names a queue, an opcode, a state source (``rw_mst_e``) and a
two-bit variant. The builder fills every other field from the event and the
tracker entry as listed below. "The home" is the event's node and DBID for a
fabric response, and the stored home fields otherwise. ``MST_PSN`` sends
state I with the poison bit set.

==========  =======  =========================================================
Queue       Variant  Fields
==========  =======  =========================================================
FAB_REQ     0        Tracker line, ID ``{slot, tracker}``
FAB_REQ     1        Victim line, ID ``{vslot, tracker}``
FAB_SNP     0        Tracker line, names nobody
FAB_SNP     1        Tracker line, names the requester (excluded from the
                     broadcast)
FAB_RSP     0        To the requester, DBID ``{slot, tracker}``
FAB_RSP     1        To the home that snooped. Sets ``fwded`` when the row
                     also sends FAB_DAT variant 2.
FAB_RSP     2        CompAck to the home
FAB_RSP     3        As variant 0
FAB_DAT     0        To the requester, data from ``slot``
FAB_DAT     1        To the home after its WrGo, data from ``slot``
FAB_DAT     2        To the forwarding target, data from ``slot``, DBID the
                     stored requester ID
FAB_DAT     3        Data from ``vslot``. WrData goes to the home after its
                     WrGo, SnpRspData to the home that snooped. Poisoned
                     and sent as zero beats when the tracker holds no
                     victim slot. WrData in state I reads no slot and is
                     sent as zero beats without poison.
LNK_REQ     0        Tracker line, own slot for the response data
LNK_REQ     1        As 0, marked not held
LNK_SNP     0        Tracker line, own slot for snoop data
LNK_RSP     0        To the peer tracker
LNK_RSP     1        To the peer tracker, carrying the own slot (WrGo)
LNK_DAT     0        To the peer tracker and its slot, data from ``slot``,
                     slot freed after the read
LNK_DAT     1        As 0, slot kept
LNK_DAT     2        As 1, with state E sent as S and M as O
==========  =======  =========================================================

An inbound request tracker in a victim state lacks its victim slot in two
cases. In A_RD_VX, A_DV_X and A_GR_X a snoop has taken the victim data and
freed the slot (section 5). The only victim message left is the WrData in
state I of A_GR_X, which reads no slot and which the home discards.
Otherwise its peer-lost row gave the slot back because the victim's answer
never arrived (protocol specification, section 7.2). The peer may then hold
the victim modified, so variant 3 poisons the data and keeps the row's
state.

The poison saved with the request's own data (section 4.1) is set on the
tracker's messages except FAB_DAT variant 3, whose data is the victim's.
The poison of the victim's data is kept apart in the entry (``vpoison``),
set by the peer's poisoned SnpRspData that answers the back-invalidation and
cleared when the tracker takes a new victim. A victim-slot message is
therefore poisoned by ``MST_PSN``, by its own event, by ``vpoison`` or when
the tracker holds no victim slot, and never as WrData in state I.

A save of the local home's ErrRsp (``EV_A_F_ERR``) stores state I whatever
state the response carries, because the home granted nothing. A link
CompData whose state source is ``MST_TRK`` and whose stored state is I is
sent as a poisoned ErrRsp on LNK_RSP to the peer tracker, without data. The
row's CompAck to the home is not sent, whether it is FAB_RSP variant 2 or
the implicit CompAck of ``FREL_ACK_TX``, and the row's other messages are.
The rows that save the home's ErrRsp (A_RD_V and A_RD_VR) free the data slot
with ``SLOT_FREE``, because the home never fills it, so the tracker holds no
unfilled slot at its grant. A grant row of the stored state frees the data
slot with ``SLOT_FREE``, or under ``t_hold`` with LNK_DAT variant 0, so a
grant that reads the slot frees it after the read. ``make test-table``
checks both.

The back-invalidation for a victim is built by the hardware when
``SF_ALLOC`` takes a victim. It goes on the link snoop queue with the
victim's line, the evicting tracker and the victim slot.

Under ``t_hold`` the stored state (``MST_TRK``), the home, the slots and the
tracker of a message are the holder's, so lookup reads the holder's entry
for every new event that finds a holder. A victim taken by the row itself is
still named by its own line. The peer tracker and slot of a link response or
data message come from the event for a link request, snoop or WrGo, and
from the entry otherwise, because the slot field of a link data header names
the receiver's slot. On the agent side, a link message under ``t_hold``
takes the holder's line, peer tracker and peer slot, so the grant in the row
of a victim snoop goes to the holder's peer for the holder's line. Fabric
messages still take the event's line and requester, so the snoop answer goes
to the home that snooped. A holder's data slot that a link message of the
row reads and frees is taken out of the holder's entry at commit. A data
message whose state is M or O is sent with ``dirty`` set.

When a message of a row reads a slot that the same row frees, the read frees
it after the second beat (``free_after``), never the commit.

4.3 Filter operations
---------------------

``SF_ALLOC`` picks an invalid unpinned way or, when none is left, a valid
unpinned victim, pins it and records it in the tracker. A victim way keeps
its tag and state, is marked pending and names the tracker as owner.
``SF_SET_I`` to ``SF_SET_E`` write the line's tag and that state at the
line's way (the hit way, or the tracker's way), with ``sf_pin`` as the pin
bit. ``SF_SET_EV`` takes the state from the event (shared for S, exclusive
for E or M, owned for O), or in a row with LNK_DAT variant 2 the state
that message carries. ``SF_SET_TRK`` does the same with the state saved in
the tracker entry in place of the event's. Under ``t_hold`` it writes the
holder's line tag, at the holder's way, in the holder's saved state, names
the holder as owner and clears the pending mark. The snoop of a victim that
runs it hits that same pending way, in the same set. ``SF_VICDONE`` turns
the tracker's pending way into the tracker's own line, invalid and pinned,
and wakes entries parked on the tracker.

A row that writes the filter for a grant to the peer records the state that
the grant carries, so the filter never shows the peer exclusive while the
local home has granted the bridge a shared or owned copy. A grant that
arrives while a victim is pending is saved in the tracker, and the row that
later finishes the victim and passes the grant on writes the line over the
pending way with ``SF_SET_TRK``. The row of a local snoop that takes the
data of a victim whose WriteBack is at the home does the same for the way's
owner under ``t_hold``.

The victim is chosen by a rotating pointer among the valid unpinned ways,
not by LRU, so no replacement array is needed.

One filter write needs no row. The peer-lost completion of a fabric snoop
writes the way that it hits invalid (section 4.4).

4.4 Errors
----------

A row that is not valid, or that is not defined for its event (section
4.5), is logged with code 15 and its key and line address, and raises the
interrupt. A valid row with a non-zero error field
is logged too. The event is completed by its class as follows.

* A new fabric read or upgrade gets CompData with state I and poison. Its
  tracker stays in the CAM, armed for fast release on the requester's
  CompAck. A new WriteBack gets a poisoned ErrRsp and a new Evict gets Comp,
  and neither keeps its tracker.
* A new link request gets poisoned CompData on the link.
* Error data names no slot. It is sent as two zero beats with poison, and
  the reserved slot is freed at commit.
* A fabric snoop gets poisoned SnpRspData when the filter shows the line
  owned or exclusive, and SnpRsp I otherwise. A link snoop gets SnpRsp I.
* An event for an existing tracker is dropped without a state, entry,
  filter, conflict unit or slot action. A link response or data header
  still clears its tracker's response-arrived flag (section 7.5). The
  tracker keeps its state, slot and line lock and waits for its next event.

Two kinds of event are executed as a row that is not valid whatever row their
key finds. The first is a new request or snoop with an undefined opcode
(``EV_A_F_ERR`` or ``EV_H_L_ERR``, section 3.2). Its key can name the state of
its line's holder, whose row of that code is written for the holder's own
error answers. None of the hardware cases of section 3.4 that depend on the
holder (the wait in its retry queue, the run park, the arrived park, the
pending-way park and the resend for a missing way) applies to such an event.
It therefore never waits, parks or keeps a tracker, and never takes the line
lock. Its completion is that of its class above, and a new fabric request
with an undefined opcode gets a poisoned ErrRsp. The second is a link
response or data header that takes ``EV_A_F_ERR``, whose opcode does not fit
its inbound request tracker or snoop-to-peer entry. It is dropped as above,
so the rows of ``EV_A_F_ERR`` see only the error responses of the local
fabric.

After peer loss, new fabric requests of a free line and new fabric snoops
of a line that is not a pending victim get the same completion without a
log entry, also when their opcode is undefined. While the peer is absent (section 3.4), new fabric snoops get
the completion of an owned or exclusive hit, poisoned SnpRspData, without a
log entry. In both cases a snoop of a pending way with a defined opcode is
keyed on the way's owner instead (section 3.2). A request of a held line waits for the lock, starts its
transaction and then takes its peer-lost event. One with an undefined opcode
is completed at once and logged instead, as described above.

The home records the bridge invalid once it has the answer of such a
snoop, so after peer loss the completion writes the filter way that the
snoop hits in state S, O or E invalid, keeping the way's tag, pin and
owner, as the peer-lost rows of SO_SNP and SO_SNPP do with ``SF_SET_I``.
A miss writes no way, and neither does a snoop with an undefined opcode
that hits a pending way, which stays with its owner. The completion of an
absent peer writes no way either, because no link request has run since
the filter was swept.

A fabric response or data message, or a link response or data header,
whose ID is beyond the last tracker is executed as a row that is not valid.
The engine reads the tracker at the ID cut to its width, which can be a
live tracker, so such an event changes no tracker and leaves every
response-arrived flag as it is.

A free returns a tracker to state 0, so a link header that names a free
tracker is keyed in state 0. The shipped table has no valid row for a link
response or data code in state 0, so such a header is dropped as the event
of an existing tracker. A free tracker whose response-arrived flag is set
is not offered to a new event until the engine has taken the header, so
the header never runs in the state of the tracker's next occupant. The
offer register is loaded from the flag's next value, so a tracker that its
own header's commit frees is offered in the same edge as before, and an
allocation in the cycle of an arrival, from the offer loaded at the edge
before, still takes the tracker.

Every event that is completed with an error or dropped gives back what it
holds as listed in the following table. A tracker that is kept goes on as
described below the table.

=========================  ==============================  ===============  ==================================
Event                      Tracker and slot                Line lock        After peer loss
=========================  ==============================  ===============  ==================================
New fabric read or         Kept in state 0, armed for      Taken, released  The same. The peer-lost sweep
upgrade, row not valid     fast release on the             by the fast      never offers a tracker in state 0.
                           requester's CompAck. The slot   release
                           is freed at commit.
New WriteBack or Evict,    Returned at commit              Not taken        The same
row not valid
New link request or link   Returned at commit              Not taken        The same
snoop, row not valid
New fabric snoop, row not  Returned at commit              Not taken        The same, without a log entry
valid
Link response or data      Kept, flag cleared at commit    Kept             Peer-lost event once the flag is
header, row not valid or                                                    clear
not defined
Fabric response, wake,     Kept                            Kept             Peer-lost event
resend or timeout, row
not valid or not defined
Link header that names a   Keyed in state 0 and dropped,   None held        The same
free tracker               flag cleared at commit
Link header that does not  Kept, flag cleared at commit.   Kept             Peer-lost event once the flag is
fit an agent-side tracker  Executed as a row that is not                    clear
                           valid, so the local home's
                           answer still finds it.
Local home ErrRsp of a     Kept. The victim is             Kept until the   The same
victim's WriteBack in      finished without WrData and     grant's release
A_DV_G, logged with        its slot freed at commit.
ERR_FABRIC                 The grant's resend then
                           releases the tracker.
Local home ErrRsp of a     Freed at commit. The grant was  Released at      The same
stale victim WriteBack in  sent when a snoop took the      commit
A_GR_X, logged with        victim data.
ERR_FABRIC
Local home ErrRsp of a     Kept, the ErrRsp saved as       Kept until the   The same
read whose victim is       state I and the data slot       peer's ErrRsp
pending (A_RD_V or         freed at commit. The victim is  is sent, or
A_RD_VR), logged with      finished as after CompData,     until the stale
ERR_FABRIC                 and the row that would grant    WrGo in A_GR_X
                           sends the peer's ErrRsp.
Local home ErrRsp of a     Freed at commit, with the       Released at      The same
read in A_RD_VX, logged    peer's ErrRsp sent and the      commit
with ERR_FABRIC            line's way written invalid.
Stale timeout, dropped in  Kept, next timeout follows its  Kept             Peer-lost event
lookup                     last state write
Wake, timeout or peer-     Already freed by the event      Already          A tracker allocated after the loss
lost event of a tracker    that freed it                   released         is pended for an event of its own
freed while it waited
=========================  ==============================  ===============  ==================================

A read whose victim is pending moves on its local home's ErrRsp to the
state that its CompData would give (A_RD_V to A_DV, A_RD_VR to A_DV_R),
with the ErrRsp saved (section 4.2). The victim ends as it would after
CompData, and the line's way is written invalid by the row that sends the
peer's ErrRsp. In A_RD_VX a snoop has already taken the victim data and no
WriteBack is owed, so the ErrRsp is passed on at once. The victim's
WriteBack is sent only after the read's answer, so the engine needs no
response ID to tell the two apart. An ErrRsp while the read is open ends the
read, and one in A_DV_G or A_GR_X ends the WriteBack. The tracker is
therefore never freed while the home holds a transaction of it.

A tracker that a dropped event leaves in place ends in one of three ways,
by its state.

* A tracker that waits for the local fabric or for a resend (H_RU_LD,
  H_RU_LC, H_RU_LO, H_RU_DX, H_OL, H_ACK, H_WB, H_WBO, the snoop-from-peer
  entries, and the agent-side states that wait for the local home) is
  freed by the local answer, which the fabric always gives.
* A home-side read or upgrade that waits for the peer alone (H_RD, H_RU_S
  and H_RU_D, which H_RU becomes once its local snoop is answered)
  completes its requester with poisoned data at its timeout and moves to
  H_DONE. A late answer or its peer-lost event frees it there.
* Every other tracker that waits for the peer (H_WBL, H_DONE, A_RD_V,
  A_DV, A_WBD and the snoop-to-peer entries) logs its timeout and goes on
  waiting. The answer frees it, or its peer-lost event. For a victim that
  the filter showed exclusive or owned, that event moves A_RD_V to A_RD_VR
  and A_DV to A_DV_R, which write the victim back to the local home with
  poisoned data. A victim shown shared is clean. Execute marks the
  tracker's entry (``vshared``) when ``SF_ALLOC`` takes a victim way in
  state S, and the row that takes the BackInv answer clears the mark.
  Lookup gives the peer-lost event of a marked inbound request tracker the
  code EV_A_L_SNPRSP, so the rows of a clean answer finish the victim
  without a WriteBack. A_RD_V then goes to A_RD, whose peer-lost row does
  nothing, and A_DV passes on its saved grant.

Until then such a tracker holds its slot and its line lock, so that late
data never lands in a slot given to another transaction, and a request
tracker keeps its side in escalation (interface specification, section
7.2). A peer that neither answers nor drops the link therefore holds them
for as long as the link stays up. After peer loss every tracker that has
left state 0 takes one peer-lost event. A header received before the loss
clears the flag at its commit whatever its row, and no header is received
after the loss, so no tracker is passed over. The peer-lost rows free every
tracker that waits for the peer only. They move every other tracker to a
state that waits for the local fabric alone (H_DONE, H_WB, A_RD, A_RD_VR,
A_DV_R or A_WBD) or leave it in its state, and the local answer then frees it.

A snoop that was parked on the tracker by rule R2 (section 3.4) while the
dropped header waited is not woken by the drop. It stays parked until the
tracker's next wake or release.

4.5 Load rule
-------------

Every row that the entry format can hold is carried out by the engine,
refused when it is loaded, or executed as a row that is not valid for the
events that do not define it. The rule reads the 64-bit entry alone,
never its index, so it can be checked in the cycle that the entry is
written. An invalid entry (``vld`` clear) is never refused, because the
engine only gives it the error completion of section 4.4. A valid entry is
refused when it is of one of the kinds in the following table.

====  =====================================  =================================
Kind  Refused entry                          Reason
====  =====================================  =================================
1     A reserved bit is set                  The bits are kept for later
                                             fields
2     A message names a queue code above 8,  Not a message of section 4.2
      or a variant its queue does not
      define (2 or 3 on FAB_REQ, FAB_SNP,
      LNK_REQ and LNK_RSP, 1 to 3 on
      LNK_SNP, 3 on LNK_DAT)
3     A message has an opcode that its       The channel cannot carry it
      queue does not carry (see below)
4     msg0 and msg1 name the same queue      Commit pushes each queue once
5     SF_ALLOC with a message on LNK_SNP     The victim's back-invalidation
                                             needs that queue
6     ``sf_op`` is above ``SF_SET_TRK``      Not a code
7     FREL_ON_ACK or FREL_ON_TX together     A freed tracker cannot be armed
      with ``t_free``
8     FREL_ON_TX with the CompAck (FAB_RSP   The parked CompAck is msg1
      variant 2) in msg0                     (protocol specification,
                                             convention 7)
9     More than one of ``t_alloc``,          An event takes one tracker
      ``t_wait`` and ``t_park``              action
10    ``t_hold`` without ``t_free``          The own tracker would be kept
                                             without a state of its own
11    FREL_ACK_TX without a message on       The CompAck is sent at the end
      LNK_DAT                                of the link data's transmission
12    FREL_ACK_TX with a CompAck (FAB_RSP    The CompAck is implicit and
      variant 2) in msg0 or msg1             would be sent twice
13    A LNK_DAT CompData of MST_TRK with a   A stored state I sends the grant
      message on LNK_RSP                     as ErrRsp on LNK_RSP
====  =====================================  =================================

The opcodes that each queue carries are given in the following table.

====================  ========================================================
Queue                 Opcodes
====================  ========================================================
FAB_REQ               RdShared, RdUnique, CleanUnique, WriteBack
LNK_REQ               RdShared, RdUnique, CleanUnique, WriteBack, Evict
FAB_SNP, LNK_SNP      SnpShared, SnpUnique
FAB_RSP               Comp, WrGo, SnpRsp, CompAck, ErrRsp
LNK_RSP               Comp, WrGo, SnpRsp, CompAck, OwnedLocal, Stale, ErrRsp
FAB_DAT, LNK_DAT      CompData, SnpRspData, WrData
====================  ========================================================

Under ``t_hold`` the next state is written to the holder. A new event that
its row also keeps would get no state of its own, and with ``save`` it
would need the holder's entry and its own written, and commit has one
tracker entry write. Kind 10 therefore refuses every ``t_hold`` row that
does not free its own tracker. Carrying these rows out was not chosen,
because it needs a second commit cycle for one row class, with select told
a cycle ahead, for a combination that no shipped row uses. Every shipped
``t_hold`` row frees its tracker.

The rule cannot see the event, so the engine gives the following rows a
defined result for every event.

* A ``t_hold`` row whose event finds no holder (an event of an existing
  tracker, or a new event without a CAM hit) writes no state. Its messages
  and its save use the event's own tracker and entry, and its own tracker
  is freed or returned.
* Lookup reads the filter for new link requests and fabric snoops only.
  ``SF_SET_I`` to ``SF_SET_EV`` on a new event without a filter hit write
  nothing, because the line has no way, and ``SF_VICDONE`` on a new event
  writes nothing and still wakes the parked entries.
* ``t_alloc`` on the event of an existing tracker allocates nothing.

Some fields are defined for some events only. The engine executes a valid
row that uses such a field for an event that does not define it exactly as
a row that is not valid (section 4.4). Every row is undefined for a new
event with an error code and for a link header with ``EV_A_F_ERR``
(section 4.4). The key is logged with code 15, a new event gets the error
completion of its class, and an existing tracker is left unchanged to its
timeout. No state, entry, filter, conflict unit or
slot action of the row is carried out. The fields and the events that
define them are given in the following table.

=========================  ===================================================
Field                      Defined for
=========================  ===================================================
``t_wait``                 An event whose line has a holder other than its
                           own tracker, on an outbound or inbound request
                           tracker (a new request, or an inbound request
                           woken from its park)
``t_park``                 An event whose line has a holder other than its
                           own tracker, of any tracker kind but an outbound
                           request tracker
SF_ALLOC                   An event for which lookup read the filter with a
                           code that allocates (a new or replayed link
                           request), when the filter found the line or a way
SF_SET_I to SF_SET_EV      A new event, or an event of an inbound request
                           tracker or a snoop-to-peer entry
SF_VICDONE                 A new event, or an event of an inbound request
                           tracker
SF_SET_TRK                 An event of an existing inbound request
                           tracker, whose entry holds the saved grant. Under
                           ``t_hold``, an event whose holder's entry was
                           read and whose holder is an inbound request
                           tracker.
FAB_REQ variant 1,         An inbound request tracker, which alone holds a
FAB_DAT variant 3          victim slot. Under ``t_hold`` with a holder whose
                           entry was read, the holder must be one.
FAB_REQ or LNK_REQ         A request-class event, or an inbound request
message                    tracker woken from its park
LNK_SNP message            Any event but a response-class one
=========================  ===================================================

The last two rows follow the queues that select checks for each class
(section 3.3), so neither a snoop nor a response ever pushes into a request
queue, and a response never into the link snoop queue. A response that needs
a request sent raises a resend, whose request-class event sends it (the late
CompData of a timed-out outbound tracker saves its state and sends its
WriteBack that way). ``SLOT_VFREE`` frees the victim slot only when the
tracker holds one, so on any other tracker it frees nothing and the row is
carried out.

The check reads the event register of the table read stage and the table
data, and its result is registered beside the entry. Execute therefore adds
one flop input to its valid-row term and nothing to its other paths.
These rows cannot be refused at load, because the entry alone does not
show the event, and carrying them out was not chosen, because each
would need the conflict unit, the filter or the data buffer to accept an
operation that it does not define.

The rule is written once, as the function ``row_refused`` of the engine
package. The register block applies it to each entry written through the
table window, and the table assembler reads the same function text and
rejects a source row that it refuses.

A refused entry is not written, so the table keeps the entry it held at
that index, and a refused row never reaches the engine. The write completes
without PSLVERR and the window index still advances, so the rest of a load
lands at its own indices. The register block records the first refused
index in TBL_STAT and logs a table error (interface specification, sections
5.3 and 7.1). While TBL_STAT.REFUSED is set the engine is stopped as if
CTRL.EN were clear, because the table then holds a load that was not written
as sent. The engine is therefore neither started after a boot load nor
released from quiesce step 3 until software has cleared TBL_STAT. The
window stays open meanwhile, so the rows can be corrected first.

5. Commit
=========

Commit writes, in one cycle, the tracker state and entry, the CAM operation,
the filter way, slot keeps and frees, and up to two messages. Every retired
transition, including those decided by hardware (traced with an all-zero
entry), produces one trace record. A slot that a row frees while one of its
messages still reads it is freed by that read.

A ``save`` under ``t_hold`` writes the holder's entry, for a new event too.
A new event that its row keeps would also need its own entry written, and
commit has one tracker entry write, so such a row is refused at load
(section 4.5).

A kept inbound request keeps its victim slot when it takes a victim, waits,
parks or is resent, and returns it otherwise. A row that arms a fast release
(``FREL_ON_ACK`` or ``FREL_ON_TX``) frees the victim slot, and a row with
``FREL_ACK_TX``, which arms nothing, frees none. A victim slot is freed by
``SLOT_VFREE``, by ``t_free``, or when a replay takes no victim.

A victim slot must be freed by the last message that reads it. A local snoop
of a victim is answered under ``t_hold`` with SnpRspData from the way
owner's victim slot, and that answer can wait in the fabric data queue while
the owner's later rows commit. The snoop's row therefore carries
``SLOT_VFREE``, which under ``t_hold`` frees the holder's victim slot after
the SnpRspData has read it and writes the holder's entry without a victim
slot. The snoop's own slot is returned as for a row without a slot action.
The owner then frees no victim slot when it grants, arms its grant's fast
release or sends WrData in state I. Were the owner to free the slot at
commit, the slot could be given to another transaction before the queued
answer read it. The table check fails a row under ``t_hold`` that reads the
holder's victim slot without ``SLOT_VFREE``, or that frees it without
reading it.

The row of such a snoop in A_DV_G also grants the owner's read, with a link
CompData (LNK_DAT variant 0) from the owner's data slot. That message frees
the slot after its read, and the same holder entry write that removes the
victim slot removes the data slot too, so the owner in A_GR_X holds no slot.

6. Fast Release
===============

A row with ``FREL_ON_ACK`` or ``FREL_ON_TX`` arms its tracker. For
``FREL_ON_ACK`` the next CompAck from the local requester, and for
``FREL_ON_TX`` the end of transmission of the row's link message (header and
both data flits), frees the tracker, releases the line and sends the parked
CompAck, without a transition. For ``FREL_ON_TX`` the row's CompAck (FAB_RSP
variant 2) is not pushed. It rides as the parked message on the row's data
message, or on its first link message when there is no data, so the release
needs no tracker read. That message must be a response or data message
(section 9.3), which the table assembler checks.

One release is applied a cycle, alternating between CompAcks and link
releases. A link release is first taken from the transmitter into a register
of the engine, and is checked and applied from there, because the
transmitter reads it out of its queue late in the cycle. A CompAck at the
head of the fabric response source is checked against its tracker's arming
from a register, one cycle after it reaches the head, and neither select nor
the release takes it before then. The check is repeated when the tracker is
written or freed in that cycle. The head stays until it is popped, so from
that cycle on the release takes the CompAck's tracker from a register too,
and the fabric response port reaches only the claim that keeps select off
an armed or unchecked CompAck. Select arbitrates both with and without the
fabric response head, and the claim picks one of the two results last. A release fires only when no event from
lookup to commit names its tracker as given in section 3.5, and while the
conflict unit has no list job queued (section 7.2). While a release waits,
select takes no event, because the line of the released tracker is not known
without a tracker read. Every release is traced. It rides in the record of
the commit of its cycle (``rel_vld`` and ``rel_trk``) and is applied after
that commit, or makes a record of its own with ``frel`` set when nothing
commits.

A release can go ahead of an event in lookup that is keyed on the released
tracker as its holder. That event sees the release in the same or the next
cycle and repeats its reads, so it is keyed without the released holder.

A row with ``FREL_ACK_TX`` arms nothing, and its tracker's arming stays
``FREL_NONE``. Its link data message carries a release record with ``keep``
set (``rw_rel_t``), whose parked CompAck goes to the home as FAB_RSP
variant 2 would (section 4.2), from the holder's entry under ``t_hold``. When the
engine takes the record, it sends that CompAck alone. The tracker is neither
freed nor released, no lock passes and no parked entry is woken. The record
therefore waits for no event in the pipeline, holds no event in lookup, and
may be applied after its tracker has moved on, or has been freed and given
to another event. It still takes its turn with the CompAcks and waits while
the conflict unit has a list job queued. It is not traced as a release and
makes no record of its own. A grant that convention 24 of the protocol
specification turns into a poisoned ErrRsp carries no record, so no CompAck
is sent.

7. Conflict Unit
================

7.1 CAM and lock
----------------

rw_cfl holds the line address and a holder bit of every tracker entry in
flops. The address of each entry is written only when the entry is
entered, so its 40 flops are clocked through a clock gate of their own
(``rw_cg``, section 8.3) rather than holding their value through a
multiplexer. The gate of an entry is opened by the insert of that entry at
commit, and the new address is in the flops from the next clock edge. A
compare issued in select returns in lookup the holder of the line,
from the state before the clock edge, whether that holder has a pending wake
(section 7.4), whether that wake is a lock handoff, and whether the result
is stale (section 7.2). The holder encode is split across the edge. Select
registers a hit flag, a wake flag, a handoff flag, a stale flag and a 4-bit
index for every group of 16 entries, and lookup finishes the encode.

An entry is entered at commit with its line address, as holder or as
non-holder. A request that waits is entered as a non-holder, so that it has
its line address when the lock reaches it. A new snoop that parks is entered
as a non-holder in the same commit, because its row keeps the tracker, so
the line address is in its flops when a release makes it the holder. A
tracker is entered once. A woken snoop that finds its line free and is kept
by its row is entered again as holder. A snoop that claims the lock of a
request (section 3.4) is entered as holder by an operation that also names
the request, and the request's holder bit is cleared in the same edge. Only
request trackers can wait. Only inbound request and snoop entries can park.

The state kept for every entry is given in the following table, at full
size. Fields written only by the operation on their own entry are clocked
through one gate per entry. The bits that every cycle may change, and that
are reset, stay in plain flops, because a gate per bit would cost more than
the hold multiplexer it saves.

============  =======  ==================  =============  =====================
Field         Entries  Bits                Storage        Written by
============  =======  ==================  =============  =====================
Line address  272      40                  Gated flops    Insert of the entry
Snoop park    16       9 target, line,     Gated flops    Park of the entry
                       run
Inbound park  128      7 target            Gated flops    Park of the entry
Lock state    272      Holder, handing,    Flops          Insert, release, lock
                       queued                             pass, wait, claim,
                                                          list job
Parked flag   144      1                   Flops          Park, wake, release
Parked wake   144      1                   Flops          Wake, offer, give-up,
                                                          release
Request wake  272      Pending, resend     Flops          List job, resend,
                                                          offer, release, claim
Moved         128      1                   Flops          Move, resend, lock
                                                          pass, release
List words    272      Next 9, tail 9      Register file  List jobs (7.2)
============  =======  ==================  =============  =====================

A release must name an entry that is entered or parked, and a waiting entry
cannot be released before it holds the lock. Releasing a parked entry
removes it without a wake. A release is never combined with an insert,
wait, park, resend or claim in one operation, and a fast release never names the
subject of the same cycle's operation or its holder.

7.2 Retry queues
----------------

The waiters of a line form a linked list behind its holder, oldest first.
The pointers are held in two register files behind ``rw_ram_1r1w``, and a
queued bit of every tracker is held in flops. The lists, their job queue and
their bypass form a submodule (``rw_cfl_list``). The storage is given in the
following table, at full size.

======  =====  ======================  =====================================
Array   Words  Storage                 Content
======  =====  ======================  =====================================
Next    272    3 x fakeregfile_128x64  For a holder its oldest waiter, for a
                                       waiter the waiter behind it
Tail    272    3 x fakeregfile_128x64  For a holder its newest waiter
Queued  272    Flops                   The holder has a waiter
======  =====  ======================  =====================================

Each file holds 2,448 bits at full size and would cost about 5,000 cells in
flops with its write multiplexers, so the lists are register file macros at
both sizes (section 8).

The operations that use the files are list jobs, given in the following
table. A release of a holder without waiters is not a job.

==================  ==============================  ========================
Job                 Queued at commit                Effect of the job
==================  ==============================  ========================
Wait of W on        Every wait. queued[H] is set.   next[H] when H had no
holder H                                            waiter, or next of the
                                                    old tail, and tail[H]
                                                    are written with W.
Release of holder   Release of a holder with        The oldest waiter W
H to a waiter       waiters and no line-parked      becomes holder and its
                    snoop. H stays in the CAM as    lock handoff is raised.
                    holder, marked as handing.      queued[W] is set unless
                                                    W was the tail, and
                                                    tail[W] takes tail[H].
                                                    H is removed.
Release of holder   Release of a holder with        next[S] and tail[S]
H to a parked       waiters. The snoop S becomes    take those of H.
snoop S             holder at commit, queued[S] is
                    set and H is removed.
Claim of the lock   Claim by a snoop S of the lock  next[S] is written with
of W by a snoop S   of a request W that has not     W, and tail[S] with
                    run. S becomes holder and       tail[W] when W had a
                    queued[S] is set, W becomes a   waiter and with W
                    waiter and queued[W] is         otherwise.
                    cleared. W's lock handoff is
                    withdrawn.
==================  ==============================  ========================

Jobs wait in a two-entry queue and one job is started a cycle. The cycles
of a job are given in the following table, for a job that finds the queue
empty.

=====  ====================================================================
Cycle  Step
=====  ====================================================================
C      Commit or fast release queues the job.
C+1    Both files are read at H, with the address taken from the queue
       register.
C+2    The read data arrives. The new holder, its queued bit and its lock
       handoff are written to flops at the end of the cycle, and the list
       writes are loaded into the write registers.
C+3    The files are written from the write registers.
=====  ====================================================================

A job that waits behind another takes one cycle more. A read takes the word
that the job ahead of it writes, from the write registers in the cycle of
the write or from the job's write of the next cycle, so no job reads a word
before the job ahead has written it. Each file is therefore written once a
cycle at most. A fast release waits while the queue holds a job (section
6). The commit of its cycle may still queue a job, so the queue holds at
most one job of each. The files are not reset, because every read of them
is qualified by a queued bit.

While a lock handoff to a waiter is on its way, the CAM still reports H as
the holder of the line, and every compare that matches H is marked stale,
from the cycle after the commit to cycle C+2. Lookup treats a stale result
as not current and repeats its reads (section 3.4). No event is therefore
keyed on the released holder, and no event finds the line free while a
waiter is about to take it.

A claim needs no stale marking, because both of its holders are known at
commit and both holder bits change in the same edge. Its list words are
read only by a later job of S, which takes them from the write registers
when they are not yet in the files. next[W] already names the waiter
behind W, so the rest of the list is not touched.

7.3 Parking
-----------

A park records its target and its kind in flops clocked through the
entry's own gate, opened by the park of that entry. A snoop entry keeps a
9-bit target and the line and run bits. An inbound request parks only on
the owner of a pending way, which is always an inbound request tracker, so
it keeps a 7-bit target. Outbound trackers never park. The kinds of park are
as follows.

* A line park is on the holder of the entry's own line, and only snoops
  make it.
* A victim park is on the owner of a pending way. A snoop whose holder came
  from a pending way makes a victim park, with the line bit clear, also
  when its row parks it. It therefore never takes the owner's lock.
* A run park is a line park that also ends when select takes the target's
  pending wake.

Every entry parked on a tracker is woken when the tracker is released, by
commit or by fast release, and when a commit operation wakes parked entries
without a release. Every park record compares its target with the commit
operation and with the fast release of the cycle. A run park also compares
its target with the wakes that select took in the previous cycle.

At a release the lock passes in the same cycle to the snoop with the lowest
ID that is line parked on the holder. When there is none, the oldest waiter
takes it as given in section 7.2. The new holder inherits the rest of the
retry queue and is woken, so a snoop parked on a holder always runs as
holder before any waiting request (rule R1).

A run park whose target has no pending wake when the park is committed is
woken at once, because the target's event has already passed select and the
interlock orders the two. Lookup makes no run park for a snoop on a
request tracker in state 0 (section 3.4), so a snoop never waits for the
admission of a request.

7.4 Wakes
---------

Wakes are pending bits, so they never overflow. A parked wake bit is kept
for every inbound request and snoop entry, and a request wake bit with a
resend mark for every tracker. Parked entries, requests included, are
offered on the parked wake port, and lock handoffs and resends on the
request wake port. Each port has one offer register, which holds its offer
until select takes it or the offered tracker is released. The register
then loads the pending entry with the lowest ID in the same clock edge. The
pending bit of an offered entry is cleared at the end of its first offered
cycle, and the picker skips the entry that the register holds. The parked
port also gives up an inbound request for lack of queue room, as described
below, and no offer changes for any other reason.

A woken inbound request replays its request, so select admits it only when
no output queue is almost full (section 3.3). The fabric request queue
drains only on request credit, which a home may hold back until its snoops
are answered. An inbound request in the parked offer register would then
hold back every woken snoop behind it. rw_cfl therefore registers a room
flag, set when no output queue was almost full in the previous cycle, and
while the flag is clear the following rules apply.

* The picker of the parked port passes over inbound request entries.
* An inbound request in the parked offer register that select does not
  take is given up. Its parked wake bit is set again, so the tracker stays
  woken, and the register loads the next pending snoop in the same edge, or
  is loaded empty.

The flag is a flop fed from the almost-full flags of the output queues, so
select's arbitration does not reach the picker. It is set at reset. An
inbound request can stay on offer for one cycle after the room goes, which
select covers with its own room check. Once the room returns, the request
is a candidate again from the next cycle and is offered when the register
is next loaded, from the second cycle at the earliest. Inbound request IDs
are below those of the snoop entries, so the request is picked ahead of
every pending snoop and later snoop wakes cannot starve it. A snoop of the
request's own line that was parked on the same way owner is woken with the
request. When the victim is finished it finds the request as the holder
of its line with the wake pending, but the line is out of the filter, so
it is keyed past the request (section 3.4) and answered while the request
waits for room. When a dirty victim answer or a peer-lost row woke them,
the way is still pending, so the snoop takes the way's owner as its holder
and is answered from the victim slot (poisoned when the slot was given
back), and the request parks again on the owner with its line lock kept. A snoop that meets a waiter given the lock, whose
handoff is pending on the request wake port, claims the lock when its row
keeps its tracker (section 3.4). The claim clears the waiter's pending bit
and drops its offer in the same edge, as a release does, so select can take
neither. The waiter is handed the lock again by the release of the snoop.

The picker reads only flops, so that the release decode of the cycle is not
on its path. When the entry it picks is released in the same cycle, the
register is loaded empty rather than with the next pending entry, and the
next entry is offered one cycle later. The pick is matched against the two
release indices for this, which is a 9-bit compare each rather than a
272-way selection.

A resend belongs to the state that its row wrote, and it waits for
request-queue room, so an event of its tracker can run first. When the row
of an event of an outbound tracker writes that tracker another state,
without ``t_hold`` and without a resend of its own, commit sends the
conflict unit a move of the tracker. The unit marks the tracker's resend as
moved when it is pending or on offer, and the request offer gives the mark
to select with the resend. A resend that select took before the move is
marked by lookup (section 3.4). A moved resend is keyed with EV_H_RESEND in
state 0 and is never replayed, so it never runs a row of the state that the
tracker has been moved to. A resend of an outbound tracker is pending only
while its tracker has no link request outstanding, and the row of state 0
gives back the tracker, its slot and its line (protocol specification,
section 5, rule R8). A new resend, a lock handoff and a release clear the
mark, and a move that finds no resend pending or on offer marks nothing.
A row under ``t_hold`` writes the holder's state and sends no move, and
inbound trackers send none, because the rows that change those states are
written for the resend to run in the state that it finds (rule R8). The
marks are kept for outbound trackers only, one flop each.

A lock handoff or a parked wake is pending from its operation until select
takes its offer. A tracker counts as woken, for the compare flag of section
7.1 and for the run park check of section 7.3, while its parked or request
wake bit is set or either offer register holds it, except for a request
offer or bit marked as a resend. An offer that waits many cycles for select
therefore keeps its tracker woken. A released tracker loses its pending
wake and its offer.

A take from select only switches the offer register. The end of the run
parks on the woken tracker is applied one cycle later from a registered copy
of the take, so that the take, which settles late in select, drives no
compare. A run park committed in the cycle of the take is therefore made,
and ends one cycle later. When select takes an offer in the cycle its
tracker is released, the event reaches lookup after the release, and lookup
retires it without a transition because the tracker is no longer valid.

The earliest offer after each cause is given in the following table,
counted in cycles from the commit or the take.

=================================  =====================
Cause                              Earliest offer
=================================  =====================
Parked wake, resend                2
Lock handoff to a waiter           4
Lock handoff to a parked snoop     2
End of a run park at a take        3
=================================  =====================

7.5 Ages, timeouts and escalation
---------------------------------

Ages are kept as epoch stamps, not as counters. Each tracker bank divides
the clock into timeout epochs of TO_EPOCH cycles and counts them in an 8-bit
epoch number that wraps. Every state write stores the current epoch number
as the entry's stamp in a sweep register file behind ``rw_ram_1r1w``, one
word per entry, and the age of an entry is the epoch number minus its stamp.
An allocation writes no stamp, because the allocating event's commit always
writes the state or returns the tracker. Until that write the entry is
marked unstamped and is not aged.

A sweep reads one word a cycle in ID order and judges the entry in the
following cycle. An entry is due when it is valid, stamped and not spent,
its age is at least the timeout limit, and it was neither written nor freed
in the cycle of the read or of the judgement. The read port belongs to the
sweep except when the engine issues the entry read of a timeout event (see
below), and the sweep then repeats its word. A due entry that finds the
offer register full stops the sweep, which reads the entry again until the
register takes it. The entry held in the offer register is never due. Its
spent bit is set when it is loaded, but a state write while it waits clears
the bit, so without this rule a written entry could be loaded again in the
cycle of its take and raise the timeout twice. A full pass takes one cycle
per entry (32 cycles for the reduced outbound bank, 144 for the full inbound
bank), so a timeout is raised at most one pass after its age reaches the
limit, plus the time that earlier due entries wait for select.

An age of 15 or more counts as 15. The sweep sets the entry's old bit when
it judges an age of 15 or more, and a state write clears it, so a stamp
that the epoch number later wraps past still reads as old. The wrap takes
256 epochs. A pass takes one cycle per entry plus the time the sweep waits
while due entries are offered, up to N x 191 cycles for a bank of N entries
(interface specification, section 7.2), so every entry is judged before it
can wrap when TO_EPOCH.CYCLES x (256 - TO_LIMIT.TO) exceeds that. With a
smaller epoch a stamp can wrap and the entry is passed by for one pass.

The exception is a sweep that stays stopped for more than 240 epochs, which
happens while select leaves a timeout untaken that long. Select does so
while the engine is disabled and while the response class is not admitted,
for example while a fabric output queue is almost full because the fabric
withholds its credits. With TO_EPOCH at 1 a stall of 240 cycles is enough.
An entry written during the stall and not judged old before it then counts
again from zero, so its timeout comes up to 256 epochs late but is never
wrong, and the escalation flag keeps its value until the sweep moves on.

A due entry is loaded into the bank's timeout offer register with its stamp,
the age epoch of the offer. A state write of the offered entry does not
withdraw the offer. Only a free clears it, as for the peer-lost offer,
because the ID can then be allocated again before its new occupant has a
stamp. The offer is taken by select. A take marks its entry spent, so it
is not offered again until its next state write. An offer whose entry was
written while it was offered, or in the cycle it is taken, leaves the entry
unspent. A state write while the offer waits also replaces the offer's epoch
with the complement of the new stamp, so the two differ even when the epoch
number has wrapped in the meantime.

The engine applies one rule to a stale timeout. A timeout event carries its
age epoch (in the ``id`` field), and lookup drops it when the entry's epoch
has moved on. The entry read that select and lookup issue for the event also
reads the stamp of the same entry, with priority over the sweep, and the
stamp arrives with the entry. The engine flags a timeout read from the event
that its read port serves. For select's candidate the flag is given per bank
and the stamp address is the bank's offer register, which holds the
candidate's tracker. For an event in the lookup or skid entry the address is
that entry's own tracker. The stamp read therefore always belongs to the
event served, whatever the bank offers or was last taken from it. Lookup
drops the event when that stamp differs from the carried epoch, or when a
state write of the tracker committed in the cycle of the read, which returns
the old word. The interlock of section 3.4 holds the event while an older
event of its tracker is in table read, execute or commit, so every write
before the decision is seen. A dropped timeout retires without a transition.
It was logged when select took it, and it stays logged.

The sweep also decides escalation. A request tracker (outbound, or inbound
request) that is valid and stamped with an age at or above the escalation
limit sets the side's escalation flag when it is judged. The flag is cleared at
the end of a pass that judged no such tracker, so escalation starts at most
one pass after an age reaches the limit and ends at most two passes after
the last such tracker is written or freed.

Each entry has a response-arrived flag. The link receiver sets it when it
unpacks a response or data header that names the entry, and commit clears
it for every link response or data event of the entry, whatever the row
does. A row that is not valid or not defined for its event, a row that
writes no state and a row that frees the entry all clear it, and no other
event does. When a response arrives in the same cycle as a clear of its
flag, the arrival wins. An allocation or a free leaves the flag alone,
because a header that names a free entry is still in its queue. The flag
then stays set for the entry's next occupant until that header has been
taken. A free returns the entry to state 0 with no release armed, and a
state write to a free entry is ignored.

On peer loss every entry valid at that time is offered once as a peer-lost
event, in ID order. An entry whose response-arrived flag is set is passed
over until the engine has taken the header that set it, because a
peer-lost row that ran first would free the entry and leave the header to
run on a free entry. No header is received after the loss, and every
header received before it clears its flag when it is taken, so every entry
is offered in the end.

The per-entry fields of a tracker and their storage are given in the
following table. A field stays in flops when a unit reads it by a tracker
index that is known only in the same cycle, or needs every entry at once.

============  ====  =============  ===========================================
Field         Bits  Storage        Reason
============  ====  =============  ===========================================
Entry         var.  Register file  Read by select, arrives in lookup
Stamp         8     Sweep file     Read by the sweep, and by the engine for a
                                   timeout
Valid         1     Flops          The free-entry search and the peer-lost
                                   sweep need all entries in every cycle
State         4     Flops          Lookup reads the holder's state in the
                                   cycle the CAM returns the holder
Arrived       1     Flops          Lookup reads the holder's flag in the
                                   same cycle
Release       2     Flops          Fast release reads it in the cycle the
                                   CompAck arrives
Stamped       1     Flops          Changed by an allocation or a free in the
                                   cycle a commit writes another stamp
Spent, old    2     Flag file      Set only by the judgement, which writes
                                   the word back
Stale         1     Flops          Marks the flag word as cleared by a state
                                   write or an allocation until the next
                                   judgement
Peer lost     1     Flops          The peer-lost search needs all entries
============  ====  =============  ===========================================

8. Memories
===========

RAMs sit behind two wrappers, single-port (``rw_ram_sp``) and
one-read-one-write (``rw_ram_1r1w``). Every wrapper instance sets the
``STORE`` parameter, which has no default, to one of the values given in the
following table.

===============  ==========================================================
Value            Storage
===============  ==========================================================
``STORE_MACRO``  Tiles of one platform macro shape (fakeram7 for the
                 single-port wrapper, fakeregfile for 1R1W), the shape whose
                 tiling has the smallest footprint
``STORE_FLOP``   A flop array with a registered read
===============  ==========================================================

The footprint of a tiling counts each macro with a placement halo of 2 um on
every side plus a fixed cost per macro for its power straps and pin access,
so that a few wide macros win over a row of narrow ones. Both storages give
the read data in the cycle after the read, and a 1R1W read of the word being
written returns the old word.

The storage is a property of the instance and never of the size set. An
array that is a macro at full size is a macro at reduced size too, on the
shape that fits it best there, so the reduced set places the same arrays as
macros as the full set and its layout times the same design. Every array
behind a wrapper is a macro at full size, so every instance asks for
``STORE_MACRO``. An array that is added later chooses by its full size and
keeps that choice at every size. The mapping is given in the following
table.

==========================  ======================  ======================
Array                       Full                    Reduced
==========================  ======================  ======================
Filter ways                 16 x fakeram7_2048x39   32 x fakeram7_128x64
Data buffer                 6 x fakeram7_64x256     6 x fakeram7_64x256
Tracker entries, outbound   3 x fakeregfile_128x64  3 x fakeregfile_64x64
Tracker entries, inbound    6 x fakeregfile_128x64  3 x fakeregfile_64x64
Tracker stamps, outbound    fakeregfile_128x64      fakeregfile_32x46
Tracker stamps, inbound     2 x fakeregfile_128x64  fakeregfile_64x64
Tracker flags, outbound     fakeregfile_128x64      fakeregfile_32x46
Tracker flags, inbound      2 x fakeregfile_128x64  fakeregfile_64x64
Transition table            8 x fakeregfile_128x64  8 x fakeregfile_128x64
Link request queue          2 x fakeregfile_128x64  2 x fakeregfile_32x46
Link snoop queue            2 x fakeregfile_128x64  2 x fakeregfile_64x64
Link response queue         6 x fakeregfile_128x64  2 x fakeregfile_128x64
Link data-header queue      4 x fakeregfile_128x64  2 x fakeregfile_64x64
Retry list next pointers    3 x fakeregfile_128x64  fakeregfile_128x64
Retry list tail pointers    3 x fakeregfile_128x64  fakeregfile_128x64
Total                       65 macros               66 macros
==========================  ======================  ======================

The small arrays need a macro for their cost in flops. The tracker stamp
files hold at most 1,152 bits (the full inbound bank), and in flops every
stamp bit pays a hold multiplexer and a share of the read multiplexer. A
flop stamp file made each tracker unit about 1,900 cells larger than
per-entry age counters (``make synth-unit``), while the macro file made it
about 3,200 cells smaller. The retry lists are the same case (section 7.2).
The tracker flag files hold the spent and old bits, two a word. Only the
judgement sets them and only the sweep reads them, so a file written back by
the judgement replaces flops that would each pay a set, a clear and a read
multiplexer. A per-entry stale bit stands for the clear of a state write or
an allocation, which cannot reach the file in its own cycle.

The filter has two banks chosen by the parity of the set index, with every
way in its own RAM, so a way write touches one RAM and no read-modify-write
is needed. The parity spreads lines that share their low set bit, which
homes interleave on. An 8-entry write buffer merges writes to one way,
forwards to lookups and drains into an idle bank. After reset a sweep writes
every way invalid, and the engine admits nothing until it ends.

8.1 Data buffer
---------------

The data buffer holds every slot as two beats in six single-port RAMs: three
banks of consecutive slots, each with one RAM for beat 0 and one for beat 1.
In the reduced set a bank holds 16 slots, a quarter of each fakeram7_64x256.
The buffer keeps no valid bit for a beat. A read is granted without a check
of the beat, because the write ports have fixed timing and every read is
issued well after the write of its beat, as shown below.

Four streams use the RAMs, each at most one beat a cycle. They are listed in
the following table.

==================  =====  ===================================================
Stream              Kind   Behavior
==================  =====  ===================================================
Link receive        Write  Written in the cycle it is presented. Never
                           refused.
Fabric ingress      Write  Written in the cycle it is presented, or from a
                           one-beat staging register within two cycles. Never
                           refused.
Fabric egress       Read   Line read. Granted with beat 0, beat 1 asked for
                           from the next cycle until granted.
Link transmit       Read   Beat read. The reader frees the slot itself.
==================  =====  ===================================================

A RAM takes one access a cycle. Every port computes its own grant from the
RAM numbers of the ports ahead of it, in the following order, and the RAM
enables are formed from the grants.

1. A link receive beat, which is always granted.
2. A staged fabric beat, unless a link beat of its beat number is written.
3. A read that was refused in the previous cycle, when the only write for the
   RAM is a fabric beat that can move to the staging register.
4. A fabric ingress beat, which is staged when it loses its RAM or its write
   bus, or when the staged beat is written in the same cycle.
5. Reads, taking turns between the two read ports when both want one RAM.

A write port sends beat 0 and beat 1 of a message in order and never puts
another message's beat between them, so its beats alternate between the beat
0 and the beat 1 RAMs. A fabric beat is staged when a link beat of the same
beat number is written in that cycle, in any bank, when a waiting read takes
its RAM, or when the staged beat ahead of it is written in that cycle. In
the next cycle the link beat has the other beat number, so the staged beat
is written. After a read took its RAM it can lose once more to a link beat
and is written one cycle later. The staging register therefore never holds
more than one beat, and a fabric beat is written at most two cycles after it
is presented. At most one fabric beat is written a cycle, staged or fresh,
and never with the beat number of the link beat written beside it. The three
beat 0 RAMs therefore share one write bus and the three beat 1 RAMs another,
and each bus carries the link beat or the fabric beat. The staging register
is loaded only when a beat is staged, through a clock gate of its own
(section 8.3), so its flops need no hold multiplexer.

The read of a beat is safe from the following bounds on its write.

* A link beat is written in the cycle it is presented. Its data header
  arrives no earlier, reaches select at least one cycle later and is pushed
  to an output queue at commit, four cycles after select. The fabric egress
  read follows the push.
* A fabric beat 1 is written at most two cycles after it is presented. The
  event of its message is queued only after beat 1 has left the fabric
  receive staging, so the event reaches select no earlier than that cycle.
  The link transmitter reads after the commit of the event, at least four
  cycles later.
* A slot is freed only by commit, fast release or a read port after the
  line, so no write of a line is pending when its slot is allocated again.

In a simulation build the data buffer keeps a valid bit for every beat, only
for the assertion that a granted read names a written beat. The bits are
left out of synthesis.

A read beat is returned one cycle after its grant, and only in that cycle.
Each read port keeps the RAM of its grant as a one-hot register loaded in
every cycle, which picks the returned beat out of the six RAM outputs
through one AND-OR level. The fabric egress port is busy from the grant of
beat 0 until beat 1 has been read, and frees the slot after beat 1 when the
message asks for it. The link transmitter has one output register and no
beat queue. It reads the next beat while the output register is still full
and drops the returned beat when the link has not taken the register by
then. A dropped beat is read again, so its slot is freed by the transmitter
once beat 1 has been loaded into the output register.

8.2 Link transmit order
-----------------------

The link transmitter takes a data message from the VC arbiter into a
four-entry message queue and reads its beats from the data buffer. The
header is placed in a header flit only after beat 1 has been taken by the
link layer, and it takes the data slot of that flit ahead of the other VCs.
When the VC arbiter offers three other headers in that cycle, the arbiter
waits one flit.

Every VC has a fixed slot, except the request VC, which takes the first slot
left free. The placement is given in the following table. A flit holds at
most three headers, so a request always finds a slot.

====  ===================================  ==============================
Slot  First choice                         Request placed there when
====  ===================================  ==============================
0     Data header                          No data header
1     Snoop, held or from the arbiter      Data header and no snoop
2     Response                             Data header and snoop
====  ===================================  ==============================

A snoop header that the arbiter hands over while earlier data messages are
still queued waits in a one-entry holding register. It is placed in the first
flit after the one that carries the last of those data headers. While the
register is full, a further snoop holds the arbiter.

A tracker armed for release on transmission is released when its last
header is taken. Only responses and data headers carry a release (section
9.3). Each of the two VCs has its own release queue, of 2 entries for
responses and 6 for data headers. A release is written into its queue when
the arbiter hands its message over, and the arbiter waits while the queue is
full. Headers of a VC leave in the order their messages were taken, so the
entries whose headers are still queued or in the flit register are the
newest ones. A count of them is kept, and an entry becomes visible to the
engine in the cycle after the flit that carries its header has been taken.
No release record is therefore kept in the data message queue or beside the
flit register. The data queue covers the four messages of the data message
queue and two that wait for the engine, which applies a link release every
second cycle at worst. When both queues hold a visible entry, the engine is
offered them in turn.

After peer loss both lanes run on as if the link took every flit, with valid
held low at the ports, so queued messages still free their slots and apply
their releases.

The receiver writes a data flit into the slot named by its tag in the cycle
after it arrives. A data header arrives no earlier than its data, so it goes
straight to its receive queue and the engine can take it in the next cycle.
The receive queues keep one staging register for the data lane and no beat
storage. The staging register and the credit register are loaded in every
cycle and qualified by their valid flops, so they need no hold multiplexer.

8.3 Clock gates
---------------

ASAP7 has no flop with an enable. An array that is written one entry at a
time is therefore clocked per entry through ``rw_cg``, which instantiates
the PDK's integrated clock-gate cell ``ICGx1_ASAP7_75t_R`` by name. The
cell latches its enable while the clock is low and passes the clock while
the latched enable is set, so the enable must be valid before the rising
edge and a change in the high phase has no effect. The scan enable is tied
low. The ports of ``rw_cg`` are given in the following table.

=======  =========  ==================================================
Port     Direction  Description
=======  =========  ==================================================
i_clk    Input      Free-running clock
i_en     Input      Enable for the next rising edge, from flops or logic
o_clk    Output     Gated clock
=======  =========  ==================================================

The conflict unit holds 416 gates at full size and 112 at the reduced
size, one for each CAM entry, snoop park record and inbound park record
(section 7.1). The enable of each is a decode of the commit operation's
tracker ID. The data buffer holds one more, for its fabric staging register,
opened when a fabric beat is staged (section 8.1).

Every tracker entry has a gate, 128 in the outbound unit and 144 in the
inbound unit at full size (32 and 40 at the reduced size). It clocks the
entry's state, release and stamped flops, and opens for an allocation, a
free, a state write of a valid entry and reset. The flops then load either
the written state or the cleared values, so none of them needs a hold
multiplexer.

The project's own simulation model of the cell sits beside the macro
models. Elaboration and synthesis read it as a black box and take the cell
from the PDK library. A gated flop samples its data from the values before
the edge, like every other flop, which ``make test-cg`` checks in
simulation together with the latch.

9. Queues and Credits
=====================

9.1 Sizing rules
----------------

Every queue is sized to the loop that refills it, not to a common depth. A
receive queue must cover its credit loop, the cycles from the pop of an
entry until a message sent with the returned credit can be popped again. An
output queue must cover the engine's admission loop. The following rules
hold for every queue of rw_fab_if and rw_vca.

* A 256-bit beat is never queued in flops. A data port holds at most one
  beat, in its staging register, and the beats live in the data buffer.
* Every queue head that select reads is a register. A message is decoded
  into its event fields before it is written, so the event, its valid and
  the almost-full flags reach select straight from flops.
* A queue of more than 4,096 bits is placed in a register-file macro
  through ``rw_ram_1r1w``. After sizing, no queue of rw_fab_if or rw_vca
  reaches that size, so all of them are flops.

9.2 Fabric receive
------------------

The request, snoop and response channels each have a queue whose oldest
entry sits in a head register. A message that arrives while the queue is
empty is written straight into the head register. A combined SnpRsp with
dirty set is dropped at capture and its credit is returned at once, because
the SnpRspData that follows carries the same final state.

The credit loop of a header channel is given in the following table, for a
fabric that sends in the cycle after it sees the credit.

=====  ==================================================================
Cycle  Step
=====  ==================================================================
0      Select pops the head register
1      The credit pulse leaves the credit register
2      The fabric sends the next message on that credit
3      The message is in the head register and can be popped
=====  ==================================================================

An entry is therefore reused every 3 cycles, and every cycle of pipelining
in the fabric's credit or message path adds one. The engine takes at most
one event a cycle from a source, so the depth is 1 message/cycle x (3 + 1)
cycles = 4 messages, which keeps one message a cycle flowing with one cycle
of fabric delay. A snoop or response channel never needs more than the
request channel, because each event draws from one source.

A data beat is captured in the staging register and written into its slot
through the fabric write port of rw_dbuf in the next cycle. The port takes
one beat a cycle and must never refuse one, because the staging register is
the only beat storage. The event of a message is queued once its beat 1 has
left the staging register, in a head-register queue of FAB_DAT_Q / 2
entries. The data buffer may hold a beat in its own write staging for two
cycles, which ends before the event's commit, so an event that reaches
select first never reads stale data (section 8.1). Both credits of a message
are returned when select takes its event. The loop of a beat 1 is 4 cycles
(staging, write and event queue, pop, credit) plus one for the second credit
pulse, and that of beat 0 one cycle more. With one cycle of fabric delay a
beat holds its credit for at most 7 cycles, so 8 beat credits keep one beat
a cycle flowing.

9.3 Output queues
-----------------

Each event pushes at most one message into any one queue, and an event is
pushed at commit. At most five events lie between the admission check in
select and their push (select, lookup, table read, execute, commit), so a
queue is almost full below ``OUT_Q_AFULL`` = 5 free entries. The flag is
registered from the next count, so it has the same timing as the count. A
queue holds ``OUT_Q`` = 6 entries, five reserved and one that lets a queue
holding one message that waits for its credit keep admitting.

The request and snoop channels drive the port from the head register of
their queue, and a message is sent in every cycle in which the head is
valid and a credit is in hand. The response channel has an output register
that its queue and the parked CompAck of a fast release take turns to load,
and an empty queue hands a pushed message straight to that register. The
node ID is added at the port and is not stored.

The fabric data channel queues the message header and its slot, and keeps a
message until beat 1 of its line has been read, which takes three cycles or
more. In a stream of one line every second cycle it therefore holds two
messages, so it has ``OUT_DAT_Q`` = 7 entries. A line is read from its slot
only when two beat credits are in hand, and both are reserved at the read.
The data buffer returns the beats of a line in order, at most one a cycle,
and each beat goes straight into the output register. A message pushed into
an empty queue is read in its push cycle. An error completion names no slot
and is sent as two zero beats, once no read beat is outstanding.

The link VC queues of rw_vca follow the same rule. Each VC queue holds
``OUT_Q`` entries with its head in a register, and the head is offered to
the flit packer when the VC has a link credit. A queue stores only the
fields that the engine sets on its VC. The release fields (``rel_vld``,
``rel_keep``, ``rel_trk`` and the parked CompAck) are stored on the response
and data VCs alone. A request or a snoop is answered by the peer, so it
never carries the release of its tracker. A table row with ``frel`` set to
``FREL_ON_TX`` must therefore carry its release (section 6) on a response or
a data message, and assertions in rw_vca and the link transmitter check
this. A row with ``FREL_ACK_TX`` carries it on its data message, which the
load rule requires (section 4.5). Each credit counter is as wide as the
capacity of its own VC needs.

A snoop header, a BackInv above all, is offered only after every data
header pushed before it has been taken, so a BackInv never overtakes the
CompData of its line. Data headers are numbered modulo 32 as they are
pushed, and a snoop records the number that the data pops must reach.

9.4 Queue sizes
---------------

The queues and their storage are given in the following table. Widths are
those of the stored entry.

===========================  ======  =======  =====  =======================
Queue                        Full    Reduced  Bits   Storage
===========================  ======  =======  =====  =======================
Fabric request receive       4       4        72     Flops, head register
Fabric snoop receive         4       4        99     Flops, head register
Fabric response receive      4       4        59     Flops, head register
Fabric data receive          8       8        316    Staging register
                             beats   beats           (one beat)
Fabric data events           4       4        58     Flops, head register
Fabric output, per channel   6       6        57 to  Flops
                                              92
Fabric data output           7       7        71     Flops
Link VC output, per VC       6       6        68 to  Flops, head register
                                              123
Link release, response VC    2       2        37     Flops
Link release, data VC        6       6        37     Flops
Link request receive         128     32       80     Register file, two
                                                     macros wide
Link data-header receive     192     64       80     Register file, two
                                                     macros wide
Link snoop receive           128     64       80     Register file, two
                                                     macros wide
Link response receive        264     68       80     Register file, two
                                                     macros wide
===========================  ======  =======  =====  =======================

10. Budgets
===========

10.1 Latency
------------

The latency budget counts the cycles from the cycle a message is valid at the
input port to the cycle its first flit or beat is valid at the output port,
both included, with no contention and with credits in hand. A path therefore
takes one cycle more than the number of registers the message passes. The
stages are given in the following table.

=================================  =====================================  ======
Path                               Stages                                 Cycles
=================================  =====================================  ======
Outbound request, fabric to link   Capture 1, engine 5, VC queue head 1,  8
                                   header register 1
Inbound response, link to fabric   Capture 1, engine 5, data read 1,      8
                                   transmit register 1
=================================  =====================================  ======

Capture is the port cycle, at the end of which the message is written into
the head register of its receive queue (section 9.2) or into the prefetch
stage of its link queue. The engine stages are those of section 3.1, and
select reads that register. Commit pushes an outbound request into its VC
queue of rw_vca, whose head register offers it to the flit packer in the
next cycle, and the header register of the link transmitter follows. An
inbound data message is read from its slot in the commit cycle, because its
fabric data queue is empty (section 9.3). The data buffer returns beat 0 in
the next cycle, and the output register of the fabric data channel drives
the port one cycle later.

10.2 Area
---------

The requirements allow 150,000 cells at full size, macros excluded. The
units are given 140,000 of them, and the remaining 10,000 are kept for the
top-level glue and for growth. ``make synth`` reports every unit against
its budget and fails when a unit is missing or over its budget. The budgets
are given in the following table.

==========  =======  ========================================================
Unit        Budget   Main content
==========  =======  ========================================================
rw_cfl      44,000   Address CAM over every tracker (272 x 40 gated address
                     flops and their compare gates alone take 21,760),
                     holder, queued, wake and park bits
rw_fab_if   17,000   Fabric queues of section 9, staging and credits
rw_vca      14,500   Four VC queues, credits and arbitration
rw_lnk_if   14,000   Flit packing and unpacking
rw_pe       13,500   Five stage registers, message builders
rw_dbuf     12,000   Write ports, staging, read grants, slot allocation
rw_itrk     8,000    State, valid and flag arrays, sweep, of inbound trackers
rw_otrk     7,000    State, valid and flag arrays, sweep, of outbound trackers
rw_sf       8,000    Write buffer, lookup compare, sweep
rw_csr      2,000    Registers, error log, table window
Total       140,000
==========  =======  ========================================================

The engine's trace record and trace ports exist in the verification build
only (section 10.3), so the shipped engine spends no cells on them. Commit
drives on each output queue port only the fields that a message of that
queue can set, with the queue's own code, and zero in the others, so only
those fields pass its message select. A push therefore carries the same
message as before, and a port whose valid is low shows a message of no
meaning.

The measured latencies, throughput and area are listed in the README with
the make target that measured them.

10.3 Trace port equivalence
---------------------------

The verification build (``rtl/rw_ccb_trace.f``) defines ``RW_TRACE``, which
adds the trace ports (``o_trc_vld``, ``o_trc``) to rw_ccb and rw_pe, the
rw_trc record register to rw_ccb, and the engine's trace record with the
fields of execute and commit that only the record reads. Only the top level
and the engine read the define, so the shipped build has no trace logic for
synthesis and layout to count or time. Every build that reads the trace
defines it: the testbenches and coverage builds, the engine's unit bench and
the engine's row proofs.

``make eqy`` runs eqy on ``syn/rw_eqy.eqy`` at the reduced size. The shipped
build is the gold side and the verification build the gate side. Both are
read with read_slang and ``SYNTHESIS`` defined, so the assertions are not
compared. The gate side loses the two trace ports and rw_trc before
flattening, which leaves the engine's trace record without a load. The
record's fields are kept apart from the commit record, so every register
that both sides have keeps its layout and is matched bit by bit. The RAM macros of ``rtl/ram_models.f`` are black boxes on both
sides, and every box pin is turned into a port, so each box is a cut whose
inputs are proved and whose outputs are shared. Signals are matched by name,
except the input ports of the engine's stages. Such a port is an alias of
the net that drives it, and the two sides can name that net after different
aliases, which would cut it on one side only. The matched signals are
grouped into one partition per engine stage and one for the top level. Each partition is proved unbounded by abc pdr
through sby. The target fails when a partition is not proved, whether it
fails, stays undecided or times out, and when a port of either side has no
match.

The eqy ``sat`` strategy is not used. With ``o_irq`` gated by ``i_lnk_up``
in the trace build only, it reported the top partition proved, while pdr
found the counterexample in 20 s and ``make eqy`` failed.

The scope of the proof is given in the following table.

==========  ==========  ==========================================================
Scope       Result      Content
==========  ==========  ==========================================================
rw_ccb      Proved      Glue logic and every shipped output, with the pins of
                        every unit and macro as cut points
rw_pe       Proved      Every stage and the table RAM wrapper, every named
                        register of the shipped build matched
Others      Not proved  rw_fab_if, rw_lnk_if, rw_vca, rw_otrk, rw_itrk, rw_cfl,
                        rw_sf, rw_dbuf and rw_csr, black boxes on both sides
Full set    Not run     Only the reduced size set is read
==========  ==========  ==========================================================

The nine units left out compile the same source in both builds, and none of
them reads ``RW_TRACE``. Their equivalence rests on that and not on a proof.
The whole design was also tried flat. Without grouping, eqy makes one
partition per matched bit (22,770 for rw_pe and the top alone), which is far
outside the run time. With one group per unit, the groups merge through the
port aliases into a single partition, and the eqy partitioner crashed while
writing it.

The measured run is given in the following table (two jobs, shared host).

==============================  ========================
Figure                          Measured
==============================  ========================
Partitions proved               7 of 7
Wall clock time, make eqy       341 s
==============================  ========================
