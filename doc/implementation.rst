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
Core utilization       40 %                             Square core, 35 % for rw_pe
Placement density      0.55
Macro halo             2 um x 2 um                      Every fakeram7 and
                                                        fakeregfile macro, with its
                                                        LEF and Liberty files
Corners                WC, BC                           SS 0.63 V 100 C,
                                                        FF 0.77 V 0 C
Hold margin            10 ps                            Repaired at both corners,
                                                        25 ps for rw_lnk_if
Setup margin           0 ps                             20 ps for rw_lnk_if
Routing layers         M2 to M7
Global routing layer   25 %                             12 % for rw_pe
adjustment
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

6.1 Synthesis
-------------

The reduced top was synthesized at revision 24afff6, whose RTL is that of
this revision, with ``make synth-unit UNIT=rw_ccb RW_SIZE=reduced``, which
keeps the ten units as hierarchy. It gives 99,198 logic cells and 64
macros, and the worst register path meets timing by 214.6 ps. That path
runs from the offer flag of a tracker bank of rw_itrk through the select
stage of rw_pe to the address of a filter macro. At the reduced size each
filter way is two fakeram7_128x64 macros, so one unbuffered address net
drives 16 macro pins, which placement buffers. The unit layouts split the path at the ports of rw_pe and rw_sf
(section 3.1).

``make synth`` (full size) was run at the same revision and gives 165,655
logic cells and 62 macros. The whole block meets timing by 122.1 ps (181.6
ps on register paths), and it fails its own cell budgets (rw_cfl, rw_itrk,
rw_otrk, rw_pe and the total), so the target fails. The cells per unit of
both runs are given in the following table.

==========  ===================  ===============  ===================
Unit        Logic cells,         Macros,          Logic cells,
            reduced size         reduced size     full size
==========  ===================  ===============  ===================
rw_pe       19,355               8                25,164
rw_fab_if   16,095               0                16,509
rw_cfl      14,208               2                52,114
rw_lnk_if   12,739               8                13,192
rw_vca      12,415               0                12,606
rw_sf       7,792                32               7,193
rw_dbuf     6,387                6                10,916
rw_itrk     4,428                4                14,005
rw_otrk     3,629                4                11,852
rw_csr      1,729                0                1,675
Glue        421                  0                429
Total       99,198               64               165,655
==========  ===================  ===============  ===================

Both targets also link every unit module of their netlist alone, time it
under its shares and the port loads, and report the worst port path of
each unit, with the worst path of every port in ``unit_ports.rpt``. This
report does not fail the target. The reduced figures are those of section
3.1, and the full-size figures are given in the following table.

==========  ===========================  ==================================
Unit        Worst port path, full size   Path
==========  ===========================  ==================================
rw_pe       +0.4 ps                      Lookup head to ``o_trk_rd_to``
rw_fab_if   +0.6 ps                      ``i_dbr_gnt`` to the credit count
rw_dbuf     +46.5 ps                     ``i_fr_vld`` to ``o_fr_gnt``
rw_cfl      -43.8 ps                     Wake register to
                                         ``o_wake_req_moved``
rw_lnk_if   -95.7 ps                     Flop to ``o_snp_evt``
rw_vca      +32.8 ps                     ``i_pk_rdy`` to a credit count
rw_sf       +47.9 ps                     Write buffer valid to ``o_rd_rdy``
rw_itrk     -32.9 ps                     Valid flags to ``o_idle``
rw_otrk     -8.8 ps                      Valid flags to ``o_idle``
rw_csr      +30.9 ps                     ``i_pwdata`` to ``o_tbl_we``
==========  ===========================  ==================================

The layouts run at the reduced size, for which the shares were drawn. At
the full size the wider trackers and conflict lists need more behind their
ports than the reduced shares give, so a unit layout at the full size would
need shares of its own.

6.2 Unit Layouts
----------------

