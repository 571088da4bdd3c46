# =============================================================================
# pnr_align.tcl : port clock follows the unit's own clock tree
# =============================================================================
# Sourced before each step of the layout flow. The virtual clock of the port
# delays takes the arrival of the clock at the unit's registers, so that the
# ports are timed against neighbours on a tree like this one.

# -----------------------------------------------------------------------------
# One mode per corner
# -----------------------------------------------------------------------------
# A virtual clock has one latency in its mode, which spans the tree of every
# corner of that mode. With PORT_CLOCK_PER_CORNER set, each corner is timed in
# a mode of its own, so that the port clock takes that corner's own tree. The
# scenes that the flow defined before this hook cannot be deleted, so they
# stay behind in a mode without constraints, and the corner names reach the
# new scenes.
if {[info exists ::env(PORT_CLOCK_PER_CORNER)] && $::env(PORT_CLOCK_PER_CORNER)} {
  set constraints $::env(OBJECTS_DIR)/port_clock_corners.sdc
  write_sdc $constraints
  set_mode flow_corners

  foreach corner $::env(CORNERS) {
    read_sdc -mode $corner $constraints
    define_scene $corner -mode $corner \
      -liberty $::env([string toupper $corner]_LIB_FILES)
  }
  set_scene [lindex $::env(CORNERS) 0]
}

align_virtual_clocks -follow
