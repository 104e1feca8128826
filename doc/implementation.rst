==========================================
Rockwood-CCB Implementation
==========================================

1. Flow
=======

The bridge is implemented with the stock OpenROAD flow for ASAP7. One flow
configuration (``syn/config.mk``) and one constraint file
(``syn/rw_ccb.sdc``) serve synthesis, layout and the gate-level checks.
Synthesis times the full size set before placement. Layout runs the reduced
size set (32 outbound and 32 inbound request trackers, a 4K-entry filter and
48 data buffer slots), selected with ``RW_SIZE=reduced``, which defines
``RW_REDUCED`` for the whole build.

Every RAM wrapper instance states its storage, and an array that is a macro
at full size is a macro at reduced size too (microarchitecture
specification, section 8). The reduced set is therefore the full design made
smaller, with 64 macros against 62 at full size. It synthesizes to 106,316
logic cells (``make synth-unit UNIT=rw_ccb RW_SIZE=reduced``, section 6).
By the estimate of section 6, drawn through the rw_csr and rw_cfl layouts,
the whole reduced block would need about 44 GB, far more than the 24 GB of
the build machine. The block is therefore laid out unit by unit from the same
configuration and constraints. ``make pnr`` still runs the whole block where
the memory is available.

The make targets are listed in the following table.

=============================  ==============================================
Target                         Function
=============================  ==============================================
``make pnr``                   Reduced top (rw_ccb) from synthesis to the
                               final report, then the sign-off report
``make pnr-unit UNIT=<name>``  One unit at the reduced size, same flow
``make pnr-units``             Every unit in turn, then ``make pnr-summary``
``make pnr-summary``           Sign-off figures, wall time and peak memory
                               of every unit in one table
``make gate``                  Synthesizes the reduced top and runs the two
                               gate-level checks of section 5
=============================  ==============================================

Every flow step leaves its result in ``build/pnr/<name>``, so a second call
resumes after the last finished step. ``PNR_STEP`` stops the flow after a
named step (``floorplan``, ``place``, ``cts``), and ``PNR_CORES`` sets the
threads (4 by default). The wall time and peak memory of the flow are written
to ``time.txt`` beside the flow log.

``make pnr-units`` lays out the units listed in ``PNR_UNITS`` one at a time,
smallest first, so that one flow holds the memory. A unit whose
``summary.txt`` exists has finished and is not run again, so a second call
resumes with the next unit, and a unit that stopped midway resumes after its
last finished step. A failing unit does not stop the others. The final table
fails when a unit has no summary, a summary or time record cannot be read,
or a unit fails its sign-off. A unit is laid out anew once its folder in
``build/pnr`` is removed, which is needed after any RTL or constraint change.

2. Flow Settings
================

The layout settings of the flow configuration are given in the following
table.

=====================  ===============================  ==============================
Setting                Value                            Note
=====================  ===============================  ==============================
Core utilization       40 %                             Square core
Placement density      0.55
Macro halo             2 um x 2 um                      Every fakeram7 and
                                                        fakeregfile macro, with its
                                                        LEF and Liberty files
Corners                WC, BC                           SS 0.63 V 100 C,
                                                        FF 0.77 V 0 C
Hold margin            10 ps                            Repaired at both corners
Setup margin           0 ps
Routing layers         M2 to M7
Don't-use cells        ``*x1p*``, ``*xp*``, ``SDF*``    ICG cells are allowed
=====================  ===============================  ==============================

The platform lists the integrated clock-gate cells among its don't-use
cells, so that synthesis never infers one. The conflict unit instantiates
ICGx1_ASAP7_75t_R by name through rw_cg, and the configuration restates the
list without ``ICG*`` so that the resizer and clock-tree synthesis can size
and buffer those gates.

3. Constraints
==============

The clock ``core_clk`` on ``i_clk`` has a period of 1,876 ps (533 MHz), a
setup uncertainty of 50 ps and a hold uncertainty of 20 ps. Jitter moves the
next edge and not the launching one, so hold keeps only a margin for skew
that the extracted tree does not show.

Every other port carries a separate maximum and minimum delay, given in the
following table. The flops beyond a port hang on the same clock tree as the
block's own, so the delays count from the clock at a flop of the block (the
first edge-triggered register, given as the reference pin) and not from the
ideal edge at ``i_clk``. Before clock-tree synthesis the two are the same.
Counted from the ideal edge, every input-to-flop path carried the whole
insertion delay of the tree as a hold requirement, about 120 ps in rw_csr and
150 ps in rw_vca, and the flow stopped in clock-tree synthesis at the
resizer's limit of hold buffers.

