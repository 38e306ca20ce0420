rtl/common/vb_pkg.sv
rtl/common/vb_sine_pkg.sv
rtl/common/vb_ram_sp.sv
rtl/common/vb_ram_pool.sv
rtl/common/vb_ram_1r1w.sv
rtl/common/vb_fifo.sv
rtl/common/vb_reset_pipe.sv
rtl/front/vb_atan_table_pkg.sv
rtl/front/vb_farrow_coef_pkg.sv
rtl/front/vb_farrow.sv
rtl/front/vb_nco.sv
rtl/front/vb_ingress.sv
rtl/front/vb_giatan.sv
rtl/front/vb_giratio.sv
rtl/front/vb_gicorr.sv
rtl/front/vb_gisync.sv
rtl/fft/vb_fft_pkg.sv
rtl/fft/vb_fft_twiddle_rom.sv
rtl/fft/vb_fft_twiddle.sv
rtl/fft/vb_fft_sbuf.sv
rtl/fft/vb_fft_tmem.sv
rtl/fft/vb_fft_ctrl.sv
rtl/fft/vb_fft_bfly.sv
rtl/fft/vb_fft.sv
rtl/pilot/vb_pilot_pkg.sv
rtl/pilot/vb_cmap.sv
rtl/pilot/vb_pilot_norm.sv
rtl/pilot/vb_pilot_mult.sv
rtl/pilot/vb_pilot_rot.sv
rtl/pilot/vb_pilot_sincos.sv
rtl/pilot/vb_pilot_meas.sv
rtl/pilot/vb_pilot_ext.sv
rtl/pilot/vb_pilot.sv
rtl/tint/vb_tint_pkg.sv
rtl/tint/vb_rotate.sv
rtl/tint/vb_tint_store.sv
rtl/tint/vb_tint_interp.sv
rtl/tint/vb_tint_delay.sv
rtl/tint/vb_tint.sv
rtl/fint/vb_fint_filter.sv
rtl/fint/vb_fint.sv
rtl/eq/vb_eq_pkg.sv
rtl/eq/vb_eq_tables_pkg.sv
rtl/eq/vb_eq_recip.sv
rtl/eq/vb_eq_log2.sv
rtl/eq/vb_eq_dp.sv
rtl/eq/vb_eq_stats.sv
rtl/eq/vb_eq.sv
rtl/dd/vb_dd_pkg.sv
rtl/dd/vb_dd_calc.sv
rtl/dd/vb_dd.sv
rtl/loops/vb_loops_pkg.sv
rtl/loops/vb_loops_cordic.sv
rtl/loops/vb_loops_pi.sv
rtl/loops/vb_loops_window.sv
rtl/loops/vb_loops_place.sv
rtl/loops/vb_loops_tps.sv
rtl/loops/vb_loops_meas.sv
rtl/loops/vb_loops.sv
rtl/seq/vb_seq_pkg.sv
rtl/seq/vb_seq_tm_mux.sv
rtl/seq/vb_seq_halves.sv
rtl/seq/vb_seq_delay.sv
rtl/seq/vb_seq_shadow.sv
rtl/seq/vb_seq_occ.sv
rtl/seq/vb_seq_jobs.sv
rtl/seq/vb_seq_exp.sv
rtl/seq/vb_seq.sv
rtl/tapest/vb_tapest_pkg.sv
rtl/tapest/vb_tapest_mul.sv
rtl/tapest/vb_tapest_recip.sv
rtl/tapest/vb_tapest_scan.sv
rtl/tapest/vb_tapest_update.sv
rtl/tapest/vb_tapest_vector.sv
rtl/tapest/vb_tapest_guard.sv
rtl/tapest/vb_tapest.sv
rtl/tapest/vb_tapest_pilot_ls.sv
rtl/regs/vb_regs_pkg.sv
rtl/regs/vb_regs_tables.sv
rtl/regs/vb_regs_snap.sv
rtl/regs/vb_regs.sv
rtl/top/vb_top.sv
