// Sample ingest and time base

`include "ctr_assert.svh"

module ctr_ingest
  import ctr_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                s_axis_tvalid_i,
    output logic                s_axis_tready_o,
    input  logic         [31:0] s_axis_tdata_i,
    output logic         [ 3:0] frame_phase_o,
    output logic                frame_valid_o,
    output iq_in_t              frame_sample_o,
    output sample_time_t        frame_time_o,
    output sample_time_t        sample_count_o,
    output logic                input_stall_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned COUNT_LOW_W = 16;

  iq_in_t                     fifo_q      [DEPTH];
  logic         [  PTR_W-1:0] write_ptr_q;
  logic         [  PTR_W-1:0] read_ptr_q;
  logic         [COUNT_W-1:0] count_q;
  logic         [        3:0] phase_q;
  sample_time_t               accepted_q;
  sample_time_t               popped_q;
  sample_time_t               latest_q;

  logic                       full;
  logic                       push;
  logic                       pop;
  iq_in_t                     in_sample;

  // Flow control
  assign full = (count_q == COUNT_W'(DEPTH));
  assign s_axis_tready_o = rst_ni && !full;
  assign push = s_axis_tvalid_i && s_axis_tready_o;
  assign pop = (phase_q == 4'd0) && (count_q != '0);
  assign input_stall_o = s_axis_tvalid_i && !s_axis_tready_o;

  // Unpack the stream word
  assign in_sample.i = s_axis_tdata_i[IN_W-1:0];
  assign in_sample.q = s_axis_tdata_i[16+:IN_W];

  // Bits beside the two fields are ignored
  logic unused_tdata;

  assign unused_tdata = ^{s_axis_tdata_i[31:16+IN_W], s_axis_tdata_i[15:IN_W]};

  // Store samples
  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_q[write_ptr_q] <= in_sample;
    end
  end

  // Advance pointers, phase and counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      phase_q     <= '0;
      accepted_q  <= '0;
      popped_q    <= '0;
      latest_q    <= '0;
    end else begin
      phase_q <= phase_q + 4'd1;
      // Count in two parts, so the transfer only enables the adds and never
      // enters a 48-bit carry chain from the port
      if (push) begin
        write_ptr_q <= write_ptr_q + PTR_W'(1);
        accepted_q[COUNT_LOW_W-1:0] <= accepted_q[COUNT_LOW_W-1:0] + COUNT_LOW_W'(1);
        if (&accepted_q[COUNT_LOW_W-1:0]) begin
          accepted_q[TIME_W-1:COUNT_LOW_W] <= accepted_q[TIME_W-1:COUNT_LOW_W] +
              (TIME_W - COUNT_LOW_W)'(1);
        end
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + PTR_W'(1);
        popped_q   <= popped_q + TIME_W'(1);
        latest_q   <= popped_q;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Present the frame
  assign frame_phase_o  = phase_q;
  assign frame_valid_o  = pop;
  assign frame_sample_o = fifo_q[read_ptr_q];
  assign frame_time_o   = pop ? popped_q : latest_q;
  assign sample_count_o = accepted_q;

  // Checks
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("ctr_ingest: DEPTH %0d must be a power of two", DEPTH);
  end

  `CTR_ASSERT(ingest_no_overflow, !(push && full))
  `CTR_ASSERT(ingest_count_range, count_q <= COUNT_W'(DEPTH))
  `CTR_ASSERT(ingest_frame_phase, frame_valid_o |-> frame_phase_o == 4'd0)
  `CTR_ASSERT(ingest_frame_spacing, frame_valid_o |=> !frame_valid_o [* 15])
  `CTR_ASSERT(ingest_order, frame_valid_o |-> popped_q == accepted_q - TIME_W'(count_q))
  `CTR_ASSERT(ingest_stall, input_stall_o == (s_axis_tvalid_i && full))
  `CTR_ASSERT_KNOWN(ingest_valid_known, frame_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