======================  ==================  ========  =================================
Ports                   Maximum             Minimum   Reason
======================  ==================  ========  =================================
Block inputs            560 ps              40 ps     About 30 % of the cycle outside
Block outputs           560 ps              40 ps     About 30 % of the cycle outside
Unit ports, unit runs   1,826 ps less the   40 ps     The unit on the far side keeps
                        port's own share              the rest (section 3.1)
======================  ==================  ========  =================================

A unit run keeps the block budget on the unit's ports that are ports of the
block (the fabric ports of rw_fab_if, the link ports of rw_lnk_if, APB,
``o_irq`` and ``i_lnk_up`` of rw_csr, and reset). Port paths are reported in
a path group of their own, apart from register paths.

The only exception is a false path from ``i_rst_n``. It applies only to the
netlist check of ``make synth``, because reset reaches thousands of flops
unbuffered before placement. Layout builds the reset tree and times reset
like any other input.

3.1 Port Shares of the Units
----------------------------

A path between two units has one cycle less the setup uncertainty
(1,826 ps). It is split into a share for the driving port and a share for the
receiving port, and each unit run sets the maximum delay of its port to
1,826 ps less the port's own share. The two shares of every pair add up to at
most 1,800 ps, and the remaining 26 ps are kept for the wire between the two
units. Two units that pass their own runs therefore also meet the path
between them, apart from that wire and the skew between their clock trees.
A path through a third unit in the same cycle (an input that reaches an
output without a flop) is met as well, because the run of the middle unit
times it against the delays of both of its ports.

The shares are held in ``syn/rw_budget.tcl``, which the constraint file
reads for every top other than rw_ccb. They were drawn from the reduced top
(``make synth-unit UNIT=rw_ccb RW_SIZE=reduced``) by the following rules.

* An output takes its slow-corner arrival before placement plus 150 ps for
  placement, rounded up to 10 ps. Where an input reaches the output in the
  same cycle, the arrival counts from the share of the unit driving that
  input.
* An input takes 1,800 ps less the largest share among its drivers, so the
  receiving unit keeps all that is left.
* The filter read address of rw_pe (``o_sf_rd_addr``) keeps a margin of
  10 ps instead of 150 ps. Behind its port the filter needs 1,029 ps before
  placement, most of it on one unbuffered address net to 16 macro pins,
  which placement buffers.
* The tracker kind register of the top level takes 300 ps on both sides.

The shares of each unit are given in the following table. The first two
columns give the share of most of the unit's ports, and the file lists the
others by name. The last column is the worst port path of each unit alone,
timed under its shares before placement from the same netlist, which
``make synth`` reports for the full size (section 6).

==========  ===========  ===========  =============  ==============  ===========================
Unit        Most         Most         Smallest       Largest         Worst port path before
            outputs      inputs       input share    output share    placement, reduced size
==========  ===========  ===========  =============  ==============  ===========================
rw_pe       280 ps       1,540 ps     630 ps         1,280 ps        +7.4 ps
rw_fab_if   280 ps       680 ps       250 ps         1,010 ps        +4.8 ps
rw_dbuf     250 ps       1,550 ps     520 ps         1,550 ps        +145.6 ps
rw_cfl      250 ps       1,550 ps     680 ps         470 ps          +72.3 ps
rw_lnk_if   250 ps       680 ps       400 ps         1,210 ps        +137.3 ps
rw_vca      280 ps       1,550 ps     590 ps         690 ps          +137.2 ps
rw_sf       820 ps       1,520 ps     670 ps         1,170 ps        -158.5 ps
rw_itrk     260 ps       1,520 ps     570 ps         440 ps          +149.7 ps
rw_otrk     260 ps       1,520 ps     570 ps         440 ps          +149.9 ps
rw_csr      260 ps       1,360 ps     720 ps         1,040 ps        +150.7 ps
==========  ===========  ===========  =============  ==============  ===========================

