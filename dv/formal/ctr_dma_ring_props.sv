// DMA ring invariants

module ctr_dma_ring_props
  import ctr_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                enable_i,
    input logic         [ 4:0] size_log2_i,
    input logic         [31:0] tail_i,
    input logic                push_i,
    input channel_t            push_channel_i,
    input logic                accept_o,
    input logic                issue_i,
    input logic                response_i,
    input logic                response_error_i,
    input logic         [ 4:0] write_ptr_q,
    input logic         [ 4:0] read_ptr_q,
    input logic         [ 4:0] queued_q,
    input logic         [ 2:0] outstanding_q,
    input logic         [31:0] head_q,
    input logic         [31:0] reserved_q,
    input logic                accept_q,
    input logic         [31:0] drops_q,
    input logic         [ 5:0] drop_add_q,
    input logic                stopped_q,
    input logic                enable_q,
    input logic         [NUM_CHANNELS-1:0]       chan_queued_q,
    input logic         [NUM_CHANNELS-1:0][ 4:0] chan_entry_q,
    input ring_status_t                          status_o
);

  logic [31:0] pushes_q;
  logic [31:0] okays_q;
  logic [31:0] ring_size;
  logic        running;
  logic        okay;

  assign ring_size = 32'(1) << size_log2_i;
  assign running = enable_i && enable_q && !stopped_q;
  assign okay = response_i && !response_error_i && !stopped_q;

  // Count records offered and records written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushes_q <= '0;
      okays_q  <= '0;
    end else begin
      pushes_q <= pushes_q + 32'(push_i);
      okays_q  <= okays_q + 32'(okay);
    end
  end

  // Shadow the channel of each queue entry
  channel_t [RECORD_QUEUE_DEPTH-1:0] entry_channel_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < RECORD_QUEUE_DEPTH; i++) begin
      if (accept_o && write_ptr_q == 5'(i)) begin
        entry_channel_q[i] <= push_channel_i;
      end
    end
  end

  // Find the queued records of each channel
  // An entry's age counts from the read pointer, so it is queued while its
  // age is below the queue count, and a larger age is a newer record.
  logic [RECORD_QUEUE_DEPTH-1:0][4:0] entry_age;
  logic [RECORD_QUEUE_DEPTH-1:0]      entry_queued;
  logic [      NUM_CHANNELS-1:0][4:0] marked_age;
  logic [      NUM_CHANNELS-1:0]      channel_present;
  logic [      NUM_CHANNELS-1:0]      marked_holds_channel;
  logic [      NUM_CHANNELS-1:0]      newer_than_marked;
  logic                               channel_out_of_range;

  function automatic logic [4:0] age_of(logic [4:0] entry, logic [4:0] read_ptr);
    return entry >= read_ptr ? entry - read_ptr : entry + 5'(RECORD_QUEUE_DEPTH) - read_ptr;
  endfunction

  always_comb begin
    channel_out_of_range = 1'b0;
    for (int i = 0; i < RECORD_QUEUE_DEPTH; i++) begin
      entry_age[i] = age_of(5'(i), read_ptr_q);
      entry_queued[i] = entry_age[i] < queued_q;
      if (entry_queued[i] && 32'(entry_channel_q[i]) >= NUM_CHANNELS) begin
        channel_out_of_range = 1'b1;
      end
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      marked_age[c] = age_of(chan_entry_q[c], read_ptr_q);
      channel_present[c] = 1'b0;
      marked_holds_channel[c] = 1'b0;
      newer_than_marked[c] = 1'b0;
      for (int i = 0; i < RECORD_QUEUE_DEPTH; i++) begin
        if (entry_queued[i] && entry_channel_q[i] == channel_t'(c)) begin
          channel_present[c] = 1'b1;
          if (chan_entry_q[c] == 5'(i)) begin
            marked_holds_channel[c] = 1'b1;
          end
          if (entry_age[i] > marked_age[c]) begin
            newer_than_marked[c] = 1'b1;
          end
        end
      end
    end
  end

  // Proved forms, one expression each
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    RingChannelBitHasRecord :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !chan_queued_q[c] || channel_present[c]);
    RingChannelRecordHasBit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !channel_present[c] || chan_queued_q[c]);
    RingChannelMarksNewest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !chan_queued_q[c] || (marked_holds_channel[c] && !newer_than_marked[c]));
  end
  RingChannelsInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !channel_out_of_range);
  RingConserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pushes_q == okays_q + drops_q + 32'(drop_add_q) + 32'(queued_q) +
      (stopped_q ? 32'd0 : 32'(outstanding_q)));
  RingQueueBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queued_q) <= RECORD_QUEUE_DEPTH);
  RingOutstandingBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) <= MAX_OUTSTANDING);
  RingReservedCoversHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !running || reserved_q + 32'(accept_q) - head_q == 32'(queued_q) + 32'(outstanding_q));
  RingOccupancyBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !running || reserved_q + 32'(accept_q) - tail_i <= ring_size);
  RingHeadBehindReserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !running || head_q - tail_i <= reserved_q + 32'(accept_q) - tail_i);
  RingHeadWithinTail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !running || head_q - tail_i <= ring_size);
  RingQueueInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(read_ptr_q) + 32'(queued_q) == 32'(write_ptr_q) ||
      32'(read_ptr_q) + 32'(queued_q) == 32'(write_ptr_q) + RECORD_QUEUE_DEPTH);
  RingPointersInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(read_ptr_q) < RECORD_QUEUE_DEPTH && 32'(write_ptr_q) < RECORD_QUEUE_DEPTH);
  RingStoppedIssuesNothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue_i && (stopped_q || !enable_i)));

`ifndef FORMAL
  // Simulation forms
  RingHeadWithinTailSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i && enable_q && !stopped_q |-> head_q - tail_i <= ring_size);
  RingDropCounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && !accept_o |=> drop_add_q != '0);
  RingHeadOnOkay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(enable_i && !enable_q) |=> head_q == $past(
      head_q
  ) + 32'($past(
      okay
  )));
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel_sva
    RingChannelBitHasRecordSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) chan_queued_q[c] |-> channel_present[c]);
    RingChannelRecordHasBitSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) channel_present[c] |-> chan_queued_q[c]);
    RingChannelMarksNewestSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chan_queued_q[c] |-> marked_holds_channel[c] && !newer_than_marked[c]);
    RingChannelSetOnAccept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept_o && push_channel_i == channel_t'(c) |=> chan_queued_q[c]);
  end
  RingChannelsInRangeSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queued_q != '0 |-> !channel_out_of_range);
  RingErrorStops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      response_i && response_error_i && enable_i |=> stopped_q && queued_q == '0);

  // Cover points
  RingFullDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_i && running && !accept_o);
  RingErrorWithOutstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      response_i && response_error_i && !stopped_q && outstanding_q > 3'd1);
  RingFourOutstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) == MAX_OUTSTANDING);
  RingDisableWithOutstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      !enable_i && enable_q && outstanding_q != '0);
`endif

endmodule
