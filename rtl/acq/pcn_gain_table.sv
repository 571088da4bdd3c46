// =============================================================================
// pcn_gain_table.sv : gain-step scale G(s), generated table
// =============================================================================
// Written by scripts/gen_gain_table.py. Do not edit.

module pcn_gain_table (
    input  logic signed [ 5:0] step_db_i,
    output logic        [19:0] gain_o
);

  always_comb begin
    case (step_db_i)
      6'h20: gain_o = 20'd412;  // -32 dB
      6'h21: gain_o = 20'd462;  // -31 dB
      6'h22: gain_o = 20'd518;  // -30 dB
      6'h23: gain_o = 20'd581;  // -29 dB
      6'h24: gain_o = 20'd652;  // -28 dB
      6'h25: gain_o = 20'd732;  // -27 dB
      6'h26: gain_o = 20'd821;  // -26 dB
      6'h27: gain_o = 20'd921;  // -25 dB
      6'h28: gain_o = 20'd1034;  // -24 dB
      6'h29: gain_o = 20'd1160;  // -23 dB
      6'h2A: gain_o = 20'd1301;  // -22 dB
      6'h2B: gain_o = 20'd1460;  // -21 dB
      6'h2C: gain_o = 20'd1638;  // -20 dB
      6'h2D: gain_o = 20'd1838;  // -19 dB
      6'h2E: gain_o = 20'd2063;  // -18 dB
      6'h2F: gain_o = 20'd2314;  // -17 dB
      6'h30: gain_o = 20'd2597;  // -16 dB
      6'h31: gain_o = 20'd2914;  // -15 dB
      6'h32: gain_o = 20'd3269;  // -14 dB
      6'h33: gain_o = 20'd3668;  // -13 dB
      6'h34: gain_o = 20'd4115;  // -12 dB
      6'h35: gain_o = 20'd4618;  // -11 dB
      6'h36: gain_o = 20'd5181;  // -10 dB
      6'h37: gain_o = 20'd5813;  // -9 dB
      6'h38: gain_o = 20'd6523;  // -8 dB
      6'h39: gain_o = 20'd7318;  // -7 dB
      6'h3A: gain_o = 20'd8211;  // -6 dB
      6'h3B: gain_o = 20'd9213;  // -5 dB
      6'h3C: gain_o = 20'd10338;  // -4 dB
      6'h3D: gain_o = 20'd11599;  // -3 dB
      6'h3E: gain_o = 20'd13014;  // -2 dB
      6'h3F: gain_o = 20'd14602;  // -1 dB
      6'h00: gain_o = 20'd16384;  // +0 dB
      6'h01: gain_o = 20'd18383;  // +1 dB
      6'h02: gain_o = 20'd20626;  // +2 dB
      6'h03: gain_o = 20'd23143;  // +3 dB
      6'h04: gain_o = 20'd25967;  // +4 dB
      6'h05: gain_o = 20'd29135;  // +5 dB
      6'h06: gain_o = 20'd32690;  // +6 dB
      6'h07: gain_o = 20'd36679;  // +7 dB
      6'h08: gain_o = 20'd41155;  // +8 dB
      6'h09: gain_o = 20'd46176;  // +9 dB
      6'h0A: gain_o = 20'd51811;  // +10 dB
      6'h0B: gain_o = 20'd58133;  // +11 dB
      6'h0C: gain_o = 20'd65226;  // +12 dB
      6'h0D: gain_o = 20'd73185;  // +13 dB
      6'h0E: gain_o = 20'd82115;  // +14 dB
      6'h0F: gain_o = 20'd92134;  // +15 dB
      6'h10: gain_o = 20'd103376;  // +16 dB
      6'h11: gain_o = 20'd115990;  // +17 dB
      6'h12: gain_o = 20'd130143;  // +18 dB
      6'h13: gain_o = 20'd146023;  // +19 dB
      6'h14: gain_o = 20'd163840;  // +20 dB
      6'h15: gain_o = 20'd183832;  // +21 dB
      6'h16: gain_o = 20'd206262;  // +22 dB
      6'h17: gain_o = 20'd231430;  // +23 dB
      6'h18: gain_o = 20'd259669;  // +24 dB
      6'h19: gain_o = 20'd291353;  // +25 dB
      6'h1A: gain_o = 20'd326904;  // +26 dB
      6'h1B: gain_o = 20'd366792;  // +27 dB
      6'h1C: gain_o = 20'd411547;  // +28 dB
      6'h1D: gain_o = 20'd461764;  // +29 dB
      6'h1E: gain_o = 20'd518108;  // +30 dB
      6'h1F: gain_o = 20'd581326;  // +31 dB
    endcase
  end

endmodule
