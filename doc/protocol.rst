==========================================
Rockwood-CCB Protocol Specification
==========================================

1. Design
=========

Each bridge instance stands, on its local fabric, for the whole peer socket.
Its home-proxy side is the home of every line that the peer homes. Local
requests for those lines take an outbound tracker, and snoops that the peer
sends for them take a snoop-from-peer entry. Its agent-proxy side is one
caching agent for the lines homed locally. Peer requests for those lines
take an inbound request tracker, and local snoops that the peer snoop filter
forwards take a snoop-to-peer entry. The filter records which local lines
the peer may hold.

The protocol engine runs one transition per event from the transition table
(``table/rw_table.src``, assembled into ``table/rw_table.hex``). Codes 0 to
23 and the home-side states form one half of the table, codes 24 to 63 and
the agent-side states the other. Agent-side request and snoop codes carry
the filter state of the line. In the text, L is the socket holding the
instance and P the peer, and L-P is the instance in L facing P.

2. Messages
===========

The link messages are listed in the following table. A request carries the
sender's tracker and the slot reserved for its data. Responses and data
headers carry both trackers, and WrGo carries the slot that WrData must be
written to.

==============  ======  ==================================================
Message         VC      Use
==============  ======  ==================================================
RdShared        REQ     Read, shared or exclusive grant
RdUnique        REQ     Read for ownership
CleanUnique     REQ     Upgrade of a shared copy
WriteBack       REQ     Dirty line returned to the peer's home
Evict           REQ     Clean exclusive line dropped, never answered
not held (nh)   REQ     RdShared or RdUnique sent again after OwnedLocal
SnpShared       SNP     Forwarded local snoop, shared
SnpUnique       SNP     Forwarded local snoop, invalidating
BackInv         SNP     Filter eviction of a peer copy
CompData        DAT     Grant with data and granted state
Comp            RSP     Dataless grant (CleanUnique)
WrGo            RSP     WriteBack accepted, data into the named slot
OwnedLocal      RSP     The requesting socket holds the line itself
Stale           RSP     WriteBack of a line no longer held, no data moved
SnpRsp          RSP     Snoop answer without data, with final state
SnpRspData      DAT     Snoop answer with dirty data and final state
WrData          DAT     WriteBack data
ErrRsp          RSP     Error completion, poisoned
==============  ======  ==================================================

On the fabric the bridge uses the messages of the local coherent port.
Toward local agents it sends CompData, Comp, WrGo and snoops that name the
requester (excluded from the broadcast) or name nobody. Toward local homes
it sends requests, CompAck, WrData and snoop answers.

3. Tracker States
=================

3.1 Home proxy
--------------

The home-side states are listed in the following table. State 0 is shared
by free entries, waiting requests and parked snoops.

=====  ========  ===========================================================
No.    State     Meaning
=====  ========  ===========================================================
0      H_IDLE    Idle, waiting in a retry queue, or parked
1      H_RD      RdShared on the link, waiting for CompData or OwnedLocal
2      H_RU      RdUnique or CleanUnique on the link and local SnpUnique
                 out, both answers outstanding
3      H_RU_LD   Link CompData in the slot, local answer outstanding
4      H_RU_LC   Link Comp in, local answer outstanding
5      H_RU_LO   OwnedLocal in, local answer outstanding
6      H_RU_S    Local answer clean, link answer outstanding
7      H_RU_D    Local dirty data in the slot, link answer outstanding
8      H_RU_DX   As H_RU_D after a peer snoop took the data. The requester's
                 copy is being invalidated before the peer gets it.
9      H_OL      RdShared answered OwnedLocal, local SnpShared outstanding
10     H_ACK     Granted, waiting for CompAck or for transmission (fast
                 release armed)
11     H_WB      WrGo sent, waiting for the writer's WrData
12     H_WBO     Owned WrData in the slot, local SnpUnique outstanding
13     H_WBL     WriteBack on the link, waiting for WrGo or Stale
14     H_DONE    Local side complete, waiting for a late link answer
15     SI_SNP    Snoop from the peer, local broadcast outstanding
=====  ========  ===========================================================

3.2 Agent proxy
---------------

The agent-side states are listed in the following table.

=====  ========  ===========================================================
No.    State     Meaning
=====  ========  ===========================================================
0      A_IDLE    Idle, waiting, parked, or granted with fast release armed
1      A_RD      Read at the local home, data grant passed on as received
2      A_RDS     Read at the local home, grant passed on as shared
3      A_RD_VX   Read outstanding, victim data taken by a local snoop, no
                 WriteBack sent
4      A_DV_X    Read data or ErrRsp in, victim data taken by a local snoop
                 before its WriteBack was sent, grant to be sent
5      A_RD_V    Read outstanding, BackInv of the victim outstanding
6      A_RD_VR   Read outstanding, victim dirty, its WriteBack waits for the
                 read's answer
7      A_GR_X    Granted, stale victim WriteBack waiting for WrGo
8      A_DV      Read data or ErrRsp in, BackInv outstanding
9      A_DV_R    Read data or ErrRsp in, victim WriteBack to be sent
10     A_DV_G    Read data or ErrRsp in, victim WriteBack waiting for WrGo
11     A_DV2     Victim finished, grant or ErrRsp to be sent
12     A_WB      Peer WriteBack at the local home, waiting for WrGo
13     A_WBD     Link WrGo sent, waiting for the peer's WrData
14     SO_SNP    Local snoop forwarded to the peer
15     SO_SNPP   As SO_SNP while a request keeps the way pinned
=====  ========  ===========================================================

4. Flows
========

4.1 Remote read
---------------

A local RdShared for a P-homed line takes an outbound tracker and a slot at
L-P and goes on the link. At P-L a filter miss allocates a way (pinned) and
the request is issued to P's home. P-L passes CompData on with the granted
state, records that state in the filter, and arms fast release on
transmission with the home CompAck parked, so the CompAck leaves only after
the data flit has been sent. When the filter already shows L shared, an E
grant is passed on as S and an M grant as O, because other copies in L must
not be overtaken by an exclusive grant. An O grant is passed on as O, so the
dirty data keeps an owner. L-P sends CompData to the requester and frees the
tracker on its CompAck by fast release.

