dv/tb/ctr_acq_probe.sv
dv/tb/ctr_acq_bind.sv
