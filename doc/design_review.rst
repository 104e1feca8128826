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
     - dr2_dat_credits, rand_s1 to rand_s3 (pass)
   * - DR-3
     - With three sockets, a unique request on a line the requester's socket
       owns (O) is answered OwnedLocal while a third socket still holds it
       shared.
     - Data corruption
     - OwnedLocal only for an exclusive line or a RdShared on an owned line.
       A unique request on an owned line goes to the home as CleanUnique.
     - s3_dr3_owned_unique, s3_owned_grant_shared, s3_rand_hot (pass)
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
     - hammer (passes within the protocol bound)
   * - DR-6
     - A pending upgrade's way is evicted for another line in a full set.
       The upgrade's completion then overwrites the new line's entry.
     - Data corruption
     - A way that an active transaction will write is pinned and never
       chosen as a victim. A request whose set has no unpinned way retries.
     - sf_evict_upgrade, s3_sf_evict_upgrade (pass)
   * - DR-7
     - A timed-out tracker frees its slot, which a writeback reuses. The late
       data lands in it.
     - Data corruption
     - A timed-out tracker keeps its ID and slot until the late response
       arrives or the peer is lost.
     - timeout_poison, mut_timeout_once, s3_timeout_poison (pass)
   * - DR-8
     - During a table reload one bridge stops taking snoops while a home in
       its socket waits on a snoop to it for another bridge's request.
     - Deadlock
     - Quiesce in system-wide steps 1 and 2, with snoops running. Step 3
       also stops link snoops, so the window stays open, and is taken by
       one bridge at a time, so the peer of the bridge at step 3 admits its
       forwarded snoops. A bridge broadcast leaves out the other bridges of
       its socket.
     - reload, and s3_reload and s3_reload_101 on six bridges;
       dr8_step2_link_snoop (a link snoop taken at step 2) and
       dr8_step3_snoop_held (one held at step 3 until the step is lowered)
       (pass)
   * - DR-9
     - On peer loss an inbound tracker that holds data from its local home
       never sends CompAck, so the home blocks the line.
     - Hang
     - Every active tracker receives a peer-lost event and completes its
       local side.
     - err_peer_loss (passes in the reduced set), s3_err_peer_loss
       (passes); err_peer_loss_wb, reset_alone_s0, reset_alone_s1 and the
       full-set err_peer_loss (known failures)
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
     - stream (94.9%, passes), stream_beyond (13.3%, measured only)
   * - DR-13
     - A flit with several headers of one VC needs several writes a cycle
       into a one-write receive queue, and the macro adds latency.
     - Cannot be built
     - At most one header per VC per flit, and an empty receive queue passes
       its header straight on.
     - hdr_full_rate, latency (pass)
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
     - reload (passes), s3_reload (see DR-8)

3. Review of the Queue and Data-Path Changes
============================================

The queue sizing, the beat-wise data buffer and the link order in which data
leads its header changed the architecture, so they were reviewed in the same
way before they were built. The reviewer read the requirements and the
changed sections of the microarchitecture and interface specifications, and
no code. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-16
     - Two bridges each owe the other 18 WrGo. With six-entry output queues
       the two WrGo without a credit close admission for every class in both
       engines, and no credit ever returns.
     - Deadlock
     - The link response receive queue holds every answer the peer can owe
       (264 full, 68 reduced) and the data-header queue 192 and 64, both in
       register files.
     - dr16_wrgo_both_ways (24 WrGo owed both ways at once, passes),
       hdr_full_rate
   * - DR-17
     - A data-lane stall holds a CompData header back while a later BackInv
       of the same line goes out on the header lane. The BackInv is answered
       SnpRsp I, and the socket ends holding E with no filter entry.
     - Data corruption
     - rw_vca holds a snoop header until every data header pushed before it
       has been taken. Interface section 4.4 states the order.
     - dr17_binv_behind_data (BackInv held in rw_vca behind a data
       header, counted by the testbench, passes), and assertion
       a_snoop_after_data in every top-level test
   * - DR-18
     - Each streamed line costs two transitions and a fast release, which was
       read as a cap of 67% of the data lane.
     - Target missed
     - None needed. A release rides in the trace record of a commit and
       takes no engine cycle of its own.
     - stream (94.9% of the data lane, passes)
   * - DR-19
     - A fast release lands while a waiter keyed on the released tracker is
       between lookup and execute, and the waiter later waits on a freed
       holder.
     - Hang
     - None needed. A release waits while any stage from lookup to commit
       names its tracker.
     - pe.frel_interlock, pe.frel_own (pass)
   * - DR-20
     - rw_fab_if expects beat 1 two cycles after the grant, but the data
       buffer can delay it behind a link write. A staged ingress beat can be
       written after select sees its event.
     - Data corruption
     - The read ports report each beat with its number and readers take
       beats as reported. Receive credits return when the engine takes the
       event, so the staging does not enter the credit loop.
     - Assertions a_beat_expected, a_beat_alone and the staged-beat checks
       of rw_dbuf in every top-level test
   * - DR-21
     - The interface still granted 16 credits per fabric channel against
       receive queues four messages deep.
     - Data corruption
     - Interface section 3.1 grants 4, 4, 4 and 8 credits, and a dirty
       SnpRsp returns its credit on arrival.
     - err_reset_alone_s0, err_reset_alone_s1, s3_reset_alone and
       s3_reset_alone_far check every credit after reset (pass)
   * - DR-22
     - The parked CompAck of a fast release finds the fabric response queue
       full.
     - Overflow or hang
     - None needed. The CompAck never enters the queue. It loads the output
       register on its turn when a credit is in hand, and the release waits
       for it.
     - Assertions a_alt_taken and a_park_stable
   * - DR-23
     - A data-header queue in a register file without a bypass adds two
       cycles to the inbound latency of 8.
     - Target missed
     - The queue keeps an empty bypass, and the inbound latency is measured
       from the header.
     - latency (8 cycles, passes)
   * - DR-24
     - Queue entries of 80 bits are placed in 64-bit register-file macros.
     - Cannot be built
     - Two macros side by side per link queue, counted in the memory table.
     - make synth
   * - DR-25
     - The conflict unit needs at least 43,200 cells against its budget of
       38,000.
     - Target missed
     - The budget of rw_cfl is 44,000, taken from other units. The unit
       itself has not been restructured yet.
     - make synth (rw_cfl over budget, listed in the README)
   * - DR-26
     - After peer loss a discarded link data message never loads its second
       beat, so its slot is never freed.
     - Resource leak
     - After peer loss both transmit lanes run as if every flit were taken,
       so discarded messages free their slots and apply their releases.
     - err_peer_loss (passes in the reduced set)
   * - DR-27
     - Interface section 4.4 said a header and its second data flit may be
       taken together, which its own rule forbids.
     - Unspecified
     - Reworded to delivery in the same cycle.
     - None (wording)

4. Conflict Unit Restructure
============================

The restructure of the conflict unit in section 7 of the microarchitecture
specification was reviewed from the documents by a reviewer who had no part
in it. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-28
     - A lock handoff offer waits for select behind responses. With the wake
       flag built from the pending bits only, a snoop of the line that
       arrives meanwhile is keyed on the new holder in state 0 and answered
       as if no transaction held the line.
     - Data corruption
     - A tracker counts as woken while its pending bit is set or either offer
       register holds it, resend offers excepted (section 7.4). The unit
       builds the flag that way.
     - cfl.woke_offer, cfl.random (pass). woke_offer and random seed 1 fail
       on a copy of the RTL whose flag leaves the offers out.
   * - DR-29
     - The list writes were addressed from the list read data in the cycle
       it arrives, so a RAM write address did not start from a flop.
     - Spec gap
     - A job is read from its queue register, the holder change is made at
       the end of the next cycle, and the files are written a cycle later
       from write registers (section 7.2). The handoff decode itself still
       starts from the read data.
     - make synth-unit UNIT=rw_cfl at full size (register paths +695 ps),
       cfl.lock_handoff (pass)
   * - DR-30
     - A wait that reads nothing and a fast release of a holder with waiters
       write the tail file in the same cycle, and one write is lost.
     - Hang
     - Every wait is a list job. Jobs start one a cycle and write each file
       once, and a fast release waits while any job is queued (sections 6
       and 7.2).
     - cfl.frel_port, cfl.random with assertions a_frel_not_busy and
       a_job_room (pass)
   * - DR-31
     - Select takes a wake, timeout or peer-lost offer in the cycle its
       tracker is freed, and the event later runs on the free tracker.
     - Data corruption
     - None needed in rw_cfl. The event reaches lookup after the free, and
       lookup retires it without a transition because the tracker is no
       longer valid (section 7.4). Clearing the release arm at every free
       is left to the tracker units.
     - Assertion a_drop_wake in every top-level test. No directed case of a
       peer-lost offer taken at a free yet.
   * - DR-32
     - Recounted, rw_cfl needs 46,486 cells before its encoders against the
       budget of 44,000, and the list files were missing from the memory
       table.
     - Target missed
     - The list files are in the memory table of section 8 and the flop
       figure of section 7.2 is corrected. The unit stays over its budget.
     - make synth-unit UNIT=rw_cfl (78,060 cells, over)
   * - DR-33
     - A snoop keyed on the owner of a pending way and parked by its row as
       a line park takes the owner's lock and retry queue at the owner's
       release, although its CAM line is the victim line.
     - Data corruption
     - A snoop whose holder came from a pending way parks with the line bit
       clear, also under t_park (section 7.3), as the engine already builds
       it.
     - dr4_victim_snoop, race_victim_snoop_parked (top level)

