// Measurement DMA

`include "ctr_assert.svh"

module ctr_dma
  import ctr_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             record_valid_i,
    input  client_t                                          record_client_i,
    input  record_t                                          record_i,
    input  ring_cfg_t    [NUM_CLIENTS-1:0]                   ring_cfg_i,
    output ring_status_t [NUM_CLIENTS-1:0]                   ring_status_o,
    output logic         [NUM_CLIENTS-1:0][NUM_CHANNELS-1:0] record_queued_o,
    output logic                                             m_axi_awvalid_o,
    input  logic                                             m_axi_awready_i,
    output logic         [   AXI_ID_W-1:0]                   m_axi_awid_o,
    output logic         [ AXI_ADDR_W-1:0]                   m_axi_awaddr_o,
    output logic         [            7:0]                   m_axi_awlen_o,
    output logic         [            2:0]                   m_axi_awsize_o,
    output logic         [            1:0]                   m_axi_awburst_o,
    output logic         [            3:0]                   m_axi_awcache_o,
    output logic         [            2:0]                   m_axi_awprot_o,
    output logic                                             m_axi_wvalid_o,
    input  logic                                             m_axi_wready_i,
    output logic         [ AXI_DATA_W-1:0]                   m_axi_wdata_o,
    output logic         [            7:0]                   m_axi_wstrb_o,
    output logic                                             m_axi_wlast_o,
    input  logic                                             m_axi_bvalid_i,
    output logic                                             m_axi_bready_o,
    input  logic         [   AXI_ID_W-1:0]                   m_axi_bid_i,
    input  logic         [            1:0]                   m_axi_bresp_i
);

  localparam int unsigned QUEUE_PTR_W = $clog2(RECORD_QUEUE_DEPTH);
  localparam int unsigned RING_INDEX_W = RING_SIZE_LOG2_MAX;
  localparam int unsigned QUEUE_WORDS = NUM_CLIENTS * RECORD_QUEUE_DEPTH;
  localparam int unsigned QUEUE_ADDR_W = $clog2(QUEUE_WORDS);
  localparam int unsigned BEAT_W = $clog2(RECORD_BEATS);
  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(RECORD_BEATS - 1);

  // Ring bookkeeping
  logic [NUM_CLIENTS-1:0] push;
  logic [NUM_CLIENTS-1:0] accept;
  logic [NUM_CLIENTS-1:0] eligible;
  logic [NUM_CLIENTS-1:0] pending;
  logic [NUM_CLIENTS-1:0] issue;
  logic [NUM_CLIENTS-1:0] response;
  logic [NUM_CLIENTS-1:0][QUEUE_PTR_W-1:0] write_ptr;
  logic [NUM_CLIENTS-1:0][QUEUE_PTR_W-1:0] read_ptr;
  logic [NUM_CLIENTS-1:0][RING_INDEX_W-1:0] issue_index;
  logic response_error;

  // Issue pipeline
  logic select;
  logic pipeline_free;
  client_t grant;
  client_t last_grant_q;
  logic fetch_valid_q;
  client_t fetch_client_q;
  logic [NUM_CLIENTS-1:0][RING_INDEX_W-1:0] fetch_indexes_q;
  logic aw_pending_q;
  logic w_pending_q;
  client_t burst_client_q;
  logic [AXI_ADDR_W-1:0] burst_addr_q;
  logic [BEAT_W-1:0] beat_q;
  logic [RECORD_BEATS-1:0][AXI_DATA_W-1:0] queue_rdata;
  logic [RECORD_BEATS-1:0][AXI_DATA_W-1:0] burst_data_q;
  logic [NUM_CLIENTS-1:0][AXI_ADDR_W-1:0] ring_addr;
  logic aw_done;
  logic ready_q;

  // Queue RAM addresses
  logic [QUEUE_ADDR_W-1:0] queue_waddr;
  logic [QUEUE_ADDR_W-1:0] queue_raddr;

  // Take SLVERR and DECERR as errors and EXOKAY as OKAY, so bit 0 is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] response_code;
  assign response_code  = m_axi_bresp_i;
  // verilator lint_on UNUSEDSIGNAL
  assign response_error = response_code[1];

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_ring
    assign push[c] = record_valid_i && (record_client_i == client_t'(c));
    assign issue[c] = select && (grant == client_t'(c));
    assign response[c] = m_axi_bvalid_i && m_axi_bready_o && (m_axi_bid_i == AXI_ID_W'(c));

    ctr_dma_ring u_ring (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .enable_i        (ring_cfg_i[c].enable),
        .size_log2_i     (ring_cfg_i[c].size_log2),
        .tail_i          (ring_cfg_i[c].tail),
        .push_i          (push[c]),
        .push_channel_i  (record_i.channel),
        .accept_o        (accept[c]),
        .write_ptr_o     (write_ptr[c]),
        .read_ptr_o      (read_ptr[c]),
        .eligible_o      (eligible[c]),
        .pending_o       (pending[c]),
        .chan_queued_o   (record_queued_o[c]),
        .issue_i         (issue[c]),
        .issue_index_o   (issue_index[c]),
        .response_i      (response[c]),
        .response_error_i(response_error),
        .status_o        (ring_status_o[c])
    );
  end

  // Pick the next client after the last one served
  // The pick ignores this cycle's B response, so the queue read address
  // starts at registers. A client hit by an error response in the cycle it
  // is picked starts no burst, and the next client waits one cycle.
  always_comb begin
    grant = last_grant_q;
    for (int unsigned step = NUM_CLIENTS; step >= 1; step--) begin
      if (pending[client_t'(last_grant_q+client_t'(step))]) begin
        grant = client_t'(last_grant_q + client_t'(step));
      end
    end
  end

  // Start a burst when the pipeline is empty
  assign pipeline_free = !fetch_valid_q && !aw_pending_q && !w_pending_q;
  assign select = pipeline_free && eligible[grant];

  // Place each client's queue at 24 times its number
  assign queue_waddr = QUEUE_ADDR_W'({record_client_i, 4'b0}) +
      QUEUE_ADDR_W'({record_client_i, 3'b0}) + QUEUE_ADDR_W'(write_ptr[record_client_i]);
  assign queue_raddr = QUEUE_ADDR_W'({grant, 4'b0}) + QUEUE_ADDR_W'({grant, 3'b0}) +
      QUEUE_ADDR_W'(read_ptr[grant]);

  // Store one record word per RAM
  for (genvar w = 0; w < RECORD_BEATS; w++) begin : g_queue
    ctr_ram_1r1w #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(QUEUE_WORDS)
    ) u_queue (
        .clk_i  (clk_i),
        .we_i   (|accept),
        .waddr_i(queue_waddr),
        .wdata_i(record_i[AXI_DATA_W*w+:AXI_DATA_W]),
        .re_i   (pipeline_free && (|pending)),
        .raddr_i(queue_raddr),
        .rdata_o(queue_rdata[w])
    );
  end

  // Register the ring bases and the index masks of the ring sizes
  // They follow a write one cycle late. Base and size are written only while
  // the ring is idle, and a ring issues its first burst at least two cycles
  // after it is enabled, so no burst sees a stale value.
  // The upper part of each base is also kept incremented, so that the address
  // add is only as wide as the record offset.
  localparam int unsigned OFFSET_W = RING_INDEX_W + RECORD_SHIFT;
  localparam int unsigned BASE_HIGH_W = AXI_ADDR_W - OFFSET_W;

  logic [NUM_CLIENTS-1:0][RING_INDEX_W-1:0] ring_mask_d;
  logic [NUM_CLIENTS-1:0][  AXI_ADDR_W-1:0] ring_base_d;
  logic [NUM_CLIENTS-1:0][ BASE_HIGH_W-1:0] ring_base_next_d;
  logic [NUM_CLIENTS-1:0][RING_INDEX_W-1:0] ring_mask_q;
  logic [NUM_CLIENTS-1:0][  AXI_ADDR_W-1:0] ring_base_q;
  logic [NUM_CLIENTS-1:0][ BASE_HIGH_W-1:0] ring_base_next_q;

  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ring_mask_d[c] = RING_INDEX_W'((32'(1) << ring_cfg_i[c].size_log2) - 1);
      ring_base_d[c] = ring_cfg_i[c].base;
      ring_base_next_d[c] = ring_cfg_i[c].base[AXI_ADDR_W-1:OFFSET_W] + BASE_HIGH_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_mask_q <= '0;
      ring_base_q <= '0;
      ring_base_next_q <= '0;
    end else begin
      ring_mask_q <= ring_mask_d;
      ring_base_q <= ring_base_d;
      ring_base_next_q <= ring_base_next_d;
    end
  end

  // Address the next record of every ring, then take the granted one
  // A one-hot pick keeps synthesis from sharing one adder behind a client
  // multiplexer, which puts the select fan-out in front of the 40-bit add.
  logic [NUM_CLIENTS-1:0] fetch_pick_q;
  logic [ AXI_ADDR_W-1:0] fetch_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pick_q <= '0;
    end else if (select) begin
      fetch_pick_q <= NUM_CLIENTS'(1) << grant;
    end
  end

  always_comb begin
    fetch_addr = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      fetch_addr = fetch_addr | (ring_addr[c] & {AXI_ADDR_W{fetch_pick_q[c]}});
    end
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_addr
    logic [OFFSET_W:0] low;

    assign low = (OFFSET_W + 1)'(ring_base_q[c][OFFSET_W-1:0]) +
        ((OFFSET_W + 1)'(fetch_indexes_q[c] & ring_mask_q[c]) << RECORD_SHIFT);
    assign ring_addr[c][OFFSET_W-1:0] = low[OFFSET_W-1:0];
    assign ring_addr[c][AXI_ADDR_W-1:OFFSET_W] = low[OFFSET_W] ?
        ring_base_next_q[c] : ring_base_q[c][AXI_ADDR_W-1:OFFSET_W];
  end

  assign aw_done = m_axi_awvalid_o && m_axi_awready_i;

  // Move a record from the queue to the bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= client_t'(NUM_CLIENTS - 1);
      fetch_valid_q <= 1'b0;
      fetch_client_q <= '0;
      aw_pending_q <= 1'b0;
      w_pending_q <= 1'b0;
      burst_client_q <= '0;
      burst_addr_q <= '0;
      beat_q <= '0;
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      fetch_valid_q <= select;
      if (select) begin
        last_grant_q   <= grant;
        fetch_client_q <= grant;
      end

      if (fetch_valid_q) begin
        aw_pending_q <= 1'b1;
        w_pending_q <= 1'b1;
        burst_client_q <= fetch_client_q;
        burst_addr_q <= fetch_addr;
        beat_q <= '0;
      end else begin
        if (aw_done) begin
          aw_pending_q <= 1'b0;
        end
        if (m_axi_wvalid_o && m_axi_wready_i) begin
          beat_q <= beat_q + 1'b1;
          if (m_axi_wlast_o) begin
            w_pending_q <= 1'b0;
          end
        end
      end
    end
  end

  // Register every ring's next index, so the late grant picks it a cycle later
  always_ff @(posedge clk_i) begin
    fetch_indexes_q <= issue_index;
  end

  // Hold the record beats
  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      burst_data_q <= queue_rdata;
    end
  end

  // Drive the write channels
  assign m_axi_awvalid_o = aw_pending_q;
  assign m_axi_awid_o = burst_client_q;
  assign m_axi_awaddr_o = burst_addr_q;
  assign m_axi_awlen_o = 8'(RECORD_BEATS - 1);
  assign m_axi_awsize_o = 3'($clog2(AXI_DATA_W / 8));
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0000;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_wvalid_o = w_pending_q;
  assign m_axi_wdata_o = burst_data_q[beat_q];
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = (beat_q == LAST_BEAT);
  assign m_axi_bready_o = ready_q;

`ifndef SYNTHESIS
  // Bursts in flight per ID, counted from the address handshake
  logic [NUM_CLIENTS-1:0][3:0] axi_outstanding_q;
  logic [AXI_ADDR_W-1:0] ring_bytes;
  logic [AXI_ADDR_W-1:0] ring_start;

  logic [BEAT_W-1:0] beats_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_outstanding_q <= '0;
      beats_seen_q <= '0;
    end else begin
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        beats_seen_q <= beats_seen_q + 1'b1;
      end
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        axi_outstanding_q[c] <= axi_outstanding_q[c] +
            4'(aw_done && m_axi_awid_o == AXI_ID_W'(c)) - 4'(response[c]);
      end
    end
  end

  assign ring_start = ring_cfg_i[m_axi_awid_o].base;
  assign ring_bytes = AXI_ADDR_W'(RECORD_BYTES) << ring_cfg_i[m_axi_awid_o].size_log2;
