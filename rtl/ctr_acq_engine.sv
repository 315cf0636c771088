// Acquisition engine

`include "ctr_assert.svh"

module ctr_acq_engine
  import ctr_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1
) (
    input logic        clk_i,
    input logic        rst_ni,
    // Leave the carrier frequency unused, because only the ramp combine needs it.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] carrier_freq_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Jobs
    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  acq_job_t job_i,

    // Window memory read port
    output logic       rd_valid_o,
    input  logic       rd_ready_i,
    output wmem_addr_t rd_addr_o,
    input  logic       rd_data_valid_i,
    input  wmem_data_t rd_data_i,

    // Results
    output logic        result_valid_o,
    input  logic        result_ready_i,
    output acq_result_t result_o
);

  localparam int unsigned JOB_CYCLES = MAP_ROWS * MAP_BINS + 1024;
  localparam int unsigned CYCLE_W = 15;
  localparam int unsigned MAPS = 1;

  // Load snapshots into the copies
  logic             loaded_valid;
  logic             loaded_take;
  acq_job_t         loaded_job;
  logic             loaded_copy;
  logic             free_valid;
  logic             snap_re      [MAPS];
  logic       [7:0] snap_addr    [MAPS];
  wmem_data_t       snap_data    [MAPS];
  logic             run_q;
  logic             run_copy_q;

  ctr_acq_loader u_loader (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (job_valid_i),
      .job_ready_o    (job_ready_o),
      .job_i          (job_i),
      .rd_valid_o     (rd_valid_o),
      .rd_ready_i     (rd_ready_i),
      .rd_addr_o      (rd_addr_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_i      (rd_data_i),
      .loaded_valid_o (loaded_valid),
      .loaded_take_i  (loaded_take),
      .loaded_job_o   (loaded_job),
      .loaded_copy_o  (loaded_copy),
      .free_valid_i   (free_valid),
      .free_copy_i    (run_copy_q),
      .snap_re_i      (snap_re[0]),
      .snap_copy_i    (run_copy_q),
      .snap_addr_i    (snap_addr[0]),
      .snap_data_o    (snap_data[0])
  );

  // Run a job for a fixed number of cycles
  logic                   start;
  logic                   finish;
  logic     [CYCLE_W-1:0] cycle_q;
  acq_job_t               run_job_q;
  logic     [        5:0] map_guard_rows;

  assign finish = run_q && cycle_q == CYCLE_W'(JOB_CYCLES - 1) &&
                  (!result_valid_o || result_ready_i);
  assign start = loaded_valid && (!run_q || finish);
  assign loaded_take = start;
  assign free_valid = finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      run_copy_q <= 1'b0;
      cycle_q <= '0;
      run_job_q <= '0;
    end else if (start) begin
      run_q <= 1'b1;
      run_copy_q <= loaded_copy;
      cycle_q <= '0;
      run_job_q <= loaded_job;
    end else if (finish) begin
      run_q <= 1'b0;
    end else if (run_q && cycle_q != CYCLE_W'(JOB_CYCLES - 1)) begin
      cycle_q <= cycle_q + CYCLE_W'(1);
    end
  end

  if (COMBINE_EN) begin : g_guard
    assign map_guard_rows = loaded_job.guard_rows;
  end else begin : g_no_guard
    assign map_guard_rows = '0;
  end

  // Build the map, one pipeline per burst
  logic        cell_valid[MAPS];
  logic [ 5:0] cell_row  [MAPS];
  logic [ 7:0] cell_bin  [MAPS];
  logic [31:0] cell_value[MAPS];

  for (genvar m = 0; m < MAPS; m++) begin : g_map
    ctr_acq_map u_map (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .start_i       (start),
        .guard_rows_i  (map_guard_rows),
        .preamble_i    (loaded_job.cfg.preamble),
        .preamble_len_i(loaded_job.cfg.preamble_len),
        .snap_re_o     (snap_re[m]),
        .snap_addr_o   (snap_addr[m]),
        .snap_data_i   (snap_data[m]),
        .cell_valid_o  (cell_valid[m]),
        .cell_row_o    (cell_row[m]),
        .cell_bin_o    (cell_bin[m]),
        .cell_value_o  (cell_value[m])
    );
  end

  // Detect with CFAR and the local maximum
  logic  det_valid;
  peak_t det;
  logic  cfar_busy;

  ctr_acq_cfar u_cfar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .cfg_i       (loaded_job.cfar),
      .cell_valid_i(cell_valid[0]),
      .cell_row_i  (cell_row[0]),
      .cell_bin_i  (cell_bin[0]),
      .cell_value_i(cell_value[0]),
      .det_valid_o (det_valid),
      .det_o       (det),
      .busy_o      (cfar_busy)
  );

  // Keep the strongest detections
  logic  [          3:0] peak_count;
  peak_t [MAX_PEAKS-1:0] peaks;

  ctr_acq_peaks u_peaks (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (start),
      .insert_valid_i(det_valid),
      .insert_i      (det),
      .count_o       (peak_count),
      .peaks_o       (peaks)
  );

  // Hold the result until taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
      result_o <= '0;
    end else if (finish) begin
      result_valid_o <= 1'b1;
      result_o.job <= run_job_q;
      result_o.count <= peak_count;
      result_o.peaks <= peaks;
      result_o.cycles <= 20'(JOB_CYCLES);
    end else if (result_ready_i) begin
      result_valid_o <= 1'b0;
    end
  end

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Check the result handshake and the job timing
  `CTR_ASSERT_HANDSHAKE(result_out, result_valid_o, result_ready_i, result_o)
  `CTR_ASSERT(cfar_done, run_q && cycle_q == CYCLE_W'(JOB_CYCLES - 1) |-> !cfar_busy)
  `CTR_ASSERT(detect_in_job, det_valid |-> run_q)
  `CTR_ASSERT(start_loaded, start |-> loaded_valid)
  // verilator lint_on SYNCASYNCNET

endmodule
