// =============================================================================
// pcn_ram_sp.sv : single-port RAM, flops or ASAP7 macro tiles
// =============================================================================

module pcn_ram_sp #(
    parameter int Depth = 256,
    parameter int Width = 32,
    localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 sleep_i,
    input  logic                 enable_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  localparam int MaxFlopBits = 4096;

  // ASAP7 macro shapes
  localparam int LargeDepth = 2048;
  localparam int LargeWidth = 39;
  localparam int MediumDepth = 256;
  localparam int MediumWidth = 32;
  localparam int SmallDepth = 128;
  localparam int SmallWidth = 64;

  // Tiling
  localparam int Bits = Depth * Width;
  localparam bit UseMacro = Bits > MaxFlopBits;
  localparam int MacroDepth = (Depth >= LargeDepth) ? LargeDepth
      : (Depth >= MediumDepth) ? MediumDepth : SmallDepth;
  localparam int MacroWidth = (Depth >= LargeDepth) ? LargeWidth
      : (Depth >= MediumDepth) ? MediumWidth : SmallWidth;
  localparam int MacroAddr = $clog2(MacroDepth);
  localparam int Banks = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int Slices = (Width + MacroWidth - 1) / MacroWidth;
  localparam int BankBits = (Banks > 1) ? $clog2(Banks) : 1;

  // The macros have no sleep pin, so sleep holds chip enable low
  logic access;
  assign access = enable_i & ~sleep_i;

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (access) begin
        if (write_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem[addr_i];
        end
      end
    end
  end else begin : g_macro
    logic [            Banks-1:0][Slices*MacroWidth-1:0] bank_rdata;
    logic [Slices*MacroWidth-1:0]                        wdata_wide;
    logic [         BankBits-1:0]                        bank_sel;

    assign wdata_wide = {{(Slices * MacroWidth - Width) {1'b0}}, wdata_i};

    if (Banks > 1) begin : g_bank_sel
      assign bank_sel = BankBits'(addr_i >> MacroAddr);
    end else begin : g_one_bank
      assign bank_sel = '0;
    end

    // The macros draw clock power on every edge, selected or not, so their
    // clock runs only in the cycles that access them.
    logic ram_clk;

    pcn_clock_gate u_gate (
        .clk_i        (clk_i),
        .enable_i     (access),
        .test_enable_i(1'b0),
        .clk_o        (ram_clk)
    );

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic bank_enable;
      assign bank_enable = access && (bank_sel == BankBits'(bank));

      for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
        logic [ MacroAddr-1:0] macro_addr;
        logic [MacroWidth-1:0] macro_wdata;
        logic [MacroWidth-1:0] macro_rdata;

        assign macro_addr = MacroAddr'(addr_i);
        assign macro_wdata = wdata_wide[slice*MacroWidth+:MacroWidth];
        assign bank_rdata[bank][slice*MacroWidth+:MacroWidth] = macro_rdata;

        if (MacroDepth == LargeDepth) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (ram_clk),
              .rd_out (macro_rdata),
              .we_in  (write_i),
              .ce_in  (bank_enable),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata)
          );
        end else if (MacroDepth == MediumDepth) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (ram_clk),
              .rd_out (macro_rdata),
              .we_in  (write_i),
              .ce_in  (bank_enable),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata)
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (ram_clk),
              .rd_out (macro_rdata),
              .we_in  (write_i),
              .ce_in  (bank_enable),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata)
          );
        end
      end
    end

    if (Banks > 1) begin : g_bank_mux
      logic [BankBits-1:0] bank_sel_q;

      always_ff @(posedge clk_i) begin
        if (access && !write_i) begin
          bank_sel_q <= bank_sel;
        end
      end

      // Depths that are not a power of two leave bank codes without a bank
      assign rdata_o = (32'(bank_sel_q) < Banks) ? bank_rdata[bank_sel_q][Width-1:0] : '0;
    end else begin : g_bank_direct
      assign rdata_o = bank_rdata[0][Width-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  address_in_range_a :
  assert property (@(posedge clk_i) access |-> int'(addr_i) < Depth);
`endif

endmodule
