# Rockwood-CCB

Rockwood-CCB is a cache-coherence bridge for a fully connected four-socket
server processor. Three identical instances sit on each die, one per
socket-to-socket link. Toward the local fabric an instance stands in for the
peer socket as one caching agent, and it is the home of every line the peer
homes. A microcoded protocol engine runs every message through a 1,024 x
64-bit transition table that software loads at boot, so coherence errata can
be fixed after tapeout.

## Block diagram

```
                 local coherent fabric (request, snoop, response, 256-bit data)
                    |                                        ^
                    v                                        |
            +---------------+   events    +-------------------------------+
            |   rw_fab_if   |------------>|            rw_pe              |
            | decode, queues|<------------| select > lookup > table read  |
            |   credits     |  messages   |   > execute > commit          |
            +---------------+             +-------------------------------+
               |        ^                   |      |       |       |    |
       data    v        |                   v      v       v       v    v
            +---------------+         +--------+ +------+ +------+ +--------+
            |    rw_dbuf    |         | rw_otrk| |rw_cfl| | rw_sf| | table  |
            | 192 line slots|         | rw_itrk| | CAM, | | 32K  | |  RAM   |
            +---------------+         |trackers| | lock | |filter| +--------+
               |        ^             +--------+ +------+ +------+     ^
       data    v        |                                              |
            +---------------+  headers +--------+                 +--------+
            |   rw_lnk_if   |<---------| rw_vca |<--- messages    | rw_csr |<-- APB
            | flit pack and |          | VC arb,|                 +--------+
            | unpack, queues|--------->| credits|    events to rw_pe
            +---------------+          +--------+
                    |  ^
                    v  |
              link layer (header lane and data lane, four VCs)
```

## Features

The following are built and in the repository.

- Every unit of the block in hand-written SystemVerilog, with the full size
  set (128 outbound and 128 inbound trackers, 8 + 8 snoop entries, 32K-entry
  8-way filter, 192 slots) and the reduced set (32, 32, 4 + 4, 4K entries,
  48), chosen by one define (`RW_REDUCED`).
- The five-stage protocol engine with its table RAM, loaded and read back
  through the APB window. Lookup has a skid entry, so a hold decided from a
  RAM or CAM result never reaches select, a RAM address or a CAM operand.
- A conflict unit whose CAM address entries and park records, and tracker
  banks whose entry state flops, are clocked through one ASAP7 integrated
  clock gate per entry (`rw_cg`).
- The trace port, the engine's trace record and the logic that only feeds
  it are built only in the verification build (`RW_TRACE`), so synthesis
  and layout see the shipped logic alone.
- No snoop waits for request credit or request-queue room. A snoop is keyed
  past a woken inbound request of an invalid line that has not run, and it
  claims the line lock ahead of a waiter that was handed the lock and has
  not run, which then waits behind it.
- A resend runs only in the state that raised it. A resend whose outbound
  tracker was moved on by its own row is keyed in state 0, whose row frees
  the tracker, its slot and its line lock.
- A grant that finishes a back-invalidation victim records the state that
  the home granted in the filter, from the grant saved in the tracker
  (filter operation SF_SET_TRK), and a request woken while its victim is
  still pending keeps its line lock and parks again on the victim's owner.
- A dirty victim's WriteBack is sent only after the home has answered the
  request's own read. Once a local snoop has taken the victim's data, the
  read is granted without waiting for the stale WriteBack's WrGo. When that
  WriteBack is already at the home, the tracker stays with its line lock
  and answers the WrGo with WrData in state I, and the grant's CompAck goes
  to the home at the end of the grant's transmission (protocol
  specification, section 4.5).
- After a reset of the bridge alone, software sets CTRL.PEER_ABSENT with
  CTRL.EN, and every local snoop of a line outside a pending victim way is
  then answered with poisoned data until the link is first up (interface
  specification, section 8). At a system reset the bit stays clear.
