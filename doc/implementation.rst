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
smaller, with 64 macros against 62 at full size. It synthesizes to 98,610
logic cells (``make synth-unit UNIT=rw_ccb RW_SIZE=reduced``, section 6).
The reduced block is past the 40,000 cells that one layout takes, so it is
laid out unit by unit from the same configuration and constraints. Every
unit port is timed against its share of the path to the next unit (section
3), and ``make pnr-budget`` checks that the two shares of every path between
two units fit the cycle. The glue of the top level (the engine enable, the tracker kind register
and the multiplexers of the tracker entry read and of the timeout) is timed
through the shares of the units around it (section 3.1).

The make targets are listed in the following table.

=============================  ==============================================
Target                         Function
=============================  ==============================================
``make pnr``                   Every unit of ``PNR_UNITS`` from synthesis to
                               the sign-off report, then ``make pnr-summary``
``make pnr-unit UNIT=<name>``  One unit at the reduced size, same flow
``make pnr-summary``           Sign-off figures, wall time and peak memory
                               of every unit in one table
``make gate``                  Synthesizes the reduced top and runs the two
                               gate-level checks of section 5
=============================  ==============================================

Every flow step leaves its result in ``build/pnr/<name>``, so a second call
resumes after the last finished step. ``PNR_STEP`` stops ``make pnr-unit``
after a named step (``floorplan``, ``place``, ``cts``), and ``PNR_CORES``
sets the threads of one flow (4 by default). The wall time and peak memory
of the flow are written to ``time.txt`` beside the flow log.

``make pnr`` lays out the ten units, smallest first. Under ``make -j`` the
units run side by side, and the peak memory of section 6.2 sets how many
fit the machine. A unit's ``summary.txt`` stands while no file of the RTL
list, the constraints or the flow configuration is newer, so a second call
resumes with the units left, and a unit that stopped midway resumes after
its last finished step. A unit whose summary is older than a source is laid
out afresh. A failing unit does not stop the others. The target fails when
a unit has no summary, a summary or time record cannot be read, or a unit
fails its sign-off.

2. Flow Settings
================

The layout settings of the flow configuration are given in the following
table.

=====================  ===============================  ==============================
Setting                Value                            Note
=====================  ===============================  ==============================
Core utilization       40 %                             Square core, 30 % for rw_pe
Placement density      0.55
Macro halo             2 um x 2 um                      Every fakeram7 and
                                                        fakeregfile macro, with its
                                                        LEF and Liberty files
Corners                WC, BC                           SS 0.63 V 100 C,
                                                        FF 0.77 V 0 C
Hold margin            10 ps                            Repaired at both corners,
                                                        25 ps for rw_lnk_if, 30 ps
                                                        for rw_dbuf
Setup margin           0 ps                             20 ps for rw_lnk_if,
                                                        rw_dbuf, rw_otrk and
                                                        rw_csr
Routing layers         M2 to M7
Global routing layer   25 %                             12 % for rw_pe
adjustment
Don't-use cells        ``*x1p*``, ``*xp*``, ``SDF*``    ICG cells are allowed
=====================  ===============================  ==============================

The platform lists the integrated clock-gate cells among its don't-use
cells, so that synthesis never infers one. The conflict unit and the
tracker entries instantiate ICGx1_ASAP7_75t_R by name through rw_cg, and
the configuration restates the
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

Every output drives a load and every input except the clock is driven
through a buffer, in the block run and in the unit runs alike, so the unit
on each side of a path between two units carries its own driver's delay
into the route and the receiver. The figures are given in the following
table.

=====================  ======================  ====================================
Figure                 Value                   Source
=====================  ======================  ====================================
Receiver pin           0.53 fF                 Flop data pin, slow corner
Route                  50 um                   About half the side of a larger unit
Wire capacitance       0.173 fF/um             Platform signal wire
Output load            9.18 fF                 Receiver pin and route
Input driving cell     BUFx2_ASAP7_75t_R       Also on reset
=====================  ======================  ====================================

The larger unit dies of section 6 are 70 to 100 um on a side, and a port
lies about half a side from the port it faces on the adjacent unit, which
gives the 50 um route. Block ports take the same figures. Reset is driven by
the same cell, because placement buffers every input port and builds the
reset tree inside the block, so the driver outside sees one buffer.
Synthesis maps the logic with the flow's own driver and load figures for
every cut (BUFx2_ASAP7_75t_R and 3.9 fF), so the netlist that ``make
synth`` times is not yet sized for the port load, and the resizer of the
layout sizes the port drivers.

The only exception is a false path from ``i_rst_n``. It applies only to the
netlist check of ``make synth``, because reset reaches thousands of flops
unbuffered before placement. Layout builds the reset tree and times reset
like any other input.

3.1 Port Shares of the Units
----------------------------