The filter state that P-L writes for a grant is always the state that the
grant to L carries, also when the grant waited for a victim (section 4.5).
The filter therefore never shows L exclusive while P's home has granted
P-L less than the line alone, so a later CleanUnique from L is answered
Comp only when no other copy can exist.

A RdUnique goes on the link together with a local SnpUnique that names the
requester, because P's home never snoops the requesting socket. The grant
waits for both answers. A clean local answer takes the link grant as it is.
Dirty local data is granted as CompData in state M whatever the link
returned, since it is newer than any copy at P.

A CleanUnique is sent on the link as RdUnique, and its local SnpUnique
names nobody, so the requester's own copy is snooped too. L-P keeps no
record of which local agent holds the line, so it cannot tell whether a
peer snoop removed the requester's copy while the upgrade was waiting for
the line or still in the fabric. The peer may then have granted the line to
another local agent, and P-L would answer a CleanUnique with Comp. Sending
RdUnique makes the grant carry data in every case, as the fabric requires
for an upgrade whose copy was invalidated. An owned requester gives its
dirty data to the local snoop and is granted it back in state M.

4.2 OwnedLocal and the not-held resend
--------------------------------------

P-L answers OwnedLocal without going to P's home for any request on a line
its filter shows exclusive, except CleanUnique, and for RdShared on a line
it shows owned. A CleanUnique on an exclusive line is answered Comp in
state M, because L holds the line alone and the requester may be its owner.

For RdShared, L-P then sends a local SnpShared naming the requester. Dirty
data is granted to the requester in state O, since the former owner keeps
only a shared copy. A clean answer means no local copy can supply data, so
the tracker is marked for a resend and the request goes out again marked
not held. RdUnique already has its local SnpUnique out. Dirty data is
granted in M and a clean answer triggers a not-held RdUnique. P-L issues
not-held requests to P's home whatever its filter shows. The grant of a
not-held RdShared is passed on as over a line shown shared (E as S, M as
O), because copies in L can remain after a clean local answer. Only when
the line has lost its way in the meantime, so that the request takes a
victim, is the grant passed on as received, since L then holds no copy.

A RdUnique on a line that P-L shows owned is issued to P's home as
CleanUnique, because other sockets can hold it shared. Its Comp is passed
back as OwnedLocal, and L-P grants with the owner's data from its local
snoop. A link CleanUnique on an owned line is served the same way, and one
on a shared line is issued to P's home as RdUnique, so its grant carries
data.

4.3 Local writeback
-------------------

L-P answers a local WriteBack with WrGo once it holds the line lock, and
judges the writer's ownership from the state that its WrData carries. Dirty
data in state O first has the remaining sharers invalidated by a SnpUnique
naming nobody, so no untracked sharer survives the writeback. Clean WrData
is dropped and the tracker freed (rule R6). Once dirty WrData is in the
slot, the tracker is marked for a resend and the WriteBack goes on the
link. P-L answers Stale when its filter shows the line invalid or shared,
otherwise it issues the WriteBack to P's home, passes the home's WrGo back
on the link with its own slot, writes the peer's WrData to the home and
sets the filter invalid. L-P sends the WrData with fast release on
transmission, so no Comp is returned.

4.4 Local snoop through the filter
----------------------------------

A snoop from a local home at L-P is answered at once on a filter miss, and
with a shared final state when the line is shared and the snoop is
SnpShared. Otherwise it takes a snoop-to-peer entry and a slot, pins the
way, and goes on the link. P-L broadcasts it on P's fabric from a
snoop-from-peer entry and returns the combined answer, with the data when
it is dirty. L-P answers the local home, writes the final state into the
filter, and unpins the way unless a request still holds it. Forwarding
snoops are answered in their plain form. The data goes to the home with
fwded clear, and the home serves the requester.

4.5 Back-invalidation
---------------------

A peer request that allocates into a full set takes the victim way with
SF_ALLOC. The way stays pending under the request's tracker, keeping the
victim's tag, and the hardware sends a BackInv with the victim line and the
request's victim slot. The request goes to the local home at once. L-P
treats the BackInv like SnpUnique. A clean answer finishes the victim
(SF_VICDONE). Dirty data arrives in the victim slot with the answer, and
the tracker writes it to the local home with its own WriteBack, which it
sends only after the read's own answer (CompData or ErrRsp) has arrived.
The read and the WriteBack are therefore never open at the home together.
The victim is finished once the WrData is sent. The request's own grant
waits for the victim. When its data arrives before the victim is finished,
the tracker saves the granted state, and the row that finishes the victim
passes the grant on and writes the line over the pending way in that state
(SF_SET_TRK).

A local snoop of the victim takes the way's owner as its line holder. It is
parked on the owner until the BackInv answer has arrived, and the answer
wakes it. Once dirty data is in the victim slot, the snoop is answered with
SnpRspData from that slot in state I. The answer frees the victim slot once
it has read it, and the owner's later rows free nothing. The home then no
longer records the bridge as a holder, so the victim's WriteBack is stale
and the read's grant never waits for it. The owner goes on according to
where the WriteBack is, as follows.

* Not yet sent, read outstanding (A_RD_VR). The owner moves to A_RD_VX,
  never sends the WriteBack, and grants on the read's CompData, writing the
  line over the pending way.
* Not yet sent, read answered (A_DV_R). The owner moves to A_DV_X, whose
  pending resend grants without a WriteBack.
* At the home (A_DV_G). The snoop's row also grants the read. It sends the
  peer CompData from the saved grant, writes the line over the pending way
  in the saved state (SF_SET_TRK) and moves the owner to A_GR_X. The home
  may serve the WriteBack only after another transaction that waits for
  this grant, so the grant cannot wait for WrGo. The home's CompAck is sent
  at the end of the CompData's transmission, and the tracker stays with its
  line lock. In A_GR_X the stale WrGo is answered with WrData in state I,
  which the home discards as for a local writeback crossing a snoop, and
  the tracker is freed.

After the snoop has taken the data, a later snoop of the victim is answered
SnpRsp in state I. While the tracker waits in A_GR_X, a local snoop of the
granted line is served as on a line without a holder (section 4.4), because
the filter shows the grant. A request of the line that starts once the
stale WrGo has freed the tracker, while such a snoop is still at the peer,
waits for the snoop's answer (rule R4).

