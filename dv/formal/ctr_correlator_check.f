dv/formal/ctr_correlator_props.sv
dv/formal/ctr_correlator_bind.sv
