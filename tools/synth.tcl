# =============================================================================
# synth.tcl : full-design synthesis at the ASAP7 slow corner
# =============================================================================
# Run from the repository root: the words are the output folder and the
# file list.

set outdir    [lindex $argv 0]
set file_list [lindex $argv 1]
file mkdir $outdir

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
set platform $::env(FLOW_HOME)/platforms/asap7
set libdir   $platform/lib/NLDM
set libs     {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend libs {*}[glob $libdir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
foreach macro {fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64} {
  lappend libs $libdir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} $libs

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set files {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "-*" $line]} {
    lappend files $line
  }
}
close $handle

read_rtl -top pcn_rx_top -define PCN_ASAP7_CELLS -ignore_assertions {*}$files
link_design pcn_rx_top
read_sdc syn/pcn_rx_top.sdc

# -----------------------------------------------------------------------------
# Synthesis and reports
# -----------------------------------------------------------------------------
set_thread_count [exec nproc]
synthesize -effort medium -goal speed

set report [open $outdir/synth_report.txt w]
puts $report "wns [worst_slack -max]"
puts $report "tns [total_negative_slack -max]"
close $report
report_design_area
report_checks -path_count 5 -format end
write_verilog $outdir/pcn_rx_top.v
