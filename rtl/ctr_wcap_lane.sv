// Window capture lane

`include "ctr_assert.svh"

module ctr_wcap_lane
  import ctr_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned WRITE_DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Opens, already accepted
    input logic         open_a_valid_i,
    input window_desc_t open_a_i,
    input logic         open_b_valid_i,
    input window_desc_t open_b_i,

    // Abort of a slot on any lane
    input logic  abort_valid_i,
    input slot_t abort_slot_i,

    // Decimated samples of this lane
    input logic        dec_valid_i,
    input dec_sample_t dec_i,
    input logic        settled_i,

    // Close delivered, per slot of the lane
    input logic [SLOTS_PER_LANE-1:0] deliver_i,

    // Slot state seen by the opens and the close streams
    output logic         [SLOTS_PER_LANE-1:0] free_o,
    output window_desc_t [SLOTS_PER_LANE-1:0] desc_o,
    output logic         [SLOTS_PER_LANE-1:0] aborted_o,
    output logic         [SLOTS_PER_LANE-1:0] unsettled_o,
    output sample_time_t [SLOTS_PER_LANE-1:0] first_time_o,
    output nco_latch_t   [SLOTS_PER_LANE-1:0] nco_o,

    // Close grouping
    output sample_time_t                      horizon_o,
    output logic                              seen_o,
    output logic                              advance_o,
    output logic         [SLOTS_PER_LANE-1:0] abort_close_o,
    output logic         [SLOTS_PER_LANE-1:0] sample_close_o,

    // Capture writes
    output logic       wr_valid_o,
    input  logic       wr_ready_i,
    output wmem_addr_t wr_addr_o,
    output wmem_data_t wr_data_o
);

  localparam int unsigned INDEX_W = $clog2(SLOTS_PER_LANE);
  localparam int unsigned WRITE_W = WMEM_ADDR_W + WMEM_DATA_W;
  localparam int unsigned ABORT_DELAY = 3;
  localparam int unsigned HALF_W = TIME_W / 2;

  typedef logic [INDEX_W-1:0] index_t;

  // Slot state
  logic [SLOTS_PER_LANE-1:0] armed_q;
  logic [SLOTS_PER_LANE-1:0] closing_q;
  window_desc_t [SLOTS_PER_LANE-1:0] desc_q;
  wmem_addr_t [SLOTS_PER_LANE-1:0] base_q;
  window_len_t [SLOTS_PER_LANE-1:0] last_q;
  window_len_t [SLOTS_PER_LANE-1:0] count_q;
  iq_t [SLOTS_PER_LANE-1:0] hold_q;
  logic [SLOTS_PER_LANE-1:0] aborted_q;
  logic [SLOTS_PER_LANE-1:0] unsettled_q;
  sample_time_t [SLOTS_PER_LANE-1:0] first_time_q;
  nco_latch_t [SLOTS_PER_LANE-1:0] nco_q;
  sample_time_t horizon_q;
  logic seen_q;

  // Input stage
  logic s0_valid_q;
  dec_sample_t s0_sample_q;
  logic s0_settled_q;

  // Slot read stage
  logic s1_valid_q;
  index_t s1_index_q;
  dec_sample_t s1_sample_q;
  logic s1_settled_q;
  logic s1_armed_q;
  logic s1_started_q;
  logic s1_writes_q;
  window_len_t s1_count_q;
  window_len_t s1_last_q;
  wmem_addr_t s1_base_q;
  logic [HALF_W-1:0] s1_start_high_q;
  logic s1_start_borrow_q;
  iq_t s1_hold_q;

  // Decision stage
  logic [HALF_W-1:0] start_difference;
  logic start_reached;
  logic s2_valid_q;
  index_t s2_index_q;
  logic s2_take_q;
  logic s2_first_q;
  logic s2_close_q;
  logic s2_hold_q;
  logic s2_write_q;
  wmem_addr_t s2_addr_q;
  wmem_data_t s2_data_q;
  dec_sample_t s2_sample_q;
  logic s2_settled_q;

  // Apply stage
  logic [ABORT_DELAY-1:0] abort_delay_q;
  index_t [ABORT_DELAY-1:0] abort_index_q;
  logic abort_hit;
  index_t abort_index;
  logic take;
  logic [SLOTS_PER_LANE-1:0] close_set;
  logic write_push;
  logic write_ready;
  logic [WRITE_W-1:0] write_head;
  logic [$clog2(WRITE_DEPTH+1)-1:0] write_count;
  index_t open_a_index;
  index_t open_b_index;

  assign open_a_index = open_a_i.slot[INDEX_W-1:0];
  assign open_b_index = open_b_i.slot[INDEX_W-1:0];

  // Delay aborts to line them up with the samples delivered in the same cycle
  // An abort is matched against the armed windows when it arrives, and acts
  // three cycles later, when the samples delivered with it reach the apply
  // stage. Samples delivered before the abort are still taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_delay_q <= '0;
    end else begin
      abort_delay_q <= {
        abort_delay_q[ABORT_DELAY-2:0],
        abort_valid_i && (abort_slot_i[INDEX_W] == LANE[0]) && armed_q[abort_slot_i[INDEX_W-1:0]]
      };
    end
  end

  always_ff @(posedge clk_i) begin
    abort_index_q <= {abort_index_q[ABORT_DELAY-2:0], abort_slot_i[INDEX_W-1:0]};
  end

  assign abort_index = abort_index_q[ABORT_DELAY-1];
  assign abort_hit   = abort_delay_q[ABORT_DELAY-1] && armed_q[abort_index];

  // Register the lane input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= dec_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_valid_i) begin
      s0_sample_q  <= dec_i;
      s0_settled_q <= settled_i;
    end
  end

  // Read the slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      index_t index;
      index = s0_sample_q.slot[INDEX_W-1:0];
      s1_index_q <= index;
      s1_sample_q <= s0_sample_q;
      s1_settled_q <= s0_settled_q;
      s1_armed_q <= armed_q[index];
      s1_started_q <= (count_q[index] != '0);
      s1_writes_q <= (desc_q[index].kind != WIN_EMPTY);
      s1_count_q <= count_q[index];
      s1_last_q <= last_q[index];
      s1_base_q <= base_q[index];
      s1_start_high_q <= desc_q[index].start[TIME_W-1:HALF_W];
      s1_start_borrow_q <= (s0_sample_q.stamp[HALF_W-1:0] < desc_q[index].start[HALF_W-1:0]);
      s1_hold_q <= hold_q[index];
    end
  end

  // Compare the stamp with the start in two halves, the low half one stage earlier
  assign start_difference = s1_sample_q.stamp[TIME_W-1:HALF_W] - s1_start_high_q -
      HALF_W'(s1_start_borrow_q);
  assign start_reached = !start_difference[HALF_W-1];

  // Decide what the sample does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_take_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_take_q  <= s1_valid_q && s1_armed_q && (s1_started_q || start_reached);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_index_q <= s1_index_q;
      s2_first_q <= !s1_started_q;
      s2_close_q <= (s1_count_q == s1_last_q);
      s2_hold_q <= !s1_count_q[0];
      s2_write_q <= s1_writes_q && (s1_count_q[0] || s1_count_q == s1_last_q);
      s2_addr_q <= s1_base_q + WMEM_ADDR_W'(s1_count_q[WINDOW_LEN_W-1:1]);
      s2_data_q <= s1_count_q[0] ? {s1_sample_q.sample, s1_hold_q} : {32'h0, s1_sample_q.sample};
      s2_sample_q <= s1_sample_q;
      s2_settled_q <= s1_settled_q;
    end
  end

  // Apply the sample unless the window was aborted meanwhile
  assign take = s2_take_q && armed_q[s2_index_q] && !(abort_hit && abort_index == s2_index_q);
  assign write_push = take && s2_write_q;
  assign close_set = abort_close_o | sample_close_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      closing_q <= '0;
      count_q <= '0;
      aborted_q <= '0;
      unsettled_q <= '0;
      horizon_q <= '0;
      seen_q <= 1'b0;
    end else begin
      // Track the lane time
      if (s2_valid_q) begin
        horizon_q <= s2_sample_q.nco.sample_time;
        seen_q <= 1'b1;
      end

      // Count the sample and latch its settled flag at sample 0
      if (take) begin
        count_q[s2_index_q] <= count_q[s2_index_q] + 1'b1;
        if (s2_first_q) begin
          unsettled_q[s2_index_q] <= !s2_settled_q;
        end
      end

      // Close at the last sample or on an abort
      armed_q   <= armed_q & ~close_set;
      closing_q <= (closing_q & ~deliver_i) | close_set;
      if (abort_hit) begin
        aborted_q[abort_index] <= 1'b1;
      end

      // Arm opened windows
      if (open_a_valid_i) begin
        armed_q[open_a_index] <= 1'b1;
        count_q[open_a_index] <= '0;
        aborted_q[open_a_index] <= 1'b0;
        unsettled_q[open_a_index] <= 1'b0;
      end
      if (open_b_valid_i) begin
        armed_q[open_b_index] <= 1'b1;
        count_q[open_b_index] <= '0;
        aborted_q[open_b_index] <= 1'b0;
        unsettled_q[open_b_index] <= 1'b0;
      end
    end
  end

  // Latch sample 0 and hold even samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_time_q <= '0;
      nco_q <= '0;
    end else begin
      if (take && s2_first_q) begin
        first_time_q[s2_index_q] <= s2_sample_q.stamp;
        nco_q[s2_index_q] <= s2_sample_q.nco;
      end
      if (open_a_valid_i) begin
        first_time_q[open_a_index] <= '0;
        nco_q[open_a_index] <= '0;
      end
      if (open_b_valid_i) begin
        first_time_q[open_b_index] <= '0;
        nco_q[open_b_index] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && s2_hold_q) begin
      hold_q[s2_index_q] <= s2_sample_q.sample;
    end
  end

  // Store descriptors with their base address and last index
  always_ff @(posedge clk_i) begin
    if (open_a_valid_i) begin
      desc_q[open_a_index] <= open_a_i;
      base_q[open_a_index] <= buffer_base(open_a_i.buffer);
      last_q[open_a_index] <= open_a_i.length - 1'b1;
    end
    if (open_b_valid_i) begin
      desc_q[open_b_index] <= open_b_i;
      base_q[open_b_index] <= buffer_base(open_b_i.buffer);
      last_q[open_b_index] <= open_b_i.length - 1'b1;
    end
  end

  // Buffer base address by shifts and adds
  function automatic wmem_addr_t buffer_base(input buffer_t buffer);
    wmem_addr_t wide;
    wide = WMEM_ADDR_W'(buffer);
    return (wide << 7) + (wide << 6) + (wide << 2);
  endfunction

  // Queue the words for the window memory
  ctr_fifo #(
      .WIDTH(WRITE_W),
      .DEPTH(WRITE_DEPTH)
  ) u_write_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(write_push),
      .push_ready_o(write_ready),
      .push_data_i ({s2_addr_q, s2_data_q}),
      .pop_valid_o (wr_valid_o),
      .pop_ready_i (wr_ready_i),
      .pop_data_o  (write_head),
      .count_o     (write_count)
  );

  assign wr_addr_o = write_head[WRITE_W-1:WMEM_DATA_W];
  assign wr_data_o = write_head[WMEM_DATA_W-1:0];

  // Report slot state and close strobes
  assign free_o = ~armed_q & ~closing_q;
  assign desc_o = desc_q;
  assign aborted_o = aborted_q;
  assign unsettled_o = unsettled_q;
  assign first_time_o = first_time_q;
  assign nco_o = nco_q;
  assign horizon_o = horizon_q;
  assign seen_o = seen_q;
  assign advance_o = s2_valid_q && (s2_sample_q.nco.sample_time != horizon_q);

  always_comb begin
    abort_close_o  = '0;
    sample_close_o = '0;
    if (abort_hit) begin
      abort_close_o[abort_index] = 1'b1;
    end
    if (take && s2_close_q) begin
      sample_close_o[s2_index_q] = 1'b1;
    end
  end

  // Waive the reset warning of the assertions, whose disable clause samples the
  // asynchronous reset
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(WriteFifoNeverFull, write_push |-> write_ready && 32'(write_count) < WRITE_DEPTH)
  `CTR_ASSERT(SampleOnLane, dec_valid_i |-> dec_i.slot[INDEX_W] == LANE[0])
  `CTR_ASSERT(SlotSpacing, s0_valid_q && s1_valid_q |-> s0_sample_q.slot != s1_sample_q.slot)
  `CTR_ASSERT(SlotSpacingDecide, s0_valid_q && s2_valid_q |-> s0_sample_q.slot != s2_sample_q.slot)
  `CTR_ASSERT(LaneInOrder, s2_valid_q && seen_q |-> time_reached(s2_sample_q.nco.sample_time,
                                                                 horizon_q))
  `CTR_ASSERT(OpenSlotFree, open_a_valid_i |-> free_o[open_a_index])
  `CTR_ASSERT(OpenBSlotFree, open_b_valid_i |-> free_o[open_b_index])
  `CTR_ASSERT(OpensDistinct, open_a_valid_i && open_b_valid_i |-> open_a_index != open_b_index)
  `CTR_ASSERT(OpenLengthNonZero, open_a_valid_i |-> open_a_i.length != '0)
  `CTR_ASSERT(OpenBLengthNonZero, open_b_valid_i |-> open_b_i.length != '0)
  `CTR_ASSERT(ArmedNotClosing, (armed_q & closing_q) == '0)
  `CTR_ASSERT(DeliverOnlyClosing, (deliver_i & ~closing_q) == '0)
  `CTR_ASSERT_KNOWN(WriteValidKnown, wr_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
