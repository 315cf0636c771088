// Acquisition row rings

`include "ctr_assert.svh"

module ctr_acq_rings
  import ctr_pkg::*;
#(
    parameter int unsigned BURSTS = MAX_BURSTS,
    parameter int unsigned ROW_W  = 8,
    parameter int unsigned SLOT_W = 7,
    parameter int unsigned WINDOW = 8
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [BURSTS-1:0] enable_i,

    // Map cells of every burst, in lock step
    input logic             write_i,
    input logic [ROW_W-1:0] write_row_i,
    input logic [      7:0] write_bin_i,
    input logic [     31:0] write_value_i[BURSTS],

    // Window of bins start to start + 7 of one slot per burst, two cycles later
    input  logic              read_i,
    input  logic [SLOT_W-1:0] read_slot_i [BURSTS],
    input  logic [       7:0] read_start_i,
    output logic [      31:0] window_o    [BURSTS][WINDOW]
);

  localparam int unsigned RING_ROWS = 2 * MAX_GUARD_ROWS + 4;
  localparam int unsigned BANKS = 8;
  localparam int unsigned WORDS = MAP_BINS / BANKS;
  localparam int unsigned ADDR_W = SLOT_W + $clog2(WORDS);

  // Place each map row in slot row mod 76
  logic [SLOT_W-1:0] write_slot;

  assign write_slot = (write_row_i >= ROW_W'(RING_ROWS)) ? SLOT_W'(write_row_i - ROW_W'(RING_ROWS)) :
                      SLOT_W'(write_row_i);

  // Spread the bins of a row over eight banks
  logic [4:0] read_word[BANKS];
  logic [2:0] rotate_q;

  for (genvar j = 0; j < BANKS; j++) begin : g_word
    logic [3:0] below;

    assign below = {1'b0, 3'(j)} - {1'b0, read_start_i[2:0]};
    assign read_word[j] = read_start_i[7:3] + 5'(below >> 3);
  end

  logic read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      rotate_q <= read_start_i[2:0];
    end
  end

  for (genvar k = 0; k < BURSTS; k++) begin : g_burst
    logic [31:0] bank_data[BANKS];

    for (genvar j = 0; j < BANKS; j++) begin : g_bank
      ctr_ram_1r1w #(
          .WIDTH(32),
          .DEPTH(RING_ROWS * WORDS)
      ) u_bank (
          .clk_i  (clk_i),
          .we_i   (enable_i[k] && write_i && write_bin_i[2:0] == 3'(j)),
          .waddr_i(ADDR_W'({write_slot, write_bin_i[7:3]})),
          .wdata_i(write_value_i[k]),
          .re_i   (enable_i[k] && read_i),
          .raddr_i(ADDR_W'({read_slot_i[k], read_word[j]})),
          .rdata_o(bank_data[j])
      );
    end

    // Rotate the banks into bin order
    always_ff @(posedge clk_i) begin
      if (read_q) begin
        for (int i = 0; i < WINDOW; i++) begin
          window_o[k][i] <= bank_data[3'(rotate_q+3'(i))];
        end
      end
    end
  end

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Check that rows and slots stay inside the ring
  `CTR_ASSERT(write_row_range, write_i |-> 32'(write_row_i) < 2 * RING_ROWS)
  for (genvar k = 0; k < BURSTS; k++) begin : g_check
    `CTR_ASSERT(read_slot_range, read_i |-> 32'(read_slot_i[k]) < RING_ROWS)
  end
  // verilator lint_on SYNCASYNCNET

endmodule
