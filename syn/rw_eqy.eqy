# =============================================================================
# rw_eqy.eqy
# Trace build against shipped build, reduced size
# =============================================================================

# Only the top level and the engine read RW_TRACE, so the units other than
# rw_pe are black boxes on both sides. rw_pe is kept whole, because the
# verification build adds its trace record and trace ports.

[gold]
read_slang --keep-hierarchy -D RW_REDUCED -D SYNTHESIS --top rw_ccb -f rtl/rw_ccb.f -f rtl/ram_models.f
hierarchy -check -top rw_ccb
blackbox fakeram7_* fakeregfile_*
blackbox rw_fab_if$* rw_lnk_if$* rw_vca$* rw_otrk$* rw_itrk$* rw_cfl$* rw_sf$* rw_dbuf$* rw_csr$*
hierarchy -top rw_ccb
proc
flatten
chformal -remove

# Box pins become ports so each box is a cut on both sides
expose -evert rw_ccb/c:*
hierarchy -top rw_ccb -purge_lib

[gate]
read_slang --keep-hierarchy -D RW_REDUCED -D SYNTHESIS --top rw_ccb -f rtl/rw_ccb_trace.f -f rtl/ram_models.f
hierarchy -check -top rw_ccb
blackbox fakeram7_* fakeregfile_*
blackbox rw_fab_if$* rw_lnk_if$* rw_vca$* rw_otrk$* rw_itrk$* rw_cfl$* rw_sf$* rw_dbuf$* rw_csr$*

# Trace outputs have no shipped counterpart. rw_trc drives nothing else, so it
# goes with them, and the engine's trace record is left without a load.
delete -port rw_ccb/o_trc_vld rw_ccb/o_trc
delete rw_ccb/u_trc

hierarchy -top rw_ccb
proc
flatten
chformal -remove

# Box pins become ports so each box is a cut on both sides
expose -evert rw_ccb/c:*
hierarchy -top rw_ccb -purge_lib

# An input port of a unit inside the engine is an alias of the net that
# drives it. The two sides can name such a net after different aliases,
# and a matched alias would then cut the net on one side only, so the input
# ports of the stages are left out of the match.
[match *]
gold-nomatch u_pe.*.i_*
gate-nomatch u_pe.*.i_*

# One partition per engine stage rather than one per bit
[collect *]
group /[^.]*/
group /u_(fab_if|lnk_if|vca|otrk|itrk|cfl|sf|dbuf|csr)\..*/
group /u_pe\.[^.]*/
group /u_pe\.u_sel\..*/
group /u_pe\.u_lkp\..*/
group /u_pe\.u_exe\..*/
group /u_pe\.u_cmt\..*/
group /u_pe\.u_rel\..*/
group /u_pe\.u_tbl\..*/

# The sat strategy passed a planted output fault here, so only pdr is used
[strategy pdr]
use sby
engine abc pdr
timeout 900
