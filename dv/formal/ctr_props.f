-f dv/formal/ctr_dma_check.f
-f dv/formal/ctr_correlator_check.f
-f dv/formal/ctr_bufpool_check.f
