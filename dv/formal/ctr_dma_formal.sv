// DMA proof harness

module ctr_dma_formal
  import ctr_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        record_valid_i,
    input client_t                     record_client_i,
    input record_t                     record_i,
    input ring_cfg_t [NUM_CLIENTS-1:0] ring_cfg_i,
    input logic                        m_axi_awready_i,
    input logic                        m_axi_wready_i,
    input logic                        m_axi_bvalid_i,
    input logic      [   AXI_ID_W-1:0] m_axi_bid_i,
    input logic      [            1:0] m_axi_bresp_i
);

  ring_status_t [NUM_CLIENTS-1:0] ring_status;
  logic [NUM_CLIENTS-1:0][NUM_CHANNELS-1:0] record_queued;
  logic                           awvalid;
  logic         [   AXI_ID_W-1:0] awid;
  logic         [ AXI_ADDR_W-1:0] awaddr;
  logic         [            7:0] awlen;
  logic         [            2:0] awsize;
  logic         [            1:0] awburst;
  logic         [            3:0] awcache;
  logic         [            2:0] awprot;
  logic                           wvalid;
  logic         [ AXI_DATA_W-1:0] wdata;
  logic         [            7:0] wstrb;
  logic                           wlast;
  logic                           bready;

  ctr_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .record_valid_i (record_valid_i),
      .record_client_i(record_client_i),
      .record_i       (record_i),
      .ring_cfg_i     (ring_cfg_i),
      .ring_status_o  (ring_status),
      .record_queued_o(record_queued),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i)
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  StartInReset :
  assume property (@(posedge clk_i) !first_q || !rst_ni);

  // Remember the previous ring settings and state
  ring_cfg_t    [NUM_CLIENTS-1:0] cfg_q;
  ring_status_t [NUM_CLIENTS-1:0] status_q;
  logic         [NUM_CLIENTS-1:0] enabled_before_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= ring_cfg_i;
    status_q <= ring_status;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      enabled_before_q[c] <= cfg_q[c].enable;
    end
  end

  // Keep the register rules on ring settings
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_ring
    logic rise;
    logic settled;

    assign rise = ring_cfg_i[c].enable && !cfg_q[c].enable;
    // An APB access takes two cycles, so a tail write follows an enable by two cycles at least
    assign settled = ring_cfg_i[c].enable && cfg_q[c].enable && enabled_before_q[c];

    ResetClearsRing :
    assume property (@(posedge clk_i)
        rst_ni || (!ring_cfg_i[c].enable && ring_cfg_i[c].tail == '0));
    EnableWhenIdle :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !rise || status_q[c].idle);
    EnableClearsTail :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !rise || ring_cfg_i[c].tail == '0);
    TailBehindHead :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ring_cfg_i[c].tail == cfg_q[c].tail || !ring_cfg_i[c].enable ||
        (settled && ring_cfg_i[c].tail - cfg_q[c].tail <= status_q[c].head - cfg_q[c].tail));
    SizeInRange :
    assume property (@(posedge clk_i)
        32'(ring_cfg_i[c].size_log2) >= RING_SIZE_LOG2_MIN &&
        32'(ring_cfg_i[c].size_log2) <= RING_SIZE_LOG2_MAX);
    BaseAligned :
    assume property (@(posedge clk_i) ring_cfg_i[c].base[4:0] == 5'd0);
    PlaceWhenIdle :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        (ring_cfg_i[c].base == cfg_q[c].base && ring_cfg_i[c].size_log2 == cfg_q[c].size_log2) ||
        (status_q[c].idle && !ring_cfg_i[c].enable && !cfg_q[c].enable));
  end

  // Offer records of the tracking channels only
  RecordChannelInRange :
  assume property (@(posedge clk_i) !record_valid_i || 32'(record_i.channel) < NUM_CHANNELS);

  // Answer only bursts whose address and last beat were taken
  // The DMA has one burst on the write channels at a time and holds AWID through it.
  logic aw_seen_q;
  logic w_seen_q;
  logic aw_now;
  logic w_now;
  logic burst_complete;
  logic [NUM_CLIENTS-1:0][3:0] complete_q;

  assign aw_now = awvalid && m_axi_awready_i;
  assign w_now = wvalid && m_axi_wready_i && wlast;
  assign burst_complete = (aw_seen_q || aw_now) && (w_seen_q || w_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_seen_q  <= 1'b0;
      w_seen_q   <= 1'b0;
      complete_q <= '0;
    end else begin
      aw_seen_q <= !burst_complete && (aw_seen_q || aw_now);
      w_seen_q  <= !burst_complete && (w_seen_q || w_now);
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        complete_q[c] <= complete_q[c] + 4'(burst_complete && awid == AXI_ID_W'(c)) -
            4'(m_axi_bvalid_i && bready && m_axi_bid_i == AXI_ID_W'(c));
      end
    end
  end

  // Tie the answered bursts to the DMA's own count
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_count
    CompleteMatchesRing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(u_dma.g_ring[c].u_ring.outstanding_q) == 32'(complete_q[c]) +
        32'(u_dma.fetch_valid_q && u_dma.fetch_client_q == client_t'(c)) +
        32'((u_dma.aw_pending_q || u_dma.w_pending_q) && u_dma.burst_client_q == client_t'(c)));
  end
  AddressSeenAlone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_seen_q == (!u_dma.aw_pending_q && u_dma.w_pending_q));
  DataSeenAlone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_seen_q == (u_dma.aw_pending_q && !u_dma.w_pending_q));
  BeatsStartAtZero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dma.w_pending_q || u_dma.beat_q == '0);

  ResponseAfterBurst :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !m_axi_bvalid_i || complete_q[m_axi_bid_i] != '0);

