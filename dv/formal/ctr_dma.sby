[tasks]
prove
order
reach

[options]
prove: mode prove
prove: depth 3
order: mode bmc
order: depth 12
reach: mode cover
reach: depth 30

[engines]
prove: smtbmc yices
order: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -DSYNTHESIS -I . ctr_pkg.sv ctr_ram_1r1w_free.sv ctr_dma_ring.sv ctr_dma.sv ctr_dma_ring_props.sv ctr_dma_props.sv ctr_dma_ring_bind.sv ctr_dma_bind.sv ctr_dma_formal.sv --top ctr_dma_formal
order: read_slang -DFORMAL -DSYNTHESIS -DORDER_CHECK -I . ctr_pkg.sv ctr_ram_1r1w.sv ctr_dma_ring.sv ctr_dma.sv ctr_dma_ring_props.sv ctr_dma_props.sv ctr_dma_ring_bind.sv ctr_dma_bind.sv ctr_dma_formal.sv --top ctr_dma_formal
reach: read_slang -DFORMAL -DSYNTHESIS -DORDER_CHECK -I . ctr_pkg.sv ctr_ram_1r1w.sv ctr_dma_ring.sv ctr_dma.sv ctr_dma_ring_props.sv ctr_dma_props.sv ctr_dma_ring_bind.sv ctr_dma_bind.sv ctr_dma_formal.sv --top ctr_dma_formal
prep -top ctr_dma_formal
# Assume the ring invariants, which the ring proof shows under the inputs this proof checks
prove: select -assert-min 32 t:$check n:*u_ring.u_props.* %i
prove: chformal -assert2assume t:$check n:*u_ring.u_props.* %i
setundef -undriven -anyseq

[files]
../../rtl/ctr_pkg.sv
../../rtl/ctr_assert.svh
../../rtl/ctr_ram_1r1w.sv
../../rtl/ctr_dma_ring.sv
../../rtl/ctr_dma.sv
ctr_ram_1r1w_free.sv
ctr_dma_ring_props.sv
ctr_dma_props.sv
ctr_dma_ring_bind.sv
ctr_dma_bind.sv
ctr_dma_formal.sv
