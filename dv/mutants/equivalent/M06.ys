# Window capture group view, fault M06
# The reset value of view_b_done_q is never read: release_b reads it only
# while view_b_valid_q is set, which resets to 0, and every cycle out of reset
# writes it. The window capture is compared with its lanes and FIFOs cut out,
# and the faulty register is left unmatched, so only the outputs and the
# other registers must agree.

read_slang -D SYNTHESIS +incdir+gold gold/ctr_pkg.sv gold/ctr_fifo.sv gold/ctr_wcap_lane.sv gold/ctr_wcapture.sv --top ctr_wcapture --keep-hierarchy
hierarchy -top ctr_wcapture
blackbox ctr_wcap_lane* ctr_fifo*
proc
flatten
expose -evert ctr_wcapture/t:ctr_*
opt_clean
rename ctr_wcapture gold
design -stash gold

read_slang -D SYNTHESIS +incdir+gate gate/ctr_pkg.sv gate/ctr_fifo.sv gate/ctr_wcap_lane.sv gate/ctr_wcapture.sv --top ctr_wcapture --keep-hierarchy
hierarchy -top ctr_wcapture
blackbox ctr_wcap_lane* ctr_fifo*
proc
flatten
expose -evert ctr_wcapture/t:ctr_*
opt_clean
cd ctr_wcapture
rename view_b_done_q view_b_done_faulty_q
cd ..
rename ctr_wcapture gate
design -stash gate

# Prove every matched signal and output equal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
