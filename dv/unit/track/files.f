// =============================================================================
// dv/unit/track/files.f : tracking loop unit test file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/common/pcn_cordic.sv
rtl/backend/pcn_track_loop.sv
rtl/backend/pcn_track.sv
dv/unit/track/tb_track.sv
