// =============================================================================
// dv/unit/condition/files.f : conditioning unit test file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/acq/pcn_gain_table.sv
rtl/acq/pcn_condition.sv
dv/unit/condition/tb_condition.sv
