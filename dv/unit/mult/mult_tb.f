+incdir+rtl
rtl/ctr_mult.sv
dv/unit/mult/ctr_mult_tb.sv