A path between two units has one cycle less the setup uncertainty
(1,826 ps). It is split into a share for the driving port and a share for the
receiving port, and each unit run sets the maximum delay of its port to
1,826 ps less the port's own share. A wire margin of 26 ps is kept out of
every pair, so the two shares add up to at most 1,800 ps. The driving unit's
run already times its driver into the route and receiver load of section 3,
and the receiving unit's run times its input behind a buffer, so the margin
covers the resistance of the route, which a lumped load leaves out. Two
units that pass their own runs therefore also meet the path between them,
apart from the skew between their clock trees. A path through a third unit
in the same cycle (an input that reaches an output without a flop) is met as
well, because the run of the middle unit times it against the delays of
both of its ports.

The shares are held in ``syn/rw_budget.tcl``, which the constraint file
reads for every top other than rw_ccb. They were drawn by the following
rules from the reduced top at revision 4d2a1c3 (``make synth-unit
UNIT=rw_ccb RW_SIZE=reduced``), before the port loads, except the last two,
which were set under the loads.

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
* The moved flag of the request wake port of rw_cfl
  (``o_wake_req_moved``), added after the shares were drawn, is read from
  a register through a tracker multiplexer. It takes 670 ps, its arrival
  with the port load plus 150 ps, and rw_pe keeps 1,130 ps behind it, of
  which it needs about 80 ps.
* The read data of rw_dbuf (``o_fr_data``, ``o_lr_data``) takes 600 ps from
  its layout, where the macro read reaches the port at about 545 ps against
  400 ps before placement. rw_fab_if and rw_lnk_if keep 1,200 ps behind it
  and register it within about 80 ps.

The shares of each unit are given in the following table. The first two
columns give the share of most of the unit's ports, and the file lists the
others by name. The last column is the worst port path of each unit alone,
timed under its shares and the port loads of section 3 before placement,
from the reduced top at 24afff6, which ``make synth`` reports for the full
size (section 6). That netlist is not sized for the port loads.

==========  ===========  ===========  =============  ==============  ===========================
Unit        Most         Most         Smallest       Largest         Worst port path before
            outputs      inputs       input share    output share    placement, reduced size
==========  ===========  ===========  =============  ==============  ===========================
rw_pe       280 ps       1,540 ps     630 ps         1,280 ps        +66.3 ps
rw_fab_if   280 ps       680 ps       250 ps         1,010 ps        +18.2 ps
rw_dbuf     250 ps       1,550 ps     520 ps         1,550 ps        +50.2 ps
rw_cfl      250 ps       1,550 ps     680 ps         670 ps          +39.8 ps
rw_lnk_if   250 ps       680 ps       400 ps         1,210 ps        -95.7 ps
rw_vca      280 ps       1,550 ps     590 ps         690 ps          +94.6 ps
rw_sf       820 ps       1,520 ps     670 ps         1,170 ps        -163.7 ps
rw_itrk     260 ps       1,520 ps     570 ps         440 ps          +25.5 ps
rw_otrk     260 ps       1,520 ps     570 ps         440 ps          +24.6 ps
rw_csr      260 ps       1,360 ps     720 ps         1,040 ps        +71.9 ps
==========  ===========  ===========  =============  ==============  ===========================

The tightest paths run through three units in one cycle. The almost-full
flags of rw_vca and rw_fab_if reach the filter address through the select
stage of rw_pe (+84.3 ps at ``o_sf_rd_addr`` of rw_pe and -163.7 ps in rw_sf
before placement), and a data buffer read request of rw_fab_if returns as a
grant from rw_dbuf in the same cycle (+7.6 ps at ``o_dbr_vld`` and +18.9 ps
at ``i_dbr_gnt`` of rw_fab_if, +64.4 ps at ``o_fr_gnt`` of rw_dbuf). rw_sf
relies on the buffering of its address net, which drives 16 macro pins. The worst path of rw_lnk_if runs from a flop to the
snoop event output, whose driver the netlist has not sized for the load.

``make pnr-budget`` checks the split and fails with the paths that do not
fit. It reads the port connections of rw_ccb, traces every unit input back
through the top-level glue to the unit outputs, block ports and glue
registers that drive it, and checks that the two shares of each pair add up
to no more than the period less the setup uncertainty and the wire margin
(1,800 ps). The period and the uncertainty are taken from the constraint
file, and the margin from the budget file, where it is kept next to the
shares. The check fails when the margin is missing, when a unit port has
no share, when a port of the block has a share other than the block budget
or the reverse, and when a port of a unit module is not connected in
rw_ccb. ``make pnr``, ``make pnr-unit`` and ``make pnr-summary`` run it
first.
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

``make gate`` synthesizes the reduced top in its own layout work folder
(``build/pnr/rw_ccb``) and runs two checks on the netlist
(``1_2_yosys.v``).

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

