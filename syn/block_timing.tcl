# =============================================================================
# block_timing.tcl : routed units timed together at both corners
# =============================================================================

set summary_path $::env(BLOCK_SUMMARY)
set paths_path   $::env(BLOCK_PATHS)
set corners      $::env(CORNERS)
set lines        [list "design pcn_rx_top"]

# -----------------------------------------------------------------------------
# Libraries and netlists
# -----------------------------------------------------------------------------
foreach corner $corners {
  foreach library $::env(${corner}_LIB_FILES) {
    read_liberty $library
  }
}

set instances [dict create]
set handle [open $::env(BLOCK_UNITS)]
foreach line [split [read $handle] "\n"] {
  if {[llength $line] == 4} {
    lassign $line instance unit netlist spef
    dict set instances $instance [list $unit $netlist $spef]
  }
}
close $handle

set netlists {}
dict for {instance fields} $instances {
  set netlist [lindex $fields 1]
  if {$netlist ni $netlists} {
    lappend netlists $netlist
    read_verilog $netlist
  }
}
read_verilog $::env(BLOCK_NETLIST)
link_design -hier pcn_rx_top

# -----------------------------------------------------------------------------
# One mode per corner
# -----------------------------------------------------------------------------
# Each corner gets a mode of its own, because the top-level clock tree
# below has a latency of its own at each corner.
foreach corner $corners {
  set_mode $corner
  read_sdc $::env(SDC_FILE)
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}

# Parasitics of each unit's routed wires. The top level's own wires have
# none, so its pins load each net with their capacitance alone.
dict for {instance fields} $instances {
  read_spef -path $instance [lindex $fields 2]
}

# -----------------------------------------------------------------------------
# Clock of each unit
# -----------------------------------------------------------------------------
# Every unit instance gets a clock of its own at the cells that its clock
# port drives, and the core clock stops there. The core clock keeps the top
# level's registers, clock gates and ports.
proc clock_roots {instance} {
  set roots {}
  foreach pin [get_pins -quiet -of_objects [get_nets -quiet $instance/clk_i]] {
    if {![get_property $pin is_hierarchical] && [get_property $pin direction] eq "input"} {
      lappend roots $pin
    }
  }
  if {[llength $roots] == 0} {
    error "no cell on the clock of $instance"
  }
  return $roots
}

# Earliest and latest arrival of a clock's rising edge at its registers
proc latency_of {clock corner} {
  set_mode $corner
  with_output_to_variable text {
    report_clock_latency -clocks $clock -scenes $corner -digits 3
  }
  set rising 0
  foreach line [split $text "\n"] {
    if {[string match "rise -> rise*" [string trim $line]]} {
      set rising 1
    } elseif {$rising && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $line -> early late]} {
      return [list $early $late]
    }
  }
  error "no latency of $clock at $corner"
}

set period [get_property [get_clocks core_clk] period]
set unit_clocks [dict create]
foreach corner $corners {
  set_mode $corner
  set number 0
  dict for {instance fields} $instances {
    set name unit_clk_[incr number]
    set roots [clock_roots $instance]
    set_sense -stop_propagation -clocks [get_clocks core_clk] $roots
    create_clock -name $name -period $period $roots
    dict set unit_clocks $instance $name
  }
  set_propagated_clock [get_clocks {core_clk unit_clk_*}]
}

# -----------------------------------------------------------------------------
# Top-level clock tree
# -----------------------------------------------------------------------------
# The top level has no tree of its own yet. It is taken to balance the
# registers of all units, as a tree built around the units' own trees does:
# each unit's clock arrives late enough that the middle of its registers'
# latency meets that of the unit with the longest tree (at the slow corner),
# and the top level's registers and ports are clocked at that latency too.
# The tree is a chain of buffers, so at the fast corner every delay of the
# top level is scaled by the ratio of the two corners' latencies in the
# longest tree.
set slow [lindex $corners 0]
set middle [dict create]
foreach corner $corners {
  dict for {instance name} $unit_clocks {
    lassign [latency_of $name $corner] early late
    dict set middle $instance $corner [expr {($early + $late) / 2.0}]
    lappend lines [format "clock %s %s %s early %.1f late %.1f" \
                     $corner $instance [lindex [dict get $instances $instance] 0] $early $late]
  }
}

set longest {}
set target 0.0
dict for {instance values} $middle {
  if {[dict get $values $slow] > $target} {
    set target [dict get $values $slow]
    set longest $instance
  }
}