The tightest paths run through three units in one cycle. The almost-full
flags of rw_vca and rw_fab_if reach the filter address through the select
stage of rw_pe (+7.4 ps in rw_pe and -158.5 ps in rw_sf before placement),
and a data buffer read request of rw_fab_if returns as a grant from rw_dbuf
in the same cycle (+4.8 ps at ``i_dbr_gnt`` of rw_fab_if). Before placement
the whole block meets the first of these paths by 46.5 ps, so no split
leaves both rw_pe and rw_sf their margin, and rw_sf relies on the buffering
of its address net.

``make pnr-budget`` checks the split and fails with the paths that do not
fit. It reads the port connections of rw_ccb, traces every unit input back
through the top-level glue to the unit outputs, block ports and glue
registers that drive it, and checks that the two shares of each pair add up
to no more than the period less the setup uncertainty, both taken from the
constraint file. It also fails when a unit port has no share, when a port
of the block has a share other than the block budget or the reverse, and
when a port of a unit module is not connected in rw_ccb. ``make pnr``,
``make pnr-unit``, ``make pnr-units`` and ``make pnr-summary`` run it first.
A layout made before a change of the shares has to be laid out again, or
timed again with ``make pnr-retime`` (section 4).

4. Sign-off Report
==================

After the final step, ``syn/rw_pnr_report.tcl`` reads the router log, the
router DRC report, the final report and the routed database with its
extracted parasitics, and writes ``summary.txt``. A missing file, a missing
figure or a line that it cannot parse stops it with an error. The figures
and their limits are listed in the following table.

=============================  ========================================
Figure                         Pass
=============================  ========================================
Unrouted signal nets           0
Router DRC violations          0, and the DRC report lists as many
Setup slack, WC and BC         0 ps or more
Hold slack, WC and BC          0 ps or more
Logic cells and their area     Reported
Design area and utilization    Reported
Clock gates and gated pins     Reported
Macros                         Reported
=============================  ========================================

``make pnr-retime UNIT=<name>`` signs off a finished layout again under the
current constraints without running the flow. It copies the routed
database, the parasitics, the router log, the DRC report and the final
report of the layout (from ``PNR_FROM``, by default the unit's own work
folder) into ``build/pnr/<name>_retime`` and runs the same report with the
project's constraint file in place of the one the flow wrote. Placement,
clock tree and routing stay as they were built under the earlier
constraints, so a pass shows that the layout meets the new ones as it
stands, and a failure does not show what a new layout would reach.

5. Gate-level Checks
====================

``make gate`` synthesizes the reduced top in the work folder of
``make pnr`` and runs two checks on the netlist (``1_2_yosys.v``).

The reset check simulates the netlist in Icarus Verilog with the platform's
RVT cell models and the project's own macro models. Every flop and macro word
starts at X, and the data inputs are left open. Reset is held for 20 cycles
with every valid, credit and select input low and the link up. Every control
output (the credit outputs of the fabric receive channels, the valid outputs
of the fabric transmit channels and of the link, ``o_pready``,
``o_pslverr`` and ``o_irq``) must be 0 or 1 in the last reset cycle and in
each of the 200 cycles after it.

The top-level check builds the two-socket testbench in Verilator with both
bridges replaced by the netlist and runs the directed tests ``flow_rds``
(shared reads both ways) and ``flow_wb`` (write back and read) once for each
initial-value seed of ``GATE_SEEDS`` (1, 7 and 8). Every flop, clock-gate
latch and macro word starts from random values drawn from that seed, and the
stimulus is the same for every seed. A netlist has no trace port, so the
trace checks of the testbench are off in this build, and the count of
BackInv snoops held in the link queue, which reads the RTL by name, stays at
zero. Every check that works from the ports, including the reference model
and the port assertions, stays on.

Icarus runs the platform's UDP flop and clock-gate models. Verilator cannot
read UDP tables, so its build takes the flops from the flow's own ``dff.v``
and ``dv/gate/rw_gate_dffhqx4.sv``, and the clock gate from the project's
model. The cell models set a time precision of 10 ps, so the times printed
in this build count 10 ps steps. The first rising clock edge, at 5 ns, is
printed as 500.

6. Results
==========

The reduced top was synthesized with ``make synth-unit UNIT=rw_ccb
RW_SIZE=reduced``, which keeps the ten units as hierarchy. Its cells per
unit are given in the following table, with an estimate of each unit's
layout. The estimate is the straight line through the two layouts measured,
rw_csr (1,519 cells after synthesis, 20 min on 2 threads, 1.5 GB peak) and
rw_cfl (19,872 cells, 62 min on 4 threads, 9.0 GB peak), both described
below. It is not a measurement.

