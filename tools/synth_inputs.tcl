# =============================================================================
# synth_inputs.tcl : slow-corner libraries and the RTL file list
# =============================================================================
# Sourced by the synthesis scripts with file_list set. Leaves libdir and
# files for the caller.

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs   {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend libs {*}[glob $libdir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
foreach macro {fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64} {
  lappend libs $libdir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} $libs

# -----------------------------------------------------------------------------
# Design files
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
