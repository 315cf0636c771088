+incdir+rtl
rtl/ctr_tables_pkg.sv
rtl/ctr_cordic.sv
rtl/ctr_div.sv
rtl/ctr_log2.sv
dv/unit/correlator/ctr_arith_tb.sv
