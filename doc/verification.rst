==========================================
Rockwood-CCB Formal Verification
==========================================

1. Proof Setup
==============

Each proof reads one unit through read_slang and binds a property module
into it. The property module keeps a small reference model of what the unit
promises (a shift queue, an owner map, a credit balance) and checks the
unit's ports against it. The same property modules and binds are compiled
into every testbench build, so each property also runs in simulation at the
full and reduced sizes. Only the reset harness, the induction invariants of
the slot allocator and the tag restriction of the filter proof are left out
there, because they sit under the ``FORMAL`` define.

Every property is a clocked ``assert property`` of one Boolean expression,
disabled while ``i_rst_n`` is low, because the proof flow accepts no
sequence or implication operators. The rules that a unit's users must keep
are written as ``assume property`` in the same form. Simulation checks them
like assertions. The design's own assertions under ``SYNTHESIS`` use
implication and are not part of the proofs. Those of rw_dbuf_alloc and
rw_trk_bank are plain expressions and are proved with the rest.

The harness asserts reset in the first two cycles and never again, so a
``$past`` term in the design never reads the state before the first edge.

1.1 Proof sizes
---------------

The FIFO and credit proofs set the unit parameters directly, at depths that
the design instantiates. The FIFO data width is 4 bits, because the FIFOs
never look at their data. The proofs of rw_dbuf_alloc, rw_trk_bank, rw_vca
and rw_sf compile rw_cfg_pkg with ``RW_SMALL`` defined, which selects the
counts in the following table. Every value derived from them is computed as
in the design package.

==============  =======  =========================================
Parameter       Proof    Note
==============  =======  =========================================
N_SLOT          6        Three banks of two, class minimums 1 each
N_OTRK          4
N_ITRK          4
N_SNP_OUT       1
N_SNP_IN        1
SF_SETS         4        Two rows in each bank
LNK_REQ_Q       3        Link credits of the request VC
LNK_SNP_Q       3
LNK_RSP_Q       4
LNK_DAT_Q       4
OUT_Q           6        Unchanged
==============  =======  =========================================

2. Properties
=============

The properties of each unit are listed in the following table.

==============  ====================  ========================================
Unit            Property              Check
==============  ====================  ========================================
rw_port_fifo,   a_count, a_vld,       Count, valid and head match a shift
rw_head_fifo    a_head                queue, so order is kept and nothing is
                                      lost or duplicated
rw_port_credit  a_balance_max         Credits at the sender plus its queued
                                      entries never exceed DEPTH
rw_port_credit  a_all_returned        All DEPTH credits are back within
                                      DEPTH + 1 cycles of the last free
rw_port_credit  a_quiet_in_reset      No credit while reset is asserted
rw_dbuf_alloc   a_first_free,         An offered slot is never in use, and
                a_second_free         the two offers differ
rw_dbuf_alloc   a_alloc_map, a_used   Allocation map and count match the
                                      owner model, so every slot is freed
                                      exactly once
rw_dbuf_alloc   a_avail1_room,        An offer leaves every other class its
                a_avail2_room         minimum
rw_trk_bank     a_vld                 Valid bits match the owner model
rw_trk_bank     a_offer_free,         The offer of a kind is a free tracker
                a_offer_kind          of that kind
rw_trk_bank     a_offer_any           A kind offers a tracker whenever one of
                                      its trackers is free, so no ID is
                                      skipped
rw_trk_bank     a_to_held             A timeout names a valid tracker
rw_trk_bank     a_to_once             A tracker whose timeout was taken is
                                      not offered again until its age
                                      restarts
rw_trk_bank     a_pl_owed             The peer-lost sweep offers only
                                      trackers valid at the loss or
                                      allocated after it, each once
rw_trk_bank     a_pl_progress         An owed tracker that has left the idle
                                      state is offered within one cycle
rw_trk_bank     a_arr_flag            The response-arrived flag is set by a
                                      header and cleared by the commit of a
                                      header, whatever the tracker's state,
                                      and an arrival wins over a clear
rw_trk_bank     a_free_idle           A free tracker reads state 0 with no
                                      release armed
rw_vca          a_offer_ready         A header is offered only with a credit,
                                      and a snoop only after the data headers
                                      pushed before it
rw_vca          a_fill                Three headers are offered whenever
                                      three VCs can send
rw_vca          a_rsp_first           The response and data VCs are never
                                      left out
rw_vca          a_req_starve,         A request loses at most STARVE_LIMIT
                a_snp_starve          (8) flits in a row, a snoop one
rw_vca          a_drain_lost          After peer loss every queued VC is
                                      offered without credits
rw_sf           a_hit, a_hit_ent      A lookup hits exactly when a way of its
                                      set holds the line, and returns that
                                      way as last written
rw_sf           a_alloc_ent,          The allocation way is returned as last
                a_alloc_way           written, and is never pinned or pending
==============  ====================  ========================================

The proofs assume the rules the users of each unit keep: no push into a full
queue and no pop from an empty one, allocation only of an offered slot or
tracker, frees only of held slots and trackers and by one port at a time,
credits returned only for headers sent, peer loss held until reset, no
filter write during the reset sweep, and a line written into one way of its
set only. The filter proof also draws every tag from four values, because
tags are only compared for equality.

3. Results
==========

The unit proofs and their methods are given in the following table. PDR
and k-induction results hold for every cycle. The bounded proofs hold for
the stated number of cycles from reset. Run times and time limits are given
in section 5.

==================  ===================================  ====================
Task                Unit and size                        Method
==================  ===================================  ====================
fifo/port3          rw_port_fifo, DEPTH 3                PDR
fifo/port6          rw_port_fifo, DEPTH 6                PDR
fifo/head4          rw_head_fifo, DEPTH 4                PDR
fifo/head6          rw_head_fifo, DEPTH 6                PDR
port_credit/depth4  rw_port_credit, DEPTH 4, FREE_W 1    PDR
port_credit/        rw_port_credit, DEPTH 4, FREE_W 2    PDR
depth4_free2
port_credit/        rw_port_credit, DEPTH 8, FREE_W 2    PDR
depth8_free2
trk_bank/otrk       rw_trk_bank, BASE 0, 4 trackers      PDR
trk_bank/itrk       rw_trk_bank, BASE 4, 4 + 1 + 1       PDR
dbuf_alloc/slots6   rw_dbuf_alloc, 6 slots, 4 free       k-induction, depth 2
                    ports
vca/small           rw_vca, proof size set               Bounded, depth 16
sf/sets4            rw_sf, proof size set                Bounded, depth 8
==================  ===================================  ====================

The slot allocator closes by induction only with invariants that tie the
model to the free map, the prefetched slots, the pending frees and the class
counts. They name design registers, so they are compiled for the proof
alone.

