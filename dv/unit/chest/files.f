// =============================================================================
// dv/unit/chest/files.f : chest unit test file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/backend/pcn_chest_tables.sv
rtl/backend/pcn_chest_pkg.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
rtl/common/pcn_clock_gate.sv
rtl/common/pcn_ram_sp.sv
rtl/common/pcn_cordic.sv
rtl/backend/pcn_chest_order.sv
rtl/backend/pcn_chest_rotate.sv
rtl/backend/pcn_chest_inner.sv
rtl/backend/pcn_chest_ls.sv
rtl/backend/pcn_chest_predict.sv
rtl/backend/pcn_chest_run.sv
rtl/backend/pcn_chest.sv
rtl/backend/pcn_track_loop.sv
rtl/backend/pcn_track.sv
dv/unit/chest/tb_chest.sv