A request of the victim line is parked on the way's owner while the way is
pending, and keeps its line lock (rule R4). The grant rows of A_RD_VX and
A_DV_X wake it once the way holds the granted line. The grant of A_DV_G
wakes nothing, so a request parked there stays parked until the tracker is
freed at the stale WrGo. A request of the victim line that arrives after
that grant and finds the line unlocked is sent to the home, which serves it
after the stale WriteBack (section 6).

A home that answers the victim's WriteBack with ErrRsp takes no WrData, and
the error is logged with ERR_FABRIC. In A_DV_G the victim is then finished
as after WrGo, without the WrData, and the request's grant is sent as
usual. In A_GR_X the grant has already been sent, and the tracker is freed.

A home that answers the request's read with ErrRsp grants nothing. The
tracker logs ERR_FABRIC, saves the ErrRsp in place of the grant, frees the
data slot that the home will never fill, and finishes the victim as after
CompData. Where it would pass the grant on, it sends the peer a poisoned
ErrRsp, sends the home no CompAck and records the line invalid in the
filter. The row's other messages, such as a snoop answer from the victim
slot, are still sent. Because the WriteBack follows the read's answer, an
ErrRsp that arrives while the read is open always ends the read, and one in
A_DV_G or A_GR_X always ends the WriteBack.

4.6 Evict
---------

L-P completes a local Evict with Comp at once and sends nothing on the
link (rule R7). The peer's filter keeps showing L, which costs only a later
snoop or back-invalidation that finds the line gone. P-L sets an exclusive
filter entry invalid on a link Evict and ignores the others. A link Evict is
never answered.

5. Races
========

The rules below decide what happens when events meet on one line. The
first five were set with the architecture, and the protocol model and the
random tests added the rest.

* R1. Requests wait for the line lock. A snoop never waits for a request to
  be granted. It is parked only on events that arrive without any request
  making progress: the holder's local-fabric answers (CompAck, a combined
  snoop answer, WrData after WrGo), its link answer once received, and the
  answer of a back-invalidation. A snoop never waits for a home's response
  to the bridge's own request, because the home may be waiting for the
  snoop. At a release the lock passes to a snoop parked on the holder
  before any waiting request, and the snoop then runs as holder. No new
  request or snoop is taken for a line whose holder has a wake pending, so
  a snoop is never keyed on a woken snoop that has not yet run. A holder
  that is a request which has been given the lock but has not yet run is
  the exception, because it may be waiting for request credit. The snoop
  goes ahead of it as if the line had no holder. A local snoop of a line
  that the filter shows invalid, whose holder is a peer request, is
  answered invalid at once (R5). Any other snoop that keeps its tracker
  claims the lock, and the request waits behind it with its own waiters.
* R2. A snoop that finds a home-proxy tracker without its link answer is
  answered from the local socket's state. The response-arrived flag, set as
  a response or data header is unpacked, parks a new snoop on its holder.
  The flag is cleared only when the engine takes that header, never by
  another event of the tracker.
* R3. A snoop that finds a local writeback waiting for WrGo or Stale is
  answered with the written data and final state I. The tracker then waits
  for Stale, sending its WriteBack late if the resend had not yet run. When
  the WriteBack had already reached the peer's home, the home answers it
  with WrGo in its turn, and the tracker sends WrData in state I, which
  leaves the home's memory unchanged. On the peer's side, a local snoop that
  finds that WriteBack waiting at its home for WrGo is forwarded across the
  link like any other, because the home serves the WriteBack only after the
  snoop's own transaction. A victim WriteBack of an inbound request tracker
  that crosses a local snoop of the victim ends in the same way, and the
  read's grant does not wait for it (section 4.5).
* R4. A request that finds its line pending in the filter is parked on the
  way's owner and keeps its line lock while the way is pending. An owner
  granted while its stale victim WriteBack waits at the home (A_GR_X)
  wakes its parked requests only when it is freed. A CleanUnique that then
  finds the filter invalid is issued as RdUnique. A way is pinned while a
  request or a forwarded snoop will write it. A request whose set has no
  unpinned way is put back as a resend. A request that finds its line's way
  pinned by a snoop that does not hold the line lock, one forwarded past an
  A_GR_X tracker that has since been freed, is put back the same way until
  the snoop's answer has written the way, because both would share its one
  pin bit.
* R5. Every line the peer may hold is valid or pending in the filter, or
  locked by an active agent-side transaction that has not yet written its
  way.
* R6. A local WriteBack that waits for the line lock can lose its dirty
  data to a snoop of the transaction ahead of it, because its writer
  answers snoops from its data until WrGo. Its WrData then carries a clean
  state and holds no newer data than the line's owner, so it is dropped and
  never written back.
* R7. A local Evict cannot be judged by L-P, which records no local holders.
  A snoop can take the evicting agent's copy while the Evict waits in the
  fabric queue or for the lock, and the line can then be granted to another
  local agent. Forwarded, the stale Evict would clear the peer's filter
  entry of a line that L still holds, so it is never forwarded.
* R8. A resend waits for request-queue room, so other events of its tracker
  can run first and change its state. A resend of a home-side tracker is
  pending only while the tracker has no link request outstanding. When the
  tracker's own row moves it to another state and raises no resend, the
  resend is moved and arrives as EV_H_RESEND in state 0, whose row frees
  the tracker, its slot and its line without a message. The peer's filter
  then keeps every copy it recorded, because nothing was sent. Every other
  pending resend runs in the state that the tracker has when it is taken,
  and the rows that change such a state are written for it.

Every state in which a resend can be pending, and every event that can
change that state while it is pending, are given in the following table.
Events that free the tracker (EV_H_L_ERR, peer loss) drop the resend with
the tracker's other wakes. Timeouts and peer loss keep every state not
listed, and a request put back for lack of a filter way waits in state 0
for its resend alone.

========  =======================  ========================  ========================================
State     Resend sends             Event, next state         Outcome
========  =======================  ========================  ========================================
H_RD      Not-held RdShared        EV_H_TIMEOUT, H_DONE      Requester completed with ErrRsp, resend
                                                             moved, tracker, slot and line freed in
                                                             state 0