The VC arbiter proof is bounded. PDR did not finish in five minutes, and
k-induction fails because the model's queue counts and the snoop marks
stored in the queues are not tied to the design. Ties like those of section
8.4 would not close it, because a_fill does not hold once a snoop's mark
aliases (section 6). Depth 16 covers the deepest known bug below (step 14).
A mark aliases only after 26 data headers have left, which lies beyond
this depth.

The filter proof is bounded at depth 8, which leaves four cycles of traffic
after reset and the sweep. Each further step costs minutes, so the proof
covers forwarding from the write of the lookup cycle and from the write
buffer, and reads from the way RAMs after one drain. The write buffer
forwards a way from its entry, so a write merged into a pending write of
the same set (bug B12 below) is read by a lookup in the next cycle and is
reached within this depth.

4. Calibration
==============

``make formal-cal`` copies the RTL and the proofs into the build folder and
applies one known bug to the copy. An unbounded proof is then rerun as a
bounded check of depth 20, and a bounded proof at its own depth. A bug that
the proof misses, or whose line no longer matches the RTL, fails the target
unless it is listed as a known miss. The bugs and the first failing step
are listed in the following table, where (design) marks an assertion of the
unit itself. B03 and B09 are faults fixed earlier in the design, and B01,
B04, B05 and B13 are rows M23, M35, M36 and M16 of the mutation list.

====  ==============  =========================================  ======================  ====
ID    Unit            Fault                                      Caught by               Step
====  ==============  =========================================  ======================  ====
B01   rw_port_fifo    Count falls on a push alone                a_count                 4
B02   rw_head_fifo    Array also takes the entry loaded into     a_count                 4
                      the empty head
B03   rw_port_credit  Credit leaves in the first reset cycle     a_quiet_in_reset        1
B04   rw_dbuf_alloc   Refill keeps only the taken slot in the    a_alloc_map             4
                      free map
B05   rw_dbuf_alloc   Second prefetch refilled while still held  a_avail2_safe (design)  5
B06   rw_trk_bank     Freed tracker stays valid                  a_offer_free (design)   5
B07   rw_trk_bank     Next offer may repeat the tracker just     a_offer_any (design)    4
                      allocated
B08   rw_trk_bank     Sweep offers a tracker freed in the same   a_pl_owed               6
                      cycle
B09   rw_vca          Snoop header not held behind earlier data  a_fill                  4
                      headers
B10   rw_vca          Request VC never marked starved            a_req_starve            14
B11   rw_sf           Write of the lookup cycle not forwarded    a_hit                   6
B12   rw_sf           Write merged into a pending write of       a_hit_ent               7
                      another way
B13   rw_sf           Way RAM not enabled for a lookup           a_alloc_ent             6
B22   rw_trk_bank     Response-arrived flag cleared only by a    a_arr_flag              5
                      header whose row writes the state (DR-59)
====  ==============  =========================================  ======================  ====

5. Running
==========

``make formal`` runs every task, FORMAL_JOBS at a time, and prints one line
a task with its result and its elapsed time as sby reports it. A proof file
runs alone with ``make formal FORMAL_PROOFS=<proof>``. An undecided proof,
a tool error, a time-out or a missing result is a failure. A task that fails
on the current RTL is listed with its reason in the known-failures file of
the formal folder. It is then reported as known and does not fail the
target, but only when it ended in a counterexample or undecided. Bug B21 is
listed as a miss, and ``make formal-cal`` reports a listed miss in the same
way. ``FORMAL_CAL`` limits the calibration to the bug IDs or proofs that it
names.

5.1 Time limits
---------------

Every task has a time limit, set by the ``timeout`` option of its proof
file, either for the task by name or for the whole file. sby stops a task
that reaches it, and ``make formal`` prints FAIL with the status TIMEOUT and
the limit, and fails, even for a task listed as a known failure. A task
without a limit is not run and fails. sby was once seen to report TIMEOUT
and then not exit, so ``make formal`` also stops the sby run itself 60 s
past its task's limit.
The limits are given with the run times in section 5.2. Each is about two
and a half times the longest time recorded for the task on a loaded
machine, and at least 300 s, which leaves room for model building. The
calibration reruns an unbounded proof as a bounded check with a limit of
1,800 s, and a bug whose rerun reaches it counts as missed.

``FORMAL_BUDGET`` bounds the whole run, by default 3,600 s. A task still
running when the budget is spent is stopped, a task not yet started is not
run, and both are reported as failures. CI runs ``make formal
FORMAL_JOBS=$(nproc)`` in a run that must finish within 120 minutes on two
cores, and its other stages took 54 minutes of the 68-minute two-core run
given in the project README. The default budget keeps a slow formal stage within
that limit, with a few minutes to spare.

5.2 Run times
-------------

The results of ``make formal FORMAL_JOBS=2`` are given in the following
table, with the limits set from them. The run was made on a machine of
eight cores shared with other jobs, at a load average of 12 to 15, so the
times are longer than on an idle machine and vary from run to run. Each
time is the task's own elapsed time as sby reports it. All 34 tasks passed,
and the whole run took 36 minutes, within the default budget. The pe_row
rows are from a later run of ``make formal FORMAL_PROOFS=pe_row
FORMAL_JOBS=3`` on the final engine, at a load average of about 10, which
passed its 15 tasks in 24 minutes.

============  ===============  =====================  =========  ========  ======
Proof         Task             Method                 Limit, s   Time, s   Result
============  ===============  =====================  =========  ========  ======
fifo          port3            PDR                    300        2         PASS
fifo          port6            PDR                    300        13        PASS
fifo          head4            PDR                    300        1         PASS
fifo          head6            PDR                    300        7         PASS
port_credit   depth4           PDR                    300        1         PASS
port_credit   depth4_free2     PDR                    300        1         PASS
port_credit   depth8_free2     PDR                    300        2         PASS
trk_bank      otrk             PDR                    300        7         PASS
trk_bank      itrk             PDR                    300        19        PASS
dbuf_alloc    slots6           k-induction, depth 2   500        174       PASS
vca           small            Bounded, depth 16      800        299       PASS
sf            sets4            Bounded, depth 8       300        51        PASS
pe_row        req              Bounded, depth 12      1,900      496       PASS
pe_row        snp              Bounded, depth 12      1,600      379       PASS
pe_row        rsp              Bounded, depth 12      1,100      326       PASS
pe_row        evict            Bounded, depth 12      2,100      640       PASS
pe_row        timeout          Bounded, depth 12      1,100      180       PASS
pe_row        peerlost         Bounded, depth 12      900        211       PASS
pe_row        req_known        Bounded, depth 12      1,300      360       PASS
pe_row        snp_known        Bounded, depth 12      1,000      342       PASS
pe_row        evict_known      Bounded, depth 12      2,400      534       PASS
pe_row        req_cover        Cover, depth 12        300        29        PASS
pe_row        snp_cover        Cover, depth 12        300        29        PASS
pe_row        rsp_cover        Cover, depth 12        300        17        PASS
pe_row        evict_cover      Cover, depth 12        300        15        PASS
pe_row        timeout_cover    Cover, depth 12        300        22        PASS
pe_row        peerlost_cover   Cover, depth 12        300        16        PASS
sf_cons       sets4            Bounded, depth 10      700        259       PASS
sf_cons       cover            Cover, depth 10        300        13        PASS
vca_live      small            k-induction, depth 2   300        4         PASS
trk_cons      otrk             PDR                    300        7         PASS
trk_cons      itrk             PDR                    300        13        PASS
trk_cons      cover            Cover, depth 12        300        4         PASS
dbuf_cons     slots6           Bounded, depth 8       300        9         PASS
============  ===============  =====================  =========  ========  ======

