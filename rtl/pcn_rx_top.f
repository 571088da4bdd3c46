// =============================================================================
// pcn_rx_top.f : simulation file list with SRAM models
// =============================================================================

-f rtl/pcn_rx_syn.f
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
