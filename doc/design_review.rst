==================================
Rockwood-CCB Design Review Record
==================================

1. Scope
========

The architecture was reviewed before design work by reviewers who worked
concrete cases through it: operations meeting on one line, full queues,
errors and mode changes, and a recount of the budgets. A second reading of
the plan against the requirements added the cases numbered SR-1 to SR-5.
Each finding below gives the failing case, its severity, the fix taken or the
reason for none, and the test or run that covers it. Where no test exists
yet, the last column says so.

2. Findings
===========

The findings and their coverage are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - Two agents in L share a peer-homed line. One upgrades with CleanUnique.
       The peer's home invalidates other sockets but never the requesting
       one, so the second local sharer keeps a stale copy.
     - Data corruption
     - The home proxy sends a local SnpUnique in parallel with the link
       request and grants after both answers. For an upgrade the snoop names
       nobody and the link request is RdUnique, so the grant carries data
       also when a peer snoop took the requester's copy.
     - dr1_two_sharers, race_clu_invalidated (pass)
   * - DR-2
     - CompData for a RdUnique waits in the requester's link receive queue
       while a later snoop from the peer's home overtakes it through the
       snoop queue and is answered Invalid. Two writers result.
     - Data corruption
     - The link receiver sets a response-arrived flag at unpack. A snoop that
       finds it set is parked on the tracker and woken on its release.
     - dr2_dat_credits (passes); random seeds rand_* (listed known failures)
   * - DR-3
     - With three sockets, a unique request on a line the requester's socket
       owns (O) is answered OwnedLocal while a third socket still holds it
       shared.
     - Data corruption
     - OwnedLocal only for an exclusive line or a RdShared on an owned line.
       A unique request on an owned line goes to the home as CleanUnique.
     - s3_dr3_owned_unique (passes); random seed s3_rand_hot (listed known
       failure)
   * - DR-4
     - A local forwarding snoop finds the way of a back-invalidation victim
       that the peer holds dirty already reused and answers Invalid.
     - Data corruption
     - The victim way stays pending until the back-invalidation answer, and
       a snoop that meets it waits for it.
     - dr4_victim_snoop, race_victim_snoop_parked, race_victim_wb_snoop
       (pass)
   * - DR-5
     - Both sides hammer one line each. Both bridges escalate and stop
       admitting link requests, so each escalated request waits in the
       other's queue.
     - Deadlock
     - Escalation blocks new requests from its own side only.
     - hammer (known failure: stale read, no bound checked yet)
   * - DR-6
     - A pending upgrade's way is evicted for another line in a full set.
       The upgrade's completion then overwrites the new line's entry.
     - Data corruption
     - A way that an active transaction will write is pinned and never
       chosen as a victim. A request whose set has no unpinned way retries.
     - sf_evict_upgrade (passes)
   * - DR-7
     - A timed-out tracker frees its slot, which a writeback reuses. The late
       data lands in it.
     - Data corruption
     - A timed-out tracker keeps its ID and slot until the late response
       arrives or the peer is lost.
     - timeout_poison (passes)
   * - DR-8
     - During a table reload one bridge stops taking snoops while a home in
       its socket waits on a snoop to it for another bridge's request.
     - Deadlock
     - Quiesce in system-wide steps, with fabric snoops stopped last.
     - reload (known failure); s3_reload on six bridges (known failure: a
       link snoop broadcast at step 3 reaches a bridge that has stopped
       fabric snoops)
   * - DR-9
     - On peer loss an inbound tracker that holds data from its local home
       never sends CompAck, so the home blocks the line.
     - Hang
     - Every active tracker receives a peer-lost event and completes its
       local side.
     - reset_alone_s0, reset_alone_s1 (known failures before the reset)
   * - DR-10
     - A row that is not valid drops its event, and the requester or home
       waits forever.
     - Hang
     - An invalid row logs, interrupts and completes the event with its
       class's error response.
     - bad_row_req, bad_row_snp (pass)
   * - DR-11
     - With a full filter, back-invalidations held in eight snoop entries
       limit streaming to 7% of the data lane.
     - Target missed
     - The evicting request owns its back-invalidation, so up to 128 run at
       once.
     - stream_beyond (passes, figure measured)
   * - DR-12
     - With a full filter a streaming read costs four transitions in the
       requester's bridge, capping streaming at about 56%.
     - Target missed beyond filter capacity
     - None beyond fast release. The figure is measured and listed as a
       limitation.
     - stream, stream_beyond (stream is a known failure against 90%)
   * - DR-13
     - A flit with several headers of one VC needs several writes a cycle
       into a one-write receive queue, and the macro adds latency.
     - Cannot be built
     - At most one header per VC per flit, and an empty receive queue passes
       its header straight on.
     - hdr_full_rate, latency (known failures)
   * - DR-14
     - Separate key fields for state, message, filter state and conflict
       need 12 bits.
     - Cannot be built
     - A 10-bit index of state and a 6-bit event code that folds in the
       filter state, with the conflict carried by the holder's state.
     - make test-table (every pair the message model reaches has a valid row)
   * - DR-15
     - Counting enable muxes, the CAM alone is about 44,000 cells and the
       total exceeds the estimate.
     - Area at risk
     - Recounted budget with a 28,000-cell reserve.
     - make synth
   * - SR-1
     - Dirty back-invalidations fill the peer's received-snoop entries while
       they wait for a data pull, and local snoops fill the snoop-to-peer
       entries the pulls need. Both bridges hang.
     - Deadlock
     - The victim slot is reserved when the victim is chosen and dirty data
       returns with the back-invalidation answer. No pull is needed.
     - sf_evict_upgrade, dr4_victim_snoop (pass)
   * - SR-2
     - A writeback of an owned line from one local agent leaves another local
       sharer that the peer's home no longer tracks.
     - Data corruption
     - Before a writeback of an owned line goes on the link, the home proxy
       invalidates the other local copies with a SnpUnique naming the
       writer.
     - sr2_wb_owned_sharer (passes)
   * - SR-3
     - A dataless upgrade grant (Comp) waits for a link credit after the
       home CompAck was sent. A later snoop overtakes it and invalidates the
       requester, which is then granted ownership without data.
     - Data corruption
     - The home CompAck is parked for Comp grants too and released only
       when the link response has been transmitted.
     - sr3_comp_snoop_race (passes)
   * - SR-4
     - A transition that needs request-queue space blocks a data response,
       and the snoop data the homes wait for sits behind it.
     - Deadlock
     - Response-class events never issue a request. A request that follows
       a response is sent later by a request-class resend event.
     - sr4_rsp_behind_req (passes)
   * - SR-5
     - Quiesce step one stops link requests that are already in flight, so
       outbound trackers never drain and time out.
     - Hang under reload
     - Three steps: fabric requests stop first, link requests only after
       every outbound tracker is idle, fabric snoops last.
     - reload (known failure)
