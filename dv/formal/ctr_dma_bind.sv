// DMA checkers bound into the design

bind ctr_dma ctr_dma_props u_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ring_cfg_i(ring_cfg_i),
    .ring_status_o(ring_status_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_awid_o(m_axi_awid_o),
    .m_axi_awaddr_o(m_axi_awaddr_o),
    .m_axi_bvalid_i(m_axi_bvalid_i),
    .m_axi_bready_o(m_axi_bready_o),
    .m_axi_bid_i(m_axi_bid_i),
    .fetch_valid_q(fetch_valid_q),
    .fetch_client_q(fetch_client_q),
    .fetch_indexes_q(fetch_indexes_q),
    .fetch_pick_q(fetch_pick_q),
    .ring_base_q(ring_base_q),
    .ring_mask_q(ring_mask_q),
    .aw_pending_q(aw_pending_q),
    .w_pending_q(w_pending_q),
    .burst_client_q(burst_client_q),
    .issue(issue),
    .eligible(eligible),
    .response(response),
    .ring_outstanding({
      g_ring[3].u_ring.outstanding_q,
      g_ring[2].u_ring.outstanding_q,
      g_ring[1].u_ring.outstanding_q,
      g_ring[0].u_ring.outstanding_q
    })
);
