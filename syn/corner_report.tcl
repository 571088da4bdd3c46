# =============================================================================
# corner_report.tcl : per-corner slack, wiring and port summary at finish
# =============================================================================
# Runs after the final report, on the routed design with its parasitics. The
# summary holds one figure a line, in the form that layout_table.py reads.

set summary_path $::env(REPORTS_DIR)/6_finish_summary.rpt
set lines [list "unit $::env(DESIGN_NAME)"]
set block [ord::get_db_block]

# -----------------------------------------------------------------------------
# Slack at each corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  lappend lines [format "corner %s setup_slack %.1f hold_slack %.1f" $corner $setup $hold]
}

# -----------------------------------------------------------------------------
# Reset release at each corner
# -----------------------------------------------------------------------------
# A clear or set driven by a cell without inputs (a tie cell) is never
# released. Every other one must have a recovery and a removal check, or
# the reset is not timed.
set released 0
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
    incr released
  }
}

foreach corner $::env(CORNERS) {
  set figures [list reset $corner]
  foreach {check delay} {recovery max removal min} {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -path_group asynchronous \
                -sort_by_slack -endpoint_path_count 1 -group_path_count [expr {$released + 1}]]
    set worst none
    if {[llength $ends]} {
      set worst [format %.1f [get_property [lindex $ends 0] slack]]
    }
    lappend figures ${check}_slack $worst ${check}_checked [llength $ends]
  }
  lappend lines [join [concat $figures [list released $released]] " "]
}

# -----------------------------------------------------------------------------
# Wiring: signal nets with two or more pins and no wire
# -----------------------------------------------------------------------------
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
lappend lines "nets $nets" "unrouted_nets $unrouted"

# Design rules of the final wires, checked anew
set drc_path $::env(REPORTS_DIR)/6_finish_drc.rpt
drt::check_drc -output_file $drc_path
set violations 0
set written 0
if {[file exists $drc_path]} {
  set handle [open $drc_path]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^\s*violation type:} $line]} {
      incr violations
    }
    if {[string trim $line] ne ""} {
      incr written
    }
  }
  close $handle
}
# A report that holds text but no violation in the known form is not read
# as clean: its line has no figure, so the table refuses it.
if {$written > 0 && $violations == 0} {
  lappend lines "route_violations unread in $drc_path"
} else {
  lappend lines "route_violations $violations"
}

# -----------------------------------------------------------------------------
# Port delays: every data port has its own minimum and maximum
# -----------------------------------------------------------------------------
set sdc_path $::env(REPORTS_DIR)/6_finish_ports.sdc
write_sdc -no_timestamp $sdc_path
set handle [open $sdc_path]
set sdc_text [read $handle]
close $handle

set constrained [dict create]
foreach line [split $sdc_text "\n"] {
  if {![regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports (\{[^\}]+\}|\S+)\]$} \
          $line -> direction bound port_names]} {
    continue
  }
  set port_names [string trim $port_names "{}"]
  foreach port $port_names {
    dict set constrained $port $bound 1
  }
}

set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}

set ports 0
set without 0
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name in $clock_ports} {
    continue
  }
  incr ports
  if {![dict exists $constrained $name min] || ![dict exists $constrained $name max]} {
    incr without
    puts "port without a minimum and a maximum delay: $name"
  }
}
lappend lines "ports $ports" "ports_without_min_max $without"

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------
set core [$block getCoreArea]
set micron [$block getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) / $micron * double([$core dy]) / $micron}]
set std_cells 0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![$master isFiller]} {
    incr std_cells
  }
}
lappend lines [format "core_area %.1f" $core_area] "std_cells $std_cells" "macros $macros"

set handle [open $summary_path w]
puts $handle [join $lines "\n"]
close $handle
