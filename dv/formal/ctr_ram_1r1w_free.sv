// One-read one-write RAM with free read data

module ctr_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 512
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // Leave the read data undriven, so the proof script makes it free in every cycle
  logic [WIDTH-1:0] free_data;

  assign rdata_o = free_data;

endmodule
