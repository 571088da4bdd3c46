// =============================================================================
// dv/unit/csr/files.f : csr unit test file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/ctrl/pcn_csr.sv
dv/unit/csr/tb_csr.sv