5. Engine Skid Entry, Gated Conflict Unit, Tracker Stamps and Link Queues
=========================================================================

The lookup skid entry (section 3.5 of the microarchitecture specification),
the clock-gated CAM entries and park records (sections 7.1 and 8.3), the
epoch-stamped tracker ages (section 7.5), the data buffer without beat valid
bits (section 8.1) and the link release queues (section 9.3) were reviewed
from the changed specification by a reviewer who had no part in them. The
cases worked were a hold on a snoop meeting a holder in mid-handoff, a
release and a new waiter on one line in one cycle, a timeout offered while
an event of its tracker is in the engine, a reset in mid-operation, full
queues, an insert and a compare of one gated entry in one cycle, and the
latency and throughput figures. The findings are listed in the following
table. The other cases worked without a finding.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-34
     - A wake, resend or timeout of tracker T is held in lookup after the
       commit that frees T. Select gives T to a new request, which waits in
       the skid entry, so the held event reads T as valid and replays the
       old request on the new owner's tracker.
     - Data corruption
     - Lookup retires an internal event without a transition while the
       skid entry holds a new event with the same tracker (section 3.5).
     - Assertion a_realloc_drop in every top-level test;
       timeout_answer_realloc (pass). No case forces the exact sequence
       from the ports.
   * - DR-35
     - A timeout held twice in lookup reads the stamp of a second timeout of
       the same bank that select took into the skid entry, because the
       stamp address came from the bank's offer registers. The timeout is
       dropped wrongly, and as its take marked it spent, the tracker is
       never timed out.
     - Hang
     - The engine flags the read of a timeout on its own read port. The
       bank reads the stamp at its offer register only for the timeout
       that select takes in that cycle, which the register still names,
       and a held or replayed timeout at the tracker of its own lookup
       register (sections 3.6 and 7.5).
     - err_timeout_rand, timeout_answer_window, timeout_answer_late,
       timeout_full_bank with assertion a_live_trk (section 8 of the formal
       verification document)
   * - DR-36
     - A line-parked snoop becomes holder at a release, but the table of
       gated fields names only an insert as the writer of its CAM line.
     - Data corruption if built as written
     - None needed in the RTL. A new snoop that parks is entered as a
       non-holder in the same commit, so its line address is written
       through its gate. Section 7.1 now says so.
     - dr2_dat_credits, race_victim_snoop_parked (pass)
   * - DR-37
     - A timeout offer left untaken for a whole sweep pass is found due
       again and loaded a second time in its take cycle, so it is logged
       twice.
     - Minor
     - The entry held in the offer register is never due (section 7.5).
     - Assertion a_to_retake, proved in trk_bank (otrk and itrk)
   * - DR-38
     - The inbound stamp file was described with 160 entries where the ID
       space gives 144.
     - Minor
     - Section 7.5 corrected to 144 entries, 1,152 bits and 144 cycles a
       pass. The RTL already had 144.
     - None needed
   * - DR-39
     - A sweep stopped for more than 240 epochs lets an age wrap, so a
       timeout comes up to 256 epochs late. It stops whenever select leaves
       a timeout untaken, also while the fabric withholds response credits.
     - Minor
     - Stated as a bound in section 7.5. A late timeout is never wrong.
     - None

6. Code Review of the Engine, Trackers, Allocator and Flow
==========================================================

A code review of lookup and its skid entry, the conflict unit's gated
entries, the tracker bank, the slot allocator, the synthesis and flow
configuration, the known-failure lists, the test list and the mutant table
was held against the specifications. Its findings are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-40
     - A loaded row that keeps a new event's tracker and saves under t_hold
       needs two tracker entry writes in one commit, which has one write
       port. The event's own entry is not written and nothing records it,
       although a later table load may hold such a row. The row-class
       proofs also assumed away other encodable rows (two messages on one
       queue, ``frel`` 3, opcodes and variants a queue does not carry, and
       rows whose meaning depends on the event), which were neither refused
       nor checked.
     - Data corruption if loaded
     - Every row that the entry alone shows to be undefined is refused at
       load (ten kinds, microarchitecture specification, section 4.5). The
       register block does not write it, reports the first refused index in
       TBL_STAT with a table error, and keeps the engine stopped until
       TBL_STAT is cleared. The assembler rejects the same rows from the
       same package functions. A row that is undefined only for the event
       that reads it (t_wait or t_park without another holder, SF_ALLOC,
       SF_SET or SF_VICDONE where the event has no filter work, a
       victim-slot message without an inbound request tracker, a request
       message from a snoop, a link snoop from a response) is executed as
       an invalid row, with the check registered in the table read stage
       (microarchitecture specification, section 4.5). SLOT_VFREE frees
       nothing on a tracker without a victim slot.
     - csr.refuse (unit bench, seeds 1 to 3, a row of each kind and one
       just outside it), make test-table, pe.undef_rows (unit bench, ten
       undefined cases and two defined ones), and the pe_row tasks with
       the load rule as the only row assumption (formal verification
       document, sections 7.2 to 7.4)
   * - DR-41
     - With socket 1's fabric request credit held back while socket 0
       reads 44 of its lines, new snoops in both directions waited from
       the hold's start to its end. Trackers and slots were free, but
       every snoop needed room in every output queue, and the fabric
       request queue stayed almost full for lack of request credit. A home
       that holds back request credit until its snoops are answered then
       deadlocks.
     - Deadlock
     - A snoop needs room only in the queues it can reach, which leave out
       the fabric and link request queues. A parked inbound request woken
       on the snoop source still needs room in every queue. The rule, the
       slot minimums that keep a slot for every snoop entry, and the
       credit the fabric may hold back are stated in the
       microarchitecture specification, section 3.3, and the interface
       specification, section 3.1. A woken inbound request no longer holds
       back the parked snoops behind it. While the output queues had no
       room in the previous cycle, the parked wake port passes over
       inbound requests and gives up one that it offers, which stays woken
       and is offered ahead of the snoops once room returns (section 7.4).
       A snoop woken together with the request of its own line finds that
       request as its line holder with the wake pending. The
       back-invalidation that woke both has taken the line out of the
       filter, so an agent-side snoop whose holder is an inbound request in
       state 0 and whose line is invalid in the filter makes no run park.
       It is keyed on state 0 and answered invalid, and the request replays
       behind it (section 3.4). A snoop that meets a waiter given the lock
       whose handoff select has not taken, on either side, claims the lock
       when its row keeps its tracker. It is keyed as on a line without a
       holder, the handoff is withdrawn, and the waiter goes back to the
       head of the snoop's retry queue and gets the lock again when the
       snoop is released (sections 3.4 and 7.2). A handoff that select
       took before the claim is retired in lookup.
     - trk_full_snoops and s3_trk_full_snoops with the hold kept to its
       end, pe.admit_snp_class, pe.woke_past, cfl.wake_room and cfl.claim
       (unit benches), dr41_snoop_past_woken_request,
       dr41_parked_wake_room, dr41_snoop_handoff_room (agent side) and
       dr41_peer_snoop_handoff_room (home-proxy side), and the claim job,
       its invariants and covers in the pipeline model
   * - DR-42
     - Started from random flop and memory contents, the netlist fails
       ``a_hdr_hold`` at the first clock edge (seeds 1, 7 and 8), and the
       RTL fires RAM address range checks before reset. The testbench drove
       reset only from the first falling edge, and the range checks had no
       reset condition.
     - Minor
     - The testbench holds every reset low from time zero. The RAM
       wrappers take the reset for their range checks, which carry a
       disable condition. No RTL reset fault was found.
     - flow_rds, flow_wb, rand_s1 and reset_mid at initial-value seeds 1, 7
       and 8 in make test; make gate at the same seeds
   * - DR-43
     - The interface specification gave no upper bound for the time a
       timeout is raised after its limit, and the trace check allowed 64
       cycles, which a bank whose entries come due at once exceeds
       (timeout_answer_window with answers 10 cycles later).
     - Minor
     - The window is stated in the interface specification, section 7.2,
       from the epoch tick, the sweep, the offer rate and the commit
       bound, and the trace check and a_live_trk use it.
     - timeout_answer_behind (pass)
   * - DR-44
     - Paths into the filter RAM address, the RAM chip enables, the table
       read address and the compare result flops kept 42 to 226 ps of slack
       before placement, which placement can take.
     - Timing
     - Reads are issued for select's pick, entry addresses come from
       per-entry copies chosen by a flop, and each filter way's RAM is
       chosen by a flop of that way (microarchitecture specification,
       section 3.6). make synth fails when these paths keep less than
       188 ps.
     - make synth at full size: +208.8 ps at macro pins, +386.9 ps at the
       compare result flops
   * - DR-45
     - The RAM wrappers chose flops for any array up to 4,096 bits, so the
       reduced set built some arrays from flops that the full set places
       as macros, and its layout timed a different design.
     - Minor
     - Every wrapper instance states its storage, the same at both sizes.
     - make synth-unit UNIT=rw_ccb RW_SIZE=reduced (106,316 cells, 64
       macros)

7. Data Buffer Write Buses, Table Load Rule and Timeout Window
==============================================================

