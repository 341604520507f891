rtl/fmg_cfo_checker.sv
rtl/fmg_chan_est_checker.sv
rtl/fmg_correlator_checker.sv
rtl/fmg_fft_checker.sv
rtl/fmg_fft_reorder_checker.sv
rtl/fmg_fine_timing_checker.sv
rtl/fmg_ft_snapshot_checker.sv
rtl/fmg_ft_xcorr_checker.sv
rtl/fmg_history_checker.sv
rtl/fmg_history_read_checker.sv
rtl/fmg_ingress_checker.sv
rtl/fmg_nco_lane_checker.sv
rtl/fmg_out_buf_checker.sv
rtl/fmg_ref_ram_checker.sv
rtl/fmg_regs_checker.sv
rtl/fmg_stream_sched_checker.sv
rtl/fmg_win_reader_buffer_checker.sv
rtl/fmg_win_reader_checker.sv
