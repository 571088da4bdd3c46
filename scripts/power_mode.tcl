# =============================================================================
# power_mode.tcl : power of one activity dump at the slow corner
# =============================================================================
# Environment: NETLIST, VCD (renamed to netlist pins), MODE, OUT, and
# FLOW_HOME for the platform.

set netlist $::env(NETLIST)
set vcd     $::env(VCD)
set mode    $::env(MODE)
set out     $::env(OUT)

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
# Activity and power
# -----------------------------------------------------------------------------
read_vcd -scope tb/dut $vcd
report_activity_annotation
report_power

# total, sequential, combinational, clock, macro, pad: internal, switching,
# leakage and total each
set figures [sta::design_power [sta::cmd_scene]]
set dynamic [expr {[lindex $figures 0] + [lindex $figures 1]}]
set line [format "%s %.6e %.6e %.6e" $mode $dynamic [lindex $figures 2] [lindex $figures 3]]
puts "mode dynamic leakage total (W): $line"

set handle [open $out w]
puts $handle $line
close $handle