A second run with the final runner, at the same load, also passed all 34
tasks and took 31 minutes. No task took more than 3 s longer than in the
table.

The work of every bounded, cover and k-induction task is fixed by its model
and its depth. The PDR tasks search for as long as they need, but each is
small and took seconds.

6. Open Items
=============

The following are not proved yet.

* The snoop filter (rw_sf) beyond depth 8, with its RAMs as free memories.
* An unbounded proof of the properties of rw_vca in section 2. Not all of
  them hold beyond the bounded depth, as described below.

A snoop's mark is a data header number modulo 32. When 26 or more data
headers leave while a snoop waits without a snoop credit, its mark can
alias back into the window of queued data, and the arbiter then holds the
snoop behind data headers pushed after it. rw_vca_prop counts the data
headers ahead of each snoop exactly, so it takes the snoop as ready and
a_fill fails. This was shown by hand in a testbench of rw_vca alone at the
proof size, with both property modules bound and their assumptions met,
where a_fill failed 41 cycles after reset. a_snp_starve counts the same
flits as lost and is expected to fail as well, which was not run. The
snoop is only delayed, never sent ahead of older data, and its delay stays
within the bound of section 8.4. Neither a_live_head nor its invariants
failed in that run. The bounded proof of section 3 (depth 16) cannot reach
the case. A fix needs an RTL change, for example a bit in each queued snoop
that is set once the data pops reach its mark. The case is not in the
testbench suite.

7. Engine Row Classes
=====================

7.1 Specification module
------------------------

The protocol engine (rw_pe) is checked transition by transition against a
specification module, ``rw_pe_spec``, written from the microarchitecture
specification (sections 3 to 6), the protocol specification (section 9) and
the interface specification (sections 3.2 and 10), never from the engine's
stage modules. For an event, the tracker entries and filter way it was keyed
on and the table row, it gives the key, the next state and its target, every
message with its fields, the filter write, the tracker store, free or
return, the wake and the error log. A timeout whose stamp read shows that
its tracker's epoch has moved on is stale, and for it the module expects no
transition at all (microarchitecture specification, section 7.5). It uses
the shared helpers of ``rw_pe_pkg`` (``code_folds``, ``cst_shared``,
``cst_to_fst``, ``code_allocates``), so a fault in one of those is not seen.

The property module ``rw_pe_row_prop`` is bound to every rw_pe and reads only
its ports. The trace record leaves in the cycle of its commit's port writes,
and the checks compare the two in that cycle. The checks are given in the
following table. Those marked both run in the proofs and as concurrent SVA in
every testbench build, those marked sim run in simulation alone, and those
marked proof need the proof harness below.

===================  ======  ===================================================
Property             Runs    Check
===================  ======  ===================================================
a_row_loaded,        sim     The row in a record is the one last loaded at its
a_bad_loaded                 index, from a shadow of the table window writes
a_row_state          both    A state write of the record's tracker (the holder
                             under t_hold) writes ``nxt``, or ``nxt_vic`` when
                             SF_ALLOC took a victim, and the row's ``frel``
a_row_hold           both    A t_hold row whose event has a holder writes the
                             holder's state
a_row_free           both    A t_free row frees or returns its tracker
a_row_queues         both    Exactly the row's queues are pushed, less a parked
                             CompAck, plus the link snoop queue for a victim
a_row_msgs           both    Each message has the row's opcode, and a fixed
                             state or poison where the row gives one. A row
                             that grants the stored state passes both checks
                             with the peer's poisoned ErrRsp alone, because
                             the record does not show a stored state I.
a_row_sf,            both    A row without a filter operation writes no filter,
a_row_sf_set,                and SF_SET_I to SF_SET_E write the line's tag and
a_row_sf_alloc               set, the state, ``sf_pin`` and no pending bit.
                             SF_ALLOC pins its way. Whether a row with an
                             operation writes is checked by a_ev_sf_vld.
a_row_err,           both    A row with an error code is logged with it, and a
a_bad_err                    row executed as not valid with code 15
a_trc_sf,            both    The record's filter and free fields match the
a_trc_free                   ports
a_ev_key, a_ev_row   proof   The key is ``{state, code}`` from
                             microarchitecture section 3.2, and the record
                             carries the symbolic row
a_ev_bad             proof   The record is marked as an invalid row exactly
                             when the row is not valid or not defined for the
                             event (microarchitecture specification, section
                             4.5)
a_ev_trk, a_ev_addr  proof   The record names the event's tracker and line
a_ev_oq_vld,         proof   Queues, and every field of microarchitecture
a_ev_oq_fields               section 4.2 and conventions 5, 7, 18, 21, 24 and
                             25 of the protocol specification that is defined
                             for the row, the release record included
a_ev_oq_once         proof   No two messages of a row that the load rule
                             admits need one queue
a_ev_st,             proof   Next state, its target and ``frel``, and no other
a_ev_st_none                 state write
a_ev_free, a_ev_ret  proof   Free of an existing tracker exactly under t_free,
                             return of a new tracker that the row does not keep
a_ev_wr              proof   Store of a new kept event's message, and a save
                             that keeps the line, code and requester
a_ev_wr_hold         proof   A new event that saves under t_hold and finds a
                             holder writes the holder's entry
a_ev_wr_holder       proof   Under t_hold the holder's entry loses the victim
                             slot and the data slot that the row's messages
                             read and free
a_ev_vslot_free      proof   The own victim slot is freed by SLOT_VFREE,
                             t_free, FREL_ON_ACK or FREL_ON_TX, never by
                             FREL_ACK_TX