H_RU_S    Not-held RdUnique        EV_H_TIMEOUT, H_DONE      As for H_RD
H_WBL     WriteBack                Peer snoop under t_hold,  Snoop answered from the slot, resend
                                   H_DONE                    runs in H_DONE and sends the WriteBack
                                                             late, which ends with Stale or WrData in
                                                             state I (R3)
H_DONE    WriteBack after a snoop  None
A_DV_R    Victim WriteBack         Local snoop under         Snoop answered from the victim slot,
                                   t_hold, A_DV_X            resend grants from A_DV_X
A_DV_X    Grant                    None
A_DV2     Grant                    None
========  =======================  ========================  ========================================

No resend is pending in A_RD_VR or A_RD_VX. The victim's WriteBack is
raised by the row of the read's answer, which moves A_RD_VR to A_DV_R, and
A_RD_VX grants from its CompData row. In each case the resend either runs a
row written for the state it finds or frees the tracker, so no data is
lost, nothing is freed twice and the line lock is released by the row that
ends the tracker.

The home-proxy rows also order a peer snoop against a RdUnique or
CleanUnique with its local SnpUnique out. The snoop is parked until the
local answer. When that answer was clean it is broadcast, and when it was
dirty the tracker sends a SnpUnique naming nobody, so the requester's shared
copy is gone, and then gives the peer the data in state I.

6. Fabric Rules Relied On
=========================

The bridge relies on the rules of the local coherent port and on the
following rules of its homes and agents.

* A combined SnpRsp whose dirty bit is set is followed by a SnpRspData with
  the same final state. rw_fab_if raises no event for such a SnpRsp.
* A home serves a WriteBack in its turn among the transactions of the line
  and answers it with WrGo. WrData in state I is stale and leaves memory
  unchanged. A home does not supply the line from memory while WrData that
  it has asked for is outstanding.
* A home serves the requests of one line one at a time, in the order in
  which they reach it, and the requests of one requester reach the home in
  the order in which they were sent. A request of a victim line that the
  bridge sends while the victim's stale WriteBack waits for WrGo is
  therefore served after that WriteBack (section 4.5).
* A home takes the requester's CompAck before the answer of an agent that
  forwarded the data.
* A forwarded CompData carries the requester's own ID.
* An agent whose WriteBack is outstanding answers snoops from its data until
  it receives WrGo, and then sends WrData with its remaining state.
* An owner answers a plain SnpShared with its dirty data and keeps S.
* A snoop sent by a bridge never reaches the other bridges of its socket.
  They hold no line homed outside the socket, and each of them admits a
  fabric snoop only with a free snoop-to-peer entry. On three or more
  sockets, home snoops forwarded around a ring of links can fill those
  entries at one bridge of every socket, and each forwarded snoop is then
  broadcast by the far bridge. A broadcast that waited for the full bridge
  of its socket would close the ring (case ``s3_snoop_ring``).

7. Errors and Modes
===================

7.1 Timeouts
------------

An expired home-side tracker that waits only on the link completes its
requester with a poisoned ErrRsp and moves to H_DONE, keeping its ID and
slot. A late Comp, OwnedLocal or ErrRsp then frees both. A late CompData is
written back from the slot (H_WBL), because the peer's home has recorded
this socket as a holder and the data may be the line's only current copy. As
for a local writeback, the WriteBack is sent by a resend of the tracker, so
the response itself never needs request-queue room. The peer answers the
WriteBack with WrGo if its filter shows the line exclusive or owned, and
with Stale otherwise. A tracker that still waits on its local fabric, or a
writeback whose writer is already complete, logs the expiry and keeps
waiting.

A tracker in H_RD or H_RU_S whose not-held resend has not yet run has no
link request outstanding, and no late answer will come. Its timeout still
completes the requester with ErrRsp and moves it to H_DONE, and the resend
is moved (rule R8). It then runs the row of state 0, which frees the
tracker, its slot and its line without a message. Agent-side trackers wait on the local fabric or on the peer's own
local fabric and only log.

Timeout rows carry no error code, as the timeout is logged when the engine
takes the event. A late CompData, Comp, OwnedLocal or ErrRsp in H_DONE is
logged as a protocol error with code ERR_LATE (5), because the peer has
granted the line to a requester that never received it.

7.2 Peer loss
-------------

Every tracker that is, or later becomes, non-idle receives one peer-lost
event. A tracker in state 0 receives it only after it has left state 0,
because a request woken behind a holder after the loss still starts its
transaction. A link response or data header received before the loss is
taken first, and the event follows only if the tracker is still non-idle.
Home-side trackers complete their requester with a poisoned
ErrRsp, after any local answer still outstanding, and drop link data.
Agent-side reads and upgrades finish at the local home, and their link
messages are discarded by the transmitter, which still completes their
fast release. A peer writeback sends the home poisoned WrData. A forwarded
snoop answers the home with poisoned data.

A new local snoop of a line that is not in a pending way is answered by the
engine without a row (microarchitecture specification, section 4.4), with
poisoned SnpRspData when the filter shows the line owned or exclusive and
with SnpRsp I otherwise. The home then records the bridge invalid, so the
way that the snoop hits is written invalid, as the peer-lost rows of
SO_SNP do with SET_I. The line can then no longer be taken as a
back-invalidation victim and written back.

A back-invalidation victim whose answer had not arrived at the loss is
finished by the filter state that its way showed when it was taken. A
shared copy is clean, so memory holds the newest value of a victim shown
shared. The peer-lost event of its tracker is keyed as a clean BackInv
answer (EV_A_L_SNPRSP), which finishes the victim without a WriteBack and
wakes the entries parked on it. From A_RD_V the read then finishes at the
local home as in A_RD, and from A_DV the saved grant is passed on at once.
A victim shown exclusive or owned may be held modified by the peer. Its
tracker gives back the victim slot, wakes the entries parked on it and
writes the victim back to the local home as after a dirty answer (A_RD_VR
or A_DV_R), with poisoned WrData in state M. The way stays pending under
the tracker until that WrData is sent or the read is granted over it, so a
snoop of the victim meanwhile still finds it recorded. Every snoop of a pending victim, also a new one
after the loss, is keyed on the owner as before the loss. It is parked
until the owner has taken its peer-lost event. It is then answered with
poisoned data from the empty victim slot, or with SnpRsp in state I when
the victim was shown shared and has left the filter. The request's own
line then takes the way as on any grant after the loss. A victim whose
answer arrived before the loss keeps its data path. A snoop of it is
answered with the victim data in state I and the owner's WriteBack ends
stale, as in section 4.5.