6.1 Synthesis
-------------

``make synth`` was run at adc7438, whose RTL is that of this revision. It
gives 157,740 logic cells and 65 macros at the full size, against the
budget of 150,000 cells. The whole block meets timing by 151.7 ps (188.8 ps
on register paths), the macro pins by 188.8 ps and the compare flops of the
conflict unit by 578.3 ps, both at or above the margin of 188 ps. The
target fails on the cell budgets of rw_cfl, rw_pe, rw_itrk and rw_otrk and
on the total. The reduced top was synthesized at the same revision with
``make synth-unit UNIT=rw_ccb RW_SIZE=reduced``. It gives 96,081 logic
cells and 66 macros, and its worst register path meets timing by 131.7 ps,
from the quiesce step register of rw_csr through the select stage of rw_pe
to the address of a filter macro. The unit layouts split that path at the
ports of rw_pe and rw_sf (section 3.1). The cells per unit of both runs are
given in the following table.

==========  ===================  ===============  ===================  =========
Unit        Logic cells,         Macros,          Logic cells,         Budget
            reduced size         reduced size     full size
==========  ===================  ===============  ===================  =========
rw_cfl      14,208               2                52,114               44,000
rw_pe       18,046               8                24,194               13,500
rw_fab_if   16,079               0                16,566               17,000
rw_lnk_if   12,871               8                13,311               14,000
rw_vca      12,472               0                12,658               14,500
rw_dbuf     6,387                6                10,916               12,000
rw_itrk     3,302                5                9,997                8,000
rw_otrk     2,774                5                8,834                7,000
rw_sf       7,792                32               7,046                8,000
rw_csr      1,729                0                1,675                2,000
Glue        421                  0                429
Total       96,081               66               157,740              150,000
==========  ===================  ===============  ===================  =========

Logically equal netlists differ by a few hundred cells and by tens of
picoseconds on their worst paths from one synthesis run to the next, so the
figures of a unit that did not change can move between runs (the macro pin
class measured +281.3 ps in a run of the same engine and filter). Both
targets also link every unit module of their netlist alone, time it under
its shares and the port loads, and report the worst port path of each
unit, with the worst path of every port in ``unit_ports.rpt``. This report
does not fail the target. The shares were drawn for the reduced size, at
which the units are laid out, and at the full size the wider trackers and
conflict lists need more behind some of their ports. The full-size figures
of the same run are given in the following table.

==========  ===========================  ==================================
Unit        Worst port path, full size   Path
==========  ===========================  ==================================
rw_lnk_if   -95.7 ps                     Flop to ``o_snp_evt``
rw_pe       -57.3 ps                     ``i_park_rdy`` to
                                         ``o_trk_frel_trk``
rw_cfl      -43.8 ps                     Wake register to
                                         ``o_wake_req_moved``
rw_vca      -30.2 ps                     ``i_pk_rdy`` to a credit count
rw_fab_if   +13.8 ps                     ``i_dbr_gnt`` to the issue count
rw_csr      +30.9 ps                     ``i_pwdata`` to ``o_tbl_we``
rw_itrk     +31.6 ps                     Stamp file to ``o_rd_epoch``
rw_dbuf     +46.5 ps                     ``i_fr_vld`` to ``o_fr_gnt``
rw_otrk     +57.3 ps                     ``i_arr_trk`` to the avail flag
rw_sf       +64.9 ps                     Write buffer valid to ``o_rd_rdy``
==========  ===========================  ==================================

6.2 Unit Layouts
----------------

The units are laid out at the reduced size with ``make pnr`` (or ``make
pnr-unit``) on 2 threads, under the constraints of section 3, on a machine
shared with other builds, so the wall times are long. The figures of the
layout of each unit on its current files are given in the following table.
The revision is the one laid out, and the unit's own files, the shared
packages and the constraints of that revision are those of this revision
unless the note says otherwise. Cells are logic cells after layout.

