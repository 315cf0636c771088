// DMA ring proof harness

module ctr_dma_ring_formal
  import ctr_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        enable_i,
    input logic [ 4:0] size_log2_i,
    input logic [31:0] tail_i,
    input logic        push_i,
    input channel_t    push_channel_i,
    input logic        issue_i,
    input logic        response_i,
    input logic        response_error_i
);

  localparam int unsigned QUEUE_PTR_W = $clog2(RECORD_QUEUE_DEPTH);

  logic                                  accept;
  logic         [       QUEUE_PTR_W-1:0] write_ptr;
  logic         [       QUEUE_PTR_W-1:0] read_ptr;
  logic                                  eligible;
  logic         [      NUM_CHANNELS-1:0] chan_queued;
  logic         [RING_SIZE_LOG2_MAX-1:0] issue_index;
  ring_status_t                          status;

  ctr_dma_ring u_ring (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .size_log2_i     (size_log2_i),
      .tail_i          (tail_i),
      .push_i          (push_i),
      .push_channel_i  (push_channel_i),
      .accept_o        (accept),
      .write_ptr_o     (write_ptr),
      .read_ptr_o      (read_ptr),
      .eligible_o      (eligible),
      .chan_queued_o   (chan_queued),
      .issue_i         (issue_i),
      .issue_index_o   (issue_index),
      .response_i      (response_i),
      .response_error_i(response_error_i),
      .status_o        (status)
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  StartInReset :
  assume property (@(posedge clk_i) !first_q || !rst_ni);

  // Offer records of the tracking channels only
  PushChannelInRange :
  assume property (@(posedge clk_i) !push_i || 32'(push_channel_i) < NUM_CHANNELS);

  // Issue only eligible records and answer only issued bursts
  logic [3:0] bursts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else begin
      bursts_q <= bursts_q + 4'(issue_i) - 4'(response_i);
    end
  end

  IssueEligible :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !issue_i || eligible);
  ResponseIssued :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !response_i || bursts_q != '0);
  BurstsMatchRing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(bursts_q) == 32'(u_ring.outstanding_q));

  // Keep the register rules on ring settings
  logic                enable_q;
  logic                enabled_before_q;
  logic         [ 4:0] size_q;
  logic         [31:0] tail_q;
  ring_status_t        status_q;
  logic                rise;
  logic                settled;

  always_ff @(posedge clk_i) begin
    enable_q <= enable_i;
    enabled_before_q <= enable_q;
    size_q <= size_log2_i;
    tail_q <= tail_i;
    status_q <= status;
  end

  assign rise = enable_i && !enable_q;

  // An APB access takes two cycles, so a tail write follows an enable by two cycles at least
  assign settled = enable_i && enable_q && enabled_before_q;

  ResetClearsRing :
  assume property (@(posedge clk_i) rst_ni || (!enable_i && tail_i == '0));
  EnableWhenIdle :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !rise || status_q.idle);
  EnableClearsTail :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !rise || tail_i == '0);
  TailBehindHead :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      tail_i == tail_q || !enable_i || (settled && tail_i - tail_q <= status_q.head - tail_q));
  SizeInRange :
  assume property (@(posedge clk_i)
      32'(size_log2_i) >= RING_SIZE_LOG2_MIN && 32'(size_log2_i) <= RING_SIZE_LOG2_MAX);
  SizeWhenIdle :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      size_log2_i == size_q || (status_q.idle && !enable_i && !enable_q));

  // Reach the cases
  CoverFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && settled && !status.stopped && !accept && !response_i);
  CoverErrorStop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      response_i && response_error_i && enable_i && u_ring.outstanding_q == 3'd2);
  CoverTwoOfOneChannel :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i && u_ring.queued_q == 5'd2 && chan_queued != '0 && (chan_queued & (chan_queued - 1'b1)) == '0);
  CoverErrorClearsChannels :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      response_i && response_error_i && !status.stopped && (chan_queued & (chan_queued - 1'b1)) != '0);
  CoverWrapOccupancy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      settled && status.head == 32'd3 && tail_i == 32'd2);

endmodule