Poisoned data is sent as two zero beats and never read from the tracker's
slot, since the peer's data may never have arrived there. Peer-lost rows
carry no error code. Peer loss is logged once, when it is detected.

7.3 Quiesce and escalation
--------------------------

Quiesce has three steps. Step 1 stops new fabric requests and step 2 also
stops new link requests. Both are system-wide, and each completes on every
bridge before the next starts. Snoops run on at step 2, because a home in
any socket can be waiting on one. Step 3 also stops new fabric and link
snoops and is taken by one bridge at a time, so the peer of a bridge at
step 3 still admits the snoops that the bridge forwarded.
Escalation stops new requests only from the escalated request's own side.

8. Forward Progress
===================

With every agent hammering one line, a request's completion time is bounded
by the following formula.

.. code-block:: text

   T_home = H + R_L + T_loc + 4 D
   T_r    = R_L + 4 D + (S - 1 + A) T_home
   T_wc   = E + N_T T_r

Its parameters are listed in the following table.

=======  ==================================================================
Symbol   Meaning
=======  ==================================================================
N_T      Outbound trackers of a bridge (128, reduced 32)
D        Engine depth in cycles (5)
R_L      Link round trip in cycles
E        Escalation threshold in cycles
S        Sockets (4)
A        Caching agents of the home socket
H        Home latency to its first snoop or grant
T_loc    Local snoop round trip on one fabric
=======  ==================================================================

Requests for one line pass the line lock in arrival order at each bridge,
so at most N_T transactions are ahead of a request once escalation has
stopped new ones. Each of them waits at the home behind at most one
transaction of every other bridge and every local agent, and each such
transaction snoops across one link.

9. Table Encoding
=================

The source gives one row per line: state, event, next state, next state
when a victim was taken, two messages as queue:opcode:state:variant, filter
operation, pin, tracker actions, slot operation, fast release, flags (resend,
wake, save) and error code. A ``*`` state is a default row for every state
of the side without its own row. Agent-side codes are written as the base
name plus the filter state (``EV_A_L_RDS+O``). Pairs without a row are
invalid and take the error completion.

The engine conventions that the rows rely on are listed in the following
table. The engine must keep every one of them.

===  ======================================================================
No.  Convention
===  ======================================================================
1    Waiting requests and parked snoops stay in state 0 until woken.
2    t_alloc on a woken event keeps its entry. t_free frees the event's
     own entry, also under t_hold. An unkept preallocated entry returns.
3    Under t_hold, messages use the holder's entry and slot, and save
     writes the holder's entry.
4    save stores only the fields of the event's source: code and requester
     IDs (fabric request, snoop), code and peer tracker and slot (link
     request, snoop), state and DBID (responses).
5    Link destinations and fabric requester IDs come from the event when it
     is a request or snoop (and from WrGo), otherwise from the entry. Under
     t_hold on the agent side, link messages take the holder's line, peer
     tracker and peer slot.
6    SLOT_FREE or SLOT_VFREE with a read of that slot frees after the read.
     Under t_hold, SLOT_VFREE frees the holder's victim slot, and LNK_DAT
     variant 0 frees the holder's data slot after its read.
7    With FREL_ON_TX, a FAB_RSP CompAck in msg1 is parked, not sent.
8    A WriteBack built with state O carries owned.
9    SF_ALLOC on a line that hits takes the hit way (not-held codes).
10   SF_SET over a pending way clears pending. wake wakes its parked
     entries, which otherwise stay parked until the owner is released.
     Under t_hold, SF_SET_TRK writes the holder's line at the holder's way
     in the holder's saved state.
11   No event is raised for a combined SnpRsp with dirty set.
12   Forwarding snoops are answered in plain form.
13   Peer loss gives one event to every entry that is or becomes non-idle,
     after the entry has left state 0.
14   A request put back for lack of a way replays its own code. Row
     resends arrive as EV_H_RESEND or EV_A_RESEND.
15   At a release the lock passes first to a snoop parked on the holder.
16   No new event is taken for a line whose holder has a wake pending.
17   The response-arrived flag is cleared only by its own header.
18   A data message built with state M or O carries dirty.
19   A snoop whose line is in a pending way takes the way's owner as its
     holder.
20   WrData raises EV_H_F_WRDATA when dirty, EV_H_F_WRDATA_O when dirty in
     state O and EV_H_F_WRDATA_C when clean.
21   Fabric data built with state PSN names no slot and is sent as zero
     beats.
22   A resend of an outbound tracker that its own row has moved to another
     state arrives as EV_H_RESEND in state 0 (R8).
23   Fabric data from the victim slot of a tracker that holds none is
     poisoned and sent as zero beats. WrData in state I reads no slot and
     is sent as zero beats without poison. Victim-slot data never takes the
     poison saved with the request's own data.
24   A save of the local home's ErrRsp stores state I. A link CompData of
     stored state I is sent as a poisoned ErrRsp, and the row's CompAck
     (FAB_RSP variant 2, or the implicit one of FREL_ACK_TX) is not sent.
     The row's other messages are sent.
