// Window capture and window queue

`include "ctr_assert.svh"

module ctr_wcapture
  import ctr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Window opens
    input  logic         trk_open_valid_i,
    output logic         trk_open_ready_o,
    input  window_desc_t trk_open_i,
    input  logic         acq_open_valid_i,
    output logic         acq_open_ready_o,
    input  window_desc_t acq_open_i,

    // Aborts
    input logic  abort_valid_i,
    input slot_t abort_slot_i,

    // Channelizer outputs
    input logic        [NUM_SLOTS-1:0] slot_settled_i,
    input logic        [NUM_LANES-1:0] dec_valid_i,
    input dec_sample_t [NUM_LANES-1:0] dec_i,

    // Window memory capture port
    output logic       wr_valid_o,
    input  logic       wr_ready_i,
    output wmem_addr_t wr_addr_o,
    output wmem_data_t wr_data_o,

    // Close streams
    output logic         trk_close_valid_o,
    input  logic         trk_close_ready_i,
    output close_event_t trk_close_o,
    output logic         snap_close_valid_o,
    input  logic         snap_close_ready_i,
    output close_event_t snap_close_o
);

  localparam int unsigned LANE0_SLOTS = SLOTS_PER_LANE;
  localparam int unsigned LANE1_TRACK_SLOTS = NUM_CHANNELS - SLOTS_PER_LANE;
  localparam int unsigned SNAP_W = $clog2(NUM_ACQ_SLOTS);
  localparam int unsigned GROUP_A_W = TIME_W + LANE0_SLOTS;
  localparam int unsigned GROUP_B_W = TIME_W + LANE1_TRACK_SLOTS;
  localparam int unsigned GROUP_C_W = TIME_W + NUM_ACQ_SLOTS;
  localparam int unsigned TRK_ENTRY_W = TIME_W + $bits(slot_t);
  localparam int unsigned SNAP_ENTRY_W = TIME_W + SNAP_W;
  localparam int unsigned HALF_W = TIME_W / 2;

  logic active_q;

  // Slot state of both lanes
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] lane_free;
  window_desc_t [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] lane_desc;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] lane_aborted;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] lane_unsettled;
  sample_time_t [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] lane_first_time;
  nco_latch_t [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] lane_nco;
  sample_time_t [NUM_LANES-1:0] lane_horizon;
  logic [NUM_LANES-1:0] lane_seen;
  logic [NUM_LANES-1:0] lane_advance;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] lane_abort_close;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] lane_sample_close;
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] lane_deliver;

  logic [NUM_SLOTS-1:0] slot_free;
  window_desc_t [NUM_SLOTS-1:0] slot_desc;
  logic [NUM_SLOTS-1:0] slot_aborted;
  logic [NUM_SLOTS-1:0] slot_unsettled;
  sample_time_t [NUM_SLOTS-1:0] slot_first_time;
  nco_latch_t [NUM_SLOTS-1:0] slot_nco;
  logic [NUM_SLOTS-1:0] slot_deliver;

  // Opens
  logic trk_open_fire;
  logic acq_open_fire;
  logic [NUM_LANES-1:0] open_a_valid;
  logic [NUM_LANES-1:0] open_b_valid;
  window_desc_t [NUM_LANES-1:0] open_b;

  // Capture writes
  logic [NUM_LANES-1:0] lane_wr_valid;
  logic [NUM_LANES-1:0] lane_wr_ready;
  wmem_addr_t [NUM_LANES-1:0] lane_wr_addr;
  wmem_data_t [NUM_LANES-1:0] lane_wr_data;
  logic write_lane;
  logic prefer_q;
  logic stall_q;
  logic stall_lane_q;

  // Close groups
  logic [LANE0_SLOTS-1:0] form_a_q;
  logic [LANE1_TRACK_SLOTS-1:0] form_b_q;
  logic [NUM_ACQ_SLOTS-1:0] form_c_q;
  logic [LANE0_SLOTS-1:0] pend_a;
  logic [LANE1_TRACK_SLOTS-1:0] pend_b;
  logic [NUM_ACQ_SLOTS-1:0] pend_c;
  logic group_a_push;
  logic group_b_push;
  logic group_c_push;
  logic group_a_push_ready;
  logic group_b_push_ready;
  logic group_c_push_ready;
  logic group_a_valid;
  logic group_b_valid;
  logic group_c_valid;
  logic group_a_pop;
  logic group_b_pop;
  logic group_c_pop;
  logic [GROUP_A_W-1:0] group_a_head;
  logic [GROUP_B_W-1:0] group_b_head;
  logic [GROUP_C_W-1:0] group_c_head;
  logic [$clog2(LANE0_SLOTS+1)-1:0] group_a_count;
  logic [$clog2(LANE1_TRACK_SLOTS+1)-1:0] group_b_count;
  logic [$clog2(NUM_ACQ_SLOTS+1)-1:0] group_c_count;
  sample_time_t time_a;
  sample_time_t time_b;
  sample_time_t time_c;

  // Release of tracking groups
  typedef struct packed {
    logic [HALF_W-1:0] a_high;
    logic [HALF_W-1:0] b_high;
    logic              borrow;
  } half_compare_t;

  logic [3:0] early_valid_q;
  logic early_equal_q;
  half_compare_t early_ab_q;
  half_compare_t early_a_horizon_q;
  half_compare_t early_b_horizon_q;
  logic [1:0] recent_q;
  logic view_a_valid_q;
  logic view_b_valid_q;
  logic view_equal_q;
  logic view_a_first_q;
  logic view_a_done_q;
  logic view_b_done_q;
  logic writes_idle;
  logic release_a;
  logic release_b;
  logic [NUM_CHANNELS-1:0] trk_mask_q;
  sample_time_t trk_time_q;
  logic [NUM_ACQ_SLOTS-1:0] snap_mask_q;
  sample_time_t snap_time_q;

  // Window queue and snapshot queue
  logic trk_push;
  logic trk_push_ready;
  slot_t trk_push_slot;
  logic [TRK_ENTRY_W-1:0] trk_head;
  logic [$clog2(NUM_CHANNELS+1)-1:0] trk_count;
  slot_t trk_slot;
  logic snap_push;
  logic snap_push_ready;
  logic [SNAP_W-1:0] snap_push_index;
  logic [SNAP_ENTRY_W-1:0] snap_head;
  logic [$clog2(NUM_ACQ_SLOTS+1)-1:0] snap_count;
  slot_t snap_slot;

  // Open no window while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Flatten the slot state
  assign slot_free = lane_free;
  assign slot_desc = lane_desc;
  assign slot_aborted = lane_aborted;
  assign slot_unsettled = lane_unsettled;
  assign slot_first_time = lane_first_time;
  assign slot_nco = lane_nco;
  assign lane_deliver = slot_deliver;

  // Accept opens on free slots
  assign trk_open_ready_o = active_q && (trk_open_i.slot < slot_t'(NUM_CHANNELS)) &&
      slot_free[trk_open_i.slot];
  assign acq_open_ready_o = active_q && (acq_open_i.slot >= slot_t'(FIRST_ACQ_SLOT)) &&
      slot_free[acq_open_i.slot];
  assign trk_open_fire = trk_open_valid_i && trk_open_ready_o;
  assign acq_open_fire = acq_open_valid_i && acq_open_ready_o;

  assign open_a_valid[0] = trk_open_fire && !trk_open_i.slot[4];
  assign open_a_valid[1] = trk_open_fire && trk_open_i.slot[4];
  assign open_b_valid[0] = 1'b0;
  assign open_b_valid[1] = acq_open_fire;
  assign open_b[0] = '0;
  assign open_b[1] = acq_open_i;

  // Capture on two lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : gen_lane
    ctr_wcap_lane #(
        .LANE(lane)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .open_a_valid_i(open_a_valid[lane]),
        .open_a_i      (trk_open_i),
        .open_b_valid_i(open_b_valid[lane]),
        .open_b_i      (open_b[lane]),
        .abort_valid_i (abort_valid_i),
        .abort_slot_i  (abort_slot_i),
        .dec_valid_i   (dec_valid_i[lane]),
        .dec_i         (dec_i[lane]),
        .settled_i     (slot_settled_i[dec_i[lane].slot]),
        .deliver_i     (lane_deliver[lane]),
        .free_o        (lane_free[lane]),
        .desc_o        (lane_desc[lane]),
        .aborted_o     (lane_aborted[lane]),
        .unsettled_o   (lane_unsettled[lane]),
        .first_time_o  (lane_first_time[lane]),
        .nco_o         (lane_nco[lane]),
        .horizon_o     (lane_horizon[lane]),
        .seen_o        (lane_seen[lane]),
        .advance_o     (lane_advance[lane]),
        .abort_close_o (lane_abort_close[lane]),
        .sample_close_o(lane_sample_close[lane]),
        .wr_valid_o    (lane_wr_valid[lane]),
        .wr_ready_i    (lane_wr_ready[lane]),
        .wr_addr_o     (lane_wr_addr[lane]),
        .wr_data_o     (lane_wr_data[lane])
    );
  end

  // Serve the lane write queues alternately
  always_comb begin
    if (stall_q) begin
      write_lane = stall_lane_q;
    end else if (lane_wr_valid[0] && lane_wr_valid[1]) begin
      write_lane = prefer_q;
    end else begin
      write_lane = lane_wr_valid[1];
    end
  end

  assign wr_valid_o = lane_wr_valid[write_lane];
  assign wr_addr_o = lane_wr_addr[write_lane];
  assign wr_data_o = lane_wr_data[write_lane];
  assign lane_wr_ready[0] = wr_ready_i && !write_lane;
  assign lane_wr_ready[1] = wr_ready_i && write_lane;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_q <= 1'b0;
      stall_q <= 1'b0;
      stall_lane_q <= 1'b0;
    end else begin
      stall_q <= wr_valid_o && !wr_ready_i;
      stall_lane_q <= write_lane;
      if (wr_valid_o && wr_ready_i) begin
        prefer_q <= !write_lane;
      end
    end
  end

  // Group closes of one input sample per lane class
  assign pend_a = form_a_q | lane_abort_close[0];
  assign pend_b = form_b_q | lane_abort_close[1][LANE1_TRACK_SLOTS-1:0];
  assign pend_c = form_c_q | lane_abort_close[1][SLOTS_PER_LANE-1:LANE1_TRACK_SLOTS];
  assign group_a_push = lane_advance[0] && (pend_a != '0);
  assign group_b_push = lane_advance[1] && (pend_b != '0);
  assign group_c_push = lane_advance[1] && (pend_c != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_a_q <= '0;
      form_b_q <= '0;
      form_c_q <= '0;
    end else begin
      if (lane_advance[0]) begin
        form_a_q <= lane_sample_close[0];
      end else begin
        form_a_q <= pend_a | lane_sample_close[0];
      end
      if (lane_advance[1]) begin
        form_b_q <= lane_sample_close[1][LANE1_TRACK_SLOTS-1:0];
        form_c_q <= lane_sample_close[1][SLOTS_PER_LANE-1:LANE1_TRACK_SLOTS];
      end else begin
        form_b_q <= pend_b | lane_sample_close[1][LANE1_TRACK_SLOTS-1:0];
        form_c_q <= pend_c | lane_sample_close[1][SLOTS_PER_LANE-1:LANE1_TRACK_SLOTS];
      end
    end
  end

  // Queue complete groups
  ctr_fifo #(
      .WIDTH(GROUP_A_W),
      .DEPTH(LANE0_SLOTS)
  ) u_group_a (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(group_a_push),
      .push_ready_o(group_a_push_ready),
      .push_data_i ({lane_horizon[0], pend_a}),
      .pop_valid_o (group_a_valid),
      .pop_ready_i (group_a_pop),
      .pop_data_o  (group_a_head),
      .count_o     (group_a_count)
  );

  ctr_fifo #(
      .WIDTH(GROUP_B_W),
      .DEPTH(LANE1_TRACK_SLOTS)
  ) u_group_b (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(group_b_push),
      .push_ready_o(group_b_push_ready),
      .push_data_i ({lane_horizon[1], pend_b}),
      .pop_valid_o (group_b_valid),
      .pop_ready_i (group_b_pop),
      .pop_data_o  (group_b_head),
      .count_o     (group_b_count)
  );

  ctr_fifo #(
      .WIDTH(GROUP_C_W),
      .DEPTH(NUM_ACQ_SLOTS)
  ) u_group_c (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(group_c_push),
      .push_ready_o(group_c_push_ready),
      .push_data_i ({lane_horizon[1], pend_c}),
      .pop_valid_o (group_c_valid),
      .pop_ready_i (group_c_pop),
      .pop_data_o  (group_c_head),
      .count_o     (group_c_count)
  );

  assign time_a = group_a_head[GROUP_A_W-1:LANE0_SLOTS];
  assign time_b = group_b_head[GROUP_B_W-1:LANE1_TRACK_SLOTS];
  assign time_c = group_c_head[GROUP_C_W-1:NUM_ACQ_SLOTS];

  // Compare the group heads with each other and with the lane times
  // Each modular comparison is split into a low half, with its borrow, and a
  // high half one stage later, so the view is two cycles old when it is used.
  logic ab_earlier;
  logic a_horizon_earlier;
  logic b_horizon_earlier;

  assign ab_earlier = earlier(early_ab_q);
  assign a_horizon_earlier = earlier(early_a_horizon_q);
  assign b_horizon_earlier = earlier(early_b_horizon_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_valid_q  <= '0;
      early_equal_q  <= 1'b0;
      view_a_valid_q <= 1'b0;
      view_b_valid_q <= 1'b0;
      view_equal_q   <= 1'b0;
      view_a_first_q <= 1'b0;
      view_a_done_q  <= 1'b0;
      view_b_done_q  <= 1'b0;
    end else begin
      early_valid_q <= {
        group_b_valid && lane_seen[0], group_a_valid && lane_seen[1], group_b_valid, group_a_valid
      };
      early_equal_q <= (time_a == time_b);
      view_a_valid_q <= early_valid_q[0];
      view_b_valid_q <= early_valid_q[1];
      view_equal_q <= early_equal_q;
      view_a_first_q <= ab_earlier;
      view_a_done_q <= early_valid_q[2] && a_horizon_earlier;
      view_b_done_q <= early_valid_q[3] && b_horizon_earlier;
    end
  end

  // Compare the low halves
  half_compare_t early_ab;
  half_compare_t early_a_horizon;
  half_compare_t early_b_horizon;

  assign early_ab = low_half(time_a, time_b);
  assign early_a_horizon = low_half(time_a, lane_horizon[1]);
  assign early_b_horizon = low_half(time_b, lane_horizon[0]);

  always_ff @(posedge clk_i) begin
    early_ab_q <= early_ab;
    early_a_horizon_q <= early_a_horizon;
    early_b_horizon_q <= early_b_horizon;
  end

  // Low half of a modular comparison
  function automatic half_compare_t low_half(input sample_time_t a, input sample_time_t b);
    half_compare_t result;
    result.a_high = a[TIME_W-1:HALF_W];
    result.b_high = b[TIME_W-1:HALF_W];
    result.borrow = (a[HALF_W-1:0] < b[HALF_W-1:0]);
    return result;
  endfunction

  // High half, true when a is strictly before b
  function automatic logic earlier(input half_compare_t compare);
    logic [HALF_W-1:0] difference;
    difference = compare.a_high - compare.b_high - HALF_W'(compare.borrow);
    return difference[HALF_W-1];
  endfunction

  // Release no close while words are still queued for the memory
  assign writes_idle = (lane_wr_valid == '0);

  // Release the earliest tracking group once no earlier close can arrive
  // A release waits two cycles after the previous one, until the view shows
  // the new group heads. A group that a lane adds meanwhile is later than the
  // lane time the view saw, so it cannot be earlier than the head released.
  always_comb begin
    release_a = 1'b0;
    release_b = 1'b0;
    if (writes_idle && trk_mask_q == '0 && recent_q == '0) begin
      if (view_a_valid_q && view_b_valid_q) begin
        release_a = view_equal_q || view_a_first_q;
        release_b = !view_a_first_q;
      end else if (view_a_valid_q) begin
        release_a = view_a_done_q;
      end else if (view_b_valid_q) begin
        release_b = view_b_done_q;
      end
    end
  end

  assign group_a_pop = release_a;
  assign group_b_pop = release_b;
  assign group_c_pop = writes_idle && group_c_valid && (snap_mask_q == '0);

  // Push released closes one at a time, lowest slot first
  always_comb begin
    trk_push_slot = '0;
    for (int slot = NUM_CHANNELS - 1; slot >= 0; slot--) begin
      if (trk_mask_q[slot]) begin
        trk_push_slot = slot_t'(slot);
      end
    end
    snap_push_index = '0;
    for (int index = NUM_ACQ_SLOTS - 1; index >= 0; index--) begin
      if (snap_mask_q[index]) begin
        snap_push_index = SNAP_W'(index);
      end
    end
  end

  assign trk_push  = (trk_mask_q != '0);
  assign snap_push = (snap_mask_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= '0;
    end else begin
      recent_q <= {recent_q[0], release_a || release_b};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_mask_q  <= '0;
      trk_time_q  <= '0;
      snap_mask_q <= '0;
      snap_time_q <= '0;
    end else begin
      if (release_a || release_b) begin
        trk_mask_q <= {
          release_b ? group_b_head[LANE1_TRACK_SLOTS-1:0] : LANE1_TRACK_SLOTS'(0),
          release_a ? group_a_head[LANE0_SLOTS-1:0] : LANE0_SLOTS'(0)
        };
        trk_time_q <= release_a ? time_a : time_b;
      end else if (trk_push && trk_push_ready) begin
        trk_mask_q[trk_push_slot] <= 1'b0;
      end
      if (group_c_pop) begin
        snap_mask_q <= group_c_head[NUM_ACQ_SLOTS-1:0];
        snap_time_q <= time_c;
      end else if (snap_push && snap_push_ready) begin
        snap_mask_q[snap_push_index] <= 1'b0;
      end
    end
  end

  // Hold closes in order until their consumer takes them
  ctr_fifo #(
      .WIDTH(TRK_ENTRY_W),
      .DEPTH(NUM_CHANNELS)
  ) u_trk_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(trk_push),
      .push_ready_o(trk_push_ready),
      .push_data_i ({trk_time_q, trk_push_slot}),
      .pop_valid_o (trk_close_valid_o),
      .pop_ready_i (trk_close_ready_i),
      .pop_data_o  (trk_head),
      .count_o     (trk_count)
  );

  ctr_fifo #(
      .WIDTH(SNAP_ENTRY_W),
      .DEPTH(NUM_ACQ_SLOTS)
  ) u_snap_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(snap_push),
      .push_ready_o(snap_push_ready),
      .push_data_i ({snap_time_q, snap_push_index}),
      .pop_valid_o (snap_close_valid_o),
      .pop_ready_i (snap_close_ready_i),
      .pop_data_o  (snap_head),
      .count_o     (snap_count)
  );

  // Build the close events from the slot state
  assign trk_slot  = trk_head[$bits(slot_t)-1:0];
  assign snap_slot = slot_t'(FIRST_ACQ_SLOT) + slot_t'(snap_head[SNAP_W-1:0]);

  always_comb begin
    trk_close_o.window = slot_desc[trk_slot];
    trk_close_o.aborted = slot_aborted[trk_slot];
    trk_close_o.unsettled = slot_unsettled[trk_slot];
    trk_close_o.first_time = slot_first_time[trk_slot];
    trk_close_o.close_time = trk_head[TRK_ENTRY_W-1:$bits(slot_t)];
    trk_close_o.nco = slot_nco[trk_slot];

    snap_close_o.window = slot_desc[snap_slot];
    snap_close_o.aborted = slot_aborted[snap_slot];
    snap_close_o.unsettled = slot_unsettled[snap_slot];
    snap_close_o.first_time = slot_first_time[snap_slot];
    snap_close_o.close_time = snap_head[SNAP_ENTRY_W-1:SNAP_W];
    snap_close_o.nco = slot_nco[snap_slot];
  end

  // Free a slot when its close leaves
  always_comb begin
    slot_deliver = '0;
    if (trk_close_valid_o && trk_close_ready_i) begin
      slot_deliver[trk_slot] = 1'b1;
    end
    if (snap_close_valid_o && snap_close_ready_i) begin
      slot_deliver[snap_slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Remember the last close queued for the order check
  logic last_valid_q;
  sample_time_t last_time_q;
  slot_t last_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_time_q  <= '0;
      last_slot_q  <= '0;
    end else if (trk_push && trk_push_ready) begin
      last_valid_q <= 1'b1;
      last_time_q  <= trk_time_q;
      last_slot_q  <= trk_push_slot;
    end
  end
`endif

  // Waive the reset warning of the assertions, whose disable clause samples the
  // asynchronous reset
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(TrkOpenSlot, trk_open_valid_i |-> trk_open_i.slot < slot_t'(NUM_CHANNELS))
  `CTR_ASSERT(AcqOpenSlot, acq_open_valid_i |-> acq_open_i.slot >= slot_t'(FIRST_ACQ_SLOT))
  `CTR_ASSERT_HANDSHAKE(TrkOpen, trk_open_valid_i, trk_open_ready_o, trk_open_i)
  `CTR_ASSERT_HANDSHAKE(AcqOpen, acq_open_valid_i, acq_open_ready_o, acq_open_i)
  `CTR_ASSERT_HANDSHAKE(TrkClose, trk_close_valid_o, trk_close_ready_i, trk_close_o)
  `CTR_ASSERT_HANDSHAKE(SnapClose, snap_close_valid_o, snap_close_ready_i, snap_close_o)
  `CTR_ASSERT_HANDSHAKE(Write, wr_valid_o, wr_ready_i, {wr_addr_o, wr_data_o})
  `CTR_ASSERT(GroupANeverFull, group_a_push |-> group_a_push_ready)
  `CTR_ASSERT(GroupBNeverFull, group_b_push |-> group_b_push_ready)
  `CTR_ASSERT(GroupCNeverFull, group_c_push |-> group_c_push_ready)
  `CTR_ASSERT(TrkQueueNeverFull, trk_push |-> trk_push_ready)
  `CTR_ASSERT(SnapQueueNeverFull, snap_push |-> snap_push_ready)
  `CTR_ASSERT(GroupsBounded,
              32'(group_a_count) + 32'(group_b_count) + 32'(group_c_count) <= NUM_SLOTS)
  `CTR_ASSERT(QueuesBounded, 32'(trk_count) + 32'(snap_count) <= NUM_SLOTS)
  `CTR_ASSERT(TrkCloseInOrder, trk_push && last_valid_q |-> time_reached(trk_time_q, last_time_q
                               ) && (trk_time_q != last_time_q || trk_push_slot > last_slot_q))
  `CTR_ASSERT_KNOWN(TrkCloseValidKnown, trk_close_valid_o)
  `CTR_ASSERT_KNOWN(SnapCloseValidKnown, snap_close_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
