// Acquisition engine

`include "ctr_assert.svh"

module ctr_acq_engine
  import ctr_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1
) (
    input logic        clk_i,
    input logic        rst_ni,
    // Leave the carrier frequency unused without the ramp combine.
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

  localparam int unsigned JOB_FILL = COMBINE_EN ? 1280 : 1024;
  localparam int unsigned CYCLE_W = 16;
  localparam int unsigned MAPS = COMBINE_EN ? MAX_BURSTS : 1;
  localparam int unsigned ROW_W = 8;
  localparam int unsigned ROW_STEP_W = 21;
  localparam int unsigned ROW_START_W = 30;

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

  ctr_acq_loader #(
      .MAPS(MAPS)
  ) u_loader (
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
      .snap_re_i      (snap_re),
      .snap_copy_i    (run_copy_q),
      .snap_addr_i    (snap_addr),
      .snap_data_o    (snap_data)
  );

  // Latch the combine's guard rows with its coefficients
  logic                   coeff_valid;
  logic     [        5:0] coeff_guard;

  // Run a job for a fixed number of cycles, 64 + 2G rows of 256 and the fill
  logic                   start;
  logic                   finish;
  logic     [CYCLE_W-1:0] cycle_q;
  logic     [CYCLE_W-1:0] last_cycle_q;
  acq_job_t               run_job_q;
  logic     [  ROW_W-1:0] map_rows;

  assign map_rows = ROW_W'(MAP_ROWS) + ROW_W'({coeff_guard, 1'b0});

  // Start the map past the guard rows without the combine, which leaves them to verification
  logic [8:0] first_sample;

  if (COMBINE_EN) begin : g_first_zero
    assign first_sample = '0;
  end else begin : g_first_guard
    assign first_sample = (loaded_job.guard_rows > 6'(MAX_GUARD_ROWS)) ?
        9'(MAX_GUARD_ROWS) : 9'(loaded_job.guard_rows);
  end

  assign finish = run_q && cycle_q == last_cycle_q && (!result_valid_o || result_ready_i);
  assign start = loaded_valid && coeff_valid && (!run_q || finish);
  assign loaded_take = start;
  assign free_valid = finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      run_copy_q <= 1'b0;
      cycle_q <= '0;
      last_cycle_q <= '0;
      run_job_q <= '0;
    end else if (start) begin
      run_q <= 1'b1;
      run_copy_q <= loaded_copy;
      cycle_q <= '0;
      last_cycle_q <= {map_rows, 8'h00} + CYCLE_W'(JOB_FILL - 1);
      run_job_q <= loaded_job;
    end else if (finish) begin
      run_q <= 1'b0;
    end else if (run_q && cycle_q != last_cycle_q) begin
      cycle_q <= cycle_q + CYCLE_W'(1);
    end
  end

  // Build the maps, one pipeline per burst in lock step
  logic             map_start [MAPS];
  logic             map_used  [MAPS];
  logic             cell_valid[MAPS];
  logic [ROW_W-1:0] cell_row  [MAPS];
  logic [      7:0] cell_bin  [MAPS];
  logic [     31:0] cell_value[MAPS];
  logic [     31:0] used_value[MAPS];

  for (genvar m = 0; m < MAPS; m++) begin : g_map
    // Start only the pipelines of the job's bursts, the others read no copy
    if (MAPS > 1) begin : g_used
      assign map_start[m] = start && 3'(m) < loaded_job.bursts;
      assign map_used[m]  = 3'(m) < run_job_q.bursts;
    end else begin : g_only
      assign map_start[m] = start;
      assign map_used[m]  = 1'b1;
    end

    assign used_value[m] = map_used[m] ? cell_value[m] : '0;

    ctr_acq_map #(
        .ROW_W(ROW_W)
    ) u_map (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .start_i       (map_start[m]),
        .rows_i        (map_rows),
        .first_sample_i(first_sample),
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

  // Combine the bursts along the trajectories, or pass the one map through
  logic        comb_valid;
  logic [ 5:0] comb_row;
  logic [ 7:0] comb_bin;
  logic [31:0] comb_value;
  logic [ 4:0] comb_hypothesis;
  logic        comb_blocked;
  logic        comb_busy;

  if (COMBINE_EN) begin : g_combine
    logic        [            2:0] bursts;
    logic        [            4:0] hypotheses;
    logic        [ ROW_STEP_W-1:0] row_step   [MAX_BURSTS];
    logic signed [ROW_START_W-1:0] row_start  [MAX_BURSTS];
    logic        [            2:0] select     [MAX_BURSTS] [MAX_HYPOTHESES];
    logic signed [            8:0] bin_low;
    logic signed [            8:0] bin_high;

    // Work out the coefficients while the snapshots load
    ctr_acq_coeff #(
        .ROW_STEP_W (ROW_STEP_W),
        .ROW_START_W(ROW_START_W)
    ) u_coeff (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .carrier_freq_i(carrier_freq_i),
        .start_i       (job_valid_i && job_ready_o),
        .first_time_i  (job_i.first_time),
        .grid_offset_i (job_i.grid_offset),
        .bursts_i      (job_i.bursts),
        .decim_i       (job_i.cfg.decim),
        .guard_rows_i  (job_i.guard_rows),
        .hypotheses_i  (job_i.hypotheses),
        .centre_freq_i (job_i.centre_freq),
        .valid_o       (coeff_valid),
        .bursts_o      (bursts),
        .guard_o       (coeff_guard),
        .hypotheses_o  (hypotheses),
        .row_step_o    (row_step),
        .row_start_o   (row_start),
        .select_o      (select),
        .bin_low_o     (bin_low),
        .bin_high_o    (bin_high)
    );

    ctr_acq_combine #(
        .ROW_W      (ROW_W),
        .ROW_STEP_W (ROW_STEP_W),
        .ROW_START_W(ROW_START_W)
    ) u_combine (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .start_i          (start),
        .bursts_i         (bursts),
        .guard_i          (coeff_guard),
        .hypotheses_i     (hypotheses),
        .row_step_i       (row_step),
        .row_start_i      (row_start),
        .select_i         (select),
        .bin_low_i        (bin_low),
        .bin_high_i       (bin_high),
        .map_valid_i      (cell_valid[0]),
        .map_row_i        (cell_row[0]),
        .map_bin_i        (cell_bin[0]),
        .map_value_i      (used_value),
        .cell_valid_o     (comb_valid),
        .cell_row_o       (comb_row),
        .cell_bin_o       (comb_bin),
        .cell_value_o     (comb_value),
        .cell_hypothesis_o(comb_hypothesis),
        .cell_blocked_o   (comb_blocked),
        .busy_o           (comb_busy)
    );
  end else begin : g_single
    assign coeff_valid = 1'b1;
    assign coeff_guard = '0;
    assign comb_valid = cell_valid[0];
    assign comb_row = cell_row[0][5:0];
    assign comb_bin = cell_bin[0];
    assign comb_value = used_value[0];
    assign comb_hypothesis = 5'd8;
    assign comb_blocked = 1'b0;
    assign comb_busy = 1'b0;
  end

  // Detect with CFAR and the local maximum
  logic  det_valid;
  peak_t det;
  logic  cfar_busy;

  ctr_acq_cfar u_cfar (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start),
      .cfg_i            (loaded_job.cfar),
      .cell_valid_i     (comb_valid),
      .cell_row_i       (comb_row),
      .cell_bin_i       (comb_bin),
      .cell_value_i     (comb_value),
      .cell_hypothesis_i(comb_hypothesis),
      .cell_blocked_i   (comb_blocked),
      .det_valid_o      (det_valid),
      .det_o            (det),
      .busy_o           (cfar_busy)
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
      result_o.cycles <= 20'(last_cycle_q) + 20'd1;
    end else if (result_ready_i) begin
      result_valid_o <= 1'b0;
    end
  end

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Check the result handshake and the job timing
  `CTR_ASSERT_HANDSHAKE(result_out, result_valid_o, result_ready_i, result_o)
  `CTR_ASSERT(cfar_done, run_q && cycle_q == last_cycle_q |-> !cfar_busy && !comb_busy)
  `CTR_ASSERT(detect_in_job, det_valid |-> run_q)
  `CTR_ASSERT(start_loaded, start |-> loaded_valid)
  for (genvar m = 0; m < MAPS; m++) begin : g_idle
    `CTR_ASSERT(unused_map_idle, run_q && !map_used[m] |-> !snap_re[m] && !cell_valid[m])
  end
  // verilator lint_on SYNCASYNCNET

endmodule
