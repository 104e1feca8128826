==========================================
Rockwood-CCB Implementation
==========================================

1. Flow
=======

The bridge is implemented with the stock OpenROAD flow for ASAP7. One flow
configuration (``syn/config.mk``) and one constraint file
(``syn/rw_ccb.sdc``) serve synthesis, layout and the gate-level checks.
Synthesis times the full size set before placement. Layout runs the reduced
size set (32 trackers of each kind, a 4K-entry filter and 48 data buffer
slots), selected with ``RW_SIZE=reduced``, which defines ``RW_REDUCED`` for
the whole build.

The reduced block synthesizes to about 128,000 cells, macros excluded. At
about 18 GB for 60,000 cells, a layout of the whole reduced block does not
fit in the 24 GB of the build machine, so the block is laid out unit by unit
from the same configuration and constraints. ``make pnr`` still runs the
whole block where the memory is available.

The make targets are listed in the following table.

=============================  ==============================================
Target                         Function
=============================  ==============================================
``make pnr``                   Reduced top (rw_ccb) from synthesis to the
                               final report, then the sign-off report
``make pnr-unit UNIT=<name>``  One unit at the reduced size, same flow
``make gate``                  Synthesizes the reduced top and runs the two
                               gate-level checks of section 5
=============================  ==============================================

Every flow step leaves its result in ``build/pnr/<name>``, so a second call
resumes after the last finished step. ``PNR_STEP`` stops the flow after a
named step (``floorplan``, ``place``, ``cts``), and ``PNR_CORES`` sets the
threads (4 by default). The wall time and peak memory of the flow are written
to ``time.txt`` beside the flow log.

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
                                                        FF 0.77 V 25 C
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

The clock ``core_clk`` on ``i_clk`` has a period of 1,876 ps (533 MHz) and an
uncertainty of 50 ps. Every other port carries a separate maximum and
minimum delay, given in the following table.

==============  ========  ========  =====================================
Ports           Maximum   Minimum   Reason
==============  ========  ========  =====================================
All inputs      560 ps    40 ps     About 30 % of the cycle outside
All outputs     560 ps    40 ps     About 30 % of the cycle outside
==============  ========  ========  =====================================

Unit runs apply the same budget to the unit's own ports. Port paths are
reported in a path group of their own, apart from register paths.

The only exception is a false path from ``i_rst_n``. It applies only to the
netlist check of ``make synth``, because reset reaches thousands of flops
unbuffered before placement. Layout builds the reset tree and times reset
like any other input.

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

One layout ran in this revision: rw_cfl at the reduced size, with its 72
CAM entries behind rw_cg, on the revision that merged the clock gates (the
park records were gated later and are not in it). The whole reduced block
was not laid out, for the memory reason of section 1. Its figures are given
in the following table. The first group was printed by the sign-off report
of ``make pnr-unit UNIT=rw_cfl``, the second was read from the flow logs of
the same run.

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
stage. The layout counts as the first attempt at this unit.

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
