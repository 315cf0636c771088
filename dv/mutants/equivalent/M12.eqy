# Acquisition map preamble register, fault M12
# Equivalent: preamble_q is loaded at every job start before it is read, and until the first start preamble_len_q is zero, so every reference symbol is zero and the reset value of preamble_q is never used.

# Compare the map alone, from the reset state, with its transforms, RAM and
# squares cut out as shared ports. The argument above needs nothing outside
# the map, because it holds for any start the engine can give.
[gold]
read_slang -D SYNTHESIS +incdir+gold gold/ctr_pkg.sv gold/ctr_mult.sv gold/ctr_ram_1r1w.sv gold/ctr_fft_bf.sv gold/ctr_fft_twiddle.sv gold/ctr_fft16.sv gold/ctr_acq_map.sv --top ctr_acq_map --keep-hierarchy
prep -top ctr_acq_map
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
blackbox ctr_fft16* ctr_ram_1r1w* ctr_mult*
flatten
expose -evert ctr_acq_map/t:ctr_*
opt_clean

[gate]
read_slang -D SYNTHESIS +incdir+gate gate/ctr_pkg.sv gate/ctr_mult.sv gate/ctr_ram_1r1w.sv gate/ctr_fft_bf.sv gate/ctr_fft_twiddle.sv gate/ctr_fft16.sv gate/ctr_acq_map.sv --top ctr_acq_map --keep-hierarchy
prep -top ctr_acq_map
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
blackbox ctr_fft16* ctr_ram_1r1w* ctr_mult*
flatten
expose -evert ctr_acq_map/t:ctr_*
opt_clean

# Keep the preamble, its length and the reference flags in one partition
[match *]
gold-nomatch *preamble_q*
gate-nomatch *preamble_q*
gold-nomatch *preamble_len_q*
gate-nomatch *preamble_len_q*
gold-nomatch *ref_plus_q*
gate-nomatch *ref_plus_q*
gold-nomatch *ref_zero_q*
gate-nomatch *ref_zero_q*

# That partition needs an invariant from reset, so it falls through to property directed reachability
[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
