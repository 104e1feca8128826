# =============================================================================
# rw_sta.tcl
# Slow-corner timing and cell counts of a netlist
# =============================================================================

set top      $::env(RW_TOP)
set out_dir  $::env(RW_OUT)
set budget   $::env(RW_BUDGET)
set n_paths  10

# Unit budgets come as unit=cells words, and a word that does not parse
# stops the run rather than drop a unit from the check
set unit_budget [dict create]
foreach word [split [string trim $::env(RW_UNIT_BUDGETS)]] {
  if {$word eq ""} {
    continue
  }
  if {![regexp {^(rw_[a-z_]+)=([0-9]+)$} $word -> unit cells]} {
    puts "sta: cannot parse unit budget '$word'"
    exit 1
  }
  dict set unit_budget $unit $cells
}
if {[dict size $unit_budget] == 0} {
  puts "sta: no unit budgets given"
  exit 1
}

# -----------------------------------------------------------------------------
# Load
# -----------------------------------------------------------------------------

foreach lib [split [string trim [read [open $::env(RW_LIBS)]]]] {
  read_liberty $lib
}
read_verilog $::env(RW_NETLIST)
link_design $top
read_sdc $::env(RW_SDC)

# -----------------------------------------------------------------------------
# Cells per unit
# -----------------------------------------------------------------------------

# Leaf cells are counted under the top-level instance that holds them. Cells
# of the top module itself are counted as glue. Macros are listed apart.
set unit_of     [dict create]
set unit_module [dict create]
foreach inst [get_cells *] {
  if {[get_property $inst is_hierarchical]} {
    set module [lindex [split [get_property $inst ref_name] "\$"] 0]
    dict set unit_of [get_full_name $inst] $module
    dict set unit_module $module [get_property $inst ref_name]
  }
}

# Macros and the conflict unit's compare result flops are kept by name for
# the endpoint classes of the timing section
set cells     [dict create]
set macros    0
set mac_cells {}
set cmp_cells {}
set special   [dict create]
set cmp_flop  {^(u_cfl/)?grp_(hit|woke|stale|idx)_r\y}
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set name [get_full_name $inst]
  set ref  [get_property $inst ref_name]
  if {[string match fake* $ref]} {
    incr macros
    lappend mac_cells $inst
    dict set special $name macro
    continue
  }
  if {[string match DFF* $ref] && [regexp $cmp_flop [string map {\\ ""} $name]]} {
    lappend cmp_cells $inst
    dict set special $name compare
  }
  set head [lindex [split $name /] 0]
  if {$top ne "rw_ccb"} {
    set unit $top
  } elseif {[dict exists $unit_of $head] && $head ne $name} {
    set unit [dict get $unit_of $head]
  } else {
    set unit "(glue)"
  }
  dict incr cells $unit
}

set total 0
dict for {unit count} $cells {
  incr total $count
}

# A unit that lost its hierarchy would vanish into the glue count, and a
# counted unit without a budget would go unchecked
if {$top eq "rw_ccb"} {
  dict for {unit limit} $unit_budget {
    if {![dict exists $cells $unit]} {
      puts "sta: no cells counted for $unit"
      exit 1
    }
  }
  dict for {unit count} $cells {
    if {$unit ne "(glue)" && ![dict exists $unit_budget $unit]} {
      puts "sta: no budget for $unit"
      exit 1
    }
  }
}

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------

# Up to 2,000 endpoints are searched and the worst path of each distinct
# pair of buses is kept, so one wide bus does not fill the list
set ends [find_timing_paths -path_delay max -sort_by_slack \
            -group_path_count 2000 -endpoint_path_count 1]
if {[llength $ends] == 0} {
  puts "sta: no constrained path found"
  exit 1
}

# Path ends are freed by the next path search, so copy them out first
set worst {}
set seen  [dict create]
foreach path_end $ends {
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end   [get_full_name [get_property $path_end endpoint]]
  set key [regsub -all {\[[0-9]+\]|\$_\w+|/\w+$} "$start $end" ""]
  if {[llength $worst] < $n_paths && ![dict exists $seen $key]} {
    dict set seen $key 1
    lappend worst [list $slack $start $end]
  }
}
set wns [lindex $worst 0 0]