a_ev_wake            proof   Parked entries woken exactly under ``wake`` or
                             SF_VICDONE
a_ev_sf_vld,         proof   Filter written exactly as microarchitecture
a_ev_sf_ent                  sections 4.3 and 4.5 define, with its set, way
                             and entry
a_ev_err             proof   Error code, key and tracker logged
a_ev_retired         proof   The record leaves within five cycles of the take,
                             unless the event is a stale timeout
a_ev_dropped         proof   A stale timeout leaves no record and writes no
                             tracker, CAM, filter, slot, queue or error log
===================  ======  ===================================================

7.2 Proof harness
-----------------

The proof runs rw_pe alone at the ``RW_SMALL`` size, so the trackers, the
conflict unit, the filter and the data buffer are all cut at the engine's
ports. The harness writes one symbolic row at a symbolic index through the
table port in the cycle before the enable, and every other row keeps an
arbitrary value. It then lets the engine take exactly one event of the
task's class and checks the record of that event. The assumptions are given
in the following table.

==============================  ===============================================
Input                           Assumption
==============================  ===============================================
Reset, enable, table            Reset for two cycles, one table write, then the
                                enable held. No window read.
Event sources                   Only the task's sources, one at a time, with
                                the codes that their channel carries. After
                                the first take no source is valid.
Event                           One symbolic event on every source. A new
                                event names no tracker. An event for a tracker
                                names a valid one of the code's side. No wake.
Timeout epochs                  The epoch that both timeout sources carry and
                                the stamp read with the entry are symbolic
                                constants, so a timeout is stale exactly when
                                they differ
Tracker answers                 Valid, state and response-arrived arrays, free
                                IDs and slot IDs are symbolic constants. A free
                                ID is of its kind and not valid, and the two
                                slots differ and are real slots.
Tracker entry read              The holder's entry for a read of the holder,
                                the event's entry otherwise, both symbolic
CAM and filter                  Hit, holder, hit way and entry, and allocation
                                results are symbolic constants. A hit is
                                returned only for a lookup of the event's
                                line, and the filter is read for new link
                                requests and fabric snoops only. Never woken
                                or stale, filter always ready. A victim
                                offered is valid, unpinned and not pending.
Fast release                    None armed and none offered
Hardware cases                  None of microarchitecture section 3.4. No
                                idle or woken holder for a request, no holder
                                with its response flag for a snoop, no
                                pending way, no pinned way for a link
                                request without a holder, a way for every
                                allocating request, no peer loss for new
                                events
Key                             The key of microarchitecture section 3.2 is
                                the symbolic index
Load rule                       No row that the load rule refuses
                                (microarchitecture specification, section
                                4.5), because the register block never writes
                                one. Every other row is checked.
==============================  ===============================================

The rule reads the entry alone, so the rows whose meaning depends on the
event stay in the proof. Those that the engine carries out as defined (a
t_hold row without a holder, a filter operation on a new event without a
filter hit, t_alloc on an existing tracker, SLOT_VFREE on a tracker without
a victim slot) are checked against their defined result, and those that are
not defined for the event against the transition of an invalid row. The
specification model states the second set in its own terms, from the event's
source, tracker kind and holder, and does not share the engine's check. The
harness has no wake or replay, so the rows of the table of microarchitecture
section 4.5 that only a woken event reaches are not checked here. The
conflict unit's operations are not checked by these proofs, so t_wait and
t_park would show no failure here even if the engine mishandled them. The
eviction task further narrows its link events to the rows that take a victim
or finish one, which the request and response tasks also check.

7.3 Tasks and depth
-------------------

The tasks of ``formal/pe_row.sby`` are given in the following table. Each is
bounded at depth 12. The record of an event leaves five cycles after its
take (select, lookup, table read, execute and commit), and the enable comes
at step 4, so the depth checks every take from step 4 to step 6. The engine
holds no other event, so no interlock or replay can lengthen the path. A
stale timeout is checked for no record and no write in every step after its
take. Each of the six tasks req, snp, rsp, evict, timeout and peerlost has a
``_cover`` twin that must reach a checked record of a row carried out, of an
invalid row and of a valid row that is not defined for its event, and
``timeout_cover`` must also reach a stale timeout five cycles after its
take, when its record would have left. All six cover twins pass.

All fifteen tasks pass with the ten kinds of the load rule as the only
assumption on the row, and their run times are given in section 5.2. The
SVA twins passed in the 101 reduced top-level runs (every test listed for
the reduced set and every model case), and the engine bench passed the 22
tests that it had then. The full-size and three-socket sets were not run for
this change.

===========  ========================================  ======
Task         Events                                    Depth
===========  ========================================  ======
req          New fabric and link requests              12
snp          New fabric and link snoops, not BackInv   12
rsp          Fabric responses and data, link           12
             responses and data headers
evict        BackInv from the peer, link requests      12
             whose SF_ALLOC takes a victim,
             SF_VICDONE rows
timeout      Timeouts of both sides, current and       12
             stale
peerlost     Peer-lost events of both sides            12
req_known    As req, with a_ev_wr_known                12
snp_known    As snp, with a_ev_wr_known                12
evict_known  As evict, with a_ev_wr_known              12
===========  ========================================  ======

7.4 Differences from the specification
--------------------------------------

The five cases where the engine first differed from the specification are
given in the following table, with their outcome. D1, D2, D4 and D5 were
engine faults and are fixed, so their checks run in the main tasks. Only
D1 is reached by the shipped table, through the CompData rows of H_RU_LC,
H_RU_LO, H_RU_D and H_OL, and the directed case ``d1_dirty_grant`` reaches
two of them. The testbench flags every fabric data message from the bridge
in state M or O with ``dirty`` clear. The kept case of D3 is closed by the
load rule of the microarchitecture specification, section 4.5, which
refuses every t_hold row that does not free its own tracker. The
``_known`` tasks assume the rule and add check ``a_ev_wr_known``, that a
kept new event that saves under t_hold also writes its own entry. It holds
because the rule leaves no such row. With the earlier rule, which refused
only t_hold rows with save and a kept tracker, a copy whose rule left out
t_park failed ``snp_known`` at step 11. That run was not repeated for the
present rule.

===  ========  ===========================================  ==================
No.  Class     Case                                         Outcome
===  ========  ===========================================  ==================
D1   snp,      A data message built with state M or O       Fixed in the
     rsp,      left with ``dirty`` clear (LNK_DAT with      message builder
     timeout,  MST_M or MST_O, FAB_DAT with MST_TRK and
     peerlost  stored state O), against convention 18
