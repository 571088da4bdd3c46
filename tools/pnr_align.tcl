# =============================================================================
# pnr_align.tcl : port clock follows the unit's own clock tree
# =============================================================================
# Sourced before each step of the layout flow. The virtual clock of the port
# delays takes the arrival of the clock at the unit's registers, so that the
# ports are timed against neighbours on a tree like this one.
align_virtual_clocks -follow
