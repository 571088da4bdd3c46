// =============================================================================
// pcn_rx_syn.f : synthesizable RTL file list
// =============================================================================

rtl/common/pcn_pkg.sv
rtl/backend/pcn_chest_pkg.sv
rtl/backend/pcn_chest_tables.sv
rtl/common/pcn_clock_gate.sv
rtl/common/pcn_cordic.sv
rtl/common/pcn_ram_sp.sv
rtl/common/pcn_reset_sync.sv
rtl/acq/pcn_agc.sv
rtl/acq/pcn_capture.sv
rtl/acq/pcn_condition.sv
rtl/acq/pcn_fe_lane.sv
rtl/acq/pcn_fine_angle.sv
rtl/acq/pcn_fine_argmax.sv
rtl/acq/pcn_fine_clip.sv
rtl/acq/pcn_fine_contrast.sv
rtl/acq/pcn_fine_lanes.sv
rtl/acq/pcn_fine_mult.sv
rtl/acq/pcn_fine_ports.sv
rtl/acq/pcn_fine_result.sv
rtl/acq/pcn_fine_seq.sv
rtl/acq/pcn_fine_stream.sv
rtl/acq/pcn_fine_step.sv
rtl/acq/pcn_fine_sync.sv
rtl/acq/pcn_frontend.sv
rtl/acq/pcn_gain_table.sv
rtl/acq/pcn_listen.sv
rtl/acq/pcn_listen_fault.sv
rtl/rx/pcn_fft.sv
rtl/rx/pcn_fft_core.sv
rtl/rx/pcn_fft_delay.sv
rtl/rx/pcn_fft_mult.sv
rtl/rx/pcn_fft_stage.sv
rtl/rx/pcn_fft_twiddle.sv
rtl/rx/pcn_ifo_log.sv
rtl/rx/pcn_ifo.sv
rtl/rx/pcn_log2_table.sv
rtl/rx/pcn_nco.sv
rtl/rx/pcn_reader.sv
rtl/rx/pcn_specbuf.sv
rtl/backend/pcn_chest.sv
rtl/backend/pcn_chest_inner.sv
rtl/backend/pcn_chest_ls.sv
rtl/backend/pcn_chest_order.sv
rtl/backend/pcn_chest_rotate.sv
rtl/backend/pcn_chest_predict.sv
rtl/backend/pcn_chest_run.sv
rtl/backend/pcn_demap.sv
rtl/backend/pcn_llr_out.sv
rtl/backend/pcn_mrc.sv
rtl/backend/pcn_recip.sv
rtl/backend/pcn_track_loop.sv
rtl/backend/pcn_track.sv
rtl/ctrl/pcn_csr.sv
rtl/ctrl/pcn_job_queue.sv
rtl/ctrl/pcn_dc_store.sv
rtl/ctrl/pcn_dc_history.sv
rtl/ctrl/pcn_sequencer.sv
rtl/pcn_rx_top.sv