The data buffer's shared write buses and one-hot read selects (sections 8.1
and 8.3 of the microarchitecture specification), the table load rule
(section 4.5 and the interface specification, sections 6.2 and 6.3), the
timeout window (interface specification, section 7.2), the storage rule of
the RAM wrappers and the port constraints of the implementation document
were reviewed from the changed specifications by a reviewer who had no part
in them. The cases worked were both write ports on one beat number in one
cycle, back-to-back streams, a full buffer, a reset in mid-operation, a read
of a line whose last beat is being written, a release and a new allocation
of one slot, refused rows in a boot load and a quiesce reload, a reset in
mid-load, and a bank that comes due at once. The findings are listed in the
following table. The other cases worked without a finding.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-46
     - A reload at quiesce step 3 refuses a row. Software writes
       QSC.STEP = 2 without clearing TBL_STAT, so the bridge stays stopped
       while step 2 relies on its snoops, and the peer's snoop entries
       time out.
     - Deadlock
     - The load procedure never leaves step 3 with REFUSED set. Without a
       corrected table, software writes the previous table again and clears
       TBL_STAT within the step's time limit (interface specification,
       section 6.3).
     - None. The procedure is software's, and no test reloads a refused row
       at step 3.
   * - DR-47
     - A load refuses rows i and j. TBL_STAT names i only, software
       corrects i and clears TBL_STAT, and the engine runs with the old
       row at j.
     - Data corruption
     - Software clears TBL_STAT, writes the whole corrected table again and
       checks REFUSED once more (interface specification, section 6.2).
     - csr.refuse checks the first refused index
   * - DR-48
     - A reset in mid-load clears TBL_STAT, and software sets TBL_VLD on a
       table whose unwritten rows hold power-up contents that the load
       rule never checked.
     - Data corruption
     - A table is used again after a reset only if its load ended with
       REFUSED clear before the reset, otherwise it is loaded again
       (interface specification, section 8).
     - None
   * - DR-49
     - With TO_EPOCH.CYCLES = 1 and a sweep pass longer than 256 - L
       epochs, an entry's 8-bit stamp wraps, the sweep passes it by, and
       its timeout comes 4,065 cycles after its write against the stated
       3,899.
     - Minor
     - The window states the condition E x (256 - L) > N x 191 + 19, which
       the reset values meet, and adds 256 epochs below it. The trace
       check and a_live_trk follow (interface specification, section 7.2).
     - Run on a unit bench of the tracker bank outside the suite. No test
       of the suite sets such a small epoch.
   * - DR-50
     - An event taken into the skid entry behind a woken snoop held in
       lookup commits 16 to 19 cycles after its take, against the 12 of the
       window's derivation, and a fast release can stop select for about
       16 cycles.
     - Minor
     - The derivation counts 19 cycles from a take to its commit and
       between two selections (interface specification, section 7.2).
     - timeout_answer_behind and the timeout tests against the new window
   * - DR-51
     - Each unit run allows 1,266 ps on its side of a port, so two joined
       unit paths can take 2,532 ps against a cycle of 1,826 ps, and both
       unit runs pass.
     - Timing sign-off gap
     - Joined unit paths are timed only by make synth at full size before
       placement. Stated in the implementation document, section 3.
     - make synth (register paths +135.7 ps)

8. Tracker Read Ports, Undefined Rows and the Late WriteBack
============================================================

The tracker read ports that take the candidate's stamp address from the
bank's offer register and each bank's entry read enable from select's
grants (sections 3.5, 3.6 and 7.5 of the microarchitecture specification),
the execution of a response row that sends a request as an invalid row
(section 4.5), and the WriteBack of late CompData sent from a resend
(protocol specification, section 7.1) were reviewed from the changed
specifications by a reviewer who had no part in them. The cases worked were
a timeout offered while an event of its tracker is held in lookup, waits in
the skid entry or commits, two timeouts of one bank taken back to back with
a hold between them, a hold on a snoop that meets a holder in mid-handoff,
a release and a new waiter on one line in one cycle, a reset in the middle
of a timeout take and of a resend, and the late WriteBack met by a peer
snoop, by peer loss and by its own timeout. The read port cases were worked
through the RTL, and the existing timeout tests were run on the reduced
set with the new read port assertions in place. The reset cases were also
run as the random reset test with the home slower than the timeout (seeds
7 and 8), which passed, although its reset is not aimed at a take or a
resend. The findings are listed in the following table.
The other cases worked without a finding.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-52
     - A read is answered OwnedLocal and its local snoop finds no data, so
       the tracker returns to H_RD with a not-held resend. The resend waits
       for request-queue room past the read's timeout, and the tracker
       moves to H_DONE with the resend still pending. The resend then runs
       the H_DONE row meant for a writeback that crossed a snoop and sends
       a WriteBack for a line that was never granted. The peer answers
       WrGo, and the tracker sends WrData from a slot that no data reached
       (``a_gnt_beat``, cycle 7245). The peer's agent-side rows would then
       set its filter entry invalid while a local agent still holds the
       line shared. A RdUnique whose not-held resend waits in H_RU_S takes
       the same path. The H_DONE rows involved are older than the late
       WriteBack change, which now also relies on them.
     - Data corruption
     - Fixed. A row that moves an outbound tracker to another state, not
       under ``t_hold`` and without a resend of its own, marks the
       tracker's pending resend as moved, in the conflict unit or in
       lookup for one already taken. A moved resend is keyed as
       EV_H_RESEND in state 0, whose row frees the tracker, its slot and
       its line without a message (microarchitecture specification,
       sections 3.4 and 7.4, protocol specification, rule R8 and section
       7.1). The H_DONE resend row is then reached only from H_WBL and a
       peer snoop.
     - resend_nh_timeout, resend_nh_timeout_rdu, unit cases
       pe.resend_moved and cfl.resend_moved
   * - DR-53
     - The late CompData row saved the CompData's state into the entry,
       but the H_WBL resend row builds the WriteBack from the event, and a
       resend event carries no state. The WriteBack now goes out in state
       I with dirty clear, where the replaced row gave it the CompData's
       state and dirty bit. No receiver reads these fields of a WriteBack,
       and the local writeback's resend already sends the same values.
     - Minor
     - The late CompData row no longer saves, so the entry keeps the
       fields of the read, and the WriteBack is built as the local
       writeback's resend builds it. The interface specification defines
       no state for a link WriteBack, and the peer's home answers it from
       its filter.
     - late_wb_timeout reaches the row (pass). The header fields are not
       checked, because no specification value exists for them.
   * - DR-54
     - The read port change exists to keep the margin at the tracker macro
       pins, but ``make synth`` was not run on it. The README still gives
       +170.7 ps against 188 ps and says that the stamp file address is
       formed from select's grants.
     - Timing
     - ``make synth`` on the change gave +265.6 ps into macro pins and
       +346.8 ps into the compare flops. On the final RTL, with the
       filter's write-buffer change as well, the macro pins keep +184.3 ps,
       3.7 ps short, on the table read address (README, known issues).
     - make synth
   * - DR-55
     - Rows that are undefined only for a woken or resent event were not
       tested. A resend that sends a request or a link snoop, a woken
       snoop entry that sends a request, and an inbound request woken on
       the snoop port that replays its request were each loaded and run.
     - Coverage gap
     - None needed in the RTL. The four rows behave as section 4.5 gives.
     - pe.undef_wakes (unit bench)
   * - DR-56
     - The late WriteBack waits in H_WBL for request-queue room while a
       peer snoop arrives, while the link goes down, and for longer than
       its tracker's timeout. No test reached these cases.
     - Coverage gap
     - None needed. The snoop is answered from the slot and the WriteBack
       then ends from H_DONE, peer loss frees the tracker without a
       WriteBack, and the expiry in H_WBL is logged only.
     - late_wb_snoop, late_wb_peer_lost, late_wb_timeout (pass)

9. Peer-Loss Order
==================

