// Shared arithmetic testbench

`timescale 1ns / 1ps

module ctr_arith_tb #(
    // Project build options, which the shared arithmetic does not use
    parameter bit COMBINE_EN = 1'b1,
    parameter bit CARRIER_PHASE_EN = 1'b1,

    // Unit widths, matching the generated vectors
    parameter int unsigned CORDIC_IN_W = 32,
    parameter int unsigned CORDIC_ANGLE_W = 16,
    parameter int unsigned DIV_N_W = 32,
    parameter int unsigned DIV_D_W = 32,
    parameter bit DIV_SPLIT = 1'b0,
    parameter int unsigned LOG2_IN_W = 64,
    parameter int unsigned LOG2_FRAC_W = 8
);

  `include "arith_vectors.svh"

  localparam int unsigned FIELD_W = 64;
  localparam int unsigned LOG2_OUT_W = $clog2(LOG2_IN_W) + LOG2_FRAC_W;
  localparam int unsigned TIMEOUT = 20000;

  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = !clk_i;
  end

  // Vectors: inputs first, expected outputs after, one 64-bit field each
  logic [4*FIELD_W-1:0] cordic_entries[CORDIC_VECTORS];
  logic [3*FIELD_W-1:0] div_entries   [   DIV_VECTORS];
  logic [2*FIELD_W-1:0] log2_entries  [  LOG2_VECTORS];

  initial begin
    $readmemh({ARITH_DIR, "/arith_cordic.hex"}, cordic_entries);
    $readmemh({ARITH_DIR, "/arith_div.hex"}, div_entries);
    $readmemh({ARITH_DIR, "/arith_log2.hex"}, log2_entries);
    $display("tb: CORDIC %0d/%0d, divider %0d/%0d, log2 %0d/%0d", CORDIC_IN_W, CORDIC_ANGLE_W,
             DIV_N_W, DIV_D_W, LOG2_IN_W, LOG2_FRAC_W);
  end

  // Units under test
  logic                      cordic_valid;
  logic [   CORDIC_IN_W-1:0] cordic_x;
  logic [   CORDIC_IN_W-1:0] cordic_y;
  logic                      cordic_valid_out;
  logic [CORDIC_ANGLE_W-1:0] cordic_angle;
  logic [     CORDIC_IN_W:0] cordic_magnitude;
  logic                      div_valid;
  logic [       DIV_N_W-1:0] div_numerator;
  logic [       DIV_D_W-1:0] div_denominator;
  logic                      div_valid_out;
  logic [       DIV_N_W-1:0] div_quotient;
  logic                      log2_valid;
  logic [     LOG2_IN_W-1:0] log2_x;
  logic                      log2_valid_out;
  logic [    LOG2_OUT_W-1:0] log2_out;

  ctr_cordic #(
      .IN_W   (CORDIC_IN_W),
      .ANGLE_W(CORDIC_ANGLE_W)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (cordic_valid),
      .x_i        (cordic_x),
      .y_i        (cordic_y),
      .valid_o    (cordic_valid_out),
      .angle_o    (cordic_angle),
      .magnitude_o(cordic_magnitude)
  );

  ctr_div #(
      .N_W  (DIV_N_W),
      .D_W  (DIV_D_W),
      .SPLIT(DIV_SPLIT)
  ) u_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (div_valid),
      .numerator_i  (div_numerator),
      .denominator_i(div_denominator),
      .valid_o      (div_valid_out),
      .quotient_o   (div_quotient)
  );

  ctr_log2 #(
      .IN_W  (LOG2_IN_W),
      .FRAC_W(LOG2_FRAC_W)
  ) u_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(log2_valid),
      .x_i    (log2_x),
      .valid_o(log2_valid_out),
      .log2_o (log2_out)
  );

  // Drive one input a cycle, with random gaps
  int unsigned cordic_sent;
  int unsigned div_sent;
  int unsigned log2_sent;

  assign cordic_x = CORDIC_IN_W'(cordic_entries[cordic_sent][4*FIELD_W-1-:FIELD_W]);
  assign cordic_y = CORDIC_IN_W'(cordic_entries[cordic_sent][3*FIELD_W-1-:FIELD_W]);
  assign div_numerator = DIV_N_W'(div_entries[div_sent][3*FIELD_W-1-:FIELD_W]);
  assign div_denominator = DIV_D_W'(div_entries[div_sent][2*FIELD_W-1-:FIELD_W]);
  assign log2_x = LOG2_IN_W'(log2_entries[log2_sent][2*FIELD_W-1-:FIELD_W]);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_valid <= 1'b0;
      div_valid <= 1'b0;
      log2_valid <= 1'b0;
      cordic_sent <= 0;
      div_sent <= 0;
      log2_sent <= 0;
    end else begin
      if (cordic_valid) cordic_sent <= cordic_sent + 1;
      if (div_valid) div_sent <= div_sent + 1;
      if (log2_valid) log2_sent <= log2_sent + 1;
      cordic_valid <= cordic_sent + 32'(cordic_valid) < CORDIC_VECTORS && $urandom_range(3) != 0;
      div_valid <= div_sent + 32'(div_valid) < DIV_VECTORS && $urandom_range(3) != 0;
      log2_valid <= log2_sent + 32'(log2_valid) < LOG2_VECTORS && $urandom_range(3) != 0;
    end
  end

  // Compare the outputs in order
  int unsigned cordic_checked;
  int unsigned div_checked;
  int unsigned log2_checked;
  int unsigned errors;
  logic [FIELD_W-1:0] expected_angle;
  logic [FIELD_W-1:0] expected_magnitude;
  logic [FIELD_W-1:0] expected_quotient;
  logic [FIELD_W-1:0] expected_log2;

  assign expected_angle = cordic_entries[cordic_checked][2*FIELD_W-1-:FIELD_W];
  assign expected_magnitude = cordic_entries[cordic_checked][FIELD_W-1:0];
  assign expected_quotient = div_entries[div_checked][FIELD_W-1:0];
  assign expected_log2 = log2_entries[log2_checked][FIELD_W-1:0];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_checked <= 0;
      div_checked <= 0;
      log2_checked <= 0;
    end else begin
      if (cordic_valid_out) begin
        if (FIELD_W'(cordic_angle) !== expected_angle ||
            FIELD_W'(cordic_magnitude) !== expected_magnitude) begin
          errors++;
          $error("tb: CORDIC vector %0d gave angle %0h magnitude %0h, expected %0h and %0h",
                 cordic_checked, cordic_angle, cordic_magnitude, expected_angle,
                 expected_magnitude);
        end
        cordic_checked <= cordic_checked + 1;
      end
      if (div_valid_out) begin
        if (FIELD_W'(div_quotient) !== expected_quotient) begin
          errors++;
          $error("tb: divider vector %0d gave %0h, expected %0h", div_checked, div_quotient,
                 expected_quotient);
        end
        div_checked <= div_checked + 1;
      end
      if (log2_valid_out) begin
        if (FIELD_W'(log2_out) !== expected_log2) begin
          errors++;
          $error("tb: log2 vector %0d gave %0h, expected %0h", log2_checked, log2_out,
                 expected_log2);
        end
        log2_checked <= log2_checked + 1;
      end
    end
  end

  // Run until every result is in, then report
  initial begin
    errors = 0;
    rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    $display("tb: reset released");
    fork
      wait (cordic_checked == CORDIC_VECTORS && div_checked == DIV_VECTORS &&
            log2_checked == LOG2_VECTORS);
      begin
        repeat (TIMEOUT) @(posedge clk_i);
        errors++;
        $error("tb: timed out after %0d CORDIC, %0d divider and %0d log2 results", cordic_checked,
               div_checked, log2_checked);
      end
    join_any
    disable fork;
    $display("tb: checked %0d CORDIC, %0d divider and %0d log2 results", cordic_checked,
             div_checked, log2_checked);
    if (errors == 0) begin
      $display("tb: 3 passed, 0 failed");
    end else begin
      $display("tb: %0d mismatches", errors);
      $display("tb: 0 passed, 3 failed");
    end
    $finish;
  end

endmodule