==========  ===========  ======  ==================  ====================
Unit        Logic cells  Macros  Layout time (est.)  Peak memory (est.)
==========  ===========  ======  ==================  ====================
rw_pe       18,051       8       58 min              8.3 GB
rw_fab_if   16,045       0       53 min              7.4 GB
rw_dbuf     14,458       6       50 min              6.8 GB
rw_cfl      13,438       2       47 min              6.4 GB
rw_lnk_if   12,722       8       46 min              6.1 GB
rw_vca      12,361       0       45 min              5.9 GB
rw_sf       9,682        32      39 min              4.8 GB
rw_itrk     4,162        4       26 min              2.6 GB
rw_otrk     3,464        4       24 min              2.3 GB
rw_csr      1,519        0       20 min (measured)   1.5 GB (measured)
Glue        414          0
Total       106,316      64      6.8 h in turn       44 GB as one block
==========  ===========  ======  ==================  ====================

That run reported -167.1 ps on the worst register path, from the lookup
entry register of rw_pe to the address of a filter macro. At the reduced
size each filter way is two fakeram7_128x64 macros, so one unbuffered
address net drives 16 macro pins, against 8 at full size, and that net alone
takes 531 ps before placement. Placement buffers such a net. The unit
layouts split the path at the ports of rw_pe and rw_sf and time each part
against its share (section 3.1).

At revision 4d2a1c3 the same target gives 96,802 logic cells and 64 macros,
and the worst register path meets timing by 46.5 ps. It runs from the
almost-full flag of rw_vca through the select stage of rw_pe to the address
of a filter macro. The shares of section 3.1 were drawn from this netlist.
``make synth`` (full size) gives 161,545 logic cells at the same revision,
and the whole block meets timing by 210.4 ps. It fails its own cell budgets
(rw_cfl, rw_itrk, rw_otrk, rw_pe and the total), which the shares do not
change.

Both targets also link every unit module of their netlist alone, time it
under its shares and report the worst port path of each unit, with the
worst path of every port in ``unit_ports.rpt``. This report does not fail
the target. Its figures for both sizes are given in the following table.

==========  ================================  ===========================
Unit        Worst port path, reduced size     Worst port path, full size
            (``make synth-unit UNIT=rw_ccb    (``make synth``)
            RW_SIZE=reduced``)
==========  ================================  ===========================
rw_pe       +7.4 ps                           -92.7 ps
rw_fab_if   +4.8 ps                           +27.5 ps
rw_dbuf     +145.6 ps                         +81.2 ps
rw_cfl      +72.3 ps                          -67.4 ps
rw_lnk_if   +137.3 ps                         +88.1 ps
rw_vca      +137.2 ps                         +34.3 ps
rw_sf       -158.5 ps                         +97.6 ps
rw_itrk     +149.7 ps                         -33.0 ps
rw_otrk     +149.9 ps                         +22.9 ps
rw_csr      +150.7 ps                         +138.2 ps
==========  ================================  ===========================

The layouts run at the reduced size, for which the shares were drawn. At
the full size the wider trackers and conflict lists need more behind their
ports than the reduced shares give (``i_frel_trk`` of rw_cfl and rw_itrk,
and the path from ``i_oq_afull`` to the pop outputs in rw_pe), so a unit
layout at the full size would need shares of its own.

Seven units have been laid out at the reduced size with ``make pnr-unit
UNIT=<name>``, on a machine shared with other builds, which lengthened
every run. rw_vca and rw_lnk_if were laid out with the port delays of
section 3 as they stood before the shares of section 3.1, 560 ps on every
unit port (4 threads), and rw_sf with the same constraints on 3 threads,
from the revision before its write buffer stopped keeping a flopped copy
of every forwarded way. rw_itrk was laid out with the same constraints on
2 threads, from the revision before the peer-lost sweep of its tracker
bank passed over entries with a received link header, a change of one
AND term per entry. rw_csr and rw_otrk were laid out one revision
earlier, with the port delays counted from a virtual clock that arrived
100 ps late and the same hold uncertainty (2 threads). Their RTL has not
changed since in a way that touches these units' logic, except that the
load rule of the table was added to rw_csr later and that the peer-lost
sweep change touches rw_otrk as it does rw_itrk. rw_fab_if was laid out
at revision 4d2a1c3 with the same constraints on 3 threads. All seven pass
every sign-off check under those constraints. rw_fab_if was then timed
again under the shares with ``make pnr-retime`` (the last four rows), and
the other six have not been. Their figures, as printed by the sign-off
report and the flow's time log, are given in the following table.

