+incdir+rtl
+incdir+dv/tb
dv/tb/ctr_tb_pkg.sv
dv/tb/ctr_axis_source.sv
dv/tb/ctr_apb_master.sv
dv/tb/ctr_axi_mem.sv
dv/tb/ctr_scoreboard.sv
dv/tb/ctr_tb.sv
