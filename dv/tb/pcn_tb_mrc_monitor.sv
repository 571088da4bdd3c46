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

  // order of the last start subcarrier seen
  int          data_order[NumData];
  int          order_start;
  bit          order_empty;

  // symbol state
  int unsigned position;
  int          symbol_start;
  string       symbol_problem;

  initial begin
    order_start    = 0;
    order_empty    = 1'b1;
    position       = 0;
    symbol_start   = 0;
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
    int start_sc;
    freq     = int'(data_i.freq);
    re       = int'(data_i.value.re);
    im       = int'(data_i.value.im);
    start_sc = int'(data_i.start_sc);
    $fdisplay(fd_eq, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, data_i.desc.ctx.tag,
              data_i.desc.index, freq, re, im, data_i.weight, data_i.desc.lost, start_sc);

    if (data_i.first && position != 0) begin
      tb_fail($sformatf("MRC: symbol cut short after %0d subcarriers", position));
      position = 0;
    end
    if (position == 0) begin
      symbol_problem = "";
      symbol_start   = start_sc;
      if (!start_sc_legal(start_sc))
        symbol_problem = $sformatf("start subcarrier %0d is not above an outer pilot", start_sc);
      else if (start_sc != order_start || order_empty) begin
        llr_order(start_sc, data_order);
        order_start = start_sc;
        order_empty = 1'b0;
      end
    end

    expected = data_order[position];
    if (symbol_problem == "") begin
      if (start_sc != symbol_start)
        symbol_problem = $sformatf("start subcarrier changes to %0d on subcarrier %0d", start_sc,
                                   position);
      else if (freq != expected)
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