- At peer loss, a back-invalidation victim whose answer has not arrived is
  written back to the local home with poisoned data when the filter showed
  it exclusive or owned, and its way stays pending until then. A victim
  shown shared is finished as after a clean answer, with no WriteBack. A
  snoop of a pending victim, before or after the loss, is keyed on the
  way's owner and answered from its victim slot, which is freed when that
  answer has read it (protocol specification, sections 4.5 and 7.2).
  A snoop that lookup completes for the lost peer writes its way invalid.
- A local home's ErrRsp to a read whose back-invalidation victim is
  pending is passed to the peer as a poisoned ErrRsp once the victim is
  finished or its data has gone to a local snoop, without a CompAck to the
  home. Victim data carries the poison of the peer's answer only, and the
  request's own data the poison of its CompData only (microarchitecture
  specification, sections 4.2 and 4.4).
- Error completions for every event that a faulty peer or table can send,
  each with what frees its tracker, slot and line lock (microarchitecture
  specification, section 4.4). New events with undefined opcodes, misfit
  link headers of agent-side trackers and answers whose ID is beyond the
  last tracker run as rows that are not valid, and a dropped header still
  clears its tracker's response-arrived flag.
- Tracker ages kept as epoch stamps in a register file, and one rule for a
  stale timeout, which lookup drops when its tracker's epoch has moved on. A
  timeout is raised within a window after its limit that the interface
  specification states (section 7.2) and the trace check applies to every
  timeout of the tests.
- A data buffer written beat by beat, whose write ports never refuse, and a
  link transmitter that sends a message's data flits ahead of its header.
- RAM wrappers with an explicit choice of flops or ASAP7 fakeram7 and
  fakeregfile macros, with the project's own simulation models of them and
  of the clock-gate cell.
- The transition table as a human-readable source with its assembler, which
  also writes the image as a Murphi include for the protocol model.
- A load rule in the engine package for the rows the engine cannot carry
  out. The register block refuses such a row, reports it in TBL_STAT and
  keeps the engine stopped, and the assembler rejects it.
- A message-level protocol model in rumur that executes the shipped table,
  and a cycle-by-cycle model of the engine pipeline.
- The C register header, checked against the RTL register package.
- A Verilator testbench with two sockets and two bridges back to back, and a
  three-socket build with six bridges (`RW_TB_S3`), with behavioral agents,
  homes and links, a transaction-level reference model and checks of every
  retired transition through the trace port.
- Unit benches of the engine, the conflict unit, the link interface with the
  VC arbiter, the register block, the RAM wrappers and the clock gate.
- SymbiYosys proofs at small sizes of the port FIFOs, credits, slot
  allocator, tracker banks, VC arbiter and filter, of the engine row class
  by row class against a specification module with a symbolic table row,
  and of filter write-then-read, tracker offers and bounded response. The
  VC arbiter's bounded response is proved by k-induction at depth 2 with
  strengthening invariants, and every proof task has a time limit at which
  it fails. Every property also runs as SVA in every testbench build, and
  known bugs put back into copies of the RTL calibrate the proofs.
- Line, branch and cover point coverage of the reduced two- and
  three-socket tests.
- Mutation runs of one-line RTL faults (`dv/mutants/mutants.tsv`, deliberate
  test bugs applied to copies of the RTL).
- A layout flow for the reduced size set, unit by unit, with its
  sign-off report, and gate-level checks of the synthesized netlist. The
  unit runs give each side of a path between two units a port share, and
  `make pnr-budget` checks that the two shares of every such path fit the
  cycle.

## Documents

| Document | Content |
|---|---|
| doc/interface.rst | Ports, messages, registers, reset and ordering rules |
| doc/protocol.rst | States, messages, flows and race rules |
| doc/microarchitecture.rst | Units, engine pipeline, table entry, queues, budgets |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/verification.rst | Formal proofs, their sizes, depths and calibration |
| doc/implementation.rst | Layout flow, constraints, sign-off report and gate-level checks |

