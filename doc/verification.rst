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
counts in the following table. Every value derived from them is computed as in the design package.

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

The results of ``make formal`` on two jobs are given in the following table.
PDR and k-induction results hold for every cycle. The bounded proof holds
for the stated number of cycles from reset.

==================  ===================================  ==============  ====
Task                Unit and size                        Method          s
==================  ===================================  ==============  ====
fifo/port3          rw_port_fifo, DEPTH 3                PDR             1
fifo/port6          rw_port_fifo, DEPTH 6                PDR             5
fifo/head4          rw_head_fifo, DEPTH 4                PDR             2
fifo/head6          rw_head_fifo, DEPTH 6                PDR             6
port_credit/depth4  rw_port_credit, DEPTH 4, FREE_W 1    PDR             1
port_credit/        rw_port_credit, DEPTH 4, FREE_W 2    PDR             1
depth4_free2
port_credit/        rw_port_credit, DEPTH 8, FREE_W 2    PDR             1
depth8_free2
trk_bank/otrk       rw_trk_bank, BASE 0, 4 trackers      PDR             2
trk_bank/itrk       rw_trk_bank, BASE 4, 4 + 1 + 1       PDR             2
dbuf_alloc/slots6   rw_dbuf_alloc, 6 slots, 4 free       k-induction,    127
                    ports                                depth 2
vca/small           rw_vca, proof size set               Bounded,        84
                                                         depth 16
sf/sets4            rw_sf, proof size set                Bounded,        20
                                                         depth 8
==================  ===================================  ==============  ====

The slot allocator closes by induction only with invariants that tie the
model to the free map, the prefetched slots, the pending frees and the class
counts. They name design registers, so they are compiled for the proof
alone.

The VC arbiter proof is bounded. PDR did not finish in five minutes, and
k-induction fails because the model's queue counts and the snoop marks
stored in the queues are not tied to the design. Depth 16 covers the deepest
known bug below (step 14). Data headers are numbered modulo 32, so a mark
that aliases after 32 data headers lies beyond this depth.

The filter proof is bounded at depth 8, which leaves four cycles of traffic
after reset and the sweep. Each further step costs minutes, so the proof
covers forwarding from the write of the lookup cycle and from the write
buffer, and reads from the way RAMs after one drain. Bug B12 below needs a
deeper trace and is missed.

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
B12   rw_sf           Write merged into a pending write of       Missed at depth 8
                      another way
B13   rw_sf           Way RAM not enabled for a lookup           a_hit                   6
====  ==============  =========================================  ======================  ====

5. Running
==========

``make formal`` runs every task and prints one line a task. An undecided
proof, a tool error or a time-out is a failure. A task that fails on the
current RTL is listed with its reason in the known-failures file of the
formal folder, so it is reported as known and does not fail the target.
No proof task is listed at present, and bug B12 is listed as a miss. The whole run takes about four minutes. ``make formal-cal`` reports a
listed miss in the same way.

6. Open Items
=============

The following are not proved yet.

* The snoop filter (rw_sf) beyond depth 8, with its RAMs as free memories.
* The protocol engine (rw_pe) against one row class of the table, with the
  table as a constrained memory and the data buffer cut.
* Consistency checks on the trace port, such as tracker IDs retiring without
  gaps.
* An unbounded proof of rw_vca, and liveness under fairness assumptions in
  place of the bounded progress counters above.
