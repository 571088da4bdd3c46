# =============================================================================
# synth.tcl : full-design synthesis at the ASAP7 slow corner
# =============================================================================
# Run from the repository root: the words are the output folder, the file
# list and, optionally, the thread count, a top other than the block's, the
# module that this top is built from and the module's parameters as
# name=value. The inner stages that guide the equivalence checker go to
# stages/.

set outdir     [lindex $argv 0]
set file_list  [lindex $argv 1]
set threads    [expr {[llength $argv] > 2 ? [lindex $argv 2] : 1}]
set top        [expr {[llength $argv] > 3 ? [lindex $argv 3] : "pcn_rx_top"}]
set module     [expr {[llength $argv] > 4 ? [lindex $argv 4] : $top}]
set parameters [lrange $argv 5 end]
file mkdir $outdir

source [file join [file dirname [info script]] synth_inputs.tcl]

# Registers keep their polarity and take the RTL path with a slash, so the
# netlist can be proved against the source and annotated from its VCDs.
set_design_rules -same_polarity
set_flatten_separator /

set options {}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl -top $module -define PCN_ASAP7_CELLS -ignore_assertions {*}$options {*}$files
link_design $module
read_sdc syn/pcn_rx_top.sdc

# -----------------------------------------------------------------------------
# Synthesis and reports
# -----------------------------------------------------------------------------
set_thread_count $threads
synthesize -effort medium -goal speed -stages $outdir/stages

write_verilog $outdir/$top.v

# A unit built from a module with other parameters gets a name of its own,
# so that the layout and the timing of the whole block tell them apart.
if {$module ne $top} {
  set handle [open $outdir/$top.v]
  set netlist [read $handle]
  close $handle
  set header [string first "\nmodule ${module}(" $netlist]
  if {$header < 0} {
    error "no module $module in $outdir/$top.v"
  }
  set start [expr {$header + [string length "\nmodule "]}]
  set netlist [string replace $netlist $start [expr {$start + [string length $module] - 1}] $top]
  set handle [open $outdir/$top.v w]
  puts -nonewline $handle $netlist
  close $handle
}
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