=========  ========  ========  =========  ========  =========  ========  ====  ==========  =======  ======
Unit       Revision  Cells     WC setup   WC hold   BC setup   BC hold   DRC   Wall time   Memory   Result
=========  ========  ========  =========  ========  =========  ========  ====  ==========  =======  ======
rw_csr     b3fc47e   1,869     +49.2 ps   +38.2 ps  +122.4 ps  +29.1 ps  0     10 min      1.7 GB   pass
rw_otrk    37c2654   4,408     +12.0 ps   +41.2 ps  +72.1 ps   +7.7 ps   0     34 min      2.8 GB   pass
rw_itrk    490d2fd   5,243     +3.9 ps    +51.4 ps  +56.3 ps   +5.9 ps   0     43 min      2.7 GB   pass
rw_sf      7fddd27   9,829     -119.7 ps  +50.2 ps  +129.7 ps  +28.7 ps  0     1 h 1 min   9.1 GB   fail
rw_vca     b3fc47e   12,533    +34.5 ps   +50.1 ps  +184.1 ps  +30.8 ps  0     1 h 7 min   4.3 GB   pass
rw_lnk_if  caf9cc8   15,919    +12.9 ps   +27.1 ps  +137.0 ps  +21.2 ps  0     52 min      6.1 GB   pass
rw_cfl     551667d   15,571    +3.1 ps    +49.5 ps  +137.2 ps  +15.1 ps  0     1 h 20 min  6.4 GB   pass
rw_dbuf    b2e34e4   9,879     +2.9 ps    +20.1 ps  +157.8 ps  +14.8 ps  0     3 h 18 min  12.0 GB  pass
rw_fab_if  866b8c8   17,776    -21.4 ps   +9.0 ps   +108.8 ps  +12.5 ps  0     31 min      6.2 GB   fail
rw_pe      314f523   stopped   -205.9 ps  -         -          -         -     -           -        fail
=========  ========  ========  =========  ========  =========  ========  ====  ==========  =======  ======

Every layout routes every net. rw_otrk was laid out on 37c2654 with the
setup repair margin of this revision (section 2), and rw_itrk on 490d2fd,
whose tracker files are those of this revision. rw_dbuf was laid out on the files of b2e34e4 with the repair
margins of this revision (section 2); its unit files and packages did not
change after it. rw_cfl, rw_lnk_if, rw_sf and rw_fab_if have not changed
since their layouts, apart from shared package types that they do not use.

rw_sf misses setup at WC on 89 endpoints, from the filter RAM group
farthest from the ports through the tag compare and the hit-way select to
``o_hit_ent``, whose share is 930 ps, and by up to 69.4 ps from the write
buffer's entry flops to ``o_alloc_way`` and ``o_alloc_ent``. Its 32 RAMs
are placed by hand (``syn/rw_sf_macros.tcl``) in eight groups of four, one
group a way, each around a channel where the read data pins of its RAMs
meet and its compare is placed, on a die drawn around the array with the
lookup ports at the central column (``syn/rw_sf_pins.tcl``). Placed by the
macro placer over a 40 % die, the same RTL missed by 277.6 ps. Before
placement, with ideal wires and sized cells, the path from the RAM clock to
``o_hit_ent`` takes about 800 ps of the 930 ps, which leaves about 130 ps
for some 150 um of route from the farthest group. The engine uses its whole
share of the path for the table index, so the path needs a register behind
the compare and a further lookup stage in the engine, which has not been
made.

rw_fab_if misses setup at WC on the path from the data buffer grant
``i_dbr_gnt`` to the issue pointer and credit flops of the fabric data
transmit (``u_tx_dat``). rw_dbuf forms the grant in the same cycle from the
read request of rw_fab_if, so the round trip crosses both units and their
shares of it fill the cycle. The path needs a registered grant, which
changes the cycle behaviour of both units and has not been made.

rw_pe has no finished layout on its current files. The engine at 314f523
takes the tracker of an armed CompAck for fast release from a register and
applies the release claim after the class arbitration of select, so that
the path from the fabric response code through the claim to
``o_cfl_frel_trk``, on which the layout of caf9cc8 missed setup at WC by
44.0 ps, starts at flops. It synthesizes at the reduced size with its worst
port path at +26.9 ps before placement. Drawn at 35 % utilization, its die
overflowed in global routing at a layer adjustment of 12 % (413 overflows,
most on M6). Drawn at 30 %, the paths between its ports missed their shares
by 116.3 ps after global routing. At 35 % with a layer adjustment of 5 % and
100 rip-up iterations (section 2) global routing ends without overflow, but
after repair setup at WC misses by up to 205.9 ps into the read address of
the table RAM macros, from the filter hit input ``i_sf_hit`` and from the
valid flags of the lookup entries, and by 135.3 ps from the table write data
input. That run was stopped in detailed routing (17,772 violations after the
first pass), so these are the flow's own estimates, not sign-off figures.
The table read address is formed in lookup from the filter, CAM and tracker
results (microarchitecture specification, section 3.6), and it needs either
a register ahead of the table RAM or the further lookup stage that rw_sf
also needs.

6.3 Gate-level Checks
---------------------

``make gate`` was run at b8294d1, whose RTL is that of this revision. Its
results are given in the following table. The cell count was read from the
synthesis report of the same run.

=====================================  ==============================  ============
Check                                  Result                          Make target
=====================================  ==============================  ============
Reduced top, logic cells               96,147 and 66 macros, with      ``make gate``
                                       185 clock gates
Reset from X, 13 control outputs       Pass, 200 cycles after reset    ``make gate``
flow_rds and flow_wb, random start     Pass at seeds 1, 7 and 8        ``make gate``
=====================================  ==============================  ============