# Worst slack of register paths (clock group) and of port paths
set groups [dict create]
foreach group {core_clk ports} {
  set group_end [find_timing_paths -path_delay max -path_group $group]
  if {[llength $group_end] > 0} {
    dict set groups $group [get_property [lindex $group_end 0] slack]
  }
}

# Paths into macro pins and into the compare result flops must keep a tenth
# of the period, because placement adds the most wire to their wide nets.
# The rest is the worst of the endpoint list that is neither.
set period [get_property [get_clocks core_clk] period]
set margin [expr {ceil($period / 10.0)}]

proc worst_into {cells} {
  if {[llength $cells] == 0} {
    return {}
  }
  set found [find_timing_paths -path_delay max -to $cells -sort_by_slack \
               -group_path_count 1 -endpoint_path_count 1]
  set best {}
  foreach path_end $found {
    set slack [get_property $path_end slack]
    if {$best eq {} || $slack < [lindex $best 0]} {
      set best [list $slack [get_full_name [get_property $path_end startpoint]] \
                  [get_full_name [get_property $path_end endpoint]]]
    }
  }
  return $best
}

set class_worst [dict create]
foreach {class class_cells} [list macro $mac_cells compare $cmp_cells] {
  set best [worst_into $class_cells]
  if {$best ne {}} {
    dict set class_worst $class $best
  }
}

set rest [dict create]
foreach group {core_clk ports} {
  set group_ends [find_timing_paths -path_delay max -path_group $group -sort_by_slack \
                    -group_path_count 5000 -endpoint_path_count 1]
  foreach path_end $group_ends {
    set end [get_full_name [get_property $path_end endpoint]]
    if {![dict exists $special [regsub {/[^/]+$} $end ""]]} {
      dict set rest $group [list [get_property $path_end slack] \
                              [get_full_name [get_property $path_end startpoint]] $end]
      break
    }
  }
}

report_checks -path_delay max -sort_by_slack -group_path_count $n_paths \
  -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 \
  > $out_dir/paths.rpt
report_checks -path_delay min -sort_by_slack -group_path_count $n_paths \
  -endpoint_path_count 1 -digits 1 > $out_dir/hold.rpt

# -----------------------------------------------------------------------------
# Units under their port shares
# -----------------------------------------------------------------------------

# Each unit module of the netlist is linked alone and timed under the unit
# constraints, as its layout will be. Linking replaces the block, so this
# comes after every block figure. The worst path of each unit port goes to
# unit_ports.rpt.
proc port_name {object} {
  return [regsub {\[[0-9]+\]$} [get_full_name $object] ""]
}