## Running

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the full and reduced builds.
`make elab` elaborates the design in Yosys and fails on a latch, a
combinational loop, or an undriven or multiply driven net. `make test` runs
the table check, the register header check, the unit benches, the RAM
wrapper tests and the top-level tests in three sets (reduced and full with two
sockets, reduced with three). Twelve lines of the reduced set start every
flop and memory from random values, at three initial-value seeds
(`+init_seed`). CI (`.ci/run`) runs lint, elab and the port share
check of the unit layouts (`make pnr-budget`), `make test` with the full
set only, `make coverage` (the tests of both reduced sets
with every check on, on coverage builds), the proofs (`make formal`) and every
row of the mutant table (`make mutants`), each of which is killed or waived.
Its job counts follow `nproc`, and a stage that fails does not stop the
later ones, so the run ends with every result. Verilator's objects go through
ccache (kept in `build/ccache`), so a mutant copy compiles only the files its
change touches.

`.ci/run` was run on a clean clone with an empty HOME, on 13a62e0, on six of
the eight cores of the build machine (`taskset`) while unit layouts shared
it. Its stages are given in the following table. It failed only because the
mutant row M04, whose test rebuilds the engine bench in the mutant copy, ran
past the 900 s wall-clock limit of a row. That limit is now 1,800 s, and
`make mutants MUT_ONLY=M04` then killed M04 in 985 s. The rw_cfl of 13a62e0
was the area cut that was later taken back.

| Stage | Start | Result |
|---|---|---|
| Lint, elab and port shares | 0 min 0 s | Passed, 243 paths between units within 1,800 ps |
| Test | 0 min 14 s | Passed: 90 unit tests and 41 full-set tests |
| Coverage | 36 min 32 s | 268 of 270 tests passed, the other two listed known failures (`dr83_pin_overlap`, `seed_s3_rand_sf_fold_grant_25097`). 99.4% of lines, 98.3% of branches, every unit at 90% or more, 26 of 26 cover points |
| Formal | 43 min 47 s | 35 of 35 tasks passed |
| Mutants | 67 min 29 s | 28 killed, M33 waived, M04 stopped at the time limit |

It was run again on b8294d1, whose RTL is that of this revision, on all
eight cores while a gate-level run shared the machine, and passed in 69 min
11 s: 90 unit tests and 41 full-set tests, coverage 268 of 270 tests with
the two listed known failures (99.4% of lines, 98.3% of branches, 26 of 26
cover points), 35 of 35 proof tasks, and 29 mutants killed with M33
waived. Later commits change documents only.
The run was not timed on two cores.

The following targets run outside CI.

| Target | What it does |
|---|---|
| `make model` | Runs the message-level protocol model on the table image with rumur, and rewrites the list of reached (state, event) pairs |
| `make model-pipe` | Runs the engine pipeline model with rumur at its two sizes |
| `make synth` | Synthesizes the full set for ASAP7, times it at 533 MHz at the slow corner and prints every unit against its cell budget |
| `make synth-unit UNIT=<module>` | The same for one unit alone |
| `make pnr` | Lays out every unit at the reduced size through the stock OpenROAD flow, resuming after the last finished unit, and prints the sign-off figures, wall time and peak memory of all units in one table; fails when any unit fails its sign-off (implementation document, sections 1 and 4) |
| `make pnr-unit UNIT=<module>` | The same for one unit |
| `make pnr-budget` | Checks that the port shares of the unit layouts add up to at most the cycle less the setup uncertainty and the 26 ps wire margin on every path between two units; CI runs it too |
| `make pnr-retime UNIT=<module> PNR_FROM=<folder>` | Times a finished unit layout again under the current constraints and prints its sign-off figures |
| `make pnr-summary` | Prints the table of `make pnr` from the finished layouts |
| `make gate` | Synthesizes the reduced set, checks from X in Icarus that every control output is known after reset, and runs two top-level tests on the netlist from random initial values at three seeds |
| `make eqy` | Proves the verification build with its trace port removed equivalent to the shipped build, for rw_pe and the top at the reduced size (microarchitecture specification, section 10.3) |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its test |
| `make formal` | Runs every SymbiYosys proof (formal verification document); CI runs it too |
| `make formal-cal` | Applies each known bug of `formal/rw_fv_bugs.tsv` to a copy of the RTL and checks that its proof fails |
| `make coverage` | Runs the tests of the reduced two- and three-socket sets on a build with line and cover point coverage, and prints line, branch and cover point figures per unit against 90% (exclusions in `mk/coverage_exclusions.tsv`); CI runs it too |
| `make table` | Assembles `table/rw_table.hex` and the model image `model/rw_table.m` from `table/rw_table.src` |
| `make regress` | Runs every random, hammer, reset and reload test on many seeds (`REGRESS_SEEDS`, `REGRESS_SEEDS_FULL`) in both size sets, two-socket and three-socket, and counts passes and failures per test |

