// Pipelined multiplier testbench

`timescale 1ns / 1ps

// One multiplier against the product operator
module ctr_mult_check #(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 16,
    parameter int unsigned LATENCY = 2,
    parameter int unsigned CYCLES = 2000
) (
    input  logic clk_i,
    output logic done_o,
    output int   checks_o,
    output int   failures_o
);

  localparam int unsigned P_W = A_W + B_W;

  logic signed [A_W-1:0] a;
  logic signed [B_W-1:0] b;
  logic signed [P_W-1:0] p;
  logic signed [P_W-1:0] expected[LATENCY+1];
  logic valid[LATENCY+1];

  ctr_mult #(
      .A_W    (A_W),
      .B_W    (B_W),
      .LATENCY(LATENCY)
  ) u_mult (
      .clk_i(clk_i),
      .a_i  (a),
      .b_i  (b),
      .p_o  (p)
  );

  // Draw an operand, a quarter of them at the edges of the range
  function automatic logic [63:0] draw(int unsigned width);
    logic [63:0] value;
    value = {$urandom, $urandom};
    unique case ($urandom_range(7))
      0: value = 64'(1) << (width - 1);
      1: value = (64'(1) << (width - 1)) - 64'(1);
      2: value = '1;
      3: value = value & 64'(1);
      default: ;
    endcase
    return value;
  endfunction

  initial begin
    a = '0;
    b = '0;
    done_o = 1'b0;
    checks_o = 0;
    failures_o = 0;
    for (int l = 0; l <= LATENCY; l++) begin
      valid[l] = 1'b0;
      expected[l] = '0;
    end
    $display("tb: %0dx%0d multiplier, latency %0d", A_W, B_W, LATENCY);

    // Apply a new operand pair every cycle
    for (int unsigned cycle = 0; cycle < CYCLES + LATENCY; cycle++) begin
      @(negedge clk_i);
      if (valid[LATENCY]) begin
        checks_o++;
        if (p !== expected[LATENCY]) begin
          failures_o++;
          if (failures_o <= 5) begin
            $display("tb: %0dx%0d latency %0d: got %h, expected %h", A_W, B_W, LATENCY, p,
                     expected[LATENCY]);
          end
        end
      end
      a = A_W'(draw(A_W));
      b = B_W'(draw(B_W));
      expected[0] = P_W'($signed(a)) * P_W'($signed(b));
      valid[0] = cycle < CYCLES;
      @(posedge clk_i);
      for (int l = LATENCY; l > 0; l--) begin
        valid[l] = valid[l-1];
        expected[l] = expected[l-1];
      end
    end
    done_o = 1'b1;
  end

endmodule

module ctr_mult_tb #(
    // Project build options, which the multiplier does not use
    parameter bit COMBINE_EN = 1'b1,
    parameter bit CARRIER_PHASE_EN = 1'b1
);

  localparam int unsigned CONFIGS = 14;

  logic clk_i;
  logic [CONFIGS-1:0] done;
  int checks[CONFIGS];
  int failures[CONFIGS];

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = !clk_i;
  end

  // Shortest latency and one or two spare stages of the sizes in the design
  ctr_mult_check #(
      .A_W    (32),
      .B_W    (32),
      .LATENCY(5)
  ) u_check_0 (
      .clk_i     (clk_i),
      .done_o    (done[0]),
      .checks_o  (checks[0]),
      .failures_o(failures[0])
  );

  ctr_mult_check #(
      .A_W    (32),
      .B_W    (32),
      .LATENCY(6)
  ) u_check_1 (
      .clk_i     (clk_i),
      .done_o    (done[1]),
      .checks_o  (checks[1]),
      .failures_o(failures[1])
  );

  ctr_mult_check #(
      .A_W    (32),
      .B_W    (32),
      .LATENCY(7)
  ) u_check_2 (
      .clk_i     (clk_i),
      .done_o    (done[2]),
      .checks_o  (checks[2]),
      .failures_o(failures[2])
  );

  ctr_mult_check #(
      .A_W    (32),
      .B_W    (32),
      .LATENCY(3)
  ) u_check_3 (
      .clk_i     (clk_i),
      .done_o    (done[3]),
      .checks_o  (checks[3]),
      .failures_o(failures[3])
  );

  ctr_mult_check #(
      .A_W    (32),
      .B_W    (32),
      .LATENCY(4)
  ) u_check_4 (
      .clk_i     (clk_i),
      .done_o    (done[4]),
      .checks_o  (checks[4]),
      .failures_o(failures[4])
  );

  ctr_mult_check #(
      .A_W    (52),
      .B_W    (32),
      .LATENCY(7)
  ) u_check_5 (
      .clk_i     (clk_i),
      .done_o    (done[5]),
      .checks_o  (checks[5]),
      .failures_o(failures[5])
  );

  ctr_mult_check #(
      .A_W    (52),
      .B_W    (32),
      .LATENCY(8)
  ) u_check_6 (
      .clk_i     (clk_i),
      .done_o    (done[6]),
      .checks_o  (checks[6]),
      .failures_o(failures[6])
  );

  ctr_mult_check #(
      .A_W    (32),
      .B_W    (64),
      .LATENCY(8)
  ) u_check_7 (
      .clk_i     (clk_i),
      .done_o    (done[7]),
      .checks_o  (checks[7]),
      .failures_o(failures[7])
  );

  ctr_mult_check #(
      .A_W    (7),
      .B_W    (10),
      .LATENCY(1)
  ) u_check_8 (
      .clk_i     (clk_i),
      .done_o    (done[8]),
      .checks_o  (checks[8]),
      .failures_o(failures[8])
  );

  ctr_mult_check #(
      .A_W    (7),
      .B_W    (10),
      .LATENCY(2)
  ) u_check_9 (
      .clk_i     (clk_i),
      .done_o    (done[9]),
      .checks_o  (checks[9]),
      .failures_o(failures[9])
  );

  ctr_mult_check #(
      .A_W    (12),
      .B_W    (16),
      .LATENCY(1)
  ) u_check_10 (
      .clk_i     (clk_i),
      .done_o    (done[10]),
      .checks_o  (checks[10]),
      .failures_o(failures[10])
  );

  ctr_mult_check #(
      .A_W    (12),
      .B_W    (16),
      .LATENCY(3)
  ) u_check_11 (
      .clk_i     (clk_i),
      .done_o    (done[11]),
      .checks_o  (checks[11]),
      .failures_o(failures[11])
  );

  ctr_mult_check #(
      .A_W    (33),
      .B_W    (28),
      .LATENCY(6)
  ) u_check_12 (
      .clk_i     (clk_i),
      .done_o    (done[12]),
      .checks_o  (checks[12]),
      .failures_o(failures[12])
  );

  ctr_mult_check #(
      .A_W    (17),
      .B_W    (17),
      .LATENCY(4)
  ) u_check_13 (
      .clk_i     (clk_i),
      .done_o    (done[13]),
      .checks_o  (checks[13]),
      .failures_o(failures[13])
  );

  // Sum up when every multiplier is done
  initial begin
    int total_checks;
    int total_failures;
    wait (&done);
    total_checks = 0;
    total_failures = 0;
    for (int c = 0; c < CONFIGS; c++) begin
      total_checks += checks[c];
      total_failures += failures[c];
    end
    $display("%0d checks, %0d failures", total_checks, total_failures);
    $display("%0d passed, %0d failed", total_checks - total_failures, total_failures);
    if (total_failures != 0) begin
      $error("multiplier unit test failed");
    end
    $finish;
  end

endmodule
