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
  // margin. Each level works on whole vectors, and the bits below the span
  // keep their values.
  logic [WIDTH:0] span_generate;
  logic [WIDTH:0] span_propagate;

  always_comb begin
    span_generate  = {a_i & b_i, carry_i};
    span_propagate = {a_i ^ b_i, 1'b0};
    for (int l = 0; l < LEVELS; l++) begin
      span_generate = span_generate | (span_propagate & (span_generate << (1 << l)));
      span_propagate = span_propagate &
          ((span_propagate << (1 << l)) | (((WIDTH + 1)'(1) << (1 << l)) - (WIDTH + 1)'(1)));
    end
  end

  // Sum bits from the carries into each bit
  assign sum_o = (a_i ^ b_i) ^ span_generate[WIDTH-1:0];

endmodule