=====================================  ============  ============  ============  ============  ============  ============  ============
Figure                                 rw_csr        rw_otrk       rw_vca        rw_lnk_if     rw_sf         rw_itrk       rw_fab_if
=====================================  ============  ============  ============  ============  ============  ============  ============
Signal nets                            1,948         4,982         14,732        16,989        11,791        5,991         18,792
Unrouted nets                          0             0             0             0             0             0             0
Router DRC violations                  0             0             0             0             0             0             0
Logic cells after layout               1,764         4,559         14,451        15,655        10,468        5,565         17,848
Logic cell area                        235.9 um2     530.6 um2     1,920.4 um2   2,114.5 um2   1,363.9 um2   654.6 um2     2,613.4 um2
Utilization                            45.0 %        43.0 %        46.0 %        43.0 %        41.0 %        43.0 %        44.0 %
Macros                                 0             4             0             8             32            4             0
Worst setup slack, WC                  +336.5 ps     +532.5 ps     +289.8 ps     +151.9 ps     +9.3 ps       +378.9 ps     +414.9 ps
Worst setup slack, BC                  +542.0 ps     +881.9 ps     +586.6 ps     +423.2 ps     +512.2 ps     +865.5 ps     +556.2 ps
Worst hold slack, WC                   +19.4 ps      +24.0 ps      +25.6 ps      +16.3 ps      +78.2 ps      +51.2 ps      +15.4 ps
Worst hold slack, BC                   +32.9 ps      +12.2 ps      +6.0 ps       +7.6 ps       +15.3 ps      +5.6 ps       +18.4 ps
Flow wall time                         19 min 54 s   51 min 58 s   81 min 51 s   42 min 51 s   3 h 42 min    1 h 41 min    2 h 9 min
Peak memory                            1.5 GB        2.3 GB        5.3 GB        7.4 GB        10.8 GB       2.7 GB        6.2 GB
Revision                               Earlier       Earlier       Earlier       Earlier       Earlier       Earlier       4d2a1c3
Worst setup slack under shares, WC     Not timed     Not timed     Not timed     Not timed     Not timed     Not timed     -41.5 ps
Worst setup slack under shares, BC     Not timed     Not timed     Not timed     Not timed     Not timed     Not timed     +111.0 ps
Worst hold slack under shares, WC      Not timed     Not timed     Not timed     Not timed     Not timed     Not timed     +15.4 ps
Worst hold slack under shares, BC      Not timed     Not timed     Not timed     Not timed     Not timed     Not timed     +18.4 ps
=====================================  ============  ============  ============  ============  ============  ============  ============

Under the shares the routed rw_fab_if fails setup at WC by 41.5 ps, while
hold and the BC corner pass. Its worst paths end at the issue pointer and
credit flops of the transmit data channel (``u_tx_dat``), behind the data
buffer grant ``i_dbr_gnt``, whose share is 250 ps and which had 4.8 ps to
spare before placement (section 3.1). The layout was placed and routed for
560 ps on that port, so a new layout under the shares is needed to show
whether the flow closes these paths.

rw_csr was laid out again at revision 4d2a1c3 under the shares of
section 3.1 (``make pnr-unit UNIT=rw_csr``, 2 threads) and passes every
sign-off check. It has 2,048 signal nets, none unrouted, no router DRC
violation and 1,864 logic cells (250.3 um2, 45.0 % utilization). The worst
slacks are +24.3 ps setup and +32.3 ps hold at WC and +137.1 ps setup and
+25.6 ps hold at BC, against +336.5 ps setup at WC with 560 ps on every
port. The flow took 18 min 4 s with a peak memory of 1.6 GB. ``make
pnr-retime UNIT=rw_csr`` on this layout gives the same figures.