Two rules of peer loss were changed after the seed sweep and the random
stimulus probe found a fault each. A tracker whose link response or data
header was received before the loss now takes its peer-lost event only
after the engine has taken that header (interface specification, section
7.3), and after the loss a new fabric request of a held line waits for the
line lock instead of being completed at once (microarchitecture
specification, sections 3.4 and 4.4). Both rules were reviewed from the
changed specifications and the RTL by a reviewer who had no part in them,
as a reading review with no run. The cases worked were a header received in
the last cycle before the loss, a header that meets a row that is not
valid, a tracker freed by its header's row while its event is pending, two
headers for one tracker, a held line whose holder waits for request-queue
room while the link drains, a chain of waiters on one line, a snoop of a
held line, a reset of the block in mid-sweep and all trackers full at the
loss. The two faults that led to the changes and the findings of the review
are listed in the following table. The other cases worked without a
finding.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-57
     - A SnpRspData received just before the loss waits in the link data
       queue while the peer-lost event of its snoop-to-peer entry runs
       first and frees the entry. The header then runs on the freed entry
       and answers the local home a second time (reset_alone_s0 at full
       size, seed 13016, found by the seed sweep).
     - Protocol error
     - The peer-lost sweep passes over an entry whose response-arrived flag
       is set until the engine has taken the header.
     - seed_reset_alone_s0_13016, and the peer-loss lines of the sweep at
       their default counts (pass)
   * - DR-58
     - After the loss, a new fabric request of a line whose holder is an
       older request woken behind a freed holder is completed at once with
       poisoned data. The older request then starts and its SnpUnique
       reaches the new requester between its data and its CompAck.
     - Protocol error
     - The peer-lost completion of a new fabric request is taken only when
       its line has no holder.
     - err_peer_loss_new_req, rand_peer_loss_hot, s3_reset_alone_mid_56
       (pass)
   * - DR-59
     - A link header that meets a row that is not valid is dropped without
       a state write, so its tracker's response-arrived flag stays set.
       After the loss the sweep passes over that tracker for good. It ages
       past the escalation limit, so the home side takes no new fabric
       request, and after its timeout it holds its line lock in H_DONE, so
       every waiter of that line hangs.
     - Hang with a faulty peer
     - Commit clears the flag for every link response or data event,
       whatever its row, and an allocation or a free no longer touches it.
       A free returns the tracker to state 0 with no release armed, so a
       header that names a free tracker is keyed in state 0 and dropped.
       The error completions and dropped events are listed with what frees
       their tracker, slot and line lock (microarchitecture specification,
       section 4.4). The list showed one that did not end. A link header
       that does not fit an inbound tracker takes EV_A_F_ERR, whose rows in
       A_RD, A_RDS and A_WB free the tracker while the local home's
       transaction is still open, and the home's answer then goes
       unacknowledged. Such a header now runs as a row that is not valid
       (section 3.2).
     - pe.arr_clear and pe.lnk_agent_err (unit bench, pass). a_arr_flag
       and a_free_idle in the trk_bank proofs, which pass with trk_cons
       (PDR), and known bug B22 is caught by a_arr_flag. a_arr_clr and
       a_free_idle in every testbench build. The 115 tests of the reduced
       two-socket set were run one at a time and passed except the three
       listed failures, and the 27 of the reduced three-socket set passed.
       err_bad_row_data_loss, err_bad_row_owned_loss,
       err_bad_row_snprsp_loss, err_bad_row_parked_loss and
       err_misfit_snp_out_loss (faulty-peer cases).
   * - DR-60
     - The interface specification said that every new local request after
       the loss is completed with poisoned data or an error response. A
       request of a held line instead starts its transaction once it has
       the lock, so a WriteBack gets WrGo and its data is dropped by the
       peer-lost rows, and an upgrade snoops the local agents first.
     - Specification
     - The interface specification, section 7.3, now says that such a
       request starts its transaction and is completed by its peer-lost
       event.
     - err_peer_loss_new_req (pass)

10. Moved Resend, Arrival Flag, Snoop Keying and Reset Duties
==============================================================

Four changes were read from the changed specifications and the RTL by a
reviewer who had no part in them. They are the moved resend (DR-52), the
clear of the response-arrived flag at the commit of every link response or
data event with the return of a freed tracker to state 0 and the rows that
are not valid for agent-side misfit headers and IDs beyond the last tracker
(DR-59), the agent-side snoop keyed past a woken inbound request in state 0
on an invalid line (DR-41), and the duties of the fabric at a reset of one
bridge alone (interface specification, section 8). The lock claim of a
snoop on a waiter handed the lock and the invalid rows for new events with
undefined opcodes are not merged in this revision and were read only.

The cases worked were a resend and a timeout of one tracker meeting in
select, lookup and commit, a resend pending at peer loss with and without
the moved mark, a faulty header to each class of row that is not valid (new
event, existing tracker, freed tracker, ID beyond the last tracker) before
and after peer loss, a faulty header to a free tracker that is given to a
new request before the engine takes the header, a snoop and a request of
one line woken in one cycle while the home holds back request credit, a
reset of one bridge while its fabric has CompAcks and snoops in flight
toward it, and every outbound tracker busy while snoops arrive with a moved
resend among them. Six new directed cases were written for these. Five
pass, and err_misfit_free_realloc fails and is listed in the known
failures. The reduced two-socket cases dr41_parked_wake_room,
dr41_snoop_past_woken_request, resend_nh_timeout, resend_nh_timeout_rdu,
trk_full_snoops and the err_bad_row, err_misfit, err_noid and
err_link_req_undef cases were run and pass. dr41_snoop_handoff_room and
err_link_snp_undef were run and fail as the known failures list gives.
``make model-pipe`` was run once. The full-size and three-socket sets, the
unit benches, the formal proofs, the random sweep and ``make synth`` were
not run. Of the lookup interlock only the path of the moved mark was read,
and the link layer at link down was not looked at. The findings are listed
in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-41
     - Closed with the lock claim, which was merged after this review was
       read. A snoop that meets a waiter given the lock, whose handoff
       select has not taken, when the filter shows the line valid or the
       line is homed in the peer, claims the lock ahead of the waiter
       (microarchitecture specification, sections 3.4 and 7.1 to 7.4).
     - Deadlock
     - The keying past a woken inbound request in state 0 on an invalid
       line, and the lock claim for every other waiter handed the lock.
     - dr41_parked_wake_room, dr41_snoop_past_woken_request,
       dr41_snoop_handoff_room and dr41_peer_snoop_handoff_room pass on the
       merged revision. rand_trk_full_hold_crd (10 of 10 sweep seeds) and
       s3_rand_trk_full_hold_crd (its fixed seed) pass on the final
       revision.
   * - DR-52
     - Closed. A resend and the timeout of its read were placed within a
       cycle of each other at select, in both orders. The resend that runs
       first sends the RdShared and the stale timeout is dropped. The
       timeout that runs first moves the resend, which frees the tracker in
       state 0 without a message, and socket 0's filter keeps socket 1's
       copy. A resend pending at peer loss, moved or not, is dropped with
       the tracker that its peer-lost row frees, and a moved resend among
       busy trackers frees its tracker once room returns.
     - Data corruption
     - None needed beyond the moved resend.
     - resend_nh_timeout, resend_nh_timeout_rdu, resend_nh_timeout_race_a,
       resend_nh_timeout_race_b, resend_nh_peer_lost,
       resend_moved_peer_lost and trk_full_snoops_moved (pass)
   * - DR-59
     - Closed for the existing tracker, the freed tracker and the ID beyond
       the last tracker. A dropped header clears its flag at commit, so
       the peer-lost event follows, and a header taken while its
       tracker is free is keyed in state 0 and dropped. A free tracker
       given to a new request before its header is taken is DR-64. A
       new link snoop with an undefined opcode is still keyed on its
       line holder's row, which is the separate change for undefined
       opcodes.
     - Hang with a faulty peer
     - None needed beyond the flag clear and the free to state 0.
     - err_bad_row_data_loss, err_bad_row_parked_loss,
       err_bad_row_owned_loss, err_bad_row_snprsp_loss, the err_misfit and
       err_noid cases (pass). err_link_snp_undef passes since the
       undefined-opcode change was merged.
   * - DR-61
     - The protocol specification, section 10.2, gives two tables of pipeline
       model results, one from each of the two changes that ran the
       model before they were merged. The first has lost its top rule,
       so docutils reports a malformed table there and an unexpected
       indentation above it, and the two differ in state counts, run
       times and covers not hit. Both say that 15 covers were hit, but
       the merged model has 17, and no run of it is recorded.
     - Documentation
     - Fixed. Section 10.2 keeps one table, from a run of the model with
       the lock claim merged as well (19 covers, all hit). The figures of
       the run before that merge follow.
       ``make model-pipe`` on this revision passed with 2,405,648 states
       in 68 s for ``rw_pipe_lines.m`` (two snoop covers not hit) and
       300,032 states in 11 s for ``rw_pipe_trackers.m`` (the woken parked
       request, victim owner park and three resend covers not hit). All 17
       covers were hit, in 132 s with both builds, on two threads at a
       load of about 12.
     - make model-pipe (pass), docutils parse of the protocol
       specification (fails at the table)
   * - DR-62
     - Bridge 1 sends its home a RdShared of x0 for a read of socket 0,
       and the home sends CompData. Bridge 1 is then reset before it
       returns the CompAck. The fabric discards the CompData and ends the
       requests and snoops that the bridge took, but nothing ends the
       home's transaction for the bridge's own request. A home that keeps
       the fabric rules of section 3.4 waits for the CompAck, so every
       later request of x0 in socket 1 waits behind it. A WriteBack that
       the bridge sent waits for its WrData in the same way. The
       testbench home withdraws and ends these transactions on its own.
     - Hang (specification)
     - Fixed in the specification. Interface section 8 requires the home
       to end every transaction of a request that the bridge sent before
       the end of its reset, a read as if its CompAck had come and a
       WriteBack without its WrData with memory unchanged and the line
       poisoned. The testbench home follows it.
     - s3_reset_alone_mid, s3_reset_alone_poison_mid,
       reset_alone_snoop_poison_dirty (pass)
   * - DR-63
     - Socket 0's a0 holds x1, homed in socket 1, modified, and bridge 1's
       filter records it. Bridge 1 is reset alone and its filter is
       swept invalid. A later snoop of x1 misses the empty filter and
       is answered SnpRsp I, and a snoop that bridge 1 took before the
       reset is ended by the fabric, which the testbench counts as
       invalid without data. Socket 1's home then serves x1 from
       memory, older than a0's write, without poison, where peer loss
       without a reset would have answered with poisoned data
       (interface specification, section 7.3). Once the link is up
       again, a0 still holds x1 outside bridge 1's filter (rule R5),
       and a store of x1 in socket 1 makes a second writer. The
       testbench drops such copies when the link comes up and stops
       checking their lines, a duty that no specification gives.
     - Data corruption
     - Fixed. From the end of reset until ``i_lnk_up`` is first high the
       bridge answers every local snoop with poisoned data, keyed in
       lookup as a peer-lost snoop on an exclusive hit. Interface section 8
       gives the system the rest: the fabric ends a snoop taken before the
       reset with poisoned data, the home resolves every line that it shows
       the bridge holding by a snoop before the link comes up, and both
       sockets drop their copies of the lines homed across the link. The
       reference model now checks every line after such a reset.
     - reset_alone_snoop_poison, reset_alone_snoop_poison_dirty,
       reset_alone_snoop_first, s3_reset_alone_poison_mid,
       s3_reset_alone_mid, pe.absent_snoop (pass)
   * - DR-64
     - A faulty peer sends a SnpRsp to outbound tracker 31 while it is
       free, and select gives tracker 31 to a new local read a few cycles
       later, before the engine takes the header. The response-arrived
       flag stays set across the allocation, as section 7.5 of the
       microarchitecture specification gives, but the header is keyed on
       the read's state and runs H_RD EV_H_L_ERR, which frees the tracker
       and completes the read with a poisoned ErrRsp. Section 4.4 says
       that a header that names a free tracker is keyed in state 0 and
       dropped.
     - Faulty peer
     - The free offer of a tracker bank passes over a free tracker whose
       response-arrived flag is set, or is being set, until the engine has
       taken the header (microarchitecture specification, section 4.4). An
       allocation in the very cycle that the header arrives still takes
       the tracker, because the offer register was loaded at the edge
       before. That window is listed in the README's known issues.
     - err_misfit_free_realloc, a_offer_any in the tracker bank and in the
       trk_bank proofs (otrk and itrk pass)

