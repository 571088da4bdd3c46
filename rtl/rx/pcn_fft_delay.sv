// =============================================================================
// pcn_fft_delay.sv : FFT delay-feedback line, flops or SRAM
// =============================================================================

module pcn_fft_delay #(
    parameter int Depth = 4,
    parameter int Width = 34,
    parameter int SramDepth = 256,
    localparam int PosWidth = 12
) (
    input  logic                clk_i,
    input  logic                sleep_i,
    input  logic                step_i,
    input  logic [PosWidth-1:0] pos_i,
    input  logic [PosWidth-1:0] pos_next_i,
    input  logic [   Width-1:0] data_i,
    output logic [   Width-1:0] data_o
);

  if (Depth < SramDepth) begin : g_flops

    // -------------------------------------------------------------------------
    // Shift register
    // -------------------------------------------------------------------------
    logic [Width-1:0] line_q[Depth];

    always_ff @(posedge clk_i) begin
      if (step_i) begin
        line_q[0] <= data_i;
        for (int i = 1; i < Depth; i++) begin
          line_q[i] <= line_q[i-1];
        end
      end
    end

    assign data_o = line_q[Depth-1];

    // verilator lint_off UNUSED
    // Position and sleep only steer the SRAM form of the line
    logic unused;
    assign unused = ^{sleep_i, pos_i, pos_next_i};
    // verilator lint_on UNUSED

  end else begin : g_sram

    // -------------------------------------------------------------------------
    // Double-width words at half rate
    // -------------------------------------------------------------------------
    // Entries 2j and 2j+1 share word j mod Words. Odd steps read the word
    // needed by the next two steps, even steps write the pair collected over
    // the last two, so the single port sees one access per step. A read is
    // always issued before the same word is written again.
    localparam int Words = Depth / 2;
    localparam int AddrWidth = $clog2(Words);

    logic                 odd;
    logic                 odd_next;
    logic [AddrWidth-1:0] pair_next;
    logic [AddrWidth-1:0] addr_q;
    logic [  2*Width-1:0] wdata;
    logic [  2*Width-1:0] rdata;
    logic [    Width-1:0] write_low_q;
    logic [    Width-1:0] write_high_q;
    logic [    Width-1:0] read_high_q;

    assign odd       = pos_i[0];
    assign odd_next  = pos_next_i[0];
    assign pair_next = pos_next_i[AddrWidth:1];
    assign wdata     = {write_high_q, write_low_q};

    // The address feeds every macro of the line, so it comes from a register
    // loaded with the address of the next position.
    always_ff @(posedge clk_i) begin
      addr_q <= odd_next ? pair_next + AddrWidth'(1) : pair_next - AddrWidth'(1);
    end

    pcn_ram_sp #(
        .Depth(Words),
        .Width(2 * Width)
    ) u_ram (
        .clk_i(clk_i),
        .sleep_i(sleep_i),
        .enable_i(step_i),
        .write_i(!odd),
        .addr_i(addr_q),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    always_ff @(posedge clk_i) begin
      if (step_i) begin
        if (odd) begin
          write_high_q <= data_i;
        end else begin
          write_low_q <= data_i;
          read_high_q <= rdata[Width+:Width];
        end
      end
    end

    assign data_o = odd ? read_high_q : rdata[0+:Width];

    // verilator lint_off UNUSED
    // Only the pair index of the position addresses the words
    logic unused;
    assign unused = ^{pos_i[PosWidth-1:1], pos_next_i[PosWidth-1:AddrWidth+1]};
    // verilator lint_on UNUSED

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 4 && (Depth & (Depth - 1)) == 0)
    else $error("delay line depth must be a power of two of at least 4");
  end

  assert property (@(posedge clk_i) step_i |-> !sleep_i)
  else $error("delay line stepped while asleep");
`endif

endmodule
