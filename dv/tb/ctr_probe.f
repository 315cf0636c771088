dv/tb/ctr_acq_probe.sv
dv/tb/ctr_acq_bind.sv
dv/tb/ctr_track_probe.sv
dv/tb/ctr_track_bind.sv
dv/tb/ctr_sched_probe.sv
dv/tb/ctr_sched_bind.sv
dv/tb/ctr_chan_probe.sv
dv/tb/ctr_chan_bind.sv
