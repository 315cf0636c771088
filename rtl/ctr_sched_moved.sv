// Scheduler moved-on flags of a queue

`include "ctr_assert.svh"

module ctr_sched_moved
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic     [NUM_CHANNELS-1:0] changed_i,
    input  logic                        push_i,
    input  channel_t                    push_channel_i,
    input  logic                        pop_i,
    output logic                        head_moved_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_ENTRY = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  channel_t [DEPTH-1:0] channel_q;
  logic [DEPTH-1:0] moved_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;

  // Follow the pointers of the queue beside it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == LAST_ENTRY) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= (read_ptr_q == LAST_ENTRY) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Flag every entry whose channel changed after its push
  // A change in the cycle of the push is left to the generation compare,
  // because the entry may have taken the new generation in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_q <= '0;
      moved_q   <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (push_i && write_ptr_q == PTR_W'(entry)) begin
          channel_q[entry] <= push_channel_i;
          moved_q[entry]   <= 1'b0;
        end else if (changed_i[channel_entry(channel_q[entry])]) begin
          moved_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Read the head without indexing past the last entry
  always_comb begin
    head_moved_o = moved_q[0];
    for (int entry = 1; entry < DEPTH; entry++) begin
      if (read_ptr_q == PTR_W'(entry)) begin
        head_moved_o = moved_q[entry];
      end
    end
  end

  // Check that the queue beside it is followed
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(PushWithRoom, !push_i || count_q != FULL_COUNT)
  `CTR_ASSERT(PopWhenHeld, !pop_i || count_q != '0)
  // verilator lint_on SYNCASYNCNET

endmodule
