// Acquisition peak list

`include "ctr_assert.svh"

module ctr_acq_peaks
  import ctr_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  insert_valid_i,
    input  peak_t                 insert_i,
    output logic  [          3:0] count_o,
    output peak_t [MAX_PEAKS-1:0] peaks_o
);

  peak_t [MAX_PEAKS-1:0] peaks_q;
  logic  [MAX_PEAKS-1:0] held_q;

  // Find the entries the new peak beats
  logic  [MAX_PEAKS-1:0] beaten;
  logic  [MAX_PEAKS-1:0] beaten_above;

  always_comb begin
    for (int i = 0; i < MAX_PEAKS; i++) begin
      beaten[i] = !held_q[i] || insert_i.value > peaks_q[i].value;
    end
  end

  assign beaten_above = {beaten[MAX_PEAKS-2:0], 1'b0};

  // Insert ahead of the first beaten entry and shift the rest down
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peaks_q <= '0;
      held_q  <= '0;
    end else if (clear_i) begin
      peaks_q <= '0;
      held_q  <= '0;
    end else if (insert_valid_i) begin
      for (int i = 0; i < MAX_PEAKS; i++) begin
        if (beaten[i]) begin
          if (beaten_above[i]) begin
            peaks_q[i] <= peaks_q[i-1];
            held_q[i]  <= held_q[i-1];
          end else begin
            peaks_q[i] <= insert_i;
            held_q[i]  <= 1'b1;
          end
        end
      end
    end
  end

  // Count the held entries
  always_comb begin
    count_o = '0;
    for (int i = 0; i < MAX_PEAKS; i++) begin
      count_o = count_o + 4'(held_q[i]);
    end
  end

  assign peaks_o = peaks_q;

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Check that held entries stay contiguous and sorted
  for (genvar i = 1; i < MAX_PEAKS; i++) begin : g_order
    `CTR_ASSERT(contiguous, held_q[i] |-> held_q[i-1])
    `CTR_ASSERT(sorted, held_q[i] |-> peaks_q[i].value <= peaks_q[i-1].value)
  end
  // verilator lint_on SYNCASYNCNET

endmodule
