// Client ring interrupts

`include "ctr_assert.svh"

module ctr_regs_client
  import ctr_pkg::*;
#(
    localparam int unsigned IRQ_W = 6
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     enable_i,
    input  logic         [     31:0] occupancy_i,
    input  logic         [     31:0] threshold_i,
    input  logic         [     31:0] timeout_i,
    input  ring_status_t             status_i,
    input  logic                     sample_tick_i,
    input  logic                     restart_i,
    input  logic                     acq_result_i,
    input  logic                     lock_lost_i,
    input  logic                     clear_i,
    input  logic                     irq_enable_write_i,
    input  logic         [IRQ_W-1:0] wdata_i,
    output logic         [IRQ_W-1:0] irq_status_o,
    output logic         [IRQ_W-1:0] irq_enable_o,
    output logic                     irq_o
);

  localparam int unsigned IRQ_OCCUPANCY = 0;
  localparam int unsigned IRQ_TIMEOUT = 1;
  localparam int unsigned IRQ_DROP = 2;
  localparam int unsigned IRQ_BUS_ERROR = 3;
  localparam int unsigned IRQ_ACQ_RESULT = 4;
  localparam int unsigned IRQ_LOCK_LOST = 5;

  logic [31:0] wait_count_q;
  logic [31:0] drops_last_q;
  logic [31:0] errors_last_q;
  logic waiting;
  logic [IRQ_W-1:0] events;

  // The drop and error counts are the only ring state used here
  // verilator lint_off UNUSEDSIGNAL
  ring_status_t status;
  assign status  = status_i;
  // verilator lint_on UNUSEDSIGNAL

  assign waiting = enable_i && occupancy_i != '0;

  // Track the occupancy and how long it waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q  <= '0;
      drops_last_q  <= '0;
      errors_last_q <= '0;
    end else begin
      drops_last_q  <= status.drops;
      errors_last_q <= status.errors;
      if (!waiting || restart_i) begin
        wait_count_q <= '0;
      end else if (sample_tick_i && wait_count_q != timeout_i) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
    end
  end

  // Raise the ring events
  always_comb begin
    events = '0;
    events[IRQ_OCCUPANCY] = enable_i && occupancy_i >= threshold_i;
    events[IRQ_TIMEOUT] = waiting && !restart_i && sample_tick_i && timeout_i != '0 &&
        wait_count_q + 1'b1 == timeout_i;
    events[IRQ_DROP] = status.drops != drops_last_q;
    events[IRQ_BUS_ERROR] = status.errors != errors_last_q;
    events[IRQ_ACQ_RESULT] = acq_result_i;
    events[IRQ_LOCK_LOST] = lock_lost_i;
  end

  ctr_regs_irq #(
      .WIDTH(IRQ_W)
  ) u_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (events),
      .clear_i       (clear_i),
      .enable_write_i(irq_enable_write_i),
      .wdata_i       (wdata_i),
      .status_o      (irq_status_o),
      .enable_o      (irq_enable_o),
      .irq_o         (irq_o)
  );

  // Check the timeout count
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(WaitWithinTimeout, timeout_i == '0 || wait_count_q <= timeout_i || $changed(timeout_i
                                                                                             ))
  // verilator lint_on SYNCASYNCNET

endmodule