The units are laid out at the reduced size with ``make pnr-unit
UNIT=<name>`` on 2 threads (3 for the last runs of rw_sf and rw_pe), under
the constraints of section 3, on a machine shared with other builds. Layouts
made under earlier constraints, without port loads and driving cells, are
superseded and not listed. The figures of every finished layout, as the
sign-off report and the flow's time record give them, are given in the
following table. Cells are logic cells after layout, and the revision is
the one laid out.

=========  ========  ========  =====  =========  ========  =========  ========  ========  ====  ==========  =======
Unit       Revision  Cells     Util.  WC setup   WC hold   BC setup   BC hold   Unrouted  DRC   Wall time   Memory
=========  ========  ========  =====  =========  ========  =========  ========  ========  ====  ==========  =======
rw_cfl     551667d   15,571    45 %   +3.1 ps    +49.5 ps  +137.2 ps  +15.1 ps  0         0     1 h 20 min  6.4 GB
rw_fab_if  e5a4ca0   17,844    44 %   -25.1 ps   +14.5 ps  +114.2 ps  +15.7 ps  0         0     43 min      5.9 GB
rw_fab_if  866b8c8   17,776    44 %   -21.4 ps   +9.0 ps   +108.8 ps  +12.5 ps  0         0     31 min      6.2 GB
rw_dbuf    866b8c8   8,936     41 %   -20.2 ps   +5.2 ps   +155.4 ps  -7.0 ps   0         0     57 min      10.4 GB
rw_vca     866b8c8   12,434    42 %   +42.3 ps   +49.4 ps  +187.0 ps  +30.3 ps  0         0     27 min      4.2 GB
rw_vca     f644ba5   12,533    42 %   +34.5 ps   +50.1 ps  +184.1 ps  +30.8 ps  0         0     30 min      4.4 GB
rw_itrk    d6530a8   5,524     43 %   +28.5 ps   +31.8 ps  +77.0 ps   -1.4 ps   0         0     17 min      2.8 GB
rw_itrk    1d5b3e4   5,538     43 %   +15.4 ps   +35.3 ps  +83.7 ps   +3.1 ps   0         0     24 min      2.8 GB
rw_itrk    a325178   5,458     43 %   +11.7 ps   +48.9 ps  +96.3 ps   +9.0 ps   0         0     14 min      2.9 GB
rw_otrk    1668cc4   4,644     43 %   +26.3 ps   +51.3 ps  +81.6 ps   +7.9 ps   0         0     14 min      2.4 GB
rw_otrk    1d5b3e4   4,641     43 %   +16.4 ps   +44.7 ps  +81.2 ps   +6.0 ps   0         0     13 min      2.5 GB
rw_otrk    a325178   4,638     43 %   +19.7 ps   +44.0 ps  +89.1 ps   +6.5 ps   0         0     12 min      2.4 GB
rw_csr     867743e   1,883     45 %   +15.8 ps   +40.6 ps  +124.8 ps  +30.2 ps  0         0     6 min       1.6 GB
rw_csr     cdfc445   1,945     45 %   -28.3 ps   +35.7 ps  +123.8 ps  +27.9 ps  0         0     19 min      3.3 GB
rw_csr     47f2e53   1,907     45 %   +25.8 ps   +35.1 ps  +112.9 ps  +27.0 ps  0         0     8 min       1.6 GB
rw_lnk_if  f4b5c4a   15,720    44 %   -7.3 ps    +12.8 ps  +119.2 ps  -1.0 ps   0         0     1 h 21 min  6.4 GB
rw_lnk_if  f4b5c4a   16,036    44 %   +2.4 ps    +32.7 ps  +136.9 ps  +22.4 ps  0         0     40 min      6.6 GB
rw_lnk_if  caf9cc8   15,919    44 %   +12.9 ps   +27.1 ps  +137.0 ps  +21.2 ps  0         0     52 min      6.1 GB
rw_pe      db7f041   23,799    39 %   -79.5 ps   +10.1 ps  +128.9 ps  +9.3 ps   0         0     1 h 10 min  9.9 GB
rw_pe      caf9cc8   23,768    39 %   -44.0 ps   +15.2 ps  +122.6 ps  +8.6 ps   0         0     1 h 35 min  9.9 GB
rw_sf      f4b5c4a   10,940    41 %   -277.6 ps  +17.8 ps  +128.4 ps  +12.7 ps  0         0     2 h 16 min  9.8 GB
rw_sf      7fddd27   9,829     65 %   -119.7 ps  +50.2 ps  +129.7 ps  +28.7 ps  0         0     1 h 1 min   9.1 GB
=========  ========  ========  =====  =========  ========  =========  ========  ========  ====  ==========  =======

