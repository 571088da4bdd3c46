// =============================================================================
// tb.f : top-level testbench file list
// =============================================================================

-f rtl/pcn_rx_top.f
dv/tb/pcn_tb_pkg.sv
dv/tb/pcn_tb_rfic.sv
dv/tb/pcn_tb_apb_host.sv
dv/tb/pcn_tb_llr_sink.sv
dv/tb/pcn_tb_apb_checker.sv
dv/tb/pcn_tb_axis_checker.sv
dv/tb/pcn_tb_capture_monitor.sv
dv/tb/pcn_tb_nco_monitor.sv
dv/tb/pcn_tb_fft_monitor.sv
dv/tb/pcn_tb_mrc_monitor.sv
dv/tb/pcn_tb_backend_monitor.sv
dv/tb/pcn_tb_acq_monitor.sv
dv/tb/pcn_tb_clock_monitor.sv
dv/tb/pcn_tb_cover.sv
dv/tb/tb_top.sv
