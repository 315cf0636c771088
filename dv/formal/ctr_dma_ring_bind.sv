// DMA ring checker bound into the design

bind ctr_dma_ring ctr_dma_ring_props u_props (.*);
