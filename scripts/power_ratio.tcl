# =============================================================================
# power_ratio.tcl : listen against receive dynamic power
# =============================================================================
# Words: the figure files of the listen and the receive run.

set target 0.15

proc read_figures {path} {
  set handle [open $path]
  set words [regexp -all -inline {\S+} [gets $handle]]
  close $handle
  if {[llength $words] != 4} {
    error "no figure line in $path"
  }
  return [lrange $words 1 3]
}

lassign [read_figures [lindex $argv 0]] listen_dynamic listen_leakage listen_total
lassign [read_figures [lindex $argv 1]] receive_dynamic receive_leakage receive_total

set ratio [expr {$listen_dynamic / $receive_dynamic}]

puts [format "%-8s %12s %12s %12s" mode dynamic leakage total]
puts [format "%-8s %12.4e %12.4e %12.4e" listen $listen_dynamic $listen_leakage $listen_total]
puts [format "%-8s %12.4e %12.4e %12.4e" receive $receive_dynamic $receive_leakage $receive_total]
puts [format "listen / receive dynamic power: %.2f %% (target at most %.0f %%)" \
        [expr {100.0 * $ratio}] [expr {100.0 * $target}]]

if {$ratio > $target} {
  puts "power ratio: FAIL"
  exit 1
}
puts "power ratio: PASS"
