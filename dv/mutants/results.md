# Mutant results

The table `mutants.tsv` lists deliberate test bugs. This page records the
runs of `make mutants` on the current RTL and what each row's result was. A
row that was not run on the current RTL says so.

## Run of the fabric, link and register shares

`make mutants MUT_ONLY="lnk csr fab"`, on the RTL of this commit, against the
directed top-level suite (`make test-top-directed`).

| Row | Unit | Result |
|---|---|---|
| M20 | fab | killed |
| M21 | fab | survived |
| M22 | fab | not finished when the run was stopped |
| M23 | fab | killed |
| M24 | lnk | killed |
| M25 | lnk | survived |
| M26 | lnk | survived |
| M27 | lnk | killed |
| M28 | csr | killed |
| M29 | csr | survived |
| M30 | csr | survived |

## Engine share, partial

`make mutants` on the RTL before the last timing change to rw_cfl, rw_dbuf
and rw_trk (rw_pe itself unchanged since), stopped after four rows.

| Row | Unit | Result |
|---|---|---|
| M01 | pe | killed |
| M02 | pe | survived |
| M03 | pe | killed |
| M04 | pe | survived |

## Not run on the current RTL

M05 to M19 and M31 to M33 (the rest of rw_pe, and rw_cfl, rw_trk, rw_sf and
rw_dbuf). An earlier run reported kills for some of them, but its copies
held a half-edited tracker bank that failed every test, so those results do
not count.

## Consequence

No unit's share is fully killed yet, so no share is in `.ci/run`. Every
survivor needs a new test or an equivalence proof, with at most two waived.