D2   req,      Under t_hold a new request took the stored   Fixed. Lookup
     evict     state, the home of a CompAck and a victim    reads the
               slot from its own entry instead of the       holder's entry for
               holder's (convention 3), because lookup      every new event
               read the holder's entry for snoops only
D3   req,      A new event that saves under t_hold wrote    Fixed when the
     snp,      no entry when the holder's entry was not     tracker is not
     evict     read, and a kept one writes only the         kept. Kept case
               holder's, not its own as well                refused at load
D4   timeout,  SF_SET_EV in a row with LNK_DAT variant 2    Fixed. The filter
     peerlost  wrote the event's state, not the state the   takes the built
               message carries (microarchitecture           message's state
               specification, section 4.3)
D5   rsp,      A link answer to a link response or data     Fixed. Only a
     evict     event took the peer tracker and slot from    WrGo gives them
               the event instead of the entry (convention
               5). The slot of a data header is the
               receiver's.
===  ========  ===========================================  ==================

The tracker half of ``{slot, tracker}`` under t_hold is not defined by the
specification, so only its slot half is checked.

7.5 Calibration
---------------

The bugs B14 to B21 of the calibration table are put into copies of the
engine by ``make formal-cal``. B14 to B16 are one-line faults in rw_pe.sv,
and B17 to B21 are rows M05, M06, M34, M02 and M01 of the mutation list. Row
M03 matches three lines and cannot be applied. The results are given in the
following table. Every caught bug fails at step 9, the record of an event
taken at step 4. B14 to B20 were run again with ``formal/rw_fv_cal.py``
after the load rule and the stale-timeout checks were added, and each was
caught at step 9 by the same check, except B14, which that run reported
by ``a_ev_err``, a check of the same record.

====  =====================================  ========  ==================  ====
ID    Fault                                  Task      Caught by           Step
====  =====================================  ========  ==================  ====
B14   Timeout and peer-lost events keyed     timeout   a_ev_key            9
      with the other side's code
B15   Dirty WrData in state O keyed as       rsp       a_ev_err            9
      plain dirty WrData
B16   Table not read for an event, which     req       a_ev_row            9
      runs on the previous row
B17   LNK_REQ not-held bit inverted          req       a_ev_oq_fields      9
B18   Victim way not marked pending          evict     a_ev_sf_ent         9
B19   Filter allocation on a hit takes a     req       a_ev_sf_vld         9
      new way
B20   Parked entries woken on every row but  evict     a_ev_wake           9
      SF_VICDONE
B21   Resend replay chosen by the wrong      req       Missed
      state
====  =====================================  ========  ==================  ====

B21 is missed because the proofs take no wake or resend, and it is listed as
a known miss. Its text follows the line, which has since gained the moved
resend term.

