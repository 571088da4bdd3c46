# =============================================================================
# power_mode.tcl : power of one netlist activity dump at the slow corner
# =============================================================================
# Environment: NETLIST, VCD (a dump of the netlist run with every cell pin
# named), MODE, OUT, INSTANCES (per-instance figures written there) and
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
# means a dump that does not match the netlist.
with_output_to_variable annotation { report_activity_annotation -report_unannotated }
if {![regexp {unannotated\s+(\d+)} $annotation -> unannotated]} {
  error "no unannotated count in the activity report"
}
puts [join [lrange [split $annotation "\n"] 0 40] "\n"]
if {$unannotated != 0} {
  error "$unannotated pins without activity from the dump"
}

# -----------------------------------------------------------------------------
# Power
# -----------------------------------------------------------------------------
# The report is read back for the figures, because a second evaluation of the
# whole design takes as long as the first.
with_output_to_variable report { report_power -digits 6 }
puts $report

set groups {sequential combinational clock macro pad total}
set figures [dict create]
foreach line [split $report "\n"] {
  set words [regexp -all -inline {\S+} $line]
  set group [string tolower [lindex $words 0]]
  if {[llength $words] >= 5 && $group in $groups && [string is double [lindex $words 1]]} {
    dict set figures $group [lrange $words 1 3]
  }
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
set handle [open $instances w]
foreach instance [get_cells *] {
  lassign [sta::instance_power $instance [sta::cmd_scene]] internal switching leakage
  puts $handle [format "%s %s %.6e %.6e %.6e" [get_full_name $instance] \
                  [get_property $instance ref_name] $internal $switching $leakage]
}
close $handle
puts "power figures written to $out"