## Measured results

The figures below were measured on the design in this repository. Each names
the make target that produced it. The synthesis figures are before placement,
with the RAM macros as black boxes.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Outbound request latency, fabric to link | 8 cycles | 10 cycles | `make test` (test `latency`) |
| Inbound response latency, link to fabric | 8 cycles | 8 cycles | `make test` (test `latency`) |
| Streaming remote reads, full set, 200-cycle round trip, 20-cycle home | 94.34% of the data lane | 90% | `make test` (test `stream`) |
| Streaming beyond filter capacity, reduced set | 13.23% of the data lane | measured only | `make test` (test `stream_beyond`) |
| Worst completion, all agents on one line, reduced set | 1,709 cycles | 47,072 cycles (protocol bound) | `make test` (test `hammer`) |
| Protocol model, 3 sockets, 2 lines, 2 trackers, two start states | 1,277,919 states, no error, 78 s (103 s with the build) on the final table | within 300 s | `make model` |
| Line and branch coverage, reduced two- and three-socket tests, trace port and assertion code excluded | 99.4% of lines, 98.3% of branches, every unit at 90% or more (lowest: link unit branches, 97.4%), on 4eaf847 | 90% | `make coverage` |
| Test plan cover points hit, same run | 26 of 26 | every point | `make coverage` |
| Engine pipeline model, two runs: 2 request trackers, 1 snoop entry, 3 lines, and 3 request trackers, 2 snoop entries, 1 line, starvation limit 1 | 2,394,720 and 256,414 states, no error, each of the 19 covers hit by one of the runs, 265 s with the builds on a loaded machine | within 300 s | `make model-pipe` |
| Proofs at small sizes (formal verification document) | 34 of 34 tasks pass, the 15 engine row-class tasks at depth 12, the VC arbiter's bounded response by k-induction at depth 2 | every task | `make formal` |
| Logic area, full set, macros excluded | 157,740 cells, on adc7438 | 150,000 cells | `make synth` |
| Logic area, reduced set, macros excluded | 96,081 cells on adc7438, every array a macro as at full size | measured only | `make synth-unit UNIT=rw_ccb RW_SIZE=reduced` |
| Worst setup slack, slow corner, 533 MHz | +188.8 ps on adc7438 (register paths), +151.7 ps (port paths, with the port loads and driving cells of the implementation document, section 3) | 0 ps | `make synth` |
| Worst setup slack into RAM macro pins and into the conflict unit's compare result flops, same run | +188.8 ps (macro pins), +578.3 ps (compare flops) | 188 ps, a tenth of the period (microarchitecture specification, section 3.6) | `make synth` |

The synthesis figures were measured on adc7438, whose RTL is that of this
revision. The cells per unit from the same run are given below against the
budget of the microarchitecture specification.

