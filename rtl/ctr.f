+incdir+rtl
rtl/ctr_pkg.sv
rtl/ctr_tables_pkg.sv
rtl/ctr_track_pkg.sv
rtl/ctr_sched_pkg.sv
rtl/ctr_ram_sp.sv
rtl/ctr_ram_1r1w.sv
rtl/ctr_sync.sv
rtl/ctr_fifo.sv
rtl/ctr_mult.sv
rtl/ctr_cordic.sv
rtl/ctr_div.sv
rtl/ctr_log2.sv
rtl/ctr_ingest.sv
rtl/ctr_sine_table.sv
rtl/ctr_chan_gain_table.sv
rtl/ctr_chan_fir_taps.sv
rtl/ctr_chan_nco.sv
rtl/ctr_chan_mixer.sv
rtl/ctr_chan_cic.sv
rtl/ctr_chan_fir.sv
rtl/ctr_chan_lane.sv
rtl/ctr_channelizer.sv
rtl/ctr_wcap_lane.sv
rtl/ctr_wcapture.sv
rtl/ctr_wmem.sv
rtl/ctr_bufpool.sv
rtl/ctr_corr_acc.sv
rtl/ctr_corr_load.sv
rtl/ctr_corr_segments.sv
rtl/ctr_corr_peak.sv
rtl/ctr_corr_post.sv
rtl/ctr_correlator.sv
rtl/ctr_track_sum.sv
rtl/ctr_track_add.sv
rtl/ctr_track_div.sv
rtl/ctr_track_prop.sv
rtl/ctr_track_update.sv
rtl/ctr_track.sv
rtl/ctr_fft_twiddle.sv
rtl/ctr_fft_bf.sv
rtl/ctr_fft16.sv
rtl/ctr_acq_loader.sv
rtl/ctr_acq_map.sv
rtl/ctr_acq_cfar.sv
rtl/ctr_acq_peaks.sv
rtl/ctr_acq_coeff.sv
rtl/ctr_acq_rings.sv
rtl/ctr_acq_combine.sv
rtl/ctr_acq_engine.sv
rtl/ctr_sched_reserve.sv
rtl/ctr_sched_sets.sv
rtl/ctr_sched_moved.sv
rtl/ctr_sched_capture.sv
rtl/ctr_sched_dispatch.sv
rtl/ctr_sched_verify.sv
rtl/ctr_scheduler.sv
rtl/ctr_dma_ring.sv
rtl/ctr_dma.sv
rtl/ctr_pps.sv
rtl/ctr_regs_irq.sv
rtl/ctr_regs_chan.sv
rtl/ctr_regs_client.sv
rtl/ctr_regs_mgmt.sv
rtl/ctr_regs_pages.sv
rtl/ctr_regs.sv
rtl/ctr_abort_merge.sv
rtl/ctr_top.sv
