// =============================================================================
// dv/unit/fft/files.f : fft unit test file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/common/pcn_clock_gate.sv
rtl/common/pcn_ram_sp.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_2048x39.sv
rtl/rx/pcn_fft_twiddle.sv
rtl/rx/pcn_fft_delay.sv
rtl/rx/pcn_fft_stage.sv
rtl/rx/pcn_fft_mult.sv
rtl/rx/pcn_fft_core.sv
rtl/rx/pcn_fft.sv
dv/unit/fft/tb_fft.sv
