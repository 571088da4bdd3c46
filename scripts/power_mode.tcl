# =============================================================================
# power_mode.tcl : power of one netlist activity dump at the slow corner
# =============================================================================
# Environment: NETLIST, VCD (a dump of the netlist run with every cell pin
# named), MODE, OUT, INSTANCES (the power report of every instance) and
# FLOW_HOME for the platform.

set netlist   $::env(NETLIST)
set vcd       $::env(VCD)
set mode      $::env(MODE)
set out       $::env(OUT)
set instances $::env(INSTANCES)

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------
set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO INVBUF OA SEQ SIMPLE} {
  foreach lib [glob $libdir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty $lib
  }
}
foreach macro {fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64} {
  read_liberty $libdir/$macro.lib
}

read_verilog $netlist
link_design pcn_rx_top
read_sdc syn/pcn_rx_top.sdc

# -----------------------------------------------------------------------------
# Activity
# -----------------------------------------------------------------------------
read_vcd -scope tb_top/u_dut $vcd

# Every cell pin is named in the dump, so a pin left to the tool's defaults
# means a dump that does not match the netlist. Each line of the report is
# either a count by source or an unannotated pin.
with_output_to_variable annotation { report_activity_annotation -report_unannotated }
puts [join [lrange [split $annotation "\n"] 0 40] "\n"]

set counts  [dict create]
set listed  0
set in_list 0
foreach line [split $annotation "\n"] {
  if {[string trim $line] eq ""} {
    continue
  }
  if {[regexp {^(\w+)\s+(\d+)$} $line -> source count]} {
    dict set counts $source $count
    set in_list 0
  } elseif {$line eq "Unannotated pins:"} {
    set in_list 1
  } elseif {$in_list && [regexp {^ \S+$} $line]} {
    incr listed
  } else {
    error "activity report line not understood: $line"
  }
}
if {![dict exists $counts unannotated]} {
  error "no unannotated count in the activity report"
}
if {![dict exists $counts vcd] || [dict get $counts vcd] == 0} {
  error "no pin annotated from the dump"
}
if {[dict get $counts unannotated] != 0 || $listed != 0} {
  error "[dict get $counts unannotated] pins without activity from the dump"
}

# -----------------------------------------------------------------------------
# Power
# -----------------------------------------------------------------------------
# The report is read back for the figures, because a second evaluation of the
# whole design takes as long as the first.
with_output_to_variable report { report_power -digits 6 }
puts $report

# Every line must be a heading, a rule, a group row or the share row, and
# every group must come exactly once.
set groups  {sequential combinational clock macro pad total}
set number  {[-+]?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?}
set percent {[0-9]+(?:\.[0-9]+)?%}
set figures [dict create]
foreach line [split $report "\n"] {
  set words [regexp -all -inline {\S+} $line]
  if {[llength $words] == 0 || [regexp {^-+$} $line]} {
    continue
  }
  if {$words eq {Group Internal Switching Leakage Total} ||
      $words eq {Power Power Power Power (Watts)}} {
    continue
  }
  if {[llength $words] == 3 && [regexp "^$percent\$" [lindex $words 0]] &&
      [regexp "^$percent\$" [lindex $words 1]] && [regexp "^$percent\$" [lindex $words 2]]} {
    continue
  }
  set group [string tolower [lindex $words 0]]
  if {[llength $words] == 6 && $group in $groups &&
      [regexp "^$number\$" [lindex $words 1]] && [regexp "^$number\$" [lindex $words 2]] &&
      [regexp "^$number\$" [lindex $words 3]] && [regexp "^$number\$" [lindex $words 4]] &&
      [regexp "^$percent\$" [lindex $words 5]]} {
    if {[dict exists $figures $group]} {
      error "power report row $group twice"
    }
    dict set figures $group [lrange $words 1 3]
    continue
  }
  error "power report line not understood: $line"
}
foreach group $groups {
  if {![dict exists $figures $group]} {
    error "no $group row in the power report"
  }
}

# First line: mode, dynamic, leakage and total power; then each group as
# internal, switching and leakage
lassign [dict get $figures total] internal switching leakage
set dynamic [expr {$internal + $switching}]
set handle [open $out w]
puts $handle [format "%s %.6e %.6e %.6e" $mode $dynamic $leakage [expr {$dynamic + $leakage}]]
foreach group $groups {
  puts $handle [format "%-14s %.6e %.6e %.6e" $group {*}[dict get $figures $group]]
}
close $handle

# -----------------------------------------------------------------------------
# Per-instance figures for the unit and group breakdown
# -----------------------------------------------------------------------------
# Every instance goes into one report, from the figures of the analysis above
report_power -instances [get_cells *] -digits 6 > $instances
puts "power figures written to $out and $instances"