The first runs of rw_cfl and rw_fab_if started from the working tree
shortly before e5a4ca0 was committed, with the same constraints. Between
866b8c8 and f4b5c4a the files of rw_cfl, rw_fab_if, rw_dbuf, rw_vca, rw_sf
and rw_lnk_if did not change, and the shared package widened the filter
operation, which only the engine and the filter use. After f4b5c4a the engine (select stage,
lookup of snoops of a pending victim, message build of the victim slot),
the register block (CTRL.PEER_ABSENT) and the tracker bank (stamp read
enable, 1d5b3e4) changed, and no other unit. After that only the engine,
the register block (47f2e53) and the tracker entry (a325178) changed. The
wall time of the first rw_sf run adds up three runs, because detailed
routing was stopped twice by the machine's memory limit and resumed.
The keep bit of the release record (``rw_rel_t``) widened the VC queues of
rw_vca and the release queues of rw_lnk_if, so both were laid out again,
rw_vca at f644ba5 and rw_lnk_if at caf9cc8, whose files of those units are
those of this revision, and both pass, rw_lnk_if with the repair margins
that its configuration keeps (20 ps for setup and 25 ps for hold).

rw_cfl passes every sign-off check. It has 15,411 signal nets, 2 macros
and 112 clock gates. Its first attempt, at e5a4ca0, failed setup at WC by
209.2 ps after global routing on ``o_wake_req_moved``, which then had the
unit's default share of 250 ps, too little for its tracker multiplexer.
That run was stopped in detailed routing, and the port was given the share
of section 3.1.

rw_fab_if fails setup at WC in both attempts, on the path from the data
buffer grant ``i_dbr_gnt`` to the issue pointer and credit flops of the
fabric data transmit (``u_tx_dat``). rw_dbuf forms the grant in the same
cycle from the read request of rw_fab_if, so the round trip crosses both
units, and their shares of it add up to the full 1,800 ps. For the second
attempt the registers behind the grant take their next values for both
outcomes and the grant selects one last (93269b0, proved equivalent to
the earlier module with Yosys at both sizes), which gained 3.7 ps. The
path needs a change of cycle behaviour, such as a registered grant, which
has not been made. Hold and the BC corner pass.

rw_dbuf fails in both attempts. The first, at 551667d, failed setup at WC
by 42.8 ps after global routing on the read data outputs, whose share was
then 500 ps, and was stopped in detailed routing. The second, at 866b8c8
with the read data share of section 3.1, fails setup at WC by 20.2 ps on
the path from the link read select register (``lr_hot_r``) through the
read data multiplexer to ``o_lr_data``, and hold at BC by 7.0 ps from the
store data register (``st_data_r``) to the write data pins of a
fakeram7_64x256 macro, whose hold time is 50 ps. The read data path needs
a registered output, a change of cycle behaviour that has not been made.

