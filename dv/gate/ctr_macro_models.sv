// RAM macro models for the gate-level testbench

// Model one port with no write mask. A read drives the word one edge later
// and the output holds it until the next read.
module ctr_model_sram #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] words[DEPTH];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      words[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= words[addr_in];
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
    end
  end

endmodule

// Model one write and one read port with a bit mask. A read on the edge of
// a write to the same word returns the old word.
module ctr_model_regfile #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] words[DEPTH];

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      words[waddr_in] <= (words[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      words[waddr_in] <= 'x;
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= words[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule

module fakeram7_2048x39 (
    input  logic          clk,
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  ctr_model_sram #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_256x64 (
    input  logic          clk,
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  ctr_model_sram #(
      .DEPTH(256),
      .WIDTH(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_128x64 (
    input  logic          clk,
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  ctr_model_sram #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    input  logic          clk,
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  ctr_model_sram #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeregfile_128x64 (
    input  logic          wclk,
    input  logic          wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic          rclk,
    input  logic          ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  ctr_model_regfile #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_64x64 (
    input  logic          wclk,
    input  logic          wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic          rclk,
    input  logic          ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  ctr_model_regfile #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_32x46 (
    input  logic          wclk,
    input  logic          wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic          rclk,
    input  logic          ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  ctr_model_regfile #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