25   With FREL_ACK_TX, a CompAck to the home, addressed as FAB_RSP variant
     2 would be (the holder's under t_hold), is sent at the end of transmission
     of the row's link data message. The tracker is neither freed nor
     released, and the row has no FAB_RSP variant 2.
===  ======================================================================

10. Model Checking
==================

10.1 Message model
------------------

``model/rw_msg.m`` checks the protocol at message level in rumur, with the
bridges running the transition table itself. ``make table`` writes the
image as ``model/rw_table.m`` as well as the hex file, and ``make model``
places it ahead of the model, so every bridge transition is a lookup of the
row that ships. ``make model`` and ``make test-table`` fail when the
include differs from the table source.

Socket 0 homes both lines and holds one agent. Socket 1 holds two agents
and socket 2 one, and each reaches the lines through its link to socket 0.
Every side of a bridge has two request trackers and one snoop entry, and
the agent-proxy filter has one way, so the second line always evicts the
first. The agents, the home of socket 0, the fabric and the link are the
model's own. Fabric messages are unordered, except that the requests of
each agent-proxy side reach the home in the order they were sent, and the
home serves the requests of a line one at a time in arrival order
(section 6). Link headers are received in commit order per VC and taken
from any VC.

An event is executed as the engine would retire it, in one step. The model
forms the index from the holder's state or the tracker's own state as
given in microarchitecture section 3.2, adds the filter state to the
agent-side request and snoop codes, reads the entry and executes every
field: next state (or the victim next state when ``SF_ALLOC`` took a
victim), both messages with their queue, opcode, state source and variant,
the filter operation and pin, ``t_alloc``, ``t_free``, ``t_wait``,
``t_park`` and ``t_hold``, the slot operation, fast release, resend, wake,
save and the error field. Before the table is read, the hardware cases of
microarchitecture section 3.4 are applied in their order, with the owner of
a pending way as the holder of a snoop of its victim (convention 19). A new
request whose holder is busy with no wake pending goes to the table without
the pending-way and no-way cases, and a woken snoop is parked by the
response-arrived flag as a new one is. A run park ends when select takes the
holder's wake, and waiters pass the lock in arrival order. The engine
conventions of section 9 are modelled as stated, except convention 13
(peer loss is not modelled). Under ``t_hold`` an agent-side row sends its
link messages to the holder's peer tracker and slot, and ``SF_SET_TRK``
writes the holder's line at the holder's pending way in the holder's saved
state. ``FREL_ACK_TX`` sends the CompAck of the holder's read at the commit
that sends the row's link data and leaves the tracker as it is. A grant of
a saved ErrRsp drops only the CompAck (convention 24), but no ErrRsp is
injected, so the model reports such a grant as an error. The home of
socket 0 serves a WriteBack in its turn and leaves memory unchanged for
WrData in state I (section 6).

Each tracker entry holds its own slot and, for an agent-side request, a
victim slot. Link data is written into the slot it names as it is sent,
and fabric data as the engine takes its header. A waiting, parked or put
back request keeps its slots, and a woken or replayed event returns the
slots that its row does not keep.

The model reports the following as errors.

* A reached row that is invalid, named by its state and event.
* A valid row with a non-zero error field, a poisoned message, or an
  opcode that no fault-free flow sends (ErrRsp, forwarded data), because
  the model injects no faults.
* A message that reads a slot that is not held or was never written, data
  for a slot that is not held, and an entry freed while it holds its slot.
* A message state taken from an entry that saved none, a message without
  a destination or requester, ``t_hold``, ``t_wait`` or ``t_park`` without
  a holder, and a filter write or allocation that the way cannot take.
* Any message that an agent or home does not expect.
* A broken single writer, a copy that does not hold the last write, a
  broken filter inclusion, and a deadlock.

The request budget ends every run, so rumur's deadlock detection is used in
its stuck mode. A state with no enabled rule is reported unless it has
drained (no request open, every queue and tracker empty), and a drained
state has a rule of its own that changes nothing. Every other rule is
enabled only when it changes the state, and a resend that the hardware
would only put back again is not offered, so a retry that cannot progress
does not hide a deadlock. There is no depth bound.

Every table index with a name has a cover. Each start state hits each
once, so a pair that the configuration cannot reach does not fail the run.
``make model`` writes the pairs hit more often to
``model/reached_pairs.txt``, which ``make test-table`` checks against the
table. Fabric channels are kept sorted, because their order carries no
meaning, and the two lines form a scalarset. Both only merge equivalent
states.

The model has two start states, each with one store per line and two data
values. In the first no line is held, each agent of sockets 0 and 1 has
one request and the agent of socket 2 none. In the second, one agent of
socket 1 holds one line in M and the agent of socket 2 the other, each
recorded at the home and shown exclusive in the filter of its socket's
bridge, and both stores are spent. The other agent of socket 1 and the
agent of socket 2 then have one request each. Each bridge of socket 0 can
take the line that the other bridge reads as its dirty victim, and the
home then snoops each bridge for its victim on behalf of the other's read,
which is the crossed eviction that section 4.5 grants from A_DV_G. The
agent of socket 2 can also write back or upgrade its line. The model
leaves out the following.

* Evicts of the agents, and so rule R7. Writebacks and upgrades come only
  from the agent of socket 2 in the second start state. The scratch runs
  below reach more of them but are not decided within the limit.
* A request of a victim line sent to the home while the stale victim
  WriteBack waits there, and a local snoop of the line granted from
  A_GR_X. Each needs a third request in the second start state. The order
  of a bridge's requests at the home is therefore kept but not exercised,
  and a copy of the model with those requests unordered reaches the same
  state count.
* Timeouts, peer loss, quiesce, escalation and error responses.
* Link flight time. A link message sets its response-arrived flag and
  writes its data at the commit that sends it, so a fast release on
  transmission takes effect at that commit.
* Engine timing: interlocks, class priority and starvation, the fast
  release holding register and the wake offer delay (section 10.2 covers
  these). Events of one bridge are taken in any order.
* Credit counts (queues are bounded instead), reordering between link VCs
  in the output queues, and the bridges between sockets 1 and 2.
* Forwarded data from the bridge (``FAB_DAT`` variant 2), and filters with
  more than one way or set.
* A three-socket owned line with a shared copy elsewhere, because the home
  model forwards the owner's data while other sharers are still being
  invalidated.

With the current table the run finds no error. The known gap of row H_RU_S
EV_H_L_OWNED, which took OwnedLocal with only a resend, is still found when
the wake is removed from that row in a scratch copy of the table. A peer
snoop parked on the tracker by its response-arrived flag is then never
woken, and the not-held RdUnique waits at the peer behind the forwarded
snoop, which waits for the parked one (case ``model_owned_resend_park``).
The runs are given in the following table. All but the first change the
table or the model in a scratch copy. The third to fifth runs change the
start state to reach flows that one request per agent cannot, and were
made with the table before the grant from A_DV_G. They were not repeated.

=====================================  ==========================  =========
Table and start                        Result                      Run
=====================================  ==========================  =========
Current                                No error, 1,277,919 states  78 s
Current, wake removed from H_RU_S      Deadlock after 1,039,301    66 s
EV_H_L_OWNED                           states
One agent of socket 1 starting with    Deadlock after 71,940       9 s
a line in M, table before its A_WB     states
snoop rows were changed
One agent of socket 1 starting with    No error in 3,270,000       600 s,
a line in M, earlier table             states, undecided           stopped
Agents of sockets 0 and 1 starting     No error in 5,240,000       900 s,
with a line in S, earlier table        states, undecided           stopped
Table before the grant from A_DV_G     Deadlock after 392,964      24 s
                                       states
Current, model without the CompAck     Deadlock after 291,779      18 s
of ``FREL_ACK_TX``                     states
Current, second start state with a     No error, 5,957,015 states  438 s
request of the agent of socket 0
Current, second start state with a     No error in 10,090,000      914 s,
second request of the agent of         states, undecided           stopped
socket 1 that held the victim line
=====================================  ==========================  =========

The third run gives the agent a writeback. The home serves a RdShared of
socket 0 and snoops the bridge, while the peer's WriteBack waits at the home
behind it. The snoop was parked on the WriteBack's tracker in A_WB (row A_WB
EV_A_F_SNPS+E), so neither completed (case ``model_peer_wb_snoop_rds``, the
RdShared form of ``race_peer_wb_snoop``). The current table forwards that
snoop to the peer. The case then passes in both size sets, and the fourth run
finds no error before it is stopped. The fifth run reaches upgrades from S.

