# =============================================================================
# glue.tcl : top-level logic of the block, units as boxes
# =============================================================================
# Run from the repository root: the words are the output folder, the file
# list, the thread count and the modules of the units. The units are kept
# with the ports of their text and replaced by their routed netlists when
# the block is timed. The reset synchronizer is kept too, so that the
# constraints find it.

set outdir    [lindex $argv 0]
set file_list [lindex $argv 1]
set threads   [lindex $argv 2]
set units     [lrange $argv 3 end]
set top       pcn_rx_top
file mkdir $outdir

source [file join [file dirname [info script]] synth_inputs.tcl]

# Units cannot be boxes, as their instances pass types as parameters
# (SV-037). They are kept instead, and a module with several sets of
# parameters is written once for each set.
set_design_rules -same_polarity
set_flatten_separator /
set_keep_hierarchy -ports [concat pcn_reset_sync $units]

read_rtl -top $top -define PCN_ASAP7_CELLS -ignore_assertions {*}$files
link_design $top
read_sdc syn/pcn_rx_top.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
set_thread_count $threads
synthesize -effort low -goal speed
write_verilog $outdir/$top.v
report_results > $outdir/results.txt
