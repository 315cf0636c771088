+incdir+rtl
rtl/ctr_pkg.sv
rtl/ctr_mult.sv
rtl/ctr_ram_1r1w.sv
rtl/ctr_fft_bf.sv
rtl/ctr_fft_twiddle.sv
rtl/ctr_fft16.sv
rtl/ctr_acq_loader.sv
rtl/ctr_acq_map.sv
rtl/ctr_acq_coeff.sv
rtl/ctr_acq_rings.sv
rtl/ctr_acq_combine.sv
rtl/ctr_acq_cfar.sv
rtl/ctr_acq_peaks.sv
rtl/ctr_acq_engine.sv