set unit_worst [dict create]
if {$top eq "rw_ccb"} {
  set rpt [open $out_dir/unit_ports.rpt w]
  puts $rpt "Worst setup slack of each unit port under its share (ps)"
  foreach unit [lsort [dict keys $unit_module]] {
    read_verilog $::env(RW_NETLIST)
    link_design [dict get $unit_module $unit]
    read_sdc $::env(RW_SDC)
    set found [find_timing_paths -path_delay max -path_group ports -sort_by_slack]
    if {[llength $found] == 0} {
      puts "sta: no port path found in $unit"
      exit 1
    }
    set path_end [lindex $found 0]
    dict set unit_worst $unit [list [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]

    set ports [dict create]
    foreach {side objects} [list -from [all_inputs] -to [all_outputs]] {
      foreach path_end [find_timing_paths -path_delay max $side $objects -sort_by_slack \
                          -group_path_count 100000 -endpoint_path_count 1 \
                          -unique_paths_to_endpoint] {
        set port [port_name [get_property $path_end \
                               [expr {$side eq "-from" ? "startpoint" : "endpoint"}]]]
        set slack [get_property $path_end slack]
        if {![dict exists $ports $port] || $slack < [dict get $ports $port]} {
          dict set ports $port $slack
        }
      }
    }
    foreach {port slack} [lsort -stride 2 -index 1 -real $ports] {
      puts $rpt [format "  %-12s %-20s %9.1f" $unit $port $slack]
    }
  }
  close $rpt
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set fh [open $out_dir/summary.txt w]

puts $fh [format "Synthesis of %s, ASAP7 slow corner, clock %.0f ps" $top $period]
puts $fh ""
puts $fh "Cells per unit (macros excluded), cells, budget"
set over 0
foreach unit [lsort [dict keys $cells]] {
  set count [dict get $cells $unit]
  if {[dict exists $unit_budget $unit]} {
    set limit [dict get $unit_budget $unit]
    set verdict [expr {$count <= $limit ? "within" : "OVER"}]
    if {$count > $limit} {
      set over 1
    }
    puts $fh [format "  %-12s %9d %9d  %s" $unit $count $limit $verdict]
  } else {
    puts $fh [format "  %-12s %9d" $unit $count]
  }
}
if {$top eq "rw_ccb"} {
  set verdict [expr {$total <= $budget ? "within" : "OVER"}]
  puts $fh [format "  %-12s %9d %9d  %s" "total" $total $budget $verdict]
} else {
  puts $fh [format "  %-12s %9d" "total" $total]
}
puts $fh [format "  %-12s %9d" "macros" $macros]
puts $fh ""
puts $fh [format "Worst setup slack %.1f ps" $wns]
dict for {group slack} $groups {
  set label [expr {$group eq "ports" ? "port paths" : "reg paths"}]
  puts $fh [format "  %-12s %9.1f" $label $slack]
}
puts $fh ""

# The full block must have both classes, and rw_cfl alone its compare flops
set need_class [dict create macro [expr {$top eq "rw_ccb"}] \
                  compare [expr {$top eq "rw_ccb" || $top eq "rw_cfl"}]]
set short 0
puts $fh [format "Setup slack by endpoint class, margin %.0f ps (slack ps, verdict, worst path)" \
            $margin]
foreach {class label} {macro "macro pins" compare "compare flops"} {
  if {[dict exists $class_worst $class]} {
    lassign [dict get $class_worst $class] slack start end
    set verdict [expr {$slack >= $margin ? "met" : "SHORT"}]
    if {$slack < $margin} {
      set short 1
    }
    puts $fh [format "  %-14s %9.1f  %-5s  %s -> %s" $label $slack $verdict $start $end]
  } elseif {[dict get $need_class $class]} {
    puts "sta: no path found into the $label"
    exit 1
  } else {
    puts $fh [format "  %-14s %9s" $label "none"]
  }
}
foreach {group label} {core_clk "other reg" ports "other port"} {
  if {[dict exists $rest $group]} {
    lassign [dict get $rest $group] slack start end
    puts $fh [format "  %-14s %9.1f  %-5s  %s -> %s" $label $slack "-" $start $end]
  } elseif {[dict exists $groups $group]} {
    puts "sta: every listed $group path ends at a macro or compare flop"
    exit 1
  }
}
puts $fh ""
puts $fh "Worst $n_paths paths, one per bus pair (slack ps, startpoint, endpoint)"
foreach path $worst {
  lassign $path slack start end
  puts $fh [format "  %8.1f  %s -> %s" $slack $start $end]
}
if {$top eq "rw_ccb"} {
  puts $fh ""
  puts $fh "Port paths of each unit under its shares (slack ps, worst path)"
  dict for {unit found} $unit_worst {
    lassign $found slack start end
    puts $fh [format "  %-12s %9.1f  %s -> %s" $unit $slack $start $end]
  }
}
close $fh

set failed 0
if {$wns < 0} {
  set failed 1
}
if {$short} {
  set failed 1
}
if {$over || ($top eq "rw_ccb" && $total > $budget)} {
  set failed 1
}
exit $failed
