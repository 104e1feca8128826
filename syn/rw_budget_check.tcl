# =============================================================================
# rw_budget_check.tcl
# Checks that unit port shares add up
# =============================================================================

# The argument is the project root. The clock comes from the constraint
# file, the shares and the wire margin from the budget file and the
# connections from the top level.
set root   [lindex $argv 0]
set sdc    [file join $root syn rw_ccb.sdc]
set top_sv [file join $root rtl top rw_ccb.sv]

proc stop {message} {
  puts "budget check: $message"
  exit 1
}

proc slurp {path} {
  if {![file readable $path]} {
    stop "cannot read [file tail $path]"
  }
  set fh [open $path]
  set text [read $fh]
  close $fh
  return $text
}

# Signal names of an expression, with parameters, slices and function names
# dropped
proc names {expr} {
  set found {}
  foreach word [regexp -all -inline {\m[A-Za-z_][A-Za-z0-9_]*\M(?!\s*\()} $expr] {
    if {$word ne [string toupper $word]} {
      lappend found $word
    }
  }
  return [lsort -unique $found]
}

# -----------------------------------------------------------------------------
# Cycle and shares
# -----------------------------------------------------------------------------

set constraints [slurp $sdc]
foreach {name var} {clk_period period setup_uncertainty setup external_delay external} {
  if {![regexp -line "^set $name +(\[0-9\]+)\\s*\$" $constraints -> $var]} {
    stop "no $name in [file tail $sdc]"
  }
}
set cycle [expr {$period - $setup}]

if {[catch {source [file join $root syn rw_budget.tcl]} message]} {
  stop "cannot read the budget file: $message"
}
if {![info exists rw_wire_margin] || ![string is integer -strict $rw_wire_margin] ||
    $rw_wire_margin < 0 || $rw_wire_margin >= $cycle} {
  stop "no usable wire margin in the budget file"
}
set limit [expr {$cycle - $rw_wire_margin}]
foreach line [split $rw_port_shares "\n"] {
  set row [string trim $line]
  if {$row eq "" || [string index $row 0] eq "#"} {
    continue
  }
  if {[llength $row] != 3 || ![regexp {^(block|[0-9]+)$} [lindex $row 2]]} {
    stop "cannot parse budget row '$row'"
  }
}

# -----------------------------------------------------------------------------
# Top-level connections
# -----------------------------------------------------------------------------

# Port maps of the units, glue assignments, and glue registers with the
# names they read. The trace block is left out because only the
# verification build has it.
set top_ports [dict create]
set port_map  [dict create]
set assigns   [dict create]
set glue_regs [dict create]
set unit      {}
set skip      0
set depth     0
foreach line [split [slurp $top_sv] "\n"] {
  if {[regexp {^`ifdef RW_TRACE} $line]} {
    set skip 1
    continue
  }
  if {[regexp {^`endif} $line]} {
    set skip 0
    continue
  }
  if {$skip} {
    continue
  }
  if {$depth > 0 || [regexp {^\s*always_ff\M} $line]} {
    if {$depth == 0} {
      set regs  {}
      set reads {}
    } elseif {[regexp {^\s*(\w+)\s*<=\s*(.*);} $line -> reg expr]} {
      lappend regs $reg
      lappend reads {*}[names $expr]
    } else {
      lappend reads {*}[names [regsub -all {\m(begin|end|else|if)\M} $line ""]]
    }
    incr depth [expr {[regexp -all {\mbegin\M} $line] - [regexp -all {\mend\M} $line]}]
    if {$depth == 0} {
      set own [concat $regs i_clk i_rst_n]
      foreach reg $regs {
        dict set glue_regs $reg [lmap name [lsort -unique $reads] {
          if {$name in $own} continue
          set name
        }]
      }
    }
  } elseif {$unit eq {} && [regexp {^\s*(input|output)\s.*\m([io]_\w+),?\s*$} $line -> dir name]} {
    dict set top_ports $name $dir
  } elseif {[regexp {^\s*(rw_\w+)\s+u_\w+\s*\(\s*$} $line -> module]} {
    set unit $module
  } elseif {$unit ne {} && [regexp {^\s*\.(\w+)\s*\((.*)\),?\s*$} $line -> port expr]} {
    dict set port_map $unit $port $expr
  } elseif {$unit ne {} && [regexp {^\s*\);} $line]} {
    set unit {}
  } elseif {[regexp {^\s*assign\s+(\w+)\s*=\s*(.*);} $line -> net expr]} {
    dict set assigns $net $expr
  }
}
if {[dict size $port_map] != 10} {
  stop "found [dict size $port_map] units in the top level, expected 10"
}

# Unit outputs by the net they drive
set drivers [dict create]
dict for {module ports} $port_map {
  dict for {port expr} $ports {
    if {[string match o_* $port]} {
      foreach net [names $expr] {
        dict lappend drivers $net [list $module $port]
      }
    }
  }
}

# Sources of a net: unit outputs, block inputs and glue registers, traced
# through glue assignments
proc sources {net {depth 0}} {
  global drivers assigns glue_regs top_ports
  if {$depth > 8} {
    stop "glue around $net nests too deep"
  }
  if {[dict exists $top_ports $net]} {
    return [list [list block $net]]
  }
  if {[dict exists $glue_regs $net]} {
    return [list [list glue $net]]
  }
  if {[dict exists $drivers $net]} {
    return [dict get $drivers $net]
  }
  if {[dict exists $assigns $net]} {
    set found {}
    foreach name [names [dict get $assigns $net]] {
      lappend found {*}[sources $name [expr {$depth + 1}]]
    }
    return $found
  }
  stop "net $net has no driver in the top level"
}

# -----------------------------------------------------------------------------
# Paths between units
# -----------------------------------------------------------------------------

# Receivers are unit inputs and glue registers. Every unit port must take a
# share, and block ports exactly the external budget.
set receivers {}
dict for {module ports} $port_map {
  dict for {port expr} $ports {
    if {$port ne "i_clk"} {
      lappend receivers [list $module $port [names $expr]]
    }
  }
}
dict for {reg reads} $glue_regs {
  lappend receivers [list glue $reg $reads]
}

set errors 0
set pairs  0
set worst  {}
foreach receiver $receivers {
  lassign $receiver module port nets
  set share [rw_port_share $module $port]
  if {$share eq {}} {
    puts "budget check: $module $port has no share"
    incr errors
    continue
  }
  set outer [expr {[llength $nets] > 0}]
  foreach net $nets {
    if {![dict exists $top_ports $net]} {
      set outer 0
    }
  }
  if {$outer != ($share eq "block")} {
    puts "budget check: $module $port [expr {$outer ? {is} : {is not}}] a block port, share $share"
    incr errors
    continue
  }
  if {$outer || [string match o_* $port]} {
    continue
  }

  # Each source of an input shares the cycle with it
  foreach net $nets {
    foreach source [sources $net] {
      lassign $source from from_port
      if {$from eq "block"} {
        set from_share [expr {$cycle - $external}]
      } else {
        set from_share [rw_port_share $from $from_port]
      }
      if {![string is integer -strict $from_share]} {
        puts "budget check: $from $from_port drives $module $port but has share '$from_share'"
        incr errors
        continue
      }
      incr pairs
      set total [expr {$from_share + $share}]
      if {$worst eq {} || $total > [lindex $worst 0]} {
        set worst [list $total "$from $from_port" "$module $port"]
      }
      if {$total > $limit} {
        puts [format "budget check: %s %s (%d ps) to %s %s (%d ps) takes %d ps, over %d ps" \
                $from $from_port $from_share $module $port $share $total $limit]
        incr errors
      }
    }
  }
}

# Every port of a unit module must appear in the top level, so that none
# escapes the check. Trace ports exist in the verification build only.
foreach module [dict keys $port_map] {
  set files [glob -nocomplain [file join $root rtl * $module.sv]]
  if {[llength $files] != 1} {
    stop "cannot find the source of $module"
  }
  set header [lindex [regexp -inline {(?w)^module.*?^\);} [slurp [lindex $files 0]]] 0]
  regsub -all {(?w)^`ifdef RW_TRACE$.*?^`endif$} $header "" header
  set declared [regexp -all -inline -line {^\s*(?:input|output)\s.*\m([io]_\w+),?\s*$} $header]
  if {[llength $declared] == 0} {
    stop "cannot read the ports of $module"
  }
  foreach {- port} $declared {
    if {$port ne "i_clk" && ![dict exists $port_map $module $port]} {
      puts "budget check: $module $port is not connected in the top level"
      incr errors
    }
  }
}

if {$pairs == 0} {
  stop "no path between units found"
}
if {$errors > 0} {
  stop [expr {$errors == 1 ? "1 error" : "$errors errors"}]
}
lassign $worst total from to
puts [format "budget check: %d paths between units, each within %d ps (largest %s to %s, %d ps)" \
        $pairs $limit $from $to $total]