rw_vca and rw_otrk pass every sign-off check. rw_csr passed at 867743e,
and after CTRL.PEER_ABSENT was added it failed setup at WC by 28.3 ps on the
path from the APB address ``i_paddr`` through the register decode to the
table read enable ``o_tbl_re``, also in a second run from clock tree
synthesis with a setup repair margin of 20 ps. At 47f2e53 the read enable
is a direct compare of ``i_paddr`` with the TBL_DATA_LO offset beside the
full decode (proved equivalent to the earlier module with Yosys at both
sizes), and the table read data path gives the engine 760 ps and the
register block 1,040 ps, of which the layout uses about 146 ps. rw_csr
passes every sign-off check there, with ``o_tbl_re`` at +74.3 ps at WC.
The worst paths are ``o_tbl_we`` for setup and the idle register
``all_idle_r`` for hold.

rw_sf fails setup at WC by 277.6 ps in its one layout under the port
loads, on the path from the read data of a filter RAM macro
(fakeram7_128x64) through the tag compare and the hit way multiplexer to
``o_hit_ent``, whose share is 930 ps. Its 32 macros spread the compare over
the die. The hit entry needs a register or a compare placed next to each
bank, a change of the lookup pipeline that has not been made.

The second attempt, at 7fddd27 with the RTL of f4b5c4a, changes the
floorplan only. The 32 RAMs are placed by hand (``syn/rw_sf_macros.tcl``)
in eight groups of four, one group a way, each group around a channel
where the read data pins of its four RAMs meet and its compare is placed.
The groups stand in two rows of four on a die drawn around the array, and
the lookup ports sit at the central column (``syn/rw_sf_pins.tcl``).
Global placement runs at a density of 65 % on a grid of 64 bins, because
it diverged in the narrow channels on finer grids and at 55 %. Setup at WC
misses by 119.7 ps on 89 endpoints, from the group farthest from the ports
through the compare and the hit-way select to ``o_hit_ent``, and by up to
69.4 ps from the write buffer's entry flops to ``o_alloc_way`` and
``o_alloc_ent``. The read address paths into the RAMs meet by 8.4 ps.

The first layout of rw_itrk, at d6530a8, failed hold at BC by 1.4 ps on the
path from ``i_rst_n`` to the read enable of its stamp register file
(fakeregfile_64x64), which then read in every cycle outside reset. That
path runs through the input buffer of the port only, and the flow's hold
repair did not close it. A registered read enable would drop the read of
the first cycle after reset, so at 1d5b3e4 the stamp file reads in every
cycle, reset included, and its read enable is tied high. A word read in
reset is never used. The sweep judges no word and no timeout is offered in
the first cycle after reset, and the engine compares the read epoch only
for a timeout read that it has issued, which it cannot do in reset. The
tracker banks of both revisions were run side by side in simulation, at
both sizes and for both units, from random stimulus with a reset of one to
four cycles about every 400 cycles, for 1.6 million cycles at the reduced
size and 0.8 million at the full size. Their outputs agreed in every cycle
apart from the read epoch in the first cycle after a reset and the timeout
epoch while no timeout was offered.

Both tracker units were laid out again at 1d5b3e4 and pass every sign-off
check. The worst hold path at BC of each now runs from the input
``i_wr_ent`` to the write data pins of its entry register file (+3.1 ps in
rw_itrk, +6.0 ps in rw_otrk), and the worst setup path at WC of each runs
from the valid flags to an output port.

At a325178 the tracker entry carries two more bits, the victim marks
``vshared`` and ``vpoison`` of the engine (170 bits at the reduced size
and 171 at the full size), which still fit three 64-bit columns of each
entry register file.
Both tracker units were laid out again there and pass every sign-off
check.

The first finished layout of rw_lnk_if, at f4b5c4a, failed both corners by
a few picoseconds. Setup at WC failed by 7.3 ps on the path from the input
``i_rx_hdr`` through the receive decode to the output ``o_arr_trk``, a path
that crosses the unit without a register, and hold at BC failed by 1.0 ps
from ``i_rx_hdr`` to the write data pins of a receive queue register file
(fakeregfile_32x46). The second was run again from clock tree synthesis on
the same placement, with repair margins of 20 ps for setup and 25 ps for
hold (section 2), and passes every sign-off check. Its wall time counts
from clock tree synthesis. An earlier run of the same revision was stopped
in detailed routing, and a run with the margins was stopped there by the
machine's memory limit while two other layouts ran.

