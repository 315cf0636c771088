// One-read one-write RAM wrapper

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

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // A read of the address written in the same cycle returns the old word,
  // because the read samples the array before the write edge lands.
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // Check addresses
  always_ff @(posedge clk_i) begin
    if (we_i && 32'(waddr_i) >= DEPTH) begin
      $error("%m: write address %0d past depth %0d", waddr_i, DEPTH);
    end
    if (re_i && 32'(raddr_i) >= DEPTH) begin
      $error("%m: read address %0d past depth %0d", raddr_i, DEPTH);
    end
  end
`endif

endmodule
