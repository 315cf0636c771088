// DMA bus invariants

module ctr_dma_props
  import ctr_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input ring_cfg_t    [NUM_CLIENTS-1:0]                 ring_cfg_i,
    input ring_status_t [NUM_CLIENTS-1:0]                 ring_status_o,
    input logic         [NUM_CLIENTS-1:0][NUM_CHANNELS-1:0] record_queued_o,
    input logic                                           m_axi_awvalid_o,
    input logic                                           m_axi_awready_i,
    input logic         [   AXI_ID_W-1:0]                 m_axi_awid_o,
    input logic         [ AXI_ADDR_W-1:0]                 m_axi_awaddr_o,
    input logic                                           m_axi_bvalid_i,
    input logic                                           m_axi_bready_o,
    input logic         [   AXI_ID_W-1:0]                 m_axi_bid_i,
    input logic                                           fetch_valid_q,
    input client_t                                        fetch_client_q,
    input logic         [NUM_CLIENTS-1:0][          15:0] fetch_indexes_q,
    input logic         [NUM_CLIENTS-1:0]                 fetch_pick_q,
    input logic         [NUM_CLIENTS-1:0][AXI_ADDR_W-1:0] ring_base_q,
    input logic         [NUM_CLIENTS-1:0][          15:0] ring_mask_q,
    input logic                                           aw_pending_q,
    input logic                                           w_pending_q,
    input client_t                                        burst_client_q,
    input logic         [NUM_CLIENTS-1:0]                 issue,
    input logic         [NUM_CLIENTS-1:0]                 eligible,
    input logic         [NUM_CLIENTS-1:0]                 response,
    input logic         [NUM_CLIENTS-1:0][           2:0] ring_outstanding,
    input logic         [NUM_CLIENTS-1:0][           4:0] ring_queued
);

  localparam int unsigned COUNT_W = 4;

  logic [NUM_CLIENTS-1:0][COUNT_W-1:0] bus_outstanding_q;
  logic [NUM_CLIENTS-1:0][       31:0] bursts_q;
  logic [NUM_CLIENTS-1:0][       31:0] issued_q;
  logic [NUM_CLIENTS-1:0]              enable_q;
  logic                                aw_done;
  logic [ AXI_ADDR_W-1:0]              ring_start;
  logic [ AXI_ADDR_W-1:0]              ring_last;
  logic [ AXI_ADDR_W-1:0]              slot_addr;
  logic [           31:0]              slot_mask;

  assign aw_done = m_axi_awvalid_o && m_axi_awready_i;
  assign ring_start = ring_cfg_i[m_axi_awid_o].base;
  assign ring_last = (AXI_ADDR_W'(RECORD_BYTES) << ring_cfg_i[m_axi_awid_o].size_log2) -
      AXI_ADDR_W'(RECORD_BYTES);
  assign slot_mask = (32'(1) << ring_cfg_i[m_axi_awid_o].size_log2) - 32'd1;
  assign slot_addr = ring_start + (AXI_ADDR_W'(bursts_q[m_axi_awid_o] & slot_mask) << 5);

  // Count bursts on the bus and since each ring was enabled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_outstanding_q <= '0;
      bursts_q <= '0;
      issued_q <= '0;
      enable_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        enable_q[c] <= ring_cfg_i[c].enable;
        bus_outstanding_q[c] <= bus_outstanding_q[c] +
            COUNT_W'(aw_done && m_axi_awid_o == AXI_ID_W'(c)) -
            COUNT_W'(m_axi_bvalid_i && m_axi_bready_o && m_axi_bid_i == AXI_ID_W'(c));
        if (ring_cfg_i[c].enable && !enable_q[c]) begin
          bursts_q[c] <= '0;
          issued_q[c] <= 32'(issue[c]);
        end else begin
          bursts_q[c] <= bursts_q[c] + 32'(aw_done && m_axi_awid_o == AXI_ID_W'(c));
          issued_q[c] <= issued_q[c] + 32'(issue[c]);
        end
      end
    end
  end

  // Proved forms, one expression each
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    BusOutstandingBound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(bus_outstanding_q[c]) <= MAX_OUTSTANDING);
    BusOutstandingMatchesRing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(ring_outstanding[c]) == 32'(bus_outstanding_q[c]) +
        32'(fetch_valid_q && fetch_client_q == client_t'(c)) +
        32'(aw_pending_q && burst_client_q == client_t'(c)));
    IssuedMatchesBursts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issued_q[c] == bursts_q[c] + 32'(fetch_valid_q && fetch_client_q == client_t'(c)) +
        32'(aw_pending_q && burst_client_q == client_t'(c)));
    QueuedBitsFollowQueue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (record_queued_o[c] == '0) == (ring_queued[c] == '0));
    RingIndexMatchesIssued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ring_status_o[c].stopped ||
        ring_status_o[c].head + 32'(ring_outstanding[c]) == issued_q[c]);
  end
  FetchIndexInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fetch_valid_q || fetch_indexes_q[fetch_client_q] == 16'(bursts_q[fetch_client_q]));
  FetchPickMatches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fetch_valid_q || fetch_pick_q == NUM_CLIENTS'(1) << fetch_client_q);
  FetchPlaceCurrent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fetch_valid_q || (ring_base_q[fetch_client_q] == ring_cfg_i[fetch_client_q].base &&
      32'(ring_mask_q[fetch_client_q]) == (32'(1) << ring_cfg_i[fetch_client_q].size_log2) - 1));
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_ring_inputs
    IssueOnlyEligible :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !issue[c] || eligible[c]);
    ResponseOnlyIssued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !response[c] || ring_outstanding[c] != '0);
  end
  BurstRingBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(aw_pending_q || w_pending_q) || !ring_status_o[burst_client_q].idle);
  FetchRingBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fetch_valid_q || !ring_status_o[fetch_client_q].idle);
  WriteInsideRing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !m_axi_awvalid_o || m_axi_awaddr_o - ring_start <= ring_last);
  WriteAligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !m_axi_awvalid_o || m_axi_awaddr_o[4:0] == 5'd0);
  WriteInSlotOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !m_axi_awvalid_o || m_axi_awaddr_o == slot_addr);

`ifndef FORMAL
  // Simulation forms
  WriteInsideRingSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> m_axi_awaddr_o - ring_start <= ring_last);
  WriteInSlotOrderSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> m_axi_awaddr_o == slot_addr);
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_sva
    BusOutstandingSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        aw_done && m_axi_awid_o == AXI_ID_W'(c) |-> 32'(bus_outstanding_q[c]) < MAX_OUTSTANDING);
  end

  // Cover points
  BusFourOutstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      32'(bus_outstanding_q[m_axi_awid_o]) == MAX_OUTSTANDING - 1 && aw_done);
  BusRingWrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      aw_done && (bursts_q[m_axi_awid_o] & slot_mask) == '0 && bursts_q[m_axi_awid_o] != '0);
`endif

endmodule
