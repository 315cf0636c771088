+incdir+rtl
rtl/ctr_pkg.sv
rtl/ctr_abort_merge.sv
dv/unit/merge/ctr_abort_merge_tb.sv
