rtl/rfl_pkg.sv
rtl/rfl_reg_pkg.sv
rtl/rfl_sova_pkg.sv
rtl/rfl_cdc_fifo.sv
rtl/rfl_clock_gate.sv
rtl/rfl_eq_window.sv
rtl/rfl_eq_fir_lane.sv
rtl/rfl_eq_slicer.sv
rtl/rfl_eq_lms.sv
rtl/rfl_eq_trim.sv
rtl/rfl_equalizer.sv
rtl/rfl_framer.sv
rtl/rfl_framer_align.sv
rtl/rfl_framer_sync.sv
rtl/rfl_frontend.sv
rtl/rfl_ob_data.sv
rtl/rfl_outbuf.sv
rtl/rfl_regs.sv
rtl/rfl_regs_cfg.sv
rtl/rfl_regs_counters.sv
rtl/rfl_regs_file.sv
rtl/rfl_regs_snapshot.sv
rtl/rfl_reset_sync.sv
rtl/rfl_rf_ram.sv
rtl/rfl_seq_inflight.sv
rtl/rfl_sequencer.sv
rtl/rfl_sova.sv
rtl/rfl_sova_acs.sv
rtl/rfl_sova_bm.sv
rtl/rfl_sova_collect.sv
rtl/rfl_sova_dispatch.sv
rtl/rfl_sova_engine.sv
rtl/rfl_sova_side_fifo.sv
rtl/rfl_sova_surv.sv
rtl/rfl_sp_ram.sv
rtl/rfl_sync.sv
rtl/rfl_tim_cordic.sv
rtl/rfl_tim_horner.sv
rtl/rfl_tim_lock.sv
rtl/rfl_tim_loop.sv
rtl/rfl_tim_nco.sv
rtl/rfl_tim_pd.sv
rtl/rfl_tim_repack.sv
rtl/rfl_tim_subfilt.sv
rtl/rfl_tim_lsq.sv
rtl/rfl_tim_zps.sv
rtl/rfl_tim_snr.sv
rtl/rfl_tim_pattern.sv
rtl/rfl_tim_norm.sv
rtl/rfl_timing.sv
rtl/rfl_rdc.sv
