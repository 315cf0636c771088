+incdir+rtl
rtl/ctr_pkg.sv
rtl/ctr_sched_pkg.sv
rtl/ctr_fifo.sv
rtl/ctr_sched_moved.sv
rtl/ctr_sched_dispatch.sv
dv/unit/scheduler/ctr_sched_dispatch_tb.sv