rw_pe is laid out at 35 % utilization, because its 4,789 pins do not fit
the die edge at 40 %. Its first run, at 3902dc2, missed setup at WC by
171.8 ps at ``o_fab_req_pop`` after clock tree synthesis. For the second,
at 9b3a220, the select stage forms its grants from one-hot class terms
with queue room applied after the rotation picks (proved equivalent to the
earlier engine with Yosys at both sizes, apart from the CAM and filter
address while their valid is low). The pops then met their shares, and the
worst path moved to the table read data ``o_tbl_rdata``, which runs from the
eight table RAM macros through their read multiplexer to the port. Setup at
WC missed by 49.0 ps there after clock tree synthesis and repair, and by
71.6 ps after global routing and repair. Global routing at the default
layer adjustment of 25 % left 25 overflows at the die edge, so the engine
takes 12 % (``syn/rw_pe_grt.tcl``). The run was stopped in detailed routing
to free memory for other runs, so these are the flow's own estimates, not
sign-off figures. The register block registers the table read data within
about 150 ps of its port, so at 47f2e53 the engine's share of that path
grew from 510 to 760 ps and the register block's fell to 1,040 ps.

A third run of the engine, at 0e68bed, was stopped in detailed routing by
the machine's memory limit, while the engine's unit bench was compiled
beside it. After global routing and repair it missed setup at WC by up to
97.8 ps on 158 port paths of three kinds, under the earlier share of 510 ps
for ``o_tbl_rdata``. The filter hit ``i_sf_hit`` reached the read enables of the
table RAM macros, bit 6 of their read address, the read row select and the
table read register through the pending-way key of a snoop. The busy flag
of the conflict unit ``i_cfl_busy`` reached the release ports and the trace
through fast release. The commit register drove ``o_trk_free_trk`` and
``o_trk_ret_trk``, whose share of 290 ps also carries the insertion delay
of the clock tree.

Lookup now forms the state part of the table index for both possible
holders, and the code part and the hardware case for each outcome of the
filter read (a miss, a hit, and a pending hit whose owner does or does not
park the snoop on an arrived answer). The filter result and the owner's
flags select among them in the last gates. The owner's state and arrived
flag are read through a one-hot decode of the owner, which keeps the load
on the late owner bits low. Fast release forms every output without the
busy flag and applies the flag last, and the released tracker ID does not
depend on it. The free and return ports take a register of their own.

The change was proved equivalent to the engine of a325178 with Yosys at
both sizes (``equiv_simple`` and ``equiv_induct`` over two cycles), with the
RAM macros as cut points whose pins are compared. Five outputs are compared
only where their valid is set, because they differ elsewhere. The released
tracker (``o_trk_frel_trk``, ``o_cfl_frel_trk`` and the release tracker of
the trace) names the tracker that would have gone while the busy flag holds
the release back, and the tracker of the trace record follows it while the
record is not valid. The tracker free and return IDs read 0 in reset and in
the first cycle after it, where the commit register still holds the value
of the last reset cycle.

The changed engine was laid out to global routing on 2 threads, on
3c6f5bb, whose execute and message build differ from this revision's. The
worst setup slack at WC of each group of endpoints after global routing and
repair is given in the following table, for both runs. An endpoint that is
not among the 158 that missed at 0e68bed is given as met.

