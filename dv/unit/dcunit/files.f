// =============================================================================
// dv/unit/dcunit/files.f : DC store unit test file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/ctrl/pcn_dc_store.sv
dv/unit/dcunit/tb_dcunit.sv
