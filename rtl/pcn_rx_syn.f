rtl/common/pcn_pkg.sv
rtl/common/pcn_ram_sp.sv
rtl/common/pcn_clock_gate.sv
rtl/common/pcn_reset_sync.sv
rtl/common/pcn_cordic.sv
rtl/acq/pcn_frontend.sv
rtl/acq/pcn_capture.sv
rtl/acq/pcn_condition.sv
rtl/acq/pcn_gain_table.sv
rtl/acq/pcn_listen.sv
rtl/acq/pcn_fine_sync.sv
rtl/rx/pcn_reader.sv
rtl/rx/pcn_nco.sv
rtl/rx/pcn_fft.sv
rtl/rx/pcn_specbuf.sv
rtl/rx/pcn_ifo.sv
rtl/rx/pcn_log2_table.sv
rtl/backend/pcn_chest.sv
rtl/backend/pcn_track.sv
rtl/backend/pcn_mrc.sv
rtl/backend/pcn_recip.sv
rtl/backend/pcn_demap.sv
rtl/backend/pcn_llr_out.sv
rtl/ctrl/pcn_job_queue.sv
rtl/ctrl/pcn_sequencer.sv
rtl/ctrl/pcn_csr.sv
rtl/pcn_rx_top.sv