======================================================  ========  ===============
Endpoints                                               0e68bed   Changed engine
======================================================  ========  ===============
Table RAM read enables                                  -97.8 ps  +6.4 ps
Table RAM read address bit 6                            -93.6 ps  +12.9 ps
Table read row select register                          -94.0 ps  +20.5 ps
Table read register of execute                          -95.8 ps  +147.1 ps
``o_cfl_frel_trk``                                      -84.0 ps  -2.0 ps
``o_trk_frel_trk``                                      -69.7 ps  -9.0 ps
``o_trc``                                               -76.0 ps  -34.9 ps
``o_trc_vld``                                           -34.2 ps  -36.7 ps
``o_park_vld``                                          -29.6 ps  -33.4 ps
``o_lrel_pop``                                          -55.4 ps  +21.9 ps
``o_trk_free_trk``, ``o_trk_ret_trk``                   -36.9 ps  +26.8 ps
``o_trk_rd_trk``                                        met       -104.5 ps
``o_otrk_rd_vld``, ``o_itrk_rd_vld``, ``o_trk_rd_vld``  met       -76.9 ps
``o_slot_alloc_two``, ``o_slot_alloc_cls``              met       -52.6 ps
Endpoints that miss                                     158       33
======================================================  ========  ===============

The paths from the filter read and from the commit register now meet their
shares, and so do the paths of fast release from the busy flag, by 93.2 ps
or more. The release outputs still miss from the ready of the parked
CompAck ``i_park_rdy``, by up to 36.7 ps, and from the code of the fabric
response head, by up to 27.3 ps. The report of the run at 0e68bed gives
only the worst path of each endpoint, which was the busy flag's, so these
paths were not seen there. The select and read port outputs of the last three rows miss
from the same response code, which reaches select through the CompAck claim
of fast release (``o_ack_claim``), whose logic did not change. Synthesis
maps every path against the whole period (``-D 1876``) and does not see the
port delays, so such a path can move with a change elsewhere in the engine.
The run was stopped after global routing, so these are the flow's own
estimates, not sign-off figures.

The engine of caf9cc8, whose RTL is that of this revision (the victim
grant under ``t_hold`` and FREL_ACK_TX in execute, message build and
release), was laid out to the end on 2 threads. Every net is routed with no
router DRC violation, hold passes at both corners (+15.2 ps and +8.6 ps) and
setup passes at BC, but setup at WC misses by up to 44.0 ps, from the
fabric response code (``i_fab_rsp_evt``) through the CompAck claim of fast
release to ``o_cfl_frel_trk``. Its sign-off report was read for the worst
path only, so the number of failing endpoints is not given. The previous
layout, of db7f041, missed WC setup on 93 output ports by up to 79.5 ps. The
worst slack of each group of its ports at sign-off is given in the
following table.

======================================================  ==========  =====
Ports                                                   WC setup    Ports
======================================================  ==========  =====
``o_sf_rd_addr``                                        -79.5 ps    40
``o_trk_frel_trk``, ``o_trk_frel_vld``                  -54.2 ps    7
``o_trc``, ``o_trc_vld``                                -47.2 ps    13
``o_cfl_frel_trk``, ``o_cfl_frel_vld``                  -46.7 ps    8
``o_trk_rd_trk``, ``o_trk_rd_vld``, ``o_itrk_rd_vld``   -44.5 ps    9
``o_cmp_addr``, ``o_cmp_vld``                           -27.4 ps    12
``o_slot_alloc_two``, ``o_slot_alloc_cls``              -21.7 ps    2
``o_trk_free_vld``                                      -11.1 ps    1
``o_park_vld``                                          -9.4 ps     1
======================================================  ==========  =====

The sign-off report was read for its endpoints only. After global routing
of the same run, the filter read address missed from the almost-full flags
of the fabric transmit queues (``i_oq_afull``) through select, the release
and trace outputs from the ready of the parked CompAck (``i_park_rdy``), and
the tracker read ports from the code of the fabric response head through
the CompAck claim into select. The engine's trace
outputs are left unconnected in the shipped block (microarchitecture
specification, section 10.3), but the unit run times them under their share
like every other port.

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
