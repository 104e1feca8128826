# =============================================================================
# rw_pnr_report.tcl
# Sign-off figures of a finished layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set results $::env(RESULTS_DIR)
set logs    $::env(LOG_DIR)
set reports $::env(REPORTS_DIR)
set failed  0

proc stop {message} {
  puts "pnr report: $message"
  exit 1
}

proc need {path} {
  if {![file exists $path]} {
    stop "missing [file tail $path]"
  }
  return $path
}

proc slurp {path} {
  set fh [open [need $path]]
  set text [read $fh]
  close $fh
  return $text
}

# -----------------------------------------------------------------------------
# Router DRC
# -----------------------------------------------------------------------------

# The router prints a violation count after every iteration, and the last one
# is the result. The DRC report must list exactly that many violations.
set drc {}
foreach line [split [slurp $logs/5_2_route.log] "\n"] {
  if {[string match "*Number of violations*" $line]} {
    if {![regexp {Number of violations = ([0-9]+)\.?\s*$} $line -> count]} {
      stop "cannot parse router line '$line'"
    }
    set drc $count
  }
}
if {$drc eq ""} {
  stop "route log lacks a violation count"
}
set listed [regexp -all -line {^\s*violation type:} [slurp $reports/5_route_drc.rpt]]
if {$listed != $drc} {
  stop "DRC report lists $listed violations, router counted $drc"
}

# -----------------------------------------------------------------------------
# Cell area
# -----------------------------------------------------------------------------

set area {}
foreach line [split [slurp $logs/6_report.log] "\n"] {
  if {[string match "Design area*" $line]} {
    if {![regexp {^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.?$} \
            $line -> area util]} {
      stop "cannot parse area line '$line'"
    }
  }
}
if {$area eq ""} {
  stop "final report lacks the design area"
}

# -----------------------------------------------------------------------------
# Routed database
# -----------------------------------------------------------------------------

# The flow writes no 6_final.sdc before its GDS merge, which the layout
# target skips, so the constraints are those of the fill step, the last
# step that changes the database. A layout timed again (RW_RETIME set) takes
# the project's current constraint file instead.
need $results/6_final.odb
need $results/6_final.spef
if {[info exists ::env(RW_RETIME)]} {
  set constraints [need $::env(SDC_FILE)]
  set up [lrepeat [llength [file split [file normalize $results]]] ..]
  load_design 6_final.odb [file join {*}$up {*}[lrange [file split [file normalize $constraints]] 1 end]]
} else {
  need $results/6_1_fill.sdc
  load_design 6_final.odb 6_1_fill.sdc
}
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]

# Nets with a driver and a load, power excluded
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Macros and logic cells, fill and tap cells excluded
set physical [concat $::env(FILL_CELLS) $::env(TAP_CELL_NAME)]
set macros    0
set cells     0
set cell_area 0
set gates     0
set dbu       [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[lsearch -exact $physical [$master getName]] < 0} {
    incr cells
    set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
    if {[string match ICG* [$master getName]]} {
      incr gates
    }
  }
}

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------

set slack [dict create]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack]
    if {[llength $paths] == 0} {
      stop "no $check path at corner $corner"
    }
    set value [get_property [lindex $paths 0] slack]
    if {![string is double -strict $value]} {
      stop "cannot parse $check slack '$value' at corner $corner"
    }
    dict set slack $corner $check $value
    if {$value < 0} {
      set failed 1
    }
  }
}

# Clock tree through the gates. Every gate output must drive a propagated
# clock, or its flops were timed with an ideal clock.
set gated_sinks 0
foreach inst [get_cells -hierarchical -filter "ref_name =~ ICG*"] {
  set out [get_pins -of_objects $inst -filter "direction == output"]
  incr gated_sinks [llength [get_pins -quiet -of_objects \
    [get_nets -of_objects $out] -filter "direction == input"]]
}

if {$unrouted > 0 || $drc > 0} {
  set failed 1
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set fh [open $::env(RW_SUMMARY) w]
puts $fh [format "Layout of %s, ASAP7, reduced size, clock %.0f ps%s" \
  $::env(DESIGN_NAME) [get_property [get_clocks core_clk] period] \
  [expr {[info exists ::env(RW_RETIME)] ? ", timed again under the current constraints" : ""}]]
puts $fh ""
puts $fh [format "  %-24s %12d" "signal nets" $nets]
puts $fh [format "  %-24s %12d" "unrouted nets" $unrouted]
puts $fh [format "  %-24s %12d" "router DRC violations" $drc]
puts $fh [format "  %-24s %12d" "logic cells" $cells]
puts $fh [format "  %-24s %12.1f" "logic cell area (um2)" $cell_area]
puts $fh [format "  %-24s %12.1f" "design area (um2)" $area]
puts $fh [format "  %-24s %12.1f" "utilization (%)" $util]
puts $fh [format "  %-24s %12d" "clock gates" $gates]
puts $fh [format "  %-24s %12d" "gated clock pins" $gated_sinks]
puts $fh [format "  %-24s %12d" "macros" $macros]
puts $fh ""
puts $fh "Worst slack (ps)           setup         hold"
foreach corner $::env(CORNERS) {
  puts $fh [format "  %-24s %12.1f %12.1f" $corner \
    [dict get $slack $corner setup] [dict get $slack $corner hold]]
}
puts $fh ""
puts $fh [expr {$failed ? "Result fail" : "Result pass"}]
close $fh

exit $failed
