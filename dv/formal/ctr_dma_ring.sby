[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 24

[engines]
# Yices had not closed the induction of the channel marks after 30 minutes
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I . ctr_pkg.sv ctr_dma_ring.sv ctr_dma_ring_props.sv ctr_dma_ring_bind.sv ctr_dma_ring_formal.sv --top ctr_dma_ring_formal
prep -top ctr_dma_ring_formal

[files]
../../rtl/ctr_pkg.sv
../../rtl/ctr_assert.svh
../../rtl/ctr_dma_ring.sv
ctr_dma_ring_props.sv
ctr_dma_ring_bind.sv
ctr_dma_ring_formal.sv
