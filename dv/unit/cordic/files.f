// =============================================================================
// dv/unit/cordic/files.f : cordic unit test file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/common/pcn_cordic.sv
dv/unit/cordic/tb_cordic.sv
