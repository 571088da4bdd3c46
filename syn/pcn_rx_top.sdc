# =============================================================================
# pcn_rx_top.sdc : timing constraints, ASAP7 units (ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 2778
create_clock -name core_clk -period $clock_period [get_ports clk_i]

# Port delays refer to a virtual clock of the same period and phase, the
# clock of the registers on the other side. Its source latency is zero here,
# and a layout may give it the arrival of its own tree, because a unit's
# neighbours are registers of the same balanced tree.
create_clock -name port_clk -period $clock_period

# Hold is checked on one edge, so cycle jitter does not enter it and it gets
# a smaller margin than setup.
set setup_uncertainty 60
set hold_uncertainty  20
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {core_clk port_clk}]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks {core_clk port_clk}]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# The RFIC, APB and stream ports are registered on both sides, so each gets
# 30 % of the period outside the block at the slow corner and a small hold
# requirement at the fast one. A unit's ports get the same budgets during
# its layout, although some paths between units are not registered on both
# sides. Those paths are signed off by timing the routed units together,
# where the budgets play no part.
set data_inputs  [all_inputs -no_clocks]
set input_max    [expr {0.30 * $clock_period}]
set input_min    20
set output_max   [expr {0.30 * $clock_period}]
set output_min   20

set_input_delay  -max $input_max  -clock port_clk $data_inputs
set_input_delay  -min $input_min  -clock port_clk $data_inputs
set_output_delay -max $output_max -clock port_clk [all_outputs]
set_output_delay -min $output_min -clock port_clk [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# Inside a unit, rst_ni is the output of the block's reset synchronizer. It
# is timed as a retimed input: the synchronizer's clock-to-output and the
# block's own reset tree to the unit take 40 % of the period, and the unit's
# clears and data paths get the rest. Its release is then checked for
# recovery and removal at every asynchronous clear.
set reset_max    [expr {0.40 * $clock_period}]
set reset_min    20

if {[llength [get_cells -quiet u_reset_sync]]} {
  # The scan bypass of the synchronizer is held off in operation, so the
  # test pin is timed at 0 and the pin reaches the synchronizer alone.
  set_case_analysis 0 [get_ports test_mode_i]

  # With the bypass off, the pin only enters the synchronizer, whose two
  # stages retime its release, so its path carries no single-cycle
  # requirement. The synchronized reset is timed from the second stage.
  set_false_path -from [get_ports rst_ni]
} else {
  set_input_delay -max $reset_max -clock port_clk [get_ports rst_ni]
  set_input_delay -min $reset_min -clock port_clk [get_ports rst_ni]
}
