// DMA ring bookkeeping of one client

`include "ctr_assert.svh"

module ctr_dma_ring
  import ctr_pkg::*;
#(
    localparam int unsigned QUEUE_PTR_W  = $clog2(RECORD_QUEUE_DEPTH),
    localparam int unsigned RING_INDEX_W = RING_SIZE_LOG2_MAX
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            enable_i,
    input  logic         [             4:0] size_log2_i,
    input  logic         [            31:0] tail_i,
    input  logic                            push_i,
    input  channel_t                        push_channel_i,
    output logic                            accept_o,
    output logic         [ QUEUE_PTR_W-1:0] write_ptr_o,
    output logic         [ QUEUE_PTR_W-1:0] read_ptr_o,
    output logic                            eligible_o,
    output logic                            pending_o,
    output logic         [NUM_CHANNELS-1:0] chan_queued_o,
    input  logic                            issue_i,
    output logic         [RING_INDEX_W-1:0] issue_index_o,
    input  logic                            response_i,
    input  logic                            response_error_i,
    output ring_status_t                    status_o
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(RECORD_QUEUE_DEPTH + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned OCCUPANCY_W = RING_SIZE_LOG2_MAX + 1;
  localparam logic [QUEUE_PTR_W-1:0] LAST_ENTRY = QUEUE_PTR_W'(RECORD_QUEUE_DEPTH - 1);
  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_COUNT_W'(RECORD_QUEUE_DEPTH);
  localparam logic [OUTSTANDING_W-1:0] OUTSTANDING_FULL = OUTSTANDING_W'(MAX_OUTSTANDING);

  logic [QUEUE_PTR_W-1:0] write_ptr_q;
  logic [QUEUE_PTR_W-1:0] read_ptr_q;
  logic [QUEUE_COUNT_W-1:0] queued_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic [31:0] head_q;
  logic [31:0] reserved_q;
  logic accept_q;
  logic [31:0] drops_q;
  logic [31:0] errors_q;
  logic stopped_q;
  logic enable_q;

  logic enable_rise;
  logic error_now;
  logic ring_full;
  logic drop_push;
  logic flush;
  logic [OCCUPANCY_W-1:0] occupancy;
  logic [OCCUPANCY_W-1:0] ring_size;
  logic [5:0] drop_add;

  // Occupancy counting queued and outstanding records
  // An accepted record is added to reserved_q a cycle later through accept_q,
  // so no increment follows the late accept decision. Their sum is the count.
  // The true occupancy never exceeds the ring size plus the queue and the
  // outstanding bursts, so the low bits of the counters give it exactly.
  assign occupancy = reserved_q[OCCUPANCY_W-1:0] + OCCUPANCY_W'(accept_q) - tail_i[OCCUPANCY_W-1:0];
  assign ring_size = OCCUPANCY_W'(1) << size_log2_i;
  assign ring_full = (occupancy >= ring_size) && !enable_rise;

  // Decide on the arriving record
  assign enable_rise = enable_i && !enable_q;
  assign error_now = response_i && response_error_i && !stopped_q;
  assign flush = !enable_i || error_now;
  assign drop_push = push_i && (flush || stopped_q || queued_q == QUEUE_FULL || ring_full);
  assign accept_o = push_i && !drop_push;

  assign pending_o = enable_i && !stopped_q && queued_q != '0 && outstanding_q != OUTSTANDING_FULL;
  assign eligible_o = pending_o && !error_now;

  // Count the records lost this cycle
  always_comb begin
    drop_add = 6'(drop_push);
    if (flush) begin
      drop_add = drop_add + 6'(queued_q);
    end
    if (error_now) begin
      drop_add = drop_add + 6'(outstanding_q);
    end
  end

  // Advance queue pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      queued_q <= '0;
    end else begin
      if (accept_o) begin
        write_ptr_q <= (write_ptr_q == LAST_ENTRY) ? '0 : write_ptr_q + 1'b1;
      end
      if (flush) begin
        read_ptr_q <= write_ptr_q;
        queued_q   <= '0;
      end else begin
        if (issue_i) begin
          read_ptr_q <= (read_ptr_q == LAST_ENTRY) ? '0 : read_ptr_q + 1'b1;
        end
        queued_q <= queued_q + QUEUE_COUNT_W'(accept_o) - QUEUE_COUNT_W'(issue_i);
      end
    end
  end

  // Mark the channels with a record in the queue
  // Each channel keeps the entry of its newest record, and its mark clears when
  // the read pointer takes that entry, so older records of the channel need no
  // entry of their own.
  logic [NUM_CHANNELS-1:0] chan_queued_q;
  logic [NUM_CHANNELS-1:0][QUEUE_PTR_W-1:0] chan_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_queued_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (accept_o && push_channel_i == channel_t'(c)) begin
          chan_queued_q[c] <= 1'b1;
        end else if (flush || (issue_i && chan_entry_q[c] == read_ptr_q)) begin
          chan_queued_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (accept_o && push_channel_i == channel_t'(c)) begin
        chan_entry_q[c] <= write_ptr_q;
      end
    end
  end

  // Track bursts and ring pointers
  // Synthesis folds a conditional increment into a carry chain that starts at
  // the late condition, so the 32-bit counters step in two 16-bit halves.
  function automatic logic [31:0] step_count(logic [31:0] value, logic step);
    logic [15:0] low;
    logic [15:0] high;
    low  = value[15:0] + 16'(step);
    high = value[31:16] + 16'(step && value[15:0] == 16'hFFFF);
    return {high, low};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      head_q <= '0;
      reserved_q <= '0;
      accept_q <= 1'b0;
      stopped_q <= 1'b0;
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
      outstanding_q <= outstanding_q + OUTSTANDING_W'(issue_i) - OUTSTANDING_W'(response_i);
      accept_q <= accept_o;
      if (enable_rise) begin
        head_q <= '0;
        reserved_q <= '0;
        stopped_q <= 1'b0;
      end else begin
        head_q <= step_count(head_q, response_i && !response_error_i && !stopped_q);
        reserved_q <= reserved_q + 32'(accept_q);
        if (error_now) begin
          stopped_q <= 1'b1;
        end
      end
    end
  end

  // Count drops and bus errors
  // The drops of a cycle are registered before they are added, so the count
  // follows one cycle late and the occupancy compare stays out of the 32-bit add.
  logic [5:0] drop_add_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_add_q <= '0;
      drops_q    <= '0;
      errors_q   <= '0;
    end else begin
      drop_add_q <= drop_add;
      drops_q    <= drops_q + 32'(drop_add_q);
      errors_q   <= step_count(errors_q, response_i && response_error_i);
    end
  end

  assign chan_queued_o = chan_queued_q;
  assign write_ptr_o = write_ptr_q;
  assign read_ptr_o = read_ptr_q;
  assign issue_index_o = RING_INDEX_W'(head_q) + RING_INDEX_W'(outstanding_q);

  always_comb begin
    status_o = '0;
    status_o.head = head_q;
    status_o.drops = drops_q;
    status_o.errors = errors_q;
    status_o.idle = !enable_i && queued_q == '0 && outstanding_q == '0;
    status_o.stopped = stopped_q;
  end

  // Check the queue and burst counts
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(IssueEligible, issue_i |-> eligible_o)
  `CTR_ASSERT(QueueBound, queued_q <= QUEUE_FULL)
  `CTR_ASSERT(OutstandingBound, outstanding_q <= OUTSTANDING_FULL)
  `CTR_ASSERT(ResponseExpected, response_i |-> outstanding_q != '0)
  `CTR_ASSERT(HeadWithinRing,
              enable_i && enable_q && !stopped_q |-> (head_q - tail_i) <= (32'(1) << size_log2_i))
  `CTR_ASSERT(
      ReservedCoversHead,
      enable_i && enable_q && !stopped_q |-> reserved_q + 32'(accept_q) - head_q == 32'(queued_q) + 32'(outstanding_q))
  `CTR_ASSERT(EmptyQueueNoChannel, queued_q == '0 |-> chan_queued_q == '0)
  `CTR_ASSERT(PushChannelRange, push_i |-> 32'(push_channel_i) < NUM_CHANNELS)
  `CTR_ASSERT_KNOWN(StatusKnown, status_o)
  // verilator lint_on SYNCASYNCNET

endmodule
