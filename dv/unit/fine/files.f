// =============================================================================
// dv/unit/fine/files.f : fine unit test file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/common/pcn_cordic.sv
rtl/acq/pcn_fine_mult.sv
rtl/acq/pcn_fine_seq.sv
rtl/acq/pcn_fine_stream.sv
rtl/acq/pcn_fine_ports.sv
rtl/acq/pcn_fine_lanes.sv
rtl/acq/pcn_fine_argmax.sv
rtl/acq/pcn_fine_contrast.sv
rtl/acq/pcn_fine_clip.sv
rtl/acq/pcn_fine_angle.sv
rtl/acq/pcn_fine_result.sv
rtl/acq/pcn_fine_step.sv
rtl/acq/pcn_fine_sync.sv
dv/unit/fine/tb_fine.sv
