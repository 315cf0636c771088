# Correlator frequency magnitude register, fault M15
# Equivalent: freq_magnitude_q is read only at STEP_DIVIDE, and freq_q, its
# only source, is loaded at STEP_VECTORS and holds from STEP_FEED until that
# read, so reloading it in every active cycle gives the same value at the
# read. The post unit is compared with its arithmetic blocks cut out as
# shared ports, and the faulty register is left unmatched. The read comes
# two steps after STEP_FEED, so an induction over five steps sees the load
# that both designs make.

read_slang -D SYNTHESIS +incdir+gold gold/ctr_pkg.sv gold/ctr_tables_pkg.sv gold/ctr_mult.sv gold/ctr_div.sv gold/ctr_cordic.sv gold/ctr_log2.sv gold/ctr_corr_post.sv --top ctr_corr_post --keep-hierarchy
hierarchy -top ctr_corr_post
blackbox ctr_mult* ctr_div* ctr_cordic* ctr_log2*
proc
memory
flatten
expose -evert ctr_corr_post/t:ctr_*
opt_clean
rename ctr_corr_post gold
design -stash gold

read_slang -D SYNTHESIS +incdir+gate gate/ctr_pkg.sv gate/ctr_tables_pkg.sv gate/ctr_mult.sv gate/ctr_div.sv gate/ctr_cordic.sv gate/ctr_log2.sv gate/ctr_corr_post.sv --top ctr_corr_post --keep-hierarchy
hierarchy -top ctr_corr_post
blackbox ctr_mult* ctr_div* ctr_cordic* ctr_log2*
proc
memory
flatten
expose -evert ctr_corr_post/t:ctr_*
opt_clean
cd ctr_corr_post
rename freq_magnitude_q freq_magnitude_faulty_q
cd ..
rename ctr_corr_post gate
design -stash gate

# Prove every matched signal and output equal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple -seq 2
equiv_induct -seq 5
equiv_status -assert
