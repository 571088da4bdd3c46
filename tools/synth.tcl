# =============================================================================
# synth.tcl : full-design synthesis at the ASAP7 slow corner
# =============================================================================
# Run from the repository root: the words are the output folder, the file
# list and, optionally, the thread count and a top other than the block's.
# The inner stages that guide the equivalence checker go to stages/.

set outdir    [lindex $argv 0]
set file_list [lindex $argv 1]
set threads   [expr {[llength $argv] > 2 ? [lindex $argv 2] : 1}]
set top       [expr {[llength $argv] > 3 ? [lindex $argv 3] : "pcn_rx_top"}]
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
  set line [string trim [regsub {//.*$} $line ""]]
  if {$line ne "" && ![string match "-*" $line]} {
    lappend files $line
  }
}
close $handle

# Registers keep their polarity and take the RTL path with a slash, so the
# netlist can be proved against the source and annotated from its VCDs.
set_design_rules -same_polarity
set_flatten_separator /

read_rtl -top $top -define PCN_ASAP7_CELLS -ignore_assertions {*}$files
link_design $top
read_sdc syn/pcn_rx_top.sdc

# -----------------------------------------------------------------------------
# Synthesis and reports
# -----------------------------------------------------------------------------
set_thread_count $threads
synthesize -effort medium -goal speed -stages $outdir/stages

write_verilog $outdir/$top.v
write_register_record $outdir/registers.txt

report_results > $outdir/results.txt
set figures [dict create]
set handle [open $outdir/results.txt]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^(cells|registers|area) ([0-9.]+)$} $line -> name value]} {
    dict set figures $name $value
  }
}
close $handle

set report [open $outdir/synth_report.txt w]
foreach name {cells registers area} {
  if {![dict exists $figures $name]} {
    error "no $name figure in the synthesis results"
  }
  puts $report "$name [dict get $figures $name]"
}
puts $report "wns [worst_slack -max]"
puts $report "tns [total_negative_slack -max]"
close $report

report_results
report_design_area
report_cell_usage
report_checks -path_count 10
report_checks -path_count 20000 -format end > $outdir/endpoints.txt
report_estimate -path_count 10