`endif

  // Check the AXI master
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT_HANDSHAKE(AwStable, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o,
                                                                     m_axi_awlen_o})
  `CTR_ASSERT_HANDSHAKE(WStable, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o})
  `CTR_ASSERT(
      OutstandingPerId,
      axi_outstanding_q[0] <= 4'(MAX_OUTSTANDING) && axi_outstanding_q[1] <= 4'(MAX_OUTSTANDING) && axi_outstanding_q[2] <= 4'(MAX_OUTSTANDING) && axi_outstanding_q[3] <= 4'(MAX_OUTSTANDING))
  `CTR_ASSERT(ResponseHasBurst, m_axi_bvalid_i |-> axi_outstanding_q[m_axi_bid_i] != '0)
  `CTR_ASSERT(LastOnFourthBeat, m_axi_wvalid_o |-> (m_axi_wlast_o == (beats_seen_q == LAST_BEAT)))
  `CTR_ASSERT(
      WriteInsideRing,
      m_axi_awvalid_o |-> (m_axi_awaddr_o - ring_start) <= ring_bytes - AXI_ADDR_W'(RECORD_BYTES))
  `CTR_ASSERT(AlignedBurst, m_axi_awvalid_o |-> m_axi_awaddr_o[RECORD_SHIFT-1:0] == '0)
  `CTR_ASSERT(OneClientPerRecord, $onehot0(accept))
  `CTR_ASSERT(PickSkippedOnError,
              pipeline_free && pending[grant] && !select |-> response[grant] && response_error)
  `CTR_COVER(PickSkipped, pipeline_free && pending[grant] && !select)
  `CTR_ASSERT_KNOWN(AwValidKnown, m_axi_awvalid_o)
  `CTR_ASSERT_KNOWN(WValidKnown, m_axi_wvalid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
