// =============================================================================
// power_window.sv : VCD of the block over a cycle window
// =============================================================================

module pcn_power_window;

  string           file;
  longint unsigned first;
  longint unsigned last;

  initial begin
    if (!$value$plusargs("vcd_file=%s", file)) file = "activity.vcd";
    if (!$value$plusargs("vcd_from=%d", first)) first = 0;
    if (!$value$plusargs("vcd_to=%d", last)) last = first + 10000;

    wait (pcn_tb_pkg::cycle >= first);
    $dumpfile(file);
    $dumpvars(0, tb_top.u_dut);

    // End the run at the window's close, because $dumpoff would write every
    // signal as x and count those edges as activity.
    wait (pcn_tb_pkg::cycle >= last);
    $dumpflush;
    $finish;
  end

endmodule