When the victim grant under t_hold and FREL_ACK_TX were added, ten faults,
one for each new rule (the arming of FREL_ACK_TX, the keep bit, the holder's
link fields, the holder's SF_SET_TRK write and when it is defined,
convention 24, the holder's slot clear, the victim-slot free, the release
record of a grant sent as ErrRsp and the CompAck's DBID), were put by hand
into copies of the engine. Each was caught at step 9 or 11. They are not yet
rows of the calibration table. The cover ``c_ev_hold_grant`` of the snp task
reaches that grant at step 11. The proofs find a holder through the line
lock only, so the pending-way owner as holder is left to the simulations.

The stale-timeout check was tried once by hand, on a copy of the engine
whose lookup never drops a timeout (its epoch compare tied low).
``pe_row/timeout`` then failed ``a_ev_dropped`` at step 9. That fault is not
yet a row of the calibration table.

7.6 Not covered
---------------

The row-class proofs take one event at a time, so interlocks, holds and the
order of transitions are left to the simulations and to the consistency
checks. Wakes, resends, fast release, the hardware cases of
microarchitecture section 3.4 and the completions after peer loss are
assumed away. The filter write of a snoop's peer-lost completion is
checked by the engine bench (test ``plost_snoop_way``) and by the
assertion ``a_plost_sf_wr`` of the execute stage in every testbench build. The error completions of invalid rows are checked for queue,
opcode, state and poison only. No next-state or tracker-action fault of the
commit stage is in the calibration, because the mutation list holds none and
the stage bodies are not read for this work. The protocol correctness of the
shipped table stays with the rumur model and the simulations. The load rule
is assumed here, not proved, and is read from the engine package, so a rule
that refused more rows than it must would hide them from these proofs. Its
breadth is checked only by ``make test-table`` and the register bench, which
load a row of each kind and a row just outside it, and expect the first
refused and the second accepted. The register block's refusal is checked by
the register bench (test ``refuse``) and by its assertions
``a_refused_not_written`` and ``a_refused_stops_engine`` in every testbench
build. Rows that are undefined only for a woken or replayed event are not
checked by the proofs, because the harness takes no wake. The engine bench
loads undefined rows for new events and responses (test ``undef_rows``), and
for a resend, a woken snoop entry and an inbound request woken on the snoop
port (test ``undef_wakes``). The specification module checks a
response-class row that sends a request message as a row that is not defined
for its event, as the engine executes it (microarchitecture specification,
section 4.5).

The marking of a resend whose outbound tracker its own row moved to another
state (microarchitecture specification, section 7.4) is not in the proofs
either, because they take no resend. The move that commit sends to the
conflict unit is not checked by them. The engine bench checks the mark of a
resend still pending and of one that select took before the move, a resend
whose tracker keeps its state, and an inbound tracker's resend across a
state change (test ``resend_moved``). The conflict-unit bench checks the
mark against its reference model in the test of the same name and in its
random tests, and the pipeline model checks the race between the move and
the take (protocol specification, section 10.2).

8. Consistency and Bounded Response
===================================

The consistency checks follow every retired transition on the trace port
(interface specification, section 10) and hold it against shadows built from
earlier records. A filter way read back must be what the last write to it
left, every tracker ID must alternate between allocation and free, and every
allocated tracker must make its next transition within a bound set by the
timeout rule. The trace checks run in simulation only, because the trace
needs the whole bridge. They are backed by proofs at the units that hold
the filter, the trackers and the slots, and by a bounded-response proof of
the VC arbiter, at the proof sizes of section 1.1.

8.1 Trace checks
----------------

The trace checks are listed in the following table. rw_trc_cons_prop is
bound into rw_trc and rw_ccb_live_prop into rw_ccb, so both run in every
top-level test of every size set.

=====================  ===================================================
Property               Check
=====================  ===================================================
a_trc_sf_readback      ``sf_old`` of a filter write equals ``sf_new`` of the
                       last write to that set and way, or zero when the way
                       has not been written since reset
a_trc_trk_alloc_free   An allocation names a tracker that is free
a_trc_trk_free_held    A free names a tracker that is allocated, or
                       allocated by the same record
a_trc_rel_held         A fast release names a tracker that is allocated
                       after the commit of its record
a_trc_trk_kept         A row that waits or parks leaves its tracker
                       allocated
a_live_trk             An allocated tracker makes its next transition
                       within the bound of section 8.3
=====================  ===================================================

Slot ownership on the trace is left to the testbench's trace monitor,
because the slot freed by the read of link data (variant 0) is not in the
record.

The trace monitor also checks escalation. A new fabric request must not
retire once an outbound tracker of its bridge has gone more than TO_LIMIT.ESC
ticks, one sweep pass of its bank and 64 cycles without a transition, and
the same holds for new link requests against inbound request trackers (case
esc_slow_home).

8.2 Unit proofs
---------------

The unit proofs are listed in the following table.

==========================  ==============  =================================
Property                    Unit            Check
==========================  ==============  =================================
a_cons_hit_ent,             rw_sf           A lookup that returns the
a_cons_alloc_ent                            watched way returns it as last
                                            written
a_cons_hit_match,           rw_sf           A lookup hits on the watched way
a_cons_hit_found                            exactly when that way holds its
                                            tag and is live
a_cons_offer_unheld         rw_trk_bank     An ID is offered again only
                                            after its free is applied
a_cons_pl_order             rw_trk_bank     Trackers started and valid at
                                            peer loss are swept in ID order
a_cons_avail1,              rw_dbuf_alloc   A class with room for one or two
a_cons_avail2                               slots, counting frees of the
                                            last two cycles as held, is
                                            offered them
a_live_head                 rw_vca          The head of every VC queue
                                            leaves within its limit of fair
                                            cycles
==========================  ==============  =================================

The filter proof watches one set and way, chosen freely at reset and then
fixed, so it covers every way of every set with one shadow register. The
write buffer and the reset sweep are in the path. The unit's own check that
a line hits in one way only is taken as an assumption, because it is the
engine's rule that a line is written into one way of its set.

The slot offers come from flops, and the allocator applies a free one cycle
after its port, so a freed slot is offered again from the second cycle after
its free. The microarchitecture specification (section 3.3) says only that a
freed slot counts as available one cycle after its free, and the check
takes the free as applied in the allocator's map. The first two cycles
after reset are not checked, while the offers load.

8.3 Liveness bounds
-------------------

An allocated tracker either makes a transition or reaches the timeout
limit, and a timeout event is itself a transition. A tracker's age restarts
on each of its transitions and on a hold by another tracker, and reaches
TO_LIMIT.TO within TO_LIMIT.TO ticks of TO_EPOCH.CYCLES cycles. The bound is
therefore

``TO_LIMIT.TO x TO_EPOCH.CYCLES + N x 191 + 19`` cycles,

where N is the number of entries in the tracker's bank, which is the upper
end of the timeout window of the interface specification, section 7.2. It
allows every entry of the bank to come due in one tick and to wait for the
sweep and the offers of all the others. The slack is 24,467 cycles for an
outbound tracker and 27,523 for the others at full size, 6,131 and 7,659
reduced. Where TO_EPOCH.CYCLES is below the stamp-wrap condition of that
section, the bound grows by 256 epochs, as the window does. With the reset
values of the registers, TO_LIMIT.TO x TO_EPOCH.CYCLES is 61,440 cycles. The
check shadows the settings from APB writes to TO_EPOCH, TO_LIMIT and CTRL. A
write to any of them restarts every count, and nothing is counted while the
engine is stopped or either setting is zero, because no timeout is raised
then.

A tracker whose timeout was taken waits for its late answer or for peer
loss, which only the peer or a home can bound. It is excused until its next
transition. The check therefore rests on the link, the homes and the agents
returning credits and answering, which the testbench models do.

In the VC arbiter proof, fairness is assumed at the ports by counting only
fair cycles. A cycle is fair for a VC when the link takes a flit and the VC
holds a credit, and for the snoop VC also when the data VC holds a credit
or has nothing queued. Every other cycle is owed to the link, so a bound in
fair cycles is a bound in cycles under a link that takes flits and returns
credits within a bounded time. The limits are given in the following table.

=========  ============  ==================================================
VC         Fair cycles   Reason
=========  ============  ==================================================
Request    8             STARVE_LIMIT flits lost to the other VCs
Snoop      7             Every data header queued ahead (OUT_Q = 6) and one
                         flit lost
Response   0             Never left out when it can send
Data       0             Never left out when it can send
=========  ============  ==================================================

8.4 VC arbiter induction
------------------------

The bounded-response proof of the VC arbiter is closed by k-induction at
depth 2 (smtbmc with yices), so its work is fixed by the model and the
depth. An earlier version was proved by
ABC's PDR, whose run time on the same model ranged from under a minute to
more than thirty minutes. a_live_head alone is not inductive, so it is
strengthened by the invariants in the following table. Each is an
assertion of rw_vca_live_prop, proved with a_live_head, and each runs as
concurrent SVA in every testbench build as well. The bind connects the
arbiter's queue counts, head valid bits, credit counters, starve count,
data window and the head snoop's mark distance to the property module, so
the invariants name design signals.

==================  ========================================================
Property            Check
==================  ========================================================
a_inv_count         Each queue count equals the model's and is at most
                    OUT_Q, and the head is valid exactly when it is not zero
a_inv_crd           Each credit counter equals the model's and is at most
                    the capacity of its VC
a_inv_wait_crd      A head with a nonzero wait is queued and holds a credit
a_inv_dat_live      The data window (pushes less pops, modulo 32) equals the
                    data queue count
a_inv_req_wait      The request head's wait is at most the starve count,
                    which is at most STARVE_LIMIT
a_inv_snp_wait      The snoop head's wait plus its mark distance is at most
                    OUT_Q, or OUT_Q + 1 once it has lost a flit while clear,
                    after which the starve count is zero
==================  ========================================================

The argument is as follows. Credits of a VC fall only when its head leaves,
so a head that has had one fair cycle holds a credit until it leaves. A
ready request head is left out only when all four VCs are ready and the
starve count is below STARVE_LIMIT, and that flit raises the count by one.
The count is cleared by a flit that takes the request, or by one that finds
it without a credit, and the second happens only before the head's first
fair cycle. The wait therefore never passes the starve count, and at
STARVE_LIMIT the request is offered.

A snoop head is blocked while its mark distance is not zero and lies within
the data window. A fair cycle for it holds a data credit, and data is never
left out, so every blocked fair cycle takes one data header and lowers the
distance by one. The distance starts within the data queue, so at most OUT_Q
fair cycles are blocked. Once the head has had a fair cycle, data leaves
only in cycles that are fair for it, so a clear snoop is offered in its next
fair cycle unless all four VCs are ready and the request is starved. That
flit clears the starve count, which stays zero until the snoop leaves, so
the snoop loses one flit at most. A mark that has aliased is covered by the
same count. Pushes of data alone can bring it back into the window after the
lost flit, but only from a distance of OUT_Q or less, which the second bound
of a_inv_snp_wait allows for.

Peer loss needs no invariant of its own. Every queued VC is then offered
and taken in every fair cycle, so no wait grows. Induction closes at depth
2, and at depth 1 it fails on a_live_head of the data VC. Bugs C02 and C05
of section 8.6 calibrate the proof.

The invariants ran as SVA in the reduced top-level set (``make test-top
TB_SETS=reduced``). 119 tests passed and the three listed known failures
failed on checks of other units, so no invariant failed. The full-size and
three-socket sets were not run with them.

8.5 Results
-----------

The consistency and bounded-response proofs are given in the following
table, and their run times in section 5.2.

==================  ==========================  ======================
Task                Unit and size               Method
==================  ==========================  ======================
sf_cons/sets4       rw_sf, proof size set       Bounded, depth 10
vca_live/small      rw_vca, proof size set      k-induction, depth 2
trk_cons/otrk       rw_trk_bank, BASE 0, 4      PDR
trk_cons/itrk       rw_trk_bank, BASE 4,        PDR
                    4 + 1 + 1
trk_cons/cover      rw_trk_bank, BASE 0, 4      Cover, step 8
sf_cons/cover       rw_sf, proof size set       Cover, step 6
dbuf_cons/slots6    rw_dbuf_alloc, 6 slots      Bounded, depth 8
==================  ==========================  ======================

The two cover tasks show that the properties are not vacuous. The filter
cover reads a written entry back through a hit on the watched way, and the
tracker cover sees the sweep take one due tracker while a higher one is
still due. A cover of the request and snoop limits of the VC arbiter was
not reached by step 21 in five minutes, so those limits are not shown to be
tight.

The filter proof ends at depth 10, which leaves two cycles more traffic
after the sweep than the proof of section 3, and it catches bug B12, which
that proof misses. The eleventh step did not finish in twenty minutes.

The slot offer proof is bounded at depth 8, which checks four cycles of
traffic. PDR did not finish in ten minutes, and the ninth step of the
bounded proof did not finish in seven. An unbounded proof needs induction
invariants that tie the offer model to the allocator's prefetch registers,
as the proof of section 3 has for its own model.

The trace checks and the unit properties ran in the reduced and reduced_s3
top-level sets (``make test-top TB_SETS="reduced reduced_s3" TB_JOBS=2``),
and all 74 and 19 tests passed. Six tests of the full set (rand_s1,
err_peer_loss, flow_rds, cor_sf_all_pinned, reset_mid and wb_cross_snoop)
were run on their own and passed. The rest of the full and full_s3 sets was
not run.

8.6 Calibration
---------------

Each proof was calibrated with one known bug by ``make formal-cal``, as in
section 4, and the bounded-response proof with two. The bugs and the first
failing step are listed in the following table. C01 and C02 repeat B12 and
B10 against the new proofs. C02 and C05 were run against the proof by
induction of section 8.4.

====  ==============  =========================================  ====================  ====
ID    Unit            Fault                                      Caught by             Step
====  ==============  =========================================  ====================  ====
C01   rw_sf           Write merged into a pending write of       a_cons_alloc_ent      7
                      another way
C02   rw_vca          Request VC never marked starved            a_inv_req_wait        14
C03   rw_trk_bank     Peer-lost sweep picks from the mirrored    a_offer_vld (design)  6
                      pending map
C04   rw_dbuf_alloc   One-slot offers dropped after a cycle      a_cons_avail1         5
                      without allocation
C05   rw_vca          Snoop held until the data pops wrap round  a_inv_snp_wait        8
                      to its mark
====  ==============  =========================================  ====================  ====

C02 and C05 are caught first by invariants of section 8.4. On a copy of the
property module without the invariants, C02 fails a_live_head of the request
VC at step 14 and C05 that of the snoop VC at step 15, so the bound itself
sees both.

C03 is caught by the tracker bank's own check before a_cons_pl_order
fails, so the sweep order property has no bug of its own yet. B07 was also
tried against trk_cons and is caught first by the bank's a_offer_free.

``make formal-cal`` runs proofs only, so the trace checks were calibrated by
hand. Each bug was applied to a copy of the RTL, the reduced testbench was
built from the copy, and one test was run. The results are given in the
following table.

====================================  ==============  ====================  =======
Fault                                 Test            Caught by             Cycle
====================================  ==============  ====================  =======
Timeout events never raised           timeout_poison  a_live_trk            56,875
(rw_trk_bank)
Write of the lookup cycle not         rand_hot        a_alloc_ent (rw_sf)   126,095
forwarded (B11, rw_sf_wbuf)
Filter write sent to the next way     rand_hot        m_one_way (rw_sf)     43,205
(rw_pe_cmt)
====================================  ==============  ====================  =======

Both filter faults were run again with the filter's own property modules
left out of the build. The write to the next way is then caught by
a_trc_sf_readback at cycle 43,215. With B11 rand_hot passes, so that fault
does not reach the trace in this test and only the unit checks see it.

9. Top-level Tests of the Data Path and Release Timing
======================================================

The tests of this section hold the behaviour at the block's ports that the
data buffer grants, the link read data, the engine's fast release and the
filter's result stage must keep when their cycle timing changes. They run
in the top-level testbench (``make test-top``, or ``make test-top-one
T=<test>``) like every other test, so each is checked by the reference
model, the trace checks of section 8 and the unit properties, and a test
that hangs is ended by the testbench's watchdog. Expected values come from
the interface specification and the reference model.

9.1 Tests
---------

The tests are listed in the following table. A test named with the prefix
``s3_`` runs the same stimulus on the reduced three-socket build.

==========================  ============  ==================================================
Test                        Sets          Stimulus and check
==========================  ============  ==================================================
rand_dbuf_all_ways,         reduced,      Random traffic on lines folded onto 16 filter
s3_rand_dbuf_all_ways       reduced_s3    sets of each home, so that victims move dirty data
                                          beside reads, writebacks and snoop data, on a
                                          10-cycle link with a fast home. The fabric data
                                          channels and the link data VCs return their
                                          credits late, and the link takes flits with
                                          backpressure. The test counts the cycles in which
                                          a bridge moves data on all four data ports at once
                                          and fails below its stated minimum
stream_dbuf_both_ways,      reduced       Streams in both directions at once on a short
stream_dbuf_late_crd                      link, 40% of the lines written and a quarter of
                                          those written back at once, so that the lines
                                          kept overflow the filters and their victims carry
                                          dirty data. The second adds late credits on the
                                          fabric data channels and link data VCs and link
                                          backpressure. Both count the cycles with all four
                                          data ports busy as above
rand_sf_one_set,            reduced,      Random traffic on lines folded onto one filter set
s3_rand_sf_one_set          reduced_s3    of each home, read, written, evicted and snooped
                                          from both sides at a high rate
sf_set_both_sides           reduced       One full set in each bridge's filter, looked up
                                          back to back by link requests that each take a
                                          victim and by the home's snoops of the held lines,
                                          with writebacks and evictions of the set
latency_load,               all,          Single reads of socket 0, first alone and then
latency_load_jitter         reduced       while socket 1 streams reads of socket-0 lines
                                          through the data buffer of the same bridge. The
                                          first read is checked against the latency targets.
                                          The stream uses the fabric data input and the link
                                          data output of that bridge, so the loaded reads
                                          meet contention in the data buffer and the engine
                                          but none on their own ports
rel_ack_fab_next,           reduced,      A CompAck that releases an outbound tracker, met
rel_ack_fab_next_jitter,    reduced_s3    by the writeback of the same agent and by reads
s3_rel_ack_fab_next                       and writes of other agents of the same line, at
                                          offsets stepped by one cycle across the cycles in
                                          which the CompAck arrives
rel_ack_link_snoop,         reduced,      The same release met by a link snoop of the line,
rel_ack_link_snoop_jitter,  reduced_s3    with a home that answers in one cycle, at offsets
s3_rel_ack_link_snoop                     stepped by two cycles and with CompAcks delayed by
                                          up to 16 cycles. The case requires snoops that
                                          arrive before the CompAck and wait on the granted
                                          tracker
rel_tx_snoop_next,          reduced,      A release on transmission of an inbound tracker,
rel_tx_snoop_next_jitter,   reduced_s3    followed by the home's snoop of the line a few
s3_rel_tx_snoop_next                      cycles later and by the peer's writeback and read
rel_tx_link_next,           reduced,      As rel_tx_snoop_next on a 2-cycle link, so that
s3_rel_tx_link_next         reduced_s3    the peer's writeback and read arrive as early as
                                          the protocol allows
==========================  ============  ==================================================

The lines of the release cases are chosen so that they have the same home
on two and on three sockets. The ``_jitter`` variants draw CompAck and
fabric delays from their seed, so the offsets also vary by a few cycles
from one seed to the next.

9.2 Knobs
---------

The plusargs that these tests add to the testbench are given in the
following table.

==========================  ==================================================
Plusarg                     Meaning
==========================  ==================================================
``+fab_starve_mask=H``      Fabric transmit channels that ``+fab_starve`` may
                            starve, one bit a channel (8 for data alone), all
                            by default
``+link_starve_mask=H``     Link VCs whose credit returns ``+link_starve``
                            may starve, one bit a VC (8 for data alone), all
                            by default
``+expect_ports_busy=N``    Fewest cycles, summed over the bridges, in which a
                            bridge moves data on all four data ports at once
``+stream_store=P``         Percentage of streamed lines that are written
                            instead of read
``+stream_wb=P``            Percentage of the written lines that are written
                            back at once
``+probes=N``               Loaded reads of ``latency_load``, 40 by default
``+probe_gap=N``            Cycles from the completion of a loaded read to the
                            next, 37 by default
==========================  ==================================================

Case files also name lines d0 to d31, which share the filter set of x0 as
c0 to c31 share that of x1.

9.3 Results
-----------

Every test of the reduced two-socket list was run with the testbench of
these tests by the runner of ``make test-top`` (``TB_SETS=reduced``,
TB_JOBS 3), and 218 of 219 passed. The other is ``dr83_pin_overlap``, a
listed known failure. The reduced three-socket list passed 51 of 51 and
the full two-socket list 41 of 41 in the same way. In the 205 reduced
two-socket runs that are not of this section, a bridge moved data on all
four data ports in the same cycle in 18 cycles, spread over four tests.

The random lines were also run on 8 seeds each in both reduced sets
(``TB_SEEDS=8``), and the streams, ``latency_load_jitter`` and the three
``_jitter`` cases on seeds 1 to 5 or 6, and every run passed.
``rand_dbuf_all_ways`` and ``rand_sf_one_set`` were run once at full size,
as the seed sweep runs them there, and passed. The three-socket lines were
not run at full size. The figures of the new tests on the current design
are given in the following table.

=========================  ==========  =============================================
Test                       Set         Result
=========================  ==========  =============================================
rand_dbuf_all_ways         reduced     Passed, 66 cycles with all four data ports
                                       busy (38 to 74 over the seeds)
s3_rand_dbuf_all_ways      reduced_s3  Passed, 48 cycles (37 to 65 over the seeds)
stream_dbuf_both_ways      reduced     Passed, 206 cycles (156 to 181 on seeds 1 to
                                       5)
stream_dbuf_late_crd       reduced     Passed, 48 cycles (22 to 53 on seeds 1 to 5)
latency_load               reduced     Passed. Alone, 8 cycles outbound and 8
                                       inbound. Loaded, 24 reads, inbound 9 cycles at
                                       worst and 8.08 on average, outbound 9 and 8.08
latency_load               full        Passed. Alone, 8 and 8. Loaded, inbound 9 at
                                       worst and 8.08 on average, outbound 9 and 8.25
latency_load_jitter        reduced     Passed. Loaded inbound worst 9 cycles on four
                                       of seeds 1 to 5 and 8 on the fifth
rand_sf_one_set,           reduced,    Passed
s3_rand_sf_one_set         reduced_s3
sf_set_both_sides          reduced     Passed, 28 victim slots allocated
rel_ack_link_snoop and     reduced,    Passed, 1 to 5 link snoops keyed on the
its variants               reduced_s3  granted tracker in H_ACK for each of
                                       SnpShared and SnpUnique
Other release cases        reduced,    Passed
                           reduced_s3
=========================  ==========  =============================================

The latency figures are those of ``make test-top-one T=latency_load`` and,
for the full set, of the runner of ``make test-top`` with ``TB_SETS=full``.
The loaded reads that took 9 cycles were committed by the engine at the
same cycle after their link header as the others, so the extra cycle lies
between the commit and the fabric port, in the data buffer read or the
fabric output register. The interface specification gives its 8-cycle
target without contention only, so this is reported and not checked.
Every new test line of the reduced set runs in under 10 s, and every line of
the reduced three-socket set in under 60 s with three runs in parallel on a
loaded machine.
