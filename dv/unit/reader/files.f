// =============================================================================
// dv/unit/reader/files.f : reader unit test file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/common/pcn_cordic.sv
rtl/rx/pcn_reader.sv
rtl/rx/pcn_nco.sv
dv/unit/reader/tb_reader.sv
