// Single-port RAM wrapper

module ctr_ram_sp #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 1024
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // Read or write one word
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  // A write leaves the last read word on rdata_o, so read data is defined in every cycle
  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // Check addresses
  always_ff @(posedge clk_i) begin
    if (en_i && 32'(addr_i) >= DEPTH) begin
      $error("%m: address %0d past depth %0d", addr_i, DEPTH);
    end
  end
`endif

endmodule