11. Victim Grant State, Woken Victim Requests and Reset-Alone Snoops
====================================================================

Three changes were read from the changed specifications, with the RTL and
the table used to work cases where the specifications are silent, by a
reviewer who had no part in them. They are the filter operation SF_SET_TRK,
which records the saved grant when a grant finishes a back-invalidation
victim (protocol specification, sections 4.1 and 4.5), the test of the
tracker kind that keeps a request woken on a pending way parked on the
way's owner with its line lock (microarchitecture specification, sections
3.2 and 3.4), and the poisoned answer to every local snoop from the end of
reset until ``i_lnk_up`` is first high, with the duties of homes, sockets
and software at a reset of one bridge alone (interface specification,
sections 3.4, 7.3 and 8).

The cases worked were S, E, O and poisoned grants finishing clean and dirty
victims, the saved grant at an agent-side timeout and at peer loss in every
victim state, a snoop of the victim in each cycle around the grant, a woken
request whose victim answer is dirty, is taken by a snoop, times out or is
lost with the link, a local snoop received in the cycle ``i_lnk_up`` rises
and one parked before the reset, a system reset with ``i_lnk_up`` high from
the first cycle, the window against a disabled engine and quiesce step 3,
and each duty of section 8 against single writer, stale reads and
deadlock. SF_SET_TRK and the kind test gave no fault of their own beyond
DR-65 and DR-71. The reduced two-socket testbench was built, and
race_victim_wb_wake, sf_victim_grant_o, sf_victim_grant_s_dirty,
reset_alone_snoop_poison, reset_alone_snoop_first and snp_filter_miss were
run and pass. Two scratch cases that were not added to the suite were run
for DR-65 and DR-66. The full-size and three-socket sets, the unit benches,
the formal proofs, both models and ``make synth`` were not run. The
findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-65
     - Socket 0 holds c0 to c7 modified, filling their set in bridge 1's
       filter, and reads c8. Bridge 1 takes c0 as the victim, and the home
       grants c8 at once (A_RD_V EV_A_F_COMPDATA, grant saved). Bridge 0
       answers the BackInv with c0's dirty data, and the link goes down
       while that answer is on the link. Bridge 1 runs A_DV
       EV_A_PEERLOST, whose SF_SET_TRK writes c8 over the pending way, so
       c0 leaves the filter. Socket 1's home, which still records bridge 1
       as holder of c0, snoops it for a read of c0. The snoop misses, is
       answered SnpRsp I without poison, and the home serves version 0
       where the line's order has version 1. A scratch run of this case
       reads version 0 when the link falls 10 cycles after bridge 0 commits
       the answer. A_RD_V EV_A_PEERLOST (SF_VICDONE) loses the victim in
       the same way, and a snoop parked on the victim's owner is woken
       into the miss. A reset of the partner alone takes the same path,
       and duty 2 of interface section 8 no longer reaches c0 because the
       home stops recording the bridge as its holder.
     - Data corruption
     - Fixed (protocol specification, section 7.2, microarchitecture
       specification, section 4.2). The peer-lost rows of A_RD_V and A_DV
       give back the victim slot and move to A_RD_VR and A_DV_R with a
       resend and a wake, so the victim is written back to the local home
       while its way stays pending. Victim-slot data of a tracker without a
       victim slot is poisoned, so the WrData and a snoop keyed on the
       owner carry poison, and a reset of the partner alone leaves c0
       poisoned in memory. The request's line takes the way after the WrGo
       as on any grant after the loss, so a saved M or O grant is recorded
       and its later snoops are poisoned. ``make test-table`` fails a
       peer-lost row of a state that waits for a BackInv answer when the
       row finishes the victim, writes the way, frees the owner, keeps
       waiting or raises no such WriteBack.
     - pe.vic_lost and ``make test-table`` pass. err_peer_loss_victim no
       longer reads a stale value, and socket 1's home takes poisoned
       WrData for c0, but the case stays listed as failing for two
       testbench points (``dv/tb/known_failures.txt``). The err_peer_loss,
       err_reset_alone, reset_alone, sf_victim_grant and race_victim
       cases, dr4_victim_snoop, rand_peer_loss_hot and s3_reset_alone pass.
   * - DR-66
     - The window answers every fabric snoop as an exclusive hit, whatever
       the line. With a home that snoops every node, as in
       snp_filter_miss, after a reset of bridge 0 alone socket 0's a2
       stores x4, which socket 1 never held. The home's SnpUnique to
       bridge 0 is answered with poisoned SnpRspData (table index 035),
       the home poisons x4 and a2 gets poisoned data, where a filter miss
       is answered SnpRsp I (protocol specification, section 4.4). A
       scratch run of reset_alone_snoop_poison with that home and store
       shows it, and a later read of x4 is poisoned as well. An instance
       whose link never comes up, such as an unused link of the die or one
       that fails to train, keeps the window until its next reset and
       poisons every line snooped there. A system reset whose links train
       after the boot code has started opens the window for the boot
       traffic, against the last sentence of that paragraph of section 8.
     - Data loss by poison
     - Fixed. The window is opened only by CTRL.PEER_ABSENT, which
       software sets with CTRL.EN after a reset of the bridge alone and
       leaves clear at a system reset. The register block clears it at the
       first clock edge at which ``i_lnk_up`` is high, from its link-seen
       flag, and the engine keys the snoop from it (interface
       specification, sections 5.3 and 8). A late or absent link after a
       system reset no longer poisons. Within the window after a reset
       alone, interface section 8, duty 2, has the home leave memory
       unchanged and not poisoned on a poisoned answer to a snoop of a
       line that it did not record the bridge holding in E, M or O, or as
       forwarded to it dirty, so a home that snoops every node loses no
       data. The bridge still answers every snoop in the window with
       poison. The testbench home follows the rule with and without
       ``+snoop_all``, and the reference model expects the newest value
       without poison for every line that the home snooped at the bridge
       in its window, or lost at its reset, under such a record.
     - sys_reset_link_late, sys_reset_link_never (both fail on the
       design before the fix), csr.peer_absent, pe.absent_snoop,
       reset_alone_snoop_poison, reset_alone_snoop_first,
       reset_alone_snoop_all, s3_reset_alone_snoop_all (pass). The last
       two fail with the earlier testbench home, whose poisoned x4 and x5
       reach their readers.
   * - DR-67
     - Socket 1's a0 holds x0 in S, and bridge 0's filter and socket 0's
       home record that shared copy. Bridge 0 alone is reset. Under duty 2
       the home snoops bridge 0 for x0, the bridge answers with poisoned
       data, and the home poisons x0, although its memory holds the newest
       value because a shared copy is clean. Every later read of x0 is
       poisoned until a whole line is written, so a reset alone destroys
       every line that the peer socket had only read, such as shared code.
       A snoop that local traffic sends for such a line in the window
       does the same.
     - Data loss by poison
     - Fixed in the specification. Interface section 8, duty 2, has the
       home drop its shared records of the bridge without a snoop before
       the bridge grants its first snoop credit after the reset, and
       resolve by the poisoned snoop only the lines granted E, M or O or
       forwarded to the bridge dirty, because the home cannot tell whether
       an exclusive copy was written. A poisoned answer to a snoop sent
       while the bridge was recorded shared leaves memory unchanged. The
       testbench home follows the duty, and the reference model expects
       the newest value, never poison, for every line whose shared record
       was dropped.
     - reset_alone_shared (pass)
   * - DR-68
     - Socket 1's a0 holds x0, homed in socket 0, modified, and bridge 0's
       filter shows it exclusive. Bridge 1 alone is reset, so bridge 0 is
       in peer-lost mode. Socket 0's a1 stores x0. The home's SnpUnique
       hits the exclusive entry and is answered with poisoned data, and a1
       is granted the line and writes all of it, which section 8 lets
       clear the poison. Socket 1's a0 keeps its modified copy until duty
       3, which is due only before the link is brought up, and can write
       and read it meanwhile. Two writers then exist across the sockets,
       and a0 reads a value older than a1's write, against the statement
       of section 8 that such a read returns the newest value or poison.
       Socket 1's homes granting lines resolved by duty 2 while socket 0's
       agents keep their copies is the same case in the other direction.
     - Data corruption (specification)
     - Fixed in the specification. Interface section 8, duty 3, states
       that each socket's copies of lines homed across the link are
       outside coherence from the loss until the duty and must not be read
       or written, and that for a planned reset alone software drops them
       before the reset. The statement on reads holds for reads issued
       after duty 3. The testbench socket holds back every operation that
       would read or write such a copy until the copy is dropped as the
       link comes up. The reference model leaves such copies out of the
       single-writer check until the sockets at both ends of the link have
       dropped theirs, and reports a store to one as a model error.
     - reset_alone_shared, s3_reset_alone_mid, s3_reset_alone_poison_mid,
       seed_s3_reset_alone_mid_56_16034 (pass), 20 seeds of
       s3_reset_alone_mid (20 pass)
   * - DR-69
     - A reset of bridge 0 alone clears CTRL.EN and CTRL.TBL_VLD, and the
       engine takes no snoop until software sets both. Socket 0's home
       starts duty 2 at once, and its snoops fill the bridge's four snoop
       credits, so every later transaction of those lines at the home
       waits behind them. Section 8 gives no order between the enable and
       duty 2. When the recovery code, or the table image that must be
       loaded again after a reset that fell in a load, sits on a line that
       the peer held, its read waits behind a snoop that waits for the
       enable that this code must write. Quiesce step 3 taken in the
       window holds the same snoops.
     - Hang (specification)
     - Fixed in the specification. Interface section 8 has software write
       CTRL.NODE_ID, check or reload the table and set CTRL.EN,
       CTRL.TBL_VLD and CTRL.PEER_ABSENT, from code and data that the peer
       socket cannot have held, before the homes start duty 2, and keep
       the bridge out of quiesce step 3 until duty 2 is complete. The
       testbench's reset-alone flows follow that order, and the system
       resets leave CTRL.PEER_ABSENT clear. The hardware cannot break the
       hang, so a system whose software misses the order still waits.
     - reset_alone_s0, reset_alone_s1, err_reset_alone_s0,
       reset_alone_snoop_first, s3_reset_alone, s3_reset_alone_mid (pass)
   * - DR-70
     - Fabric egress asks for beat 1 from the cycle after beat 0 until its
       RAM grants it (microarchitecture specification, section 8.1), so
       beat 1 of a CompData, WrData or SnpRspData leaves at least one cycle
       after beat 0. A reset of the bridge alone in between leaves the
       receiver with beat 0 only. Section 8 has the fabric end the requests
       and snoops that the bridge had not answered and discard the answers
       sent to it, but says nothing of a message that the bridge half
       sent. A requester with beat 0 of its CompData waits for beat 1, a
       home with beat 0 of WrData neither ends the WriteBack nor takes the
       data, and a home with beat 0 of SnpRspData cannot tell whether its
       snoop was answered.
     - Hang (specification)
     - Fixed in the specification. Interface section 8 has the fabric
       discard a data message whose beat 1 was not sent before the reset
       and end its transaction as one that the bridge had not answered:
       the read of a CompData like an unanswered request, the WriteBack of
       a WrData with memory unchanged and the line poisoned, and the snoop
       of a SnpRspData with poisoned data. The testbench fabric discards
       the half message and checks that its transaction is still open to
       be ended. The reset is placed after beat 0 on the three-socket
       build only, because the two-socket fabric model pauses while the
       only bridge of its socket is in reset.
     - s3_reset_alone_cut_comp_data, s3_reset_alone_cut_wr_data,
       s3_reset_alone_cut_snp_rsp_data (pass)
   * - DR-71
     - Microarchitecture section 7.4 says that a snoop woken with a parked
       request finds the line out of the filter and is keyed past the
       request. When the row of a dirty victim answer (A_RD_V or A_DV
       EV_A_L_SNPRSPDATA) wakes them, the way is still pending, and the
       snoop is keyed on the way's owner and answered from the victim slot
       (section 3.4). The pipeline model has no row that wakes before the
       victim is finished (protocol specification, section 10.2), so the
       second park of a woken request, its kept lock and its second wake
       are checked by directed cases only.
     - Documentation and coverage gap
     - Section 7.4 corrected. The pipeline model is not extended, and the
       README lists the second park as checked by directed cases only.
     - race_victim_wb_wake, pe.wake_pend, a_wake_req_pend (pass)