The sixth run takes the table in which the victim WriteBack was sent as
soon as the BackInv answer brought dirty data. From the second start state
each bridge of socket 0 answers the home's snoop for its victim from the
victim slot, and its read's grant then waits in A_DV_X for WrGo of the now
stale WriteBack. The home serves that WriteBack only after the other
bridge's read, which waits for that bridge's CompAck, so neither read
completes. This is the hang of sweep seed 25097 of
``s3_rand_sf_fold_grant``. The current table grants the read in the row
that answers the snoop and keeps the tracker in A_GR_X until the stale
WrGo. When that row sends no CompAck, the model finds a deadlock (seventh
run). The eighth run reaches the local snoops of A_GR_X. In the ninth a
request of the victim line reaches the home behind the stale WriteBack,
which a copy that stops there finds after 2,172,443 states. The ninth run
and a copy of it with the bridge's requests unordered (17,220,000 states
in 1,500 s) were stopped with no error.

All runs used two threads, the earlier ones on a machine shared with other
jobs (a load of about 17 on 8 cores) and the last five and the first two
under a load of about 1 to 8. For the first run ``make model`` took 103 s
in all against its 300 s limit. A run past the limit fails as undecided.
The reached pairs in ``model/reached_pairs.txt`` (126) come from that run.
The state count of a deadlock run depends on the thread schedule.

10.2 Pipeline model
-------------------

``model/rw_pipe.m`` checks the engine pipeline cycle by cycle, and
``make model-pipe`` runs it at two sizes, each from a size file placed ahead
of it. Both runs have one-entry request, snoop and fast release sources,
and every table row is reduced to its effect on the lock, the filter way and
the tracker state. The sizes are given in the following table.

======================  ========  =======  =============================  =========
Size file               Request   Snoop    Lines                          Reaches
                        trackers  entries
======================  ========  =======  =============================  =========
``rw_pipe_lines.m``     2         1        3, two sharing the one way of  Victims,
                                           set 0 and one in set 1.        resends
                                           Requests on set 0 only
``rw_pipe_trackers.m``  3         2        1                              Run parks
======================  ========  =======  =============================  =========

The pipeline rules that the model contains are listed in the following
table, by their section of the microarchitecture specification.

==============================================================  =======
Rule                                                            Section
==============================================================  =======
Lookup hold on an older event's tracker, filter set or line     3.4
Hold on the previous cycle's commit or fast release             3.4, 6
Hold on a fast release of the holder in the same cycle          3.5
Skid entry behind lookup, select stopped only when it is full   3.1
Skid entry served by the read port after a held lookup entry    3.1
Holder counted as woken while its wake is in the skid entry     3.5
Hold on a stale compare while a lock passes to a waiter         3.4, 7.2
Extra lookup cycles of a wake or resend                         3.1
Hardware cases of lookup, in their order, with run parks        3.4
Snoop keyed past a request that has not run, line invalid       3.4
Lock claimed from a request handed it, its handoff retired      3.4, 7.2
Class priority and starvation limit                             3.3
Select stopped while a fast release waits                       6
Fast release held by an own tracker, or a holder past lookup    3.5, 6
Fast release held while a list job is queued                    6, 7.2
List job queue of two entries, one job started a cycle          7.2
Lock handoff to the lowest line-parked snoop before a waiter    7.3
Run park ended one cycle after select takes the target's wake   7.4
One offer register per wake port, lowest ID first               7.4
Wake taken in the cycle of its tracker's release retired        7.4
Held wake retired when its tracker is given to the skid entry   3.5
Resend marked as moved when pending, on offer or taken          3.4, 7.4
==============================================================  =======

Every value read in lookup must be unchanged at commit. The invariants keep
one holder per line, the lock with every active transaction, every waiter
and parked entry reachable by a wake, and a pending way with its owner. A
waiter must not run ahead of a snoop that was line parked on the holder it
follows (rule R1), and a snoop must not be keyed on a holder with a wake
pending or stay run parked on a target that has none. A request holder that
has been handed the lock and has not run is the exception. A snoop is keyed
past it when the filter shows the line invalid and not pending, and
otherwise claims its lock, after which the request must have no handoff and
be at the head of the line's waiters. No snoop may stay run parked on such
a request while the filter shows its line valid. A parked request that has
been woken must find its line out of the filter. That holds in the model
only, which has no row that wakes a parked request before its victim is
finished. In the shipped table the row of a dirty victim answer does, and
the woken request parks again on the way's owner with its line lock kept
(microarchitecture specification, section 3.4), which the model does not
check. The pipeline clocks forever, so its deadlock is rumur's stuttering
check, a state whose only move is an idle clock.

Select takes the sources of one class in any order, which includes every
order of the rotation. The starvation limit is 1 instead of 8, and a held
lookup entry takes the read port in every held cycle, so the two cycles
that a skid entry loses when the port served the lookup entry instead
(microarchitecture specification, section 3.5) are not modeled. The
verifier is built without state packing and with a 512 MB initial state
set, which costs memory to save run time. The model leaves out the output
queues and their admission, slots, the data path, escalation, quiesce,
timeouts, peer loss, invalid rows, the home-proxy side, link releases and a
data response that overtakes its back-invalidation response. Liveness as a
reachable drained state is not checked.