`ifdef ORDER_CHECK
  // Number each client's records in the order they are offered
  logic [NUM_CLIENTS-1:0][31:0] offered_q;
  logic [NUM_CLIENTS-1:0][31:0] last_seq_q;
  logic [NUM_CLIENTS-1:0]       written_q;
  logic [           31:0]       bus_seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q  <= '0;
      last_seq_q <= '0;
      written_q  <= '0;
    end else begin
      if (record_valid_i) begin
        offered_q[record_client_i] <= offered_q[record_client_i] + 32'd1;
      end
      if (w_now) begin
        last_seq_q[awid] <= bus_seq;
        written_q[awid]  <= 1'b1;
      end
    end
  end

  assign bus_seq = wdata[31:0];

  // Keep the order check small: one ring size and records that carry only their number
  OrderSmallRing :
  assume property (@(posedge clk_i)
      ring_cfg_i[0].size_log2 == 5'd4 && ring_cfg_i[1].size_log2 == 5'd4 &&
      ring_cfg_i[2].size_log2 == 5'd4 && ring_cfg_i[3].size_log2 == 5'd4);
  OrderNumberOnly :
  assume property (@(posedge clk_i) record_i == record_t'({32'd0, record_i.seq, 192'd0}));

  RecordNumbered :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !record_valid_i || record_i.seq == offered_q[record_client_i]);

  // Each record reaches the bus once, in offer order
  RecordsInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !w_now || !written_q[awid] || bus_seq > last_seq_q[awid]);
  RecordWasOffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_now || bus_seq < offered_q[awid]);
`endif

  // Reach the corner cases
  logic [NUM_CLIENTS-1:0][3:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        inflight_q[c] <= inflight_q[c] + 4'(aw_now && awid == AXI_ID_W'(c)) -
            4'(m_axi_bvalid_i && bready && m_axi_bid_i == AXI_ID_W'(c));
      end
    end
  end

  CoverFourInFlight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(inflight_q[0]) == MAX_OUTSTANDING);
  CoverFullRingDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i && record_client_i == 2'd2 && ring_cfg_i[2].enable && cfg_q[2].enable &&
      !ring_status[2].stopped && !u_dma.accept[2]);
  CoverErrorStop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ring_status[1].stopped);

endmodule
