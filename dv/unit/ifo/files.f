// =============================================================================
// dv/unit/ifo/files.f : ifo unit test file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/common/pcn_clock_gate.sv
rtl/common/pcn_ram_sp.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_2048x39.sv
rtl/rx/pcn_log2_table.sv
rtl/rx/pcn_ifo_log.sv
rtl/rx/pcn_ifo.sv
dv/unit/ifo/tb_ifo.sv
