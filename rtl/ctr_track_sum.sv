// Parallel-prefix adder

module ctr_track_sum #(
    parameter int unsigned WIDTH = 33
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o
);

  localparam int unsigned LEVELS = $clog2(WIDTH + 1);

  // Generate and propagate of each span, the carry in taken as bit -1
  // The network is written out because synthesis maps an add operator to a
  // ripple chain wherever the stage still meets the clock, which leaves no
  // margin. The last level's propagate is left unused.
  // verilator lint_off UNUSEDSIGNAL
  logic [LEVELS:0][WIDTH:0] span_generate;
  logic [LEVELS:0][WIDTH:0] span_propagate;
  // verilator lint_on UNUSEDSIGNAL

  assign span_generate[0]  = {a_i & b_i, carry_i};
  assign span_propagate[0] = {a_i ^ b_i, 1'b0};

  // Combine spans of doubling length
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    for (genvar i = 0; i <= WIDTH; i++) begin : g_bit
      if (i >= (1 << l)) begin : g_combine
        assign span_generate[l+1][i] = span_generate[l][i] |
            (span_propagate[l][i] & span_generate[l][i-(1<<l)]);
        assign span_propagate[l+1][i] = span_propagate[l][i] & span_propagate[l][i-(1<<l)];
      end else begin : g_keep
        assign span_generate[l+1][i]  = span_generate[l][i];
        assign span_propagate[l+1][i] = span_propagate[l][i];
      end
    end
  end

  // Sum bits from the carries into each bit
  assign sum_o = span_propagate[0][WIDTH:1] ^ span_generate[LEVELS][WIDTH-1:0];

endmodule
