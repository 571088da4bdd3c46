// =============================================================================
// pcn_tb_mrc_monitor.sv : equalizer output order check and record
// =============================================================================

module pcn_tb_mrc_monitor
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic        data_valid_i,
  input logic        data_ready_i,
  input pcn_eq_rsp_t data_i
);

  localparam int InnerEdge = 72;

  int          data_order[2][NumData];
  int unsigned position;
  string       symbol_problem;

  // ---------------------------------------------------------------------------
  // Data subcarrier order of both LLR orders
  // ---------------------------------------------------------------------------
  function automatic bit is_pilot(int f);
    int u;
    u = f < 0 ? f + UsedHalf : f + UsedHalf - 1;
    return u % PilotSpacing == PilotOffset;
  endfunction

  function automatic void build_orders();
    int count;
    for (int order = 0; order < 2; order++) begin
      count = 0;
      for (int half = 0; half < 2; half++) begin
        // order 0 takes the positive outer half first
        bit positive;
        positive = (half == 0) == (order == 0);
        for (int k = InnerEdge; k <= UsedHalf; k++) begin
          int f;
          f = positive ? k : k - UsedHalf - InnerEdge;
          if (!is_pilot(f)) begin
            data_order[order][count] = f;
            count++;
          end
        end
      end
      for (int f = -InnerEdge + 1; f < InnerEdge; f++) begin
        if (f != 0 && !is_pilot(f)) begin
          data_order[order][count] = f;
          count++;
        end
      end
      if (count != NumData) $fatal(1, "data subcarrier table holds %0d entries", count);
    end
  endfunction

  initial begin
    build_orders();
    position       = 0;
    symbol_problem = "";
  end

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------
  function automatic void take_data();
    int expected;
    int freq;
    int re;
    int im;
    freq = int'(data_i.freq);
    re   = int'(data_i.value.re);
    im   = int'(data_i.value.im);
    $fdisplay(fd_eq, "%0d %0d %0d %0d %0d %0d %0d %0d", cycle, data_i.desc.ctx.tag,
              data_i.desc.index, freq, re, im, data_i.weight, data_i.desc.lost);

    if (data_i.first && position != 0) begin
      tb_fail($sformatf("MRC: symbol cut short after %0d subcarriers", position));
      position = 0;
    end
    if (position == 0) symbol_problem = "";

    expected = data_order[data_i.order][position];
    if (symbol_problem == "") begin
      if (freq != expected)
        symbol_problem = $sformatf("subcarrier %0d is f = %0d, expected %0d", position,
                                   data_i.freq, expected);
      else if (data_i.first != (position == 0))
        symbol_problem = $sformatf("first %0d on subcarrier %0d", data_i.first, position);
      else if (data_i.final_bin != (position == NumData - 1))
        symbol_problem = $sformatf("final_bin %0d on subcarrier %0d", data_i.final_bin, position);
    end

    position++;
    if (position == NumData) begin
      seen_eq_symbols++;
      tb_check(symbol_problem == "", $sformatf("MRC: symbol %0d of tag %0d: %s", data_i.desc.index,
                                               data_i.desc.ctx.tag, symbol_problem));
      position = 0;
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) position = 0;
    else if (data_valid_i && data_ready_i) take_data();
  end

endmodule
