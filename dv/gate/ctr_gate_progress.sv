// Gate-level run progress

module ctr_gate_progress #(
    parameter int unsigned STEP_CYCLES = 20_000
) (
    input logic clk_i
);

  longint unsigned cycles = 0;

  // Print the cycle count at every step
  always @(posedge clk_i) begin
    cycles++;
    if (cycles % STEP_CYCLES == 0) begin
      $display("gate: %0d cycles", cycles);
    end
  end

endmodule

bind ctr_tb ctr_gate_progress u_gate_progress (.clk_i(clk_i));
