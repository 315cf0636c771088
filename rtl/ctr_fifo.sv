// Flop FIFO

`include "ctr_assert.svh"

module ctr_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_valid_i,
    output logic                       push_ready_o,
    input  logic [          WIDTH-1:0] push_data_i,
    output logic                       pop_valid_o,
    input  logic                       pop_ready_i,
    output logic [          WIDTH-1:0] pop_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_ENTRY = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] storage_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign push_ready_o = (count_q != FULL_COUNT);
  assign pop_valid_o  = (count_q != '0);
  // Read the head without indexing past the last entry when DEPTH is not a power of two
  always_comb begin
    pop_data_o = storage_q[0];
    for (int entry = 1; entry < DEPTH; entry++) begin
      if (read_ptr_q == PTR_W'(entry)) begin
        pop_data_o = storage_q[entry];
      end
    end
  end
  assign count_o = count_q;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST_ENTRY) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST_ENTRY) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Write the entry
  always_ff @(posedge clk_i) begin
    if (push) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (write_ptr_q == PTR_W'(entry)) begin
          storage_q[entry] <= push_data_i;
        end
      end
    end
  end

  // Waive the reset warning of the assertions, whose disable clause samples the
  // asynchronous reset
  // verilator lint_off SYNCASYNCNET
  // Check occupancy
  `CTR_ASSERT(PushNotFull, push |-> count_q < FULL_COUNT)
  `CTR_ASSERT(PopNotEmpty, pop |-> count_q != '0)
  `CTR_ASSERT(PopDataStable, pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(pop_data_o))
  `CTR_ASSERT_KNOWN(CountKnown, count_q)

  // Bound the count where its width allows more than DEPTH
  if ((2 ** COUNT_W) - 1 > DEPTH) begin : gen_count_bound
    `CTR_ASSERT(CountBound, count_q <= FULL_COUNT)
  end
  // verilator lint_on SYNCASYNCNET

endmodule
