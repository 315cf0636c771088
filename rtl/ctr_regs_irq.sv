// Interrupt status and enable

`include "ctr_assert.svh"

module ctr_regs_irq #(
    parameter int unsigned WIDTH = 6
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] event_i,
    input  logic             clear_i,
    input  logic             enable_write_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] status_o,
    output logic [WIDTH-1:0] enable_o,
    output logic             irq_o
);

  logic [WIDTH-1:0] status_q;
  logic [WIDTH-1:0] enable_q;
  logic [WIDTH-1:0] clear_mask;

  assign clear_mask = clear_i ? wdata_i : '0;

  // Set wins over a clearing write in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      enable_q <= '0;
    end else begin
      status_q <= (status_q & ~clear_mask) | event_i;
      if (enable_write_i) begin
        enable_q <= wdata_i;
      end
    end
  end

  assign status_o = status_q;
  assign enable_o = enable_q;
  assign irq_o = |(status_q & enable_q);

  // Check the set and clear rules
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(EventSets, |event_i |=> (status_q & $past(event_i)) == $past(event_i))
  `CTR_ASSERT(OnlyWriteClears, !clear_i |=> (status_q & $past(status_q)) == $past(status_q))
  // verilator lint_on SYNCASYNCNET

endmodule