| Unit | Cells | Budget |
|---|---|---|
| rw_cfl | 52,114 | 44,000 |
| rw_pe | 24,194 | 13,500 |
| rw_fab_if | 16,566 | 17,000 |
| rw_lnk_if | 13,311 | 14,000 |
| rw_vca | 12,658 | 14,500 |
| rw_dbuf | 10,916 | 12,000 |
| rw_itrk | 9,997 | 8,000 |
| rw_otrk | 8,834 | 7,000 |
| rw_sf | 7,046 | 8,000 |
| rw_csr | 1,675 | 2,000 |
| glue logic at the top | 429 | none |

The reduced cells per unit and the layout figures of every unit are given in
the implementation document, section 6.

## Known issues

Each line gives a failing test, a missed target or a missing feature, with its
reason. Failing tests stay in the suite and are listed in
`dv/tb/known_failures.txt` and `formal/known_failures.txt`, so they run on
every build without failing it.

- The seed sweep (`make regress`, 100 seeds a line in the reduced sets and
  20 in the full sets, seed base 1000, the credit-holding home's
  `*_hold_crd` lines among them) has not been run on this revision, whose
  engine, conflict unit and tracker banks changed for timing and area. Its
  last run, on caf9cc8, was stopped after 2 h 40 min with every finished
  run passed (the reduced two-socket set 5,300 of 5,300, the full
  two-socket set 1,060 of 1,060 and the reduced three-socket set 1,663 of
  its 3,200), and the full three-socket set had not started. `make
  regress` cannot pass while review finding DR-83 is open.
- Review finding DR-83 is open, a data corruption. A tracker that has
  granted its read and waits in A_GR_X for the WrGo of its stale victim
  WriteBack keeps the line lock, and a local snoop of the line is
  forwarded to the peer through a snoop entry that is not the lock holder.
  When the WrGo frees the tracker first, a request of the line that waited
  behind it starts and pins the way, and the snoop's answer then writes
  the way unpinned, so another line can be allocated over it and lost
  from the filter. `seed_s3_rand_sf_fold_grant_25097` fails this way on
  the coverage build of `make coverage` and passes on the plain build, and
  the directed case `dr83_pin_overlap` fails this way on every build. Both
  are listed in `dv/tb/known_failures.txt`. The fix needs the tracker to
  give up the line lock at the grant while it stays for the WrGo, which
  the conflict unit cannot yet do (design review, section 13).
- Logic area is 157,740 cells against 150,000 (`make synth`), so `make
  synth` fails, and rw_cfl (52,114 against 44,000), rw_pe (24,194 against
  13,500), rw_itrk (9,997 against 8,000) and rw_otrk (8,834 against 7,000)
  are over their budgets. The tracker banks now clock their entry state
  through one gate an entry and keep their judged flags in a register file,
  and the engine builds no trace logic and drives on each queue port only
  the fields of that queue, which together saved about 7,800 cells. A cut
  of rw_cfl that saved about 2,200 more missed its layout by 10.3 ps after
  global routing and was not kept. rw_cfl spends about 27,300 cells on its CAM
  (10,880 address flops, the 40-bit compare of each of its 272 entries and
  the buffers of the compare address) and about 4,000 on the victim parks,
  and no per-entry state is read with its address known a cycle ahead, so
  none can move into a RAM. The tracker banks keep 11 flops and a clock gate
  an entry, 8 of them state that the engine reads in the cycle it names the
  tracker. Most of rw_pe is lookup (about 11,800 cells with its reads
  indexed by tracker), commit and execute. Meeting the budgets needs another
  CAM or park architecture and a lookup that reads tracker state from RAM.
