// =============================================================================
// power_window.sv : VCD of the block over a cycle window
// =============================================================================

module pcn_power_window;

  string           file;
  longint unsigned first;
  longint unsigned last;
  int              depth;

  initial begin
    if (!$value$plusargs("vcd_file=%s", file)) file = "activity.vcd";
    if (!$value$plusargs("vcd_from=%d", first)) first = 0;
    if (!$value$plusargs("vcd_to=%d", last)) last = first + 10000;
    if (!$value$plusargs("vcd_depth=%d", depth)) depth = 0;

    wait (pcn_tb_pkg::cycle >= first);
    $dumpfile(file);
    // A flat netlist holds every net at the first level, and a depth of one
    // keeps the nets inside the cell models out of the dump.
    $dumpvars(depth, tb_top.u_dut);

    // End the run at the window's close, because $dumpoff would write every
    // signal as x and count those edges as activity.
    wait (pcn_tb_pkg::cycle >= last);
    $dumpflush;
    $display("activity window: cycles %0d to %0d dumped", first, last);
    $finish;
  end

endmodule
