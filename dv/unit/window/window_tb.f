+incdir+rtl
rtl/ctr_pkg.sv
rtl/ctr_fifo.sv
rtl/ctr_ram_sp.sv
rtl/ctr_wcap_lane.sv
rtl/ctr_wcapture.sv
rtl/ctr_wmem.sv
rtl/ctr_bufpool.sv
dv/unit/window/ctr_window_tb.sv
