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
# Clock of each unit and of each clock gate
# -----------------------------------------------------------------------------
# Every unit instance gets a clock of its own at the cells that its clock
# port drives, and the core clock stops there. A clock gate of the top level
# gets a clock of its own at its clock pin, which ends at the units it
# drives. The core clock keeps the top level's registers and ports.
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

# Cell that drives a unit's clock port, or none for the block's clock pin.
# Only a gate whose own clock pin is on the block's clock net is modelled.
set block_clock_net [get_full_name [get_nets clk_i]]
proc clock_driver {instance} {
  set net [get_nets -of_objects [get_pins $instance/clk_i]]
  if {[get_full_name $net] eq $::block_clock_net} {
    return none
  }
  foreach pin [get_pins -quiet -of_objects $net] {
    if {![get_property $pin is_hierarchical] && [get_property $pin direction] eq "output"} {
      set cell [get_cells -of_objects $pin]
      foreach input [get_pins -of_objects $cell -filter "direction == input"] {
        if {[get_full_name [get_nets -of_objects $input]] eq $::block_clock_net} {
          return [list [get_full_name $cell] [get_full_name $input] [get_full_name $pin]]
        }
      }
    }
  }
  error "clock of $instance comes neither from clk_i nor from a gate on it"
}

set gates [dict create]
set gates_of [dict create]
dict for {instance fields} $instances {
  set driver [clock_driver $instance]
  if {$driver ne "none"} {
    lassign $driver cell clock_pin out_pin
    if {![dict exists $gates $cell]} {
      dict set gates $cell [dict create clock_pin $clock_pin out_pin $out_pin units {}]
    }
    dict with gates $cell {
      lappend units $instance
    }
    dict set gates_of $instance $cell
  }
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
set gate_clocks [dict create]
foreach corner $corners {
  set_mode $corner
  set number 0
  dict for {cell fields} $gates {
    set name gate_clk_[incr number]
    set pin [get_pins [dict get $fields clock_pin]]
    set_sense -stop_propagation -clocks [get_clocks core_clk] $pin
    create_clock -name $name -period $period $pin
    dict set gate_clocks $cell $name
  }
  set_propagated_clock [get_clocks {core_clk gate_clk_*}]
}

# Latest rising arrival of a clock at a pin in one scene
proc arrival_of {clock pin corner} {
  set_mode $corner
  with_output_to_variable text {
    report_arrival -scene $corner -digits 3 $pin
  }
  foreach line [split $text "\n"] {
    if {[regexp {^\((\S+) \^\) r (-?[0-9.]+):(-?[0-9.]+) } $line -> name early late]
        && $name eq $clock} {
      return $late
    }
  }
  error "no rising arrival of $clock at $pin at $corner"
}

# Delay from each gate's clock pin to the clock cells of each of its units,
# taken before the units' own clocks end the gate's there
set gate_delays [dict create]
foreach corner $corners {
  dict for {cell fields} $gates {
    set name [dict get $gate_clocks $cell]
    set start [arrival_of $name [dict get $fields clock_pin] $corner]
    foreach instance [dict get $fields units] {
      set delay 0.0
      foreach root [clock_roots $instance] {
        set delay [expr {max($delay, [arrival_of $name [get_full_name $root] $corner] - $start)}]
      }
      dict set gate_delays $corner $instance $delay
    }
  }
}

set unit_clocks [dict create]
foreach corner $corners {
  set_mode $corner
  set number 0
  dict for {instance fields} $instances {
    set name unit_clk_[incr number]
    set roots [clock_roots $instance]
    set_sense -stop_propagation -clocks [get_clocks {core_clk gate_clk_*}] $roots
    create_clock -name $name -period $period $roots
    dict set unit_clocks $instance $name
  }
  set_propagated_clock [get_clocks {core_clk unit_clk_* gate_clk_*}]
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
#
# A clock gate sits in the tree ahead of its units, so its clock pin sees
# the edge earlier than their clock cells by its delay and the wires to
# them, as the netlist loads it at each corner. Where it drives several
# units, it serves the one that needs the edge first, and the branches
# behind it delay the others. The tree's root delay keeps every branch at
# or after the block's clock pin. It moves every clock alike, so it
# changes no slack.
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

set gate_figures [dict create]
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
  set insertion [dict create]
  dict for {instance name} $unit_clocks {
    dict set insertion $instance [expr {$scale * ($target - [dict get $middle $instance $slow])}]
  }

  set gate_latency [dict create]
  set root 0.0
  dict for {cell fields} $gates {
    set latency {}
    foreach instance [dict get $fields units] {
      set delay [dict get $gate_delays $corner $instance]
      set candidate [expr {[dict get $insertion $instance] - $delay}]
      if {$latency eq "" || $candidate < $latency} {
        set latency $candidate
        set gate_delay $delay
      }
    }
    dict set gate_latency $cell [list $latency $gate_delay]
    set root [expr {max($root, -$latency)}]
  }

  set_mode $corner
  set top_latency [expr {$root + $scale * $target}]
  set_clock_latency -source $top_latency [get_clocks {core_clk port_clk}]
  dict for {instance name} $unit_clocks {
    set latency [expr {$root + [dict get $insertion $instance]}]
    set_clock_latency -source $latency [get_clocks $name]
    set driver [expr {[dict exists $gates_of $instance] ? [dict get $gates_of $instance] : "clk_i"}]
    lappend lines [format "insertion %s %s %.1f from %s" $corner $instance $latency $driver]
  }
  dict for {cell name} $gate_clocks {
    lassign [dict get $gate_latency $cell] latency delay
    set latency [expr {$root + $latency}]
    set_clock_latency -source $latency [get_clocks $name]
    dict set gate_latency $cell [list $latency $delay]
  }
  dict set gate_figures $corner $gate_latency
  lappend lines [format "top_latency %s %.1f scale %.3f longest %s root %.1f" \
                   $corner $top_latency $scale $longest $root]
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
# Enables of the clock gates
# -----------------------------------------------------------------------------
# The worst setup and hold path into each gate, at every input but its
# clock, is listed with the gate's clock latency and delay.
set enable_paths {}
foreach corner $corners {
  set_mode $corner
  dict for {cell fields} $gates {
    set inputs {}
    foreach pin [get_pins -of_objects [get_cells $cell] -filter "direction == input"] {
      if {[get_full_name $pin] ne [dict get $fields clock_pin]} {
        lappend inputs $pin
      }
    }
    lassign [dict get $gate_figures $corner $cell] latency delay
    set figures [format "gate %s %s latency %.1f delay %.1f units %d" \
                   $corner $cell $latency $delay [llength [dict get $fields units]]]
    foreach {check delay_kind} {setup max hold min} {
      set ends [find_timing_paths -path_delay $delay_kind -scenes $corner -to $inputs \
                  -sort_by_slack -group_path_count 1 -endpoint_path_count 1]
      set worst none
      set start none
      foreach end $ends {
        set slack [get_property $end slack]
        if {$worst eq "none" || $slack < $worst} {
          set worst $slack
          set start [get_full_name [get_property $end startpoint]]
          set finish [get_full_name [get_property $end endpoint]]
        }
      }
      append figures [format " %s_slack %s" $check [slack_text $worst]]
      if {$worst ne "none"} {
        lappend enable_paths [format "%s enable %s %8.1f  %s -> %s" \
                                $corner $check $worst $start $finish]
      }
    }
    lappend lines $figures
  }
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
puts $handle [join $enable_paths "\n"]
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
