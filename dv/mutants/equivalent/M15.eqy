# Correlator frequency magnitude register, fault M15
# Equivalent: freq_magnitude_q is read only at STEP_DIVIDE, and freq_q, its only source, is loaded at STEP_VECTORS and holds from STEP_FEED until that read, so reloading it in every active cycle gives the same value at the read.

# Start every register from its reset value, then cut out the shared arithmetic
# as ports, so that only the step logic of the post unit is compared
[gold]
read_slang -D SYNTHESIS +incdir+gold gold/ctr_pkg.sv gold/ctr_tables_pkg.sv gold/ctr_mult.sv gold/ctr_div.sv gold/ctr_cordic.sv gold/ctr_log2.sv gold/ctr_corr_post.sv --top ctr_corr_post --keep-hierarchy
prep -top ctr_corr_post
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
blackbox ctr_mult* ctr_div* ctr_cordic* ctr_log2*
flatten
expose -evert ctr_corr_post/t:ctr_*
opt_clean

[gate]
read_slang -D SYNTHESIS +incdir+gate gate/ctr_pkg.sv gate/ctr_tables_pkg.sv gate/ctr_mult.sv gate/ctr_div.sv gate/ctr_cordic.sv gate/ctr_log2.sv gate/ctr_corr_post.sv --top ctr_corr_post --keep-hierarchy
prep -top ctr_corr_post
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
blackbox ctr_mult* ctr_div* ctr_cordic* ctr_log2*
flatten
expose -evert ctr_corr_post/t:ctr_*
opt_clean

# Keep the step counter, the frequency, its magnitude and its numerator in one partition
[match *]
gold-nomatch *freq_magnitude_q*
gate-nomatch *freq_magnitude_q*
gold-nomatch *freq_q*
gate-nomatch *freq_q*
gold-nomatch *freq_numerator_q*
gate-nomatch *freq_numerator_q*
gold-nomatch *step_q*
gate-nomatch *step_q*
gold-nomatch *active_q*
gate-nomatch *active_q*

# That partition needs an invariant from reset, so it falls through to property directed reachability
[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