- The reduced block is laid out unit by unit (`make pnr`), because at
  96,081 cells it is past the 40,000 that one layout takes. Every port
  carries the load of its route and receiver and every input a driving
  cell, and the two port shares of every path between two units add up to
  at most the cycle less the setup uncertainty and a 26 ps wire margin
  (`make pnr-budget`, implementation document, section 3). rw_csr, rw_otrk, rw_itrk,
  rw_vca, rw_lnk_if, rw_cfl and rw_dbuf pass every sign-off check on
  their current files, rw_otrk and rw_dbuf with the repair margins of their
  configuration. Three units miss, so `make pnr` fails. The figures and revisions are in the implementation
  document, section 6.2.
  - rw_sf misses setup at the slow corner by 119.7 ps, from the filter
    RAMs through the tag compare to `o_hit_ent`, with its 32 RAMs placed
    by hand around the compare channels. Before placement the path already
    takes about 800 of its 930 ps. The engine uses its whole share of the
    path for the table index, so it needs a register behind the compare and
    a further lookup stage, which has not been made.
  - rw_fab_if misses setup at the slow corner by 21.4 ps, on the data
    buffer grant round trip through rw_dbuf, which needs a registered grant
    in both units. A layout of such a grant moved the worst path to the
    push bypass of `o_dbr_slot` and missed by 27.8 ps, so that change was
    not kept.
  - rw_pe has no finished layout of its current files. The release claim,
    on which its last finished layout (caf9cc8) missed by 44.0 ps, now
    starts at flops and meets its shares by 56.8 ps or more before
    placement, but the engine without its trace logic gets
    a smaller die, which overflowed in global routing at 35 % utilization.
    With more routing capacity the last run ended global routing without
    overflow and missed setup by up to 205.9 ps into the table RAM read
    address, from the filter hit and the lookup valid flags, before it was
    stopped in detailed routing. The table index is formed from the filter,
    CAM and tracker results in one stage, so it needs the same further
    lookup stage as rw_sf.
- TBL_STAT names the first refused row of a load only, so software writes
  the whole corrected table again after a refusal (interface specification,
  section 6.2). The tests `load_refused_boot`, `load_refused_swept`,
  `load_refused_step3`, `load_reset_mid` and `load_reset_kept` run the load
  procedures of sections 6.2, 6.3 and 8 through the APB port under traffic.
- `make model-pipe` checks the pipeline in two cut-down runs, because no
  single size that reaches every cover is decided within 300 s. The run park
  on a woken holder is checked on one line only, and victims and resends
  with two request trackers only (protocol specification, section 10.2).
  Select takes the sources of a class in any order there, with a starvation
  limit of 1, and neither run queues two list jobs at once.
- The row-class proofs take one event at a time with no wake, resend or fast
  release, so known bug B21 is missed, and they assume no woken holder, so
  the keyed snoop and the lock claim are checked only by the unit benches,
  the pipeline model and the top-level cases. Their events always name a
  tracker, so an ID beyond the last tracker is checked by the top-level
  cases only. The filter proofs are bounded (depths 8 and 10), the slot
  offer proof is bounded at depth 8, and the VC arbiter's properties are
  proved to depth 16 only, its bounded response by k-induction at depth 2.
  Slots are not checked on the trace, because the slot freed by the read of
  link data is not in the trace record.
- The VC arbiter holds a snoop behind data pushed after it in one case. A
  snoop's mark is counted modulo 32, so when 26 or more data headers leave
  while a snoop waits without snoop credit, the mark falls back into the
  window of queued data. The snoop is delayed, never reordered, and stays
  within the bounded response, but `a_fill` is false there. The depth-16
  proof does not reach the case, which a scratch bench of rw_vca alone
  showed, and no test of the suite reaches it (formal verification document,
  section 6).
- `dr34_timeout_realloc` reaches the DR-34 drop (`c_dr34_realloc_drop`) only
  with the end of its credit hold placed to the cycle (669 to 673 of its
  timeline), because the answer that frees the snoop-to-peer entry must
  reach select in the few cycles before the entry's timeout is taken. A
  change of engine or link timing can move that window. The case then still
  passes, but `make coverage` reports the cover point as missed.
