// =============================================================================
// dv/unit/demap/files.f : demap unit test file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/common/pcn_clock_gate.sv
rtl/common/pcn_ram_sp.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_2048x39.sv
rtl/backend/pcn_recip.sv
rtl/backend/pcn_mrc.sv
rtl/backend/pcn_demap.sv
rtl/backend/pcn_llr_out.sv
dv/unit/demap/tb_demap.sv
