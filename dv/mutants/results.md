# Mutant results

The table `mutants.tsv` holds the deliberate test bugs, one RTL line each,
with the test that kills it. `make mutants` applies each row to a copy of
the tree, builds that copy once and runs the row's test there. The
unmutated tree runs every named test once as the baseline, and only a
failure that the baseline does not show kills a row. Rows that no test can
kill are listed with their reason in `waivers.tsv` (at most two).

## 1. Runs

Every run below used `scripts/rw_mutrun.sh` on one to three jobs, on a
machine shared with other builds (load 14 to 18 on 8 cores), so their
times are no guide to CI. The runs are listed in the following table, each
with the main revision whose RTL it ran on. The RTL of rw_csr, rw_sf and
rw_trk is the same at 6083c15 and 86beaf5.

| Run | RTL of main | Rows | Result | Time |
|---|---|---|---|---|
| A | 6083c15 | csr, cfl, sf and trk shares | 12 killed, M33 survived (waived) | 1,694 s on 3 jobs |
| B | 6083c15 | M04 against `pe.frel_own` | killed | 205 s on 1 job |
| C | 79eb7ee | M01, M02, M04, M05, M06 | all killed | stopped after M06 |
| D1 | 86beaf5 | csr share and M31 | 4 killed | 612 s on 1 job |
| D2 | 86beaf5 | trk and sf shares | 5 killed, M33 survived (waived) | 1,040 s on 2 jobs |
| D3 | 86beaf5 | M07, M08, M10 | 3 killed | 414 s on 1 job |

In run C, M05 and M06 were stopped once a test of the directed suite had
killed them, and the rest of the suite was not run on them. M34 to M37
were started on 86beaf5 and stopped before their baseline had built, to
leave the jobs to runs D1 to D3, so they have not run.

## 2. Results by row

The last result of every live row is given in the following table.

| Row | Unit | Class | Killed by | Run | Result |
|---|---|---|---|---|---|
| M01 | pe | control | `flow_rds` (rw_cfl assertion a_target_other) | C | killed |
| M02 | pe | control | `mut_victim_clean` (rw_cfl assertion a_wait_once) | C | killed |
| M04 | pe | data | `pe.frel_own` | B, C | killed |
| M05 | pe | data | `flow_clu` (stale read) | C | killed |
| M06 | pe | data | `sf_evict_upgrade` (line missing from the filter) | C | killed |
| M07 | cfl | control | `cfl.wake_pops` | A, D3 | killed |
| M08 | cfl | control | `cfl.cam_hit` | A, D3 | killed |
| M10 | cfl | data | `cfl.cam_hit` | A, D3 | killed |
| M11 | trk | control | `flow_rds` (rw_trk_bank assertion) | A, D2 | killed |
| M12 | trk | control | `mut_timeout_once` (no requester completed with an error) | A, D2 | killed |
| M13 | trk | data | `mut_timeout_once` (second timeout 5 cycles after the first) | A, D2 | killed |
| M16 | sf | data | `flow_rds` (filter read returns a stale way) | A, D2 | killed |
| M20, M23, M38, M39 | fab | | | | not run in these runs |
| M24 to M27 | lnk | | | | not run in these runs |
| M28 | csr | control | `csr.window` | A, D1 | killed |
| M29 | csr | data | `csr.reset_access` | A, D1 | killed |
| M30 | csr | data | `csr.window` (read data of a refused write) | A, D1 | killed |
| M31 | cfl | data | `cfl.cam_hit` | A, D1 | killed |
| M32 | sf | control | `trk_full_snoops` (rw_sf_wbuf assertion a_fwd_one) | A, D2 | killed |
| M33 | sf | data | none, directed suite passes | A, D2 | survived, waived |
| M34 | pe | control | | | not run |
| M35 to M37 | dbuf | | | | not run |

M33 is waived. Its result flag is set only in the first cycle after reset,
when the engine has no lookup in flight and ignores it, and its one lasting
effect is the start of the victim pointer after a reset that follows
traffic, which the specification leaves open.

## 3. Tests added for survivors

The survivors of earlier runs were killed by the following tests, each
checking a rule of the specification.

| Test | Rule | Kills |
|---|---|---|
| `csr.window` | A refused access reads zero, and TBL_ADDR is unchanged by a refused high write (Interface, Registers and Transition Table) | M28, M30 |
| `csr.reset_access` | No port accepts a transfer while reset is asserted, and the table RAM keeps its contents (Interface, Reset) | M29 |
| `pe.frel_own` | A release fires only when no event from lookup to commit names its tracker (Microarchitecture, Fast Release) | M04 |
| `mut_victim_clean` | SF_VICDONE wakes the entries parked on the tracker (Microarchitecture, Filter operations) | M02 |
| `mut_timeout_once` | An expired home-side tracker completes its requester with an error and the late answer frees it (Protocol, Timeouts) | M12, M13 |

## 4. Rows that left the table

The following rows left the table because their line is gone. They stay in
`mutants.tsv` as comments, so their ids are never drawn again.

| Row | Unit | Reason |
|---|---|---|
| M03 | pe | The message unit was rewritten and its text is found three times nearby |
| M17, M18, M19 | dbuf | rw_dbuf_rd.sv, rw_dbuf.sv and rw_dbuf_wq.sv were rewritten |
| M21, M22 | fab | rw_line_reader.sv was removed and the line of rw_fab_if.sv is gone |

M34 (pe) and M35 to M37 (dbuf) were drawn in their place with
`scripts/rw_mutdraw.py`, and M38 and M39 (fab) with the fabric rewrite.

## 5. CI

A unit's share joins CI once all its rows are killed or waived and its own
tests pass. CI runs the register, conflict, filter and tracker shares
(`make mutants MUT_ONLY="csr sf trk cfl"`). The engine share is left out
until M34 has run, and the fabric, link and data buffer shares until their
rows have run on the current RTL.

## 6. Rows followed after the engine changes

The engine changes to rw_cfl and rw_pe moved the lines of M02, M04 to M08
and M34. `scripts/rw_mutdraw.py` followed them to their new lines, and
`make mutants MUT_ONLY="M07 M08"` on that RTL killed both.