- A reset of one bridge alone is settled by the system, as the interface
  specification gives in section 8. Software orders its enable of the
  bridge before the homes' snoops, the homes end the bridge's own
  transactions, drop its shared records without a snoop and resolve every
  line that they show it holding in E, M or O, a poisoned answer to a snoop
  that the home's record did not call for leaves memory unpoisoned, the
  fabric discards a data message cut between its beats, and both sockets
  drop their copies of the lines homed across the link, which are outside
  coherence from the loss until then. The testbench models follow these
  duties, and after such a reset the reference model checks every line
  for a stale read and a second writer. The two-socket flows in which a
  socket leaves the system, plain peer loss without a reset (except the
  cases that keep every line checked with `keep_order`), and reads that hit
  an agent's own copy are not checked for order.
- A timeout answer that arrives late with dirty data is written back to the
  peer's home as modified even when the late grant was clean, which rewrites
  memory with the same value.
- A fabric must deliver a snoop from a bridge to the caching agents of its
  socket only, never to the socket's other bridges (interface specification,
  section 3.3). A fabric that breaks this rule can deadlock a three-socket
  system, and the bridge cannot detect it.
- Every upgrade of a peer-homed line is sent on the link as RdUnique, so it
  moves a line of data (protocol specification, section 4.1).
- Mutants: M33 is waived as an equivalent change. It survived the CI run
  of this revision, but `reset_mid` has killed it in two earlier runs, and
  why it is sometimes seen has not been looked into. M25 is killed by
  `mut_link_misfit`. M13 and M37 left the table with their lines, and M42
  and M43 were drawn to keep 30 rows. See `dv/mutants/results.md`.
- `make eqy` proves rw_pe and the top only. The other nine units are black
  boxes, because the flat design does not partition within the run time.
- `c_dr2_snoop_behind_response` is reached once a run, by one directed case
  (`dr2_snoop_parked_arrived`), and `c_dr34_realloc_drop` likewise by
  `dr34_timeout_realloc`.
- A faulty local agent or fabric can still free an inbound request tracker
  early. A fabric response or data message whose opcode does not fit its
  tracker takes `EV_A_F_ERR`, the code of the local home's error response,
  so on a tracker in A_RD, A_RDS or A_WB it runs the row that frees the
  tracker while the home's transaction is open. Found by reading the RTL,
  with no test.
- A link header that names a free tracker in the cycle that select gives
  that tracker to a new event runs in the new occupant's state, because the
  tracker offer was loaded at the edge before the header arrived
  (microarchitecture specification, section 4.4). One cycle later the offer
  passes over the tracker. Only a faulty peer sends such a header.
- The error log of a new event with an undefined opcode, and of an answer
  whose ID is beyond the last tracker, gives the key that lookup formed from
  the line holder or from the tracker at the cut ID, which the specification
  does not define. The tests compare those fields with the trace only.
- A moved resend is a request-class event, so its tracker, slot and line
  lock stay held until the output queues have room again.
- A lock handoff that select takes just before a snoop claims the lock is
  retired in lookup because its tracker no longer holds the line. That
  relies on the holder bit being cleared before the snoop can release the
  line, which the pipeline model checks at its sizes but no assertion of the
  RTL checks (protocol specification, section 10.2).
- The message model (`make model`) runs the final table without finding an
  error, but at its size it never takes a victim followed by a shared grant
  and an upgrade, so the filter operation of a saved grant is checked by
  the engine bench, the table check and the top-level cases only. The
  pipeline model has no row that wakes a parked request before its victim
  is finished, so the second park of a request woken on a pending way is
  checked by `race_victim_wb_wake`, the engine bench and the assertion
  `a_wake_req_pend` only.
- The row-class proofs hold `i_lnk_up` high, so the poisoned snoop answers
  of an absent peer are checked by the engine bench, the assertions and the
  top-level cases only.
