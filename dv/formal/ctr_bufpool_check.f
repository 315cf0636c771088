dv/formal/ctr_bufpool_props.sv
dv/formal/ctr_bufpool_bind.sv
