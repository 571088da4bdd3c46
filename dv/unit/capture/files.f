// =============================================================================
// dv/unit/capture/files.f : capture unit test file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/common/pcn_clock_gate.sv
rtl/common/pcn_ram_sp.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/acq/pcn_gain_table.sv
rtl/acq/pcn_condition.sv
rtl/acq/pcn_capture.sv
rtl/acq/pcn_fe_lane.sv
rtl/acq/pcn_listen_fault.sv
rtl/acq/pcn_agc.sv
rtl/acq/pcn_frontend.sv
rtl/acq/pcn_listen.sv
dv/unit/capture/tb_capture.sv
