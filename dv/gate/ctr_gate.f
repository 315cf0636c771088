+incdir+rtl
rtl/ctr_pkg.sv
rtl/ctr_tables_pkg.sv
rtl/ctr_track_pkg.sv
rtl/ctr_sched_pkg.sv
dv/gate/ctr_macro_models.sv
dv/gate/ctr_gate_progress.sv
