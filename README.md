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
  through the APB window.
- RAM wrappers that tile arrays over 4,096 bits onto the ASAP7 fakeram7 and
  fakeregfile macros, with the project's own simulation models of them.
- The transition table as a human-readable source with its assembler.
- The C register header, checked against the RTL register package.
- A Verilator testbench with two sockets and two bridges back to back, and a
  three-socket build with six bridges (`RW_TB_S3`), with behavioral agents,
  homes and links, and a transaction-level reference model.

## Documents

| Document | Content |
|---|---|
| doc/interface.rst | Ports, messages, registers, reset and ordering rules |
| doc/protocol.rst | States, messages, flows and race rules |
| doc/microarchitecture.rst | Units, engine pipeline, table entry, budgets |
| doc/design_review.rst | Review findings and the tests that cover them |

## Running

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the full and reduced builds.
`make elab` elaborates the design in Yosys and fails on a latch, a
combinational loop, or an undriven or multiply driven net. `make test` runs
the table check, the register header check, the unit benches of rw_pe and
rw_cfl, the RAM wrapper tests and the top-level tests in both size sets.
CI (`.ci/run`) runs these and the mutants of the units listed there.

The following targets run outside CI.

| Target | What it does |
|---|---|
| `make model` | Runs the message-level protocol model on the table image with rumur, and rewrites the list of reached (state, event) pairs |
| `make model-pipe` | Runs the engine pipeline model with rumur |
| `make synth` | Synthesizes the full set for ASAP7 and times it at 533 MHz at the slow corner |
| `make eqy` | Proves the verification build with its trace port removed equivalent to the shipped build, for rw_pe and the top at the reduced size (microarchitecture section 10.3) |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` (deliberate test bugs) to a copy of the RTL and runs its test |
| `make table` | Assembles `table/rw_table.hex` and the model image `model/rw_table.m` from `table/rw_table.src` |
| `make regress` | Runs every random, hammer, reset and reload test on many seeds (`REGRESS_SEEDS`, `REGRESS_SEEDS_FULL`) in both size sets, two-socket and three-socket, and counts passes and failures per test |

## Measured results

The figures below were measured on the design in this repository. Each names
the make target that produced it. The synthesis figures are before placement,
with the RAM macros as black boxes.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Outbound request latency, fabric to link | 8 cycles | 10 cycles | `make test` (test `latency`) |
| Inbound response latency, link to fabric | 10 cycles | 8 cycles | `make test` (test `latency`) |
| Streaming remote reads, full set, 200-cycle round trip, 20-cycle home | 95.8% of the data lane | 90% | `make test` (test `stream`) |
| Streaming beyond filter capacity, reduced set | 13.6% of the data lane | measured only | `make test` (test `stream_beyond`) |
| Worst completion, all agents on one line, reduced set | 1,910 cycles | 47,072 cycles (protocol bound) | `make test` (test `hammer`) |
| Logic area, full set, macros excluded | 373,068 cells | 150,000 cells | `make synth` |
| Worst setup slack, slow corner, 533 MHz | -701 ps | 0 ps | `make synth` |

The cells per unit from the same run are given below.

| Unit | Cells |
|---|---|
| rw_cfl | 123,488 |
| rw_fab_if | 83,501 |
| rw_vca | 45,056 |
| rw_lnk_if | 30,358 |
| rw_dbuf | 26,755 |
| rw_pe | 20,886 |
| rw_itrk | 16,904 |
| rw_otrk | 14,297 |
| rw_sf | 9,819 |
| rw_csr | 1,601 |

`make pnr` has not been run. The reduced size set is meant for it.

## Known issues

Each line gives a failing test, a missed target or a missing feature, with its
reason. Failing tests stay in the suite and are listed in
`dv/tb/known_failures.txt` and `dv/unit/known_failures.txt`, so they run on
every build without failing it.

- Random traffic (`rand_*`, `hdr_full_rate`, `hammer`, `reset_*`, `reload`)
  still shows stale reads, a broken single writer or an invalid row. The
  directed flows pass. The table relies on two engine rules that the RTL does
  not follow yet: at a release the lock passes to a snoop parked on the holder
  before any waiting request, and no new event is taken for a line whose holder
  has a wake pending. This cause was found by reading, not confirmed by a run.
- On three sockets the fabric snoop queues of three bridges can wait on each
  other: each holds snoops waiting for a snoop-to-peer entry, whose
  broadcasts wait behind the same kind of snoop in the next socket's other
  bridge. This hang was seen with `s3_rand_cycle` before the link model's
  header and data skew was merged. Since then that seed first fails on a
  stale read.
- On three sockets a table reload never reaches quiesce step 3 (`s3_reload`).
  A link snoop, admitted in every step, is broadcast on its fabric and
  reaches the socket's other bridge, which has stopped fabric snoops, so the
  broadcast is never answered and ALL_IDLE is never reported.
- An O grant from the home for a peer RdShared on a line that the filter
  shows shared is passed on as S, so the dirty data is lost
  (`s3_owned_grant_shared`, and `s3_rand_hot`).
- A local snoop of a line whose peer writeback waits at the home behind the
  snoop's own transaction is parked until the WrGo, which never comes
  (`race_peer_wb_snoop`). This is a hang.
- Inbound response latency is 10 cycles against 8, after two attempts
  (13 cycles at first). The second data flit trails its header by two
  cycles, and the header waits for it.
- Logic area is 373,068 cells against 150,000. Flop FIFOs (no enable flop in
  ASAP7) and the conflict unit's retry-queue pointers dominate.
- Setup slack at 533 MHz is -701 ps before placement, after one attempt
  (-1,128 ps at first). The worst paths run from a fabric queue head through
  the engine's select stage into the CAM compare and the filter address.
- The engine pipeline model (`make model-pipe`) does not yet have the run
  parks and the waits behind an idle holder of the current lookup rules.
- Unit tests `cfl.cam_same_cycle`, `cfl.wake_parked` and `pe.frel_interlock`
  expect behavior that the specification has since changed.
- Mutants: the survivors and the rows not yet run are listed in
  `dv/mutants/results.md`.
- `make eqy` proves rw_pe and the top only. The other nine units are black
  boxes, because the flat design does not partition within the run time.
- Not built yet: formal proofs, coverage collection, and `make pnr`.