A request put back for lack of a way can be moved to another state by a
response-class event of its own tracker, which stands for the timeout that
moves an outbound tracker on (rule R8). The move marks the resend where it
waits, and lookup marks one that select took before the move commits. A
resend must run in the state that raised it unless it is marked, a marked
resend must find its tracker moved and gives back the tracker and its line,
and a moved tracker must keep a marked resend.

The cover of a snoop run parked on a woken holder needs more events than
``rw_pipe_lines.m`` can hold. Select can take the holder's wake into the
skid entry while the snoop keyed on it is still in the pipeline, and the
snoop is then woken as its park commits. The park outlives its commit only
when select takes other events, or stops, for the three cycles in which the
snoop passes table read, execute and commit. ``rw_pipe_trackers.m`` reaches
it as follows. A fast release passes the lock of the line to a waiting
request while a snoop repeats its stale compare, and the snoop then reads
the waiter as a woken holder. A new request on the line is held in lookup
behind the snoop, a second new request fills the skid entry, and select
stops until the snoop has committed its run park. With two request trackers
and one snoop entry the waiter leaves no tracker for both new requests.
Three request trackers on the lines of ``rw_pipe_lines.m`` were stopped
undecided after 15.6 million states in 400 s, and on two lines in one set
they took 11.8 million states in 328 s, both past the limit. The run park
interlock is therefore checked on one line, where no request evicts
another, and the victims, resends and the set interlock between lines are
checked at the smaller size. The second snoop entry lets two snoops line
park on one holder, so that the lock passes to the lower one. Neither run
queues two list jobs at once. A commit and a fast release queue jobs in
one cycle only when they work on two lines, with a lock passing to a waiter
on one and a request waiting or passing the lock on the other, which needs
at least three request trackers on two lines (a cover of it was hit by
neither run).

``make model-pipe`` passes when both runs are decided within one 300 s
limit, counted from the first build, with no assertion, invariant or
deadlock failing, and when every cover is hit by at least one run. Each run
reaches only some of the covers, so a cover that one run does not hit is
not an error of that run. The results of one run on two threads, with the
machine under a load of about 10, are given in the following table.

======================  ==========  =====  ==================================
Size file               States      Run    Covers not hit
======================  ==========  =====  ==================================
``rw_pipe_lines.m``     2,394,720   151 s  Two snoops line parked on one
                                           holder
``rw_pipe_trackers.m``  256,414     20 s   Snoop keyed past a woken parked
                                           request, request parked on a
                                           victim owner, resend offered,
                                           moved resend offered, resend
                                           taken before its move
======================  ==========  =====  ==================================

The whole target took 265 s with both builds. No assertion or invariant
fails, and each of the 19 covers is hit by at least one run. With the
marking of a moved resend in lookup removed from a scratch copy of the
model, ``rw_pipe_lines.m`` fails the invariant that a moved tracker keeps a
marked resend. A snoop claims the lock in both runs, and a handoff that
select took before the claim is retired in both. Since the claim, neither
size leaves a snoop run parked past its commit. Such a park needs a woken
snoop holder whose offer select leaves for four cycles, or a waiter handed
the lock of a pending line, and neither size builds one. The cover
therefore counts a run park decided on its way to commit, and the park
that outlasts its commit is not reached. The model does not hold
output-queue room, so it checks that keying a snoop past a woken request or
claiming its lock keeps every read current and every invariant, but not
that the snoop is answered while the request waits for room. The top-level
cases ``dr41_parked_wake_room``, ``dr41_snoop_handoff_room`` and
``dr41_peer_snoop_handoff_room`` check that.

10.3 Counterexamples
--------------------

The counterexamples found while the message model was written are listed
in the following table, with the change each one caused and its directed
case.

=========================  ===============================================  ============================
Counterexample             Change                                           Case
=========================  ===============================================  ============================
CompAck overtakes the      Home takes CompAck first, and forwarded          model_fwd_ack_overtake
forwarder's SnpRsp         CompData carries the requester's ID (section 6)
BackInv broadcast while    Response-arrived flag cleared only by its own    model_binv_arrived
the victim's grant waits   header (convention 17)
Victim WrData overtaken    Home judges ownership at WrGo and waits for      model_victim_wrdata_race
by the victim's SnpRsp     outstanding WrData before reading memory
Snoop keyed idle on a      Lock passes to parked snoops first, and no new   model_woken_waiter_snoop
woken waiter               event is taken while a wake is pending (R1)
Dirty data lost on         Granted in O (4.2)                               model_ol_rdshared_dirty
OwnedLocal RdShared
=========================  ===============================================  ============================

11. Decisions
=============

The decisions taken while the table and model were written are these.

* A dirty victim is written back by its evicting tracker, and a local snoop
  of the victim waits only for the BackInv answer (section 4.5). The home
  may be serving that snoop's transaction while the WriteBack waits behind
  it, so the snoop takes the victim data and the WriteBack becomes stale.
  The read's grant then never waits for the stale WriteBack's WrGo, because
  the home's transaction ahead of the WriteBack may wait for that grant.
* The victim's WriteBack is sent only after the read's own answer, so the
  two are never open at the home together, and the tracker's state tells
  which of them an ErrRsp of the home ends without the response's ID being
  read. The victim's data and slot are held for the read's latency in
  exchange. The state code that a read with its victim's WriteBack open
  would have taken is used for A_GR_X.
* Writeback completion needs no Comp. The WrData is sent with fast release
  on transmission.
* A Comp for CleanUnique is passed on as M. The requester may own the line
  dirty, and granting M to a clean copy only costs a later writeback.
* The home proxy sends every upgrade as RdUnique and snoops the requester
  with the other local agents (section 4.1). An upgrade then always moves a
  line of data on the link, in exchange for no record of local holders.
  The agent proxy still serves a link CleanUnique as section 4.2 describes.
* Agent-side timeouts only log, since those entries wait on fabrics that
  always answer.
* Agent-side peer loss answers every forwarded snoop with poisoned data,
  including snoops of lines the peer held shared.
