+incdir+rtl
+incdir+dv/unit/scheduler
rtl/ctr_pkg.sv
rtl/ctr_sched_pkg.sv
rtl/ctr_ram_1r1w.sv
rtl/ctr_fifo.sv
rtl/ctr_mult.sv
rtl/ctr_sync.sv
rtl/ctr_pps.sv
rtl/ctr_regs_irq.sv
rtl/ctr_regs_chan.sv
rtl/ctr_regs_client.sv
rtl/ctr_regs_mgmt.sv
rtl/ctr_regs_pages.sv
rtl/ctr_regs.sv
rtl/ctr_sched_moved.sv
rtl/ctr_sched_capture.sv
rtl/ctr_sched_sets.sv
rtl/ctr_sched_dispatch.sv
rtl/ctr_sched_verify.sv
rtl/ctr_sched_reserve.sv
rtl/ctr_scheduler.sv
dv/unit/scheduler/ctr_sched_tb_pool.sv
dv/unit/scheduler/ctr_sched_tb_engine.sv
dv/unit/scheduler/ctr_sched_tb_corr.sv
dv/unit/scheduler/ctr_sched_tb_track.sv
dv/unit/scheduler/ctr_sched_tb.sv
