[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 24

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I . ctr_pkg.sv ctr_tables_pkg.sv ctr_mult.sv ctr_ram_1r1w.sv ctr_cordic.sv ctr_div.sv ctr_log2.sv ctr_corr_load.sv ctr_corr_segments.sv ctr_corr_acc.sv ctr_corr_peak.sv ctr_corr_post.sv ctr_correlator.sv ctr_correlator_props.sv ctr_correlator_bind.sv ctr_correlator_formal.sv --top ctr_correlator_formal
hierarchy -top ctr_correlator_formal
# Cut the datapath, whose done strobes the job bound constrains
blackbox ctr_corr_load* ctr_corr_segments* ctr_corr_peak* ctr_corr_post*
cutpoint -blackbox
prep -top ctr_correlator_formal

[files]
../../rtl/ctr_pkg.sv
../../rtl/ctr_tables_pkg.sv
../../rtl/ctr_assert.svh
../../rtl/ctr_mult.sv
../../rtl/ctr_ram_1r1w.sv
../../rtl/ctr_cordic.sv
../../rtl/ctr_div.sv
../../rtl/ctr_log2.sv
../../rtl/ctr_corr_load.sv
../../rtl/ctr_corr_segments.sv
../../rtl/ctr_corr_acc.sv
../../rtl/ctr_corr_peak.sv
../../rtl/ctr_corr_post.sv
../../rtl/ctr_correlator.sv
ctr_correlator_props.sv
ctr_correlator_bind.sv
ctr_correlator_formal.sv