12. Victim Writeback at Peer Loss and Reset-Alone System Duties
===============================================================

Two changes were read with the rows, the RTL and the testbench models that
they rely on, by a reviewer who had no part in them. The first writes a
back-invalidation victim whose answer is lost with the link back to the
local home with poisoned data (protocol specification, sections 7.2, 9 and
11, microarchitecture specification, sections 3.4, 4.2, 4.4 and 7.4). The
second sets the duties of homes, sockets and the fabric at a reset of one
bridge alone (interface specification, section 8) and the testbench home,
socket and reference model that play them.

The cases worked were the peer-lost event in A_RD_V and A_DV with the
answer lost, taken in the cycles between the reset and the event, and
taken before the reset, a local snoop of the victim parked before the
loss, arriving between the loss and the WriteBack and between the
WriteBack and its WrGo, the request's line granted S, E and passed dirty
as O, with the grant before and after the victim's WrGo, a victim held
shared, every later row of the victim states that frees or reads the
victim slot, and the timeout and local error rows of those states. A
victim slot given back at peer loss is never freed twice, because the
engine frees no victim slot that reads as ``NO_SLOT``, and no row of
those states waits for the link. The testbench changes were checked for
checks made weaker than section 8 allows. The reduced two-socket and
three-socket testbenches and the engine unit bench were built. The new
cases below were run with seed 1, and reset_alone_shared,
s3_reset_alone_cut_comp_data, s3_reset_alone_cut_wr_data,
s3_reset_alone_cut_snp_rsp_data, s3_reset_alone, reset_alone_snoop_poison,
reset_alone_snoop_poison_dirty, err_reset_alone_s0, err_reset_alone_s1,
err_peer_loss, err_peer_loss_wb, dr4_victim_snoop,
sf_victim_grant_s_dirty, race_victim_snoop_parked and pe.vic_lost pass.
err_peer_loss_victim fails as listed. The full-size sets, random seeds,
the formal proofs, both models and ``make synth`` were not run. The
findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-72
     - After peer loss every new fabric snoop gets the peer-lost completion
       in lookup (microarchitecture specification, section 4.4), also a
       snoop whose line is in a pending victim way and which is keyed on
       the way's owner (convention 19). Socket 0 holds c0 to c7 modified,
       bridge 1 back-invalidates c0 for socket 0's read of c8, and bridge
       0 alone is reset after bridge 1 has taken its dirty answer (A_DV
       EV_A_L_SNPRSPDATA) and sent the WriteBack (A_DV_G). Socket 1's home
       then snoops c0 for a1's read. The snoop is answered with poisoned
       SnpRspData in state I by the hardware, the owner stays in A_DV_G,
       and at WrGo it sends c0's WrData in state M with the victim's data,
       after the home has recorded bridge 1 invalid. With the reset 15
       cycles earlier the answer is taken after the reset, the snoop finds
       A_DV_R, and the WriteBack itself is sent after the snoop. Interface section 9.2 and protocol
       section 7.2 ask for the dirty victim data to answer the snoop
       (A_DV_G EV_A_F_SNPS+E to A_DV_X) and the WriteBack to end stale. A
       home that serves another writer of c0 between the two writes
       memory back to the older value. When the answer was lost the same
       snoop leaves the owner in A_DV_G, and its poisoned WrData also
       goes out in state M from a node recorded invalid.
     - Data corruption
     - Fixed. Lookup forms the peer-lost key, after peer loss and while
       the peer is absent, only for a fabric snoop whose line is not in a
       pending way. A snoop of a pending way with a defined opcode is keyed
       on the way's owner as before the loss, so its rows park it on A_RD_V
       or A_DV, or answer it from the victim slot, poisoned when the slot
       was given back, and move the owner to A_RD_VX or A_DV_X
       (microarchitecture specification, sections 3.2 and 3.4, protocol
       specification, section 7.2). Assertion a_pend_not_plost checks it.
     - reset_alone_victim_answered and reset_alone_victim_edge pass, seed
       1, with the other reset_alone_victim tests, the victim_loss tests,
       s3_reset_alone and pe.vic_plost_snoop, which keys new snoops after
       peer loss and while the peer is absent on owners in A_DV_G, A_DV_R,
       A_RD_VG and A_DV.
   * - DR-73
     - No state that holds a victim way has a row for a local home error
       (``EV_A_F_ERR``). An ErrRsp for the read in A_RD_V, A_RD_VR, A_RD_VG
       or A_RD_VX, or for the victim's WriteBack in A_RD_VG or A_DV_G, runs
       as a row that is not defined. It is logged with code 15 and
       dropped, and the tracker keeps its state, slot, line lock and
       pending way. The fabric answers a request once, so nothing frees
       them, against microarchitecture section 4.4, which has such a
       tracker freed by the local answer. Before this change a tracker
       whose victim answer was lost went to A_RD, which takes the error,
       so the hang is now reached after peer loss as well.
     - Hang
     - Fixed (microarchitecture specification, sections 4.2 and 4.4).
       A_DV_G and A_DV_X take the ErrRsp of the victim's WriteBack, finish
       the victim as the WrGo row does without the WrData, log ERR_FABRIC
       and resend for the grant. A_RD_V, A_RD_VR, A_RD_VG and A_RD_VX take
       the read's ErrRsp with a save, log ERR_FABRIC and move to the state
       that CompData gives (A_DV, A_DV_R, A_DV_G, A_DV_X). A save of the
       ErrRsp stores state I, and a link CompData from a stored state I
       goes to the peer as a poisoned ErrRsp without data and without the
       home's CompAck, so the victim is still finished and the way of the
       line is written invalid. The grant rows free the data slot, which
       the home never filled. In A_RD_VG and A_RD_VX an ErrRsp is taken as
       the read's, and when it ended the WriteBack, the read's own answer
       that follows in A_DV_G or A_DV_X finishes the victim without
       WrData, so the tracker is freed only after both answers. A snoop of
       the line in A_DV to A_DV2 after the home's ErrRsp is answered
       SnpRsp I. ``make test-table`` checks every victim state for an
       ErrRsp row and fails a grant row of the stored state that does not
       free the data slot.
     - Engine cases pe.vic_err_read and pe.vic_err_lost (the four states,
       before and after peer loss) and pe.vic_lost_err, top-level cases
       victim_err_binv, victim_s3_err_binv, victim_err_wb_held,
       victim_err_wb, victim_err_snoop, victim_err_loss and
       victim_err_wrgo with the testbench home's ErrRsp mode
       (``home_err``). Each of the first nine fails before the fix, seed
       1.
   * - DR-74
     - Socket 0's agents and socket 1's a3 hold c0 to c7 shared, and
       bridge 1 back-invalidates c0 for socket 0's read of c8. Bridge 0
       alone is reset before the answer. Bridge 1's peer-lost row writes
       c0 back with a WriteBack and poisoned WrData in state M, although
       its home records the bridge as a shared holder and memory holds the
       newest value. Socket 1's memory of c0 is poisoned at cycle 4547 and
       a1's read of c0 gets poisoned data, while a3 still holds the value
       in S. Protocol section 11 takes this because the peer-lost event
       carries no filter state. The state is in the pending way, which the
       lookup already reads to key a snoop on the way's owner, and the
       result is the loss of clean lines that DR-67 removed from duty 2,
       here on the partner's side, and dirty WrData from a holder in S
       (interface specification, section 3.4).
     - Data loss by poison
     - Fixed (protocol specification, section 7.2, microarchitecture
       specification, section 4.4). Execute marks the tracker entry
       (``vshared``) when the victim way it takes is shown shared, and the
       row of the BackInv answer clears the mark. Lookup keys the
       peer-lost event of a marked inbound request tracker as
       EV_A_L_SNPRSP, so the rows of a clean answer finish the victim with
       no WriteBack (A_RD_V to A_RD, A_DV passes its saved grant on). Only
       a victim shown E or O is written back poisoned. The mark takes one
       bit of the tracker entry, which stays within three 64-bit columns
       of register-file macros at both sizes, so no macro changes. The
       decision in protocol section 11 is withdrawn. ``make test-table``
       also fails a state that waits for a BackInv answer when its row of
       that answer leaves the victim pending, frees the owner, waits for
       the link or moves to a state whose peer-lost row does anything.
     - pe.vic_lost_shared, which fails before the fix, and
       reset_alone_victim_shared pass, seed 1. rand_peer_loss_fold at seed
       91 passes the point of this finding and fails at cycle 7745 on
       poisoned WrData from a node recorded invalid, as in DR-76, and stays
       listed. The engine
       unit bench, ``make test-table``, the pe_row proofs and the
       peer-loss, reset-alone, error and victim cases of both reduced sets
       pass, apart from the listed failures.
   * - DR-75
     - The testbench home takes a poisoned WrData before it checks that a
       dirty WrData comes from an owner, so poisoned WrData in state M
       from a node that it records invalid or shared passes unseen. This
       hides the second half of DR-72 and all of DR-74. From the first
       reset alone onwards it also takes a poisoned answer of any bridge
       recorded shared as clean, for the rest of the run and for the
       partner bridge as well, where interface section 8 gives that rule
       for the reset bridge until its link is up. The socket's check that
       a line held only shared is never read poisoned returns without a
       check when the CompData's ID names no line of the reader.
     - Testbench check
     - Fixed in the testbench. The home checks that every WrData in state
       M or O, poisoned or not, comes from a node that it records E, M or
       O, and that every dirty SnpRspData comes from a node recorded so
       when the snoop was sent. A poisoned answer of a bridge whose link
       is down is exempt from the second check, because protocol section
       7.2 poisons a forwarded snoop whatever the line's state and the
       reset window poisons every snoop. A poisoned answer of a bridge
       that the home recorded neither E, M nor O when it sent the snoop
       leaves memory unchanged only for a snoop that the bridge took
       before its own reset and the fabric ended, or one that reached it
       after its reset while its link was down. Interface section 8 gives
       no end to the rule, so
       the testbench reads the window as ending when the link is up. Each
       bridge of the link is covered from its own reset, so the partner's
       poisoned answers in peer-lost mode poison memory. A poisoned
       CompData whose ID names no line of the reader is an error.
     - reset_alone_victim_lost (cycle 4580, DR-72) and
       reset_alone_victim_shared (cycle 4547, DR-74) fail, seed 1, with
       poisoned WrData in state M from node 16 recorded I and S.
       rand_peer_loss_fold fails at seed 91 (cycle 9180, DR-72), and 15
       of 20 sweep seeds fail against 6 before the change, seed 45011 on
       an assertion of rw_dbuf that fails before it as well.
       s3_reset_alone_mid and reset_alone_s1 pass 20 of 20 seeds, and the
       other reset-alone, peer-loss, victim-loss and seed lines pass.
   * - DR-76
     - Three sockets, s3_rand_peer_loss_fold at seed 92. Bridge 1 holds
       line 0000203002 exclusive in its filter for a link RdUnique, and
       socket 1's home records it M. Bridge 0 is reset alone at cycle 5324.
       The home's SnpFwdUnique of the line takes lookup's peer-lost
       completion at 5361 and is answered with poisoned SnpRspData I, so
       the home records bridge 1 invalid, but a completion without a valid
       row writes no filter operation, and the way keeps the line in E. A
       link RdUnique that arrived before the loss is taken at 5443, takes
       that way as its victim, and the victim is written back with
       poisoned WrData in state M at 5560, from a node that the home
       records invalid (interface specification, section 3.4).
     - Protocol violation, data loss by poison
     - Fixed. After peer loss the completion writes the way that the
       snoop hits in state S, O or E invalid and keeps its tag, pin and
       owner, as the peer-lost rows of SO_SNP and SO_SNPP do with SET_I.
       A miss and a pending way are not written. While the peer is absent
       no way is written, since the swept filter holds no line. Lookup
       passes the filter's own hit flag with the state that the snoop was
       keyed on, so the completion of an absent peer still answers with
       poison, and a row that is not valid is still answered from the
       filter hit alone, whatever entry the filter returns on a miss. An
       assertion in the execute stage checks that a peer-lost completion
       writes only a way that the filter hit, and only invalid.
     - Engine unit case plost_snoop_way, which fails before the fix.
       s3_rand_peer_loss_fold at seed 92 now fails at cycle 5578 on
       poisoned WrData from a node recorded S (DR-74). In a sweep of ten
       seeds a line (seed base 2000) no run fails on a node recorded
       invalid. rand_peer_loss_fold fails at 5 seeds, each with the DR-74
       signature, and s3_rand_peer_loss_fold at 10, 5 with the DR-74
       signature and 5 with poisoned reads of lines whose victim data
       came back intact (DR-77). The row-class proofs pass.
   * - DR-77
     - Three sockets, s3_rand_peer_loss_fold at sweep seed 30001, link up.
       Bridge 2's tracker has a victim whose dirty data came back intact
       from socket 2, and its own request's CompData is poisoned, because
       the home had poisoned that line earlier. The poison saved in the
       tracker entry is added to every message that the tracker sends, so
       the victim's WrData (A_DV_G EV_A_F_WRGO) leaves poisoned, and a line
       whose newest value reached the bridge intact is poisoned in memory.
     - Data loss by poison
     - Fixed (microarchitecture specification, section 4.2). The saved
       poison is set on every message of the tracker except FAB_DAT
       variant 3, whose data is the victim's.
     - Engine case pe.vic_psn_grant and top-level cases
       victim_poison_intact and victim_s3_poison_intact, which fail before
       the fix, seed 1. s3_rand_peer_loss_fold passes at seed 92.
   * - DR-78
     - Found while fixing DR-77, by reading the builder. A BackInv
       answered with poisoned SnpRspData (the peer's copy of the victim
       was poisoned) leaves its poison nowhere, because the answer's row
       saves nothing and the builder poisons victim-slot data only when
       the slot is gone. The victim's WrData after WrGo, and a local snoop
       answered from the victim slot, leave clean, so the home takes
       poisoned data as good.
     - Data corruption
     - Fixed (microarchitecture specification, section 4.2). The tracker
       entry keeps the victim's poison in a bit of its own (``vpoison``),
       set by the row that takes the poisoned SnpRspData and cleared when
       the tracker takes a new victim, and the builder sets it on every
       victim-slot message except WrData in state I. The entry stays
       within three 64-bit columns of register-file macros.
     - Engine case pe.vic_psn_answer (WrData after WrGo, and SnpRspData
       of a snoop of the victim), which fails before the fix, seed 1. No
       top-level case was written for it.
   * - DR-79
     - Three sockets, s3_rand_sf_fold_grant at sweep seed 25097. Two bridges
       of one home socket (bridges 3 and 5 of socket 2) each take a link read
       of a line whose filter set is full and each take the other's read line
       as its back-invalidation victim. Both victims answer dirty, both
       WriteBacks go to the home, and each bridge answers the home's snoop
       for the other bridge's read from its victim slot. Each read's grant
       then waits for WrGo of its own victim's WriteBack, as the table
       required before the fix, while the home queues each WriteBack behind
       the other bridge's open read, which waits for its CompAck. Neither
       tracker moves again, and every request of either line hangs behind it.
     - Hang, one message class waiting on another
     - Fixed (protocol specification, sections 3.2, 4.5, 6, 9 and 11,
       microarchitecture specification, sections 3.4, 4, 5 and 6). The
       victim's WriteBack is sent only after the read's own answer, which
       frees the state code of A_RD_VG. A local snoop that takes the victim's
       data while the WriteBack is at the home grants the read in the same
       row, and the tracker answers the stale WrGo later from the new state
       A_GR_X with WrData in state I.
     - Top-level cases dr79_cross_victims, dr79_victim_snooped_after_data,
       dr79_victim_dirty_then_err and dr79_victim_dirty_then_data, and
       ``make regress``.

