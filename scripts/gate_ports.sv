// =============================================================================
// gate_ports.sv : trace of the block's outputs, unknowns flagged
// =============================================================================

module pcn_gate_ports;

  string       file;
  int          fd;
  int unsigned control_unknown;
  int unsigned payload_unknown;
  int unsigned idle_unknown;
  int unsigned line_count;
  logic        reset_seen;
  string       line;
  string       line_last;

  // ---------------------------------------------------------------------------
  // Controls and qualified payload
  // ---------------------------------------------------------------------------
  // Read data counts only in the access phase of a read, and the stream's
  // payload only with TVALID, as the protocols define them.
  logic        read_data_valid;
  logic        beat_valid;

  assign read_data_valid = tb_top.psel && tb_top.penable && !tb_top.pwrite && tb_top.u_dut.pready_o;
  assign beat_valid = tb_top.u_dut.m_axis_tvalid_o;

  function automatic string unknown_controls();
    string names;
    names = "";
    if ($isunknown(tb_top.u_dut.rf_gain_o)) names = {names, " rf_gain_o"};
    if ($isunknown(tb_top.u_dut.pready_o)) names = {names, " pready_o"};
    if ($isunknown(tb_top.u_dut.pslverr_o)) names = {names, " pslverr_o"};
    if ($isunknown(tb_top.u_dut.m_axis_tvalid_o)) names = {names, " m_axis_tvalid_o"};
    if ($isunknown(tb_top.u_dut.irq_o)) names = {names, " irq_o"};
    return names;
  endfunction

  function automatic logic payload_unknown_now(logic read_phase, logic beat_phase);
    logic unknown;
    unknown = 1'b0;
    if (read_phase !== 1'b0 && $isunknown(tb_top.u_dut.prdata_o)) unknown = 1'b1;
    if (beat_phase !== 1'b0 && $isunknown(
            {
              tb_top.u_dut.m_axis_tdata_o,
              tb_top.u_dut.m_axis_tkeep_o,
              tb_top.u_dut.m_axis_tlast_o,
              tb_top.u_dut.m_axis_tuser_o
            }
        )) begin
      unknown = 1'b1;
    end
    return unknown;
  endfunction

  function automatic logic idle_unknown_now(logic read_phase, logic beat_phase);
    logic unknown;
    unknown = 1'b0;
    if (read_phase === 1'b0 && $isunknown(tb_top.u_dut.prdata_o)) unknown = 1'b1;
    if (beat_phase === 1'b0 && $isunknown(
            {
              tb_top.u_dut.m_axis_tdata_o,
              tb_top.u_dut.m_axis_tkeep_o,
              tb_top.u_dut.m_axis_tlast_o,
              tb_top.u_dut.m_axis_tuser_o
            }
        )) begin
      unknown = 1'b1;
    end
    return unknown;
  endfunction

  function automatic string trace_line();
    string text;
    text = $sformatf(
        "%b %b %b %b %b",
        tb_top.u_dut.rf_gain_o,
        tb_top.u_dut.pready_o,
        tb_top.u_dut.pslverr_o,
        tb_top.u_dut.m_axis_tvalid_o,
        tb_top.u_dut.irq_o
    );
    if (read_data_valid === 1'b0) text = {text, " -"};
    else text = {text, $sformatf(" %h", tb_top.u_dut.prdata_o)};
    if (beat_valid === 1'b0) text = {text, " -"};
    else
      text = {
        text,
        $sformatf(
            " %h %h %b %h",
            tb_top.u_dut.m_axis_tdata_o,
            tb_top.u_dut.m_axis_tkeep_o,
            tb_top.u_dut.m_axis_tlast_o,
            tb_top.u_dut.m_axis_tuser_o
        )
      };
    return text;
  endfunction

  initial begin
    if (!$value$plusargs("port_trace=%s", file)) file = "ports.txt";
    fd = $fopen(file, "w");
    if (fd == 0) $error("cannot write %s", file);
    control_unknown = 0;
    payload_unknown = 0;
    idle_unknown    = 0;
    line_count      = 0;
    reset_seen      = 1'b0;
    line_last       = "";
  end

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------
  // Outputs are read on the falling edge, half a period after the rising edge
  // that launched them, so zero-delay gates have settled in either run. The
  // checks start at the first falling edge with reset applied.
  always @(negedge tb_top.clk) begin
    if (tb_top.rst_n === 1'b0) reset_seen = 1'b1;

    if (reset_seen) begin
      if (unknown_controls() != "") begin
        if (control_unknown < 20) begin
          $display("unknown control output at cycle %0d:%s", pcn_tb_pkg::cycle, unknown_controls());
        end
        control_unknown++;
      end
      if (payload_unknown_now(read_data_valid, beat_valid)) begin
        if (payload_unknown < 20) begin
          $display("unknown payload in a transfer at cycle %0d", pcn_tb_pkg::cycle);
        end
        payload_unknown++;
      end
      if (idle_unknown_now(read_data_valid, beat_valid)) idle_unknown++;

      line = trace_line();
      if (line != line_last) begin
        $fdisplay(fd, "%0d %s", pcn_tb_pkg::cycle, line);
        line_last = line;
        line_count++;
      end
    end
  end

  final begin
    $display("port trace: %0d changes, unknowns in %0d control, %0d transfer and %0d idle cycles",
             line_count, control_unknown, payload_unknown, idle_unknown);
    $fclose(fd);
  end

endmodule
