dv/formal/ctr_dma_ring_props.sv
dv/formal/ctr_dma_props.sv
dv/formal/ctr_dma_ring_bind.sv
dv/formal/ctr_dma_bind.sv