13. Stale Victim WriteBack and the Granted Read
===============================================

The fix of DR-79 was read as rows, against protocol specification sections
3 to 7, 9 and 11, microarchitecture specification sections 3 to 7 and 9.3,
interface specification sections 3.4 and 9, and the findings from DR-73 to
DR-79. The RTL bodies were not read, and no simulation or model was run,
because the message model could not load the new rows (DR-82). The cases
were worked by hand. They were the DR-79 hang in both snoop orders, with
the victim's owner in each state that a snoop of the victim can meet, the
grant with a saved ErrRsp, a local snoop and a peer request of the granted
line while the stale WriteBack waits, a timeout and peer loss in A_GR_X,
the stale WrGo before the CompData has been transmitted, a second victim
taken from the same set, two trackers of one bridge that take each other's
read lines as victims, the deferred WriteBack against rule R1, and rule R8
after the resends of A_RD_VR and A_RD_VX were removed. The findings are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-80
     - Bridge 5 reads Y into a full set and takes X as its victim, which
       the peer holds in M. The dirty answer arrives, the home's CompData
       of Y follows, and the WriteBack of X goes to the home (A_DV_G). A
       local RdUnique of X ahead of that WriteBack makes the home snoop
       the bridge, whose row answers from the victim slot, grants Y and
       writes Y over the way (A_GR_X). X is then out of the filter and
       not pending, so a peer RdUnique of X, or a request of X that the
       dirty answer woke and that was given up for lack of room, is sent
       to the home while the stale WriteBack of X still waits there.
       Neither the protocol specification (section 6) nor the interface
       specification (section 3.4) ordered one requester's requests of a
       line at its home, and the message model's fabric is unordered. A
       home that served the RdUnique first would grant X to the bridge in
       M, then take the stale WrData in state I and record the bridge
       invalid while the peer holds X in M, so a later local writer is
       granted X with no snoop of the bridge.
     - Data corruption, when a home serves the later request first
     - Fixed by a fabric rule and by the parked requests keeping the lock.
       The grant row of A_DV_G has no wake, so the requests of X parked on
       the tracker keep the lock of X and stay parked until the tracker is
       freed at the stale WrGo. A request of X that arrives after the grant
       is sent to the home, which serves it after the WriteBack by the rule
       added to protocol specification section 6 and interface
       specification section 9.4. A home serves the requests of one line
       one at a time in the order in which they reach it, and the requests
       of one requester reach it in the order in which they were sent. The
       testbench home keeps one queue of requests for each line.
     - dr79_victim_dirty_then_data (a request of the victim line parked
       while the stale WriteBack waits). No case has a home that serves a
       later request first.
   * - DR-81
     - The home answers the read of Y with ErrRsp in A_RD_V, so the
       tracker saves state I and its data slot is never filled. The
       victim answers dirty, the WriteBack goes to the home (A_DV_G), and
       a local snoop of the victim runs the grant row of A_GR_X. The
       peer's poisoned ErrRsp reads no slot, so LNK_DAT variant 0 frees
       nothing, and the row's SLOT_VFREE frees only the victim slot. The
       rows of A_GR_X free no slot either, so one data slot leaks in each
       such case, against the rule that every slot is freed exactly once.
       The check of ``make test-table`` added for DR-73 fails the six
       grant rows.
     - Hang once the inbound slots are gone, after repeated home errors
     - Fixed by freeing the slot at the save. The rows that save the
       home's ErrRsp (A_RD_V and A_RD_VR, EV_A_F_ERR) free the data slot
       with SLOT_FREE, so no grant row, the grant of A_DV_G under t_hold
       included, needs to free an unfilled slot (microarchitecture
       specification, section 4.2).
     - ``make test-table``, which now requires SLOT_FREE on every row that
       saves the home's ErrRsp and LNK_DAT variant 0 on a grant under
       t_hold, and dr79_victim_dirty_then_err. No case combines a saved
       ErrRsp with a snoop of the victim in A_DV_G.
   * - DR-82
     - The six grant rows of A_DV_G carry frel 3 with t_free. The load rule
       refused frel 3 (kind 6) and frel with t_free (kind 7), so ``make
       table`` rejected the rows, and a load through the table window
       would set TBL_STAT.REFUSED and stop the engine. With only those
       kinds amended, SF_SET_TRK was still defined for an event of an
       existing inbound request tracker alone, and the row's event is a
       new fabric snoop. The row would run as one that is not valid, the
       home would get poisoned SnpRspData while the victim's data stays in
       the slot, and the owner would stay in A_DV_G and later send WrData
       in state M from a node that the home records invalid.
     - The fix does not load. Data loss by poison if it is only partly
       amended
     - Fixed in the load rule and the execution rule (microarchitecture
       specification, section 4.5). frel 3 is FREL_ACK_TX, and kind 7
       refuses t_free with FREL_ON_ACK and FREL_ON_TX only, because
       FREL_ACK_TX arms nothing. Kinds 11 and 12 refuse FREL_ACK_TX
       without a LNK_DAT message or with a CompAck of its own. SF_SET_TRK
       under t_hold is defined when the holder's entry was read and the
       holder is an inbound request tracker.
     - ``make test-table``, dr79_victim_snooped_after_data and
       dr79_cross_victims.
   * - DR-83
     - Found by ``make coverage`` (CI) on seed_s3_rand_sf_fold_grant_25097,
       whose coverage build starts from other random initial values than
       the plain build. A tracker waits in A_GR_X for its stale WrGo and
       holds the lock of the granted line X. A local snoop of X is
       forwarded to the peer through a snoop-to-peer entry (SO_SNP), which
       pins X's way and is not the line's lock holder. The stale WrGo then
       frees the tracker, which the snoop's transaction does not order, and
       a request of X that waited behind it starts and pins the way for its
       own grant. The snoop's answer writes the way with pin 0, so another
       line of the set is allocated over it, and the waiting request's
       grant later writes X over that line's entry. The other line's peer
       copy is then missing from the filter, and a later local snoop of it
       is answered clean while the peer holds it modified.
     - Data corruption
     - Open. The granted tracker must not keep the line lock once the
       grant has gone, so that a snoop of X becomes the line's holder as
       on an idle line and requests wait behind it. That needs the
       conflict unit to release a tracker's entry while the tracker stays
       for its stale WrGo, or the stale WriteBack to be answered without
       the tracker. No table change closes it, because every snoop entry
       that is not the holder shares the one pin bit with the request that
       follows.
     - dr83_pin_overlap, which fails with the filter error and the stale
       read, and seed_s3_rand_sf_fold_grant_25097 on the coverage build,
       both listed in ``dv/tb/known_failures.txt``.
   * - DR-84
     - Found by ``make formal FORMAL_PROOFS=pe_row`` after convention 24
       was changed to keep a row's other messages. A row that grants the
       stored state on LNK_DAT beside a message on LNK_RSP passed the
       load rule. With the stored state I the grant goes out as a poisoned
       ErrRsp on LNK_RSP, so the row has two LNK_RSP messages and commit
       keeps one of them.
     - Message lost, for a loaded table with such a row (the shipped table
       has none)
     - Fixed in the load rule (microarchitecture specification, section
       4.5), which refuses such a row.
     - ``make test-table`` (kind rows of the stored grant beside LNK_RSP),
       ``make formal FORMAL_PROOFS=pe_row`` (a_ev_oq_once).
