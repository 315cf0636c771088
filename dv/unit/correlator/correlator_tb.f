+incdir+rtl
rtl/ctr_pkg.sv
rtl/ctr_tables_pkg.sv
rtl/ctr_mult.sv
rtl/ctr_ram_1r1w.sv
rtl/ctr_cordic.sv
rtl/ctr_div.sv
rtl/ctr_log2.sv
rtl/ctr_corr_load.sv
rtl/ctr_corr_segments.sv
rtl/ctr_corr_acc.sv
rtl/ctr_corr_peak.sv
rtl/ctr_corr_post.sv
rtl/ctr_correlator.sv
dv/unit/correlator/ctr_correlator_tb.sv