rw_otrk was laid out again at revision 7165256 under the shares of section
3.1 (``make pnr-unit UNIT=rw_otrk``, 2 threads), with the moved resend and
the response-arrived clear of its tracker bank, and passes every sign-off
check. It has 5,108 signal nets, none unrouted, no router DRC violation and
4,669 logic cells (543.1 um2, 43.0 % utilization). The worst slacks are
+69.5 ps setup and +54.2 ps hold at WC and +109.1 ps setup and +8.6 ps hold
at BC. The flow took 33 min 7 s with a peak memory of 2.6 GB. The tracker
offer change that followed this revision, one term per entry of the free
search, has not been laid out.

rw_cfl, rw_dbuf and rw_pe have not been laid out on their current
structure. At the wall times measured here, laying out every unit in turn
takes longer than the time the build machine was given for it.

The first try of the rw_csr layout, with the port delays against a clock of
zero latency and 50 ps of hold uncertainty, stopped in clock-tree synthesis.
Hold repair needed about 120 ps at 245 endpoints, most of them fed by input
ports, and reached the resizer's limit of buffers, which led to the
constraints of section 3.

rw_cfl was laid out at the reduced size on an earlier revision, the one that
merged the clock gates, with its 72 CAM entries behind rw_cg (the park
records were gated later and are not in it) and with the earlier constraints
(port delays against a clock of zero latency, 50 ps of hold uncertainty).
Its figures are given in the following table. The first group was printed by
the sign-off report of ``make pnr-unit UNIT=rw_cfl``, the second was read
from the flow logs of the same run.

=====================================  =====================  ===============================
Figure                                 Measured               Source
=====================================  =====================  ===============================
Signal nets                            22,722                 Sign-off report
Unrouted nets                          0                      Sign-off report
Router DRC violations                  0                      Sign-off report
Logic cells after layout               22,908                 Sign-off report
Logic cell area                        3,809.6 um2            Sign-off report
Clock gates (ICGx1_ASAP7_75t_R)        72                     Sign-off report
Worst setup slack, WC                  -9.7 ps                Sign-off report
Worst setup slack, BC                  +702.9 ps              Sign-off report
Worst hold slack, WC                   +69.6 ps               Sign-off report
Worst hold slack, BC                   +8.3 ps                Sign-off report
Logic cells after synthesis            19,872                 Flow log
Gated clock nets built by CTS          72, 40 flops each      Flow log
Hold buffers inserted after CTS        1,864                  Flow log
Detailed routing                       62 min on 4 threads,   Flow log
                                       9.0 GB peak
=====================================  =====================  ===============================

The clock tree was built through every gate, and hold is met at both
corners. Setup fails at WC by 9.7 ps (total negative slack 12.0 ps) on the
path from the input port ``i_cmp_addr[29]`` to the compare result flop
``grp_hit_r[4]``. The hold buffers sit mostly on paths from input ports into
the gated CAM entries. The minimum input delay of 40 ps is counted from an
ideal clock at the port, while the gated flops see the latency of the gate
and its tree, so the flow pads those paths, and the same buffers take the
setup margin of the compare path, which also carries 560 ps of input delay.
In the block the compare address comes from a flop of the engine's select
stage. The layout counts as the first attempt at this unit. Section 3 now
times the ports against a clock with the latency of a tree, and rw_cfl has
not been laid out again.

The gate-level checks gave the results in the following table. The cell
count was read from the synthesis report of the same run.

=====================================  ==============================  ============
Check                                  Result                          Make target
=====================================  ==============================  ============
Reduced top, logic cells               124,212 and 60 macros, with     ``make gate``
                                       112 clock gates
Reset from X, 13 control outputs       Pass                            ``make gate``
flow_rds and flow_wb, random start     Pass at seeds 1, 7 and 8        ``make gate``
flow_rds and flow_wb, zero start       Pass                            ``make gate``,
                                                                       by hand
=====================================  ==============================  ============

The zero start was run by hand on the binary of ``make gate`` with
``+verilator+rand+reset+0``. On the previous revision both tests failed from
random initial values (``flow_rds`` at seeds 1, 7 and 8, ``flow_wb`` at seed
1), with ``a_hdr_hold`` reported at 500. That time is the first rising clock
edge at 5 ns, not a time in the boot. The testbench drove the bridge resets
first at the following falling edge, so at that rising edge both netlists and
the port assertions saw the random power-up level of the reset. The
testbench now drives reset low from time zero, and both tests pass at the
three seeds. The RTL build showed the same edge through the address range
checks of the RAM wrappers, whose enables come from control flops that are
random until the first clock edge of reset. These checks are now disabled
while reset is asserted.
