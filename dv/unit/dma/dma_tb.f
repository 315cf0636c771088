+incdir+rtl
rtl/ctr_pkg.sv
rtl/ctr_ram_1r1w.sv
rtl/ctr_dma_ring.sv
rtl/ctr_dma.sv
dv/unit/dma/ctr_dma_tb.sv
