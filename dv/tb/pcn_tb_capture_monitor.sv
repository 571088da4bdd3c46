// =============================================================================
// pcn_tb_capture_monitor.sv : capture reader samples against the RFIC record
// =============================================================================

module pcn_tb_capture_monitor
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         rsp_valid_i,
  input pcn_cap_rsp_t rsp_i
);

  int unsigned          position;
  logic [TimeWidth-1:0] window_start;

  initial position = 0;

  function automatic void take_response();
    pcn_raw_vec_t         expected;
    logic [TimeWidth-1:0] index_expected;

    seen_capture_reads++;

    // The first read of a window gives its start, and the later reads are
    // checked against it.
    if (position == 0) begin
      window_start = rsp_i.index;
    end else begin
      index_expected = window_start + TimeWidth'(bit_reverse(BinWidth'(position)));
      tb_check(rsp_i.index == index_expected,
               $sformatf("capture: read %0d of a window is sample %0d, expected %0d", position,
                         rsp_i.index, index_expected));
    end
    position = (position + 1) % FftSize;

    // antenna slots
    if (rsp_i.lost) return;
    if (!raw_lookup(rsp_i.index, expected)) begin
      tb_fail($sformatf("capture: sample %0d returned without lost but was never taken",
                        rsp_i.index));
      return;
    end
    for (int a = 0; a < NumAnt; a++) begin
      if (rsp_i.sample[a] != expected[a]) begin
        tb_fail($sformatf("capture: sample %0d antenna %0d is %0d,%0d, driven %0d,%0d",
                          rsp_i.index, a, rsp_i.sample[a].re, rsp_i.sample[a].im,
                          expected[a].re, expected[a].im));
        return;
      end
    end
    tb_pass();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) position = 0;
    else if (rsp_valid_i) take_response();
  end

endmodule
