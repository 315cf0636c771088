+incdir+rtl
rtl/ctr_pkg.sv
rtl/ctr_track_pkg.sv
rtl/ctr_mult.sv
rtl/ctr_track_div.sv
rtl/ctr_ram_1r1w.sv
rtl/ctr_fifo.sv
rtl/ctr_track_sum.sv
rtl/ctr_track_add.sv
rtl/ctr_track_update.sv
rtl/ctr_track_prop.sv
rtl/ctr_track.sv
dv/unit/tracking/tb_track.sv