foreach corner $corners {
  set scale [expr {[dict get $middle $longest $corner] / $target}]
  set_mode $corner
  set top_latency [expr {$scale * $target}]
  set_clock_latency -source $top_latency [get_clocks {core_clk port_clk}]
  dict for {instance name} $unit_clocks {
    set insertion [expr {$scale * ($target - [dict get $middle $instance $slow])}]
    set_clock_latency -source $insertion [get_clocks $name]
    lappend lines [format "insertion %s %s %.1f" $corner $instance $insertion]
  }
  lappend lines [format "top_latency %s %.1f scale %.3f longest %s" $corner $top_latency $scale $longest]
  set_clock_uncertainty -setup $::setup_uncertainty [all_clocks]
  set_clock_uncertainty -hold $::hold_uncertainty [all_clocks]
}

# -----------------------------------------------------------------------------
# Slack at each corner
# -----------------------------------------------------------------------------
# Worst slack of a kind in one scene, or none if no path is checked there
proc worst_of {corner delay groups} {
  set worst none
  foreach group $groups {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -path_group [list $group] \
                -sort_by_slack -group_path_count 1 -endpoint_path_count 1]
    foreach end $ends {
      set slack [get_property $end slack]
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  return $worst
}

proc slack_text {slack} {
  return [expr {$slack eq "none" ? "none" : [format %.1f $slack]}]
}

set data_groups {}
foreach group [sta::path_group_names] {
  if {$group ni {asynchronous unconstrained}} {
    lappend data_groups $group
  }
}

foreach corner $corners {
  set_mode $corner
  lappend lines [format "corner %s setup_slack %s hold_slack %s" $corner \
                   [slack_text [worst_of $corner max $data_groups]] \
                   [slack_text [worst_of $corner min $data_groups]]]
}

# -----------------------------------------------------------------------------
# Reset release at each corner
# -----------------------------------------------------------------------------
# A clear or set driven by a cell without inputs (a tie cell) is never
# released. Every other one must have a recovery and a removal check, and
# each that has none is listed. Only the synchronizer's own stages, behind
# the false path of the reset pin, may be among them.
set released {}
foreach pin [all_registers -async_pins] {
  set tied 0
  foreach net [get_nets -quiet -of_objects $pin] {
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
      set cell [get_cells -of_objects $driver]
      if {[llength [get_pins -quiet -of_objects $cell -filter "direction == input"]] == 0} {
        set tied 1
      }
    }
  }
  if {!$tied} {
    lappend released [get_full_name $pin]
  }
}

foreach corner $corners {
  set_mode $corner
  set figures [list reset $corner]
  set unchecked {}
  foreach {check delay} {recovery max removal min} {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -path_group asynchronous \
                -sort_by_slack -endpoint_path_count 1 \
                -group_path_count [expr {[llength $released] + 1}]]
    set worst none
    if {[llength $ends]} {
      set worst [format %.1f [get_property [lindex $ends 0] slack]]
    }
    lappend figures ${check}_slack $worst ${check}_checked [llength $ends]
    set checked [dict create]
    foreach end $ends {
      dict set checked [get_full_name [get_property $end endpoint]] 1
    }
    foreach pin $released {
      if {![dict exists $checked $pin]} {
        lappend unchecked "unchecked $corner $check $pin"
      }
    }
  }
  lappend lines [join [concat $figures [list released [llength $released]]] " "] {*}$unchecked
}

# -----------------------------------------------------------------------------
# Paths between units
# -----------------------------------------------------------------------------
# Every path that enters or leaves a unit passes one of its data pins. The
# three worst of each path group, which is the clock of the capturing unit,
# are listed with their start and end.
set boundary {}
dict for {instance fields} $instances {
  foreach pin [get_pins -of_objects [get_cells $instance]] {
    if {[get_full_name $pin] ne "$instance/clk_i"} {
      lappend boundary $pin
    }
  }
}

set handle [open $paths_path w]
foreach corner $corners {
  set_mode $corner
  set figures [list between $corner]
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -through $boundary \
                -sort_by_slack -group_path_count 3 -endpoint_path_count 1]
    set worst none
    foreach end $ends {
      set slack [get_property $end slack]
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
    lappend figures ${check}_slack [slack_text $worst] ${check}_paths [llength $ends]
    foreach end [lsort -command {apply {{a b} {
        expr {[get_property $a slack] < [get_property $b slack] ? -1 : 1}}}} $ends] {
      puts $handle [format "%s %s %8.1f  %s -> %s" $corner $check [get_property $end slack] \
                      [get_full_name [get_property $end startpoint]] \
                      [get_full_name [get_property $end endpoint]]]
    }
  }
  lappend lines [join $figures " "]
}
close $handle

set handle [open $summary_path w]
puts $handle [join $lines "\n"]
close $handle
