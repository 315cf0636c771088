// Acquisition engine unit testbench

module ctr_acq_engine_tb;
  import ctr_pkg::*;

  // Both build parameters are taken, and only the first reaches the engine
  parameter bit COMBINE_EN = 1'b1;
  parameter bit CARRIER_PHASE_EN = 1'b1;

  localparam int unsigned READ_LATENCY = 4;
  localparam int unsigned MAX_JOBS = 20;
  localparam int unsigned MAPS = COMBINE_EN ? MAX_BURSTS : 1;
  localparam int unsigned MAP_ROWS_MAX = COMBINE_EN ? MAP_ROWS + 2 * MAX_GUARD_ROWS : MAP_ROWS;
  localparam int unsigned MAP_CELLS = MAP_ROWS_MAX * MAP_BINS;
  localparam int unsigned JOB_CELLS = MAPS * MAP_CELLS;
  localparam int unsigned COMBINED_CELLS = MAP_ROWS * MAP_BINS;
  localparam int unsigned JOB_BITS = $bits(acq_job_t);
  localparam int unsigned MAX_DETECTIONS = 32768;
  localparam longint unsigned T4_CYCLES = 9_000_000;

  // Clock and reset. Assert reset with a falling edge ahead of the first clock edge, so that
  // a random start state is cleared before anything samples it.
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  initial begin
    #1 rst_ni = 1'b0;
    #1 forever #1 clk_i = !clk_i;
  end

  // Engine ports
  logic               job_valid;
  logic               job_ready;
  acq_job_t           job;
  logic               rd_valid;
  logic               rd_ready;
  wmem_addr_t         rd_addr;
  logic               rd_data_valid;
  wmem_data_t         rd_data;
  logic               result_valid;
  logic               result_ready;
  acq_result_t        result;
  logic        [31:0] carrier_freq = 32'd1_600_000_000;

  ctr_acq_engine #(
      .COMBINE_EN(COMBINE_EN)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .carrier_freq_i (carrier_freq),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_i          (job),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_addr_o      (rd_addr),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_i      (rd_data),
      .result_valid_o (result_valid),
      .result_ready_i (result_ready),
      .result_o       (result)
  );

  // Test vectors
  wmem_data_t                  memory          [             WMEM_WORDS];
  logic        [ JOB_BITS-1:0] job_table       [               MAX_JOBS];
  logic        [         31:0] expect_map      [     MAX_JOBS*JOB_CELLS];
  logic        [         39:0] expect_combined [MAX_JOBS*COMBINED_CELLS];
  int unsigned                 expect_count    [               MAX_JOBS];
  int unsigned                 job_cycles      [               MAX_JOBS];
  int unsigned                 job_bursts      [               MAX_JOBS];
  int unsigned                 job_guard       [               MAX_JOBS];
  int unsigned                 job_carrier     [               MAX_JOBS];
  int unsigned                 job_hypotheses  [               MAX_JOBS];
  peak_t       [MAX_PEAKS-1:0] expect_peaks    [               MAX_JOBS];
  peak_t                       expect_detection[         MAX_DETECTIONS];
  int unsigned                 first_detection [             MAX_JOBS+1];
  string                       vectors;
  int unsigned                 job_count;
  int unsigned                 errors = 0;
  int unsigned                 checks = 0;

  task automatic load_vectors();
    int fd;
    int unsigned bits;
    int unsigned row;
    int unsigned bin;
    int unsigned hypothesis;
    int unsigned value;
    int unsigned noise;
    int unsigned count;
    int unsigned id;
    string build;

    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/acq";
    build = COMBINE_EN ? "c1" : "c0";
    fd = $fopen({vectors, "/jobs_", build, ".txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/jobs_%s.txt, run gen_vectors.py first", vectors, build);
    void'($fscanf(fd, "%d %d", job_count, bits));
    if (bits != JOB_BITS) $fatal(1, "job width %0d in the vectors, %0d in ctr_pkg", bits, JOB_BITS);
    if (job_count > MAX_JOBS) $fatal(1, "%0d jobs, room for %0d", job_count, MAX_JOBS);
    for (int j = 0; j < job_count; j++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d",
          job_cycles[j],
          job_bursts[j],
          job_guard[j],
          job_carrier[j],
          job_hypotheses[j]
      ));
    end
    $fclose(fd);

    $readmemh({vectors, "/wmem_", build, ".hex"}, memory);
    $readmemh({vectors, "/jobs_", build, ".hex"}, job_table, 0, job_count - 1);
    $readmemh({vectors, "/map_", build, ".hex"}, expect_map, 0, job_count * JOB_CELLS - 1);
    $readmemh({vectors, "/combined_", build, ".hex"}, expect_combined, 0,
                job_count * COMBINED_CELLS - 1);

    fd = $fopen({vectors, "/expect_", build, ".txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the expected results");
    for (int j = 0; j < job_count; j++) begin
      void'($fscanf(fd, "%h", expect_count[j]));
      for (int p = 0; p < MAX_PEAKS; p++) begin
        void'($fscanf(fd, "%h %h %h %h %h", row, bin, hypothesis, value, noise));
        expect_peaks[j][p].row = 6'(row);
        expect_peaks[j][p].bin = 8'(bin);
        expect_peaks[j][p].hypothesis = 5'(hypothesis);
        expect_peaks[j][p].value = value;
        expect_peaks[j][p].noise = noise;
      end
    end
    $fclose(fd);

    fd = $fopen({vectors, "/detections_", build, ".txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the expected detections");
    void'($fscanf(fd, "%h", count));
    if (count > MAX_DETECTIONS) $fatal(1, "%0d detections, room for %0d", count, MAX_DETECTIONS);
    for (int j = 0; j <= MAX_JOBS; j++) first_detection[j] = count;
    for (int d = 0; d < count; d++) begin
      void'($fscanf(fd, "%h %h %h %h %h %h", id, row, bin, hypothesis, value, noise));
      if (first_detection[id] == count) first_detection[id] = d;
      expect_detection[d].row = 6'(row);
      expect_detection[d].bin = 8'(bin);
      expect_detection[d].hypothesis = 5'(hypothesis);
      expect_detection[d].value = value;
      expect_detection[d].noise = noise;
    end
    $fclose(fd);
    for (int j = MAX_JOBS - 1; j >= 0; j--) begin
      if (first_detection[j] > first_detection[j+1]) first_detection[j] = first_detection[j+1];
    end
    $display("tb: %0d jobs loaded for build %s", job_count, build);
  endtask

  // Compare the package's guard rows with the generator's, for every R
  task automatic check_guard_rows();
    int fd;
    int unsigned decim;
    int unsigned guard;
    int unsigned count;
    int unsigned wrong;
    fd = $fopen({vectors, "/guard.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/guard.txt", vectors);
    count = 0;
    wrong = 0;
    while ($fscanf(fd, "%d %d", decim, guard) == 2) begin
      count++;
      if (guard_rows(decim_t'(decim)) != 6'(guard)) begin
        wrong++;
        fail($sformatf("guard_rows(%0d) is %0d, expected %0d", decim, guard_rows(decim_t'(decim)),
                       guard));
      end
    end
    $fclose(fd);
    if (count != DECIM_MAX - DECIM_MIN + 1) fail($sformatf("%0d guard rows read", count));
    if (wrong == 0) checks++;
    $display("tb: guard rows of %0d ratios compared, %0d wrong", count, wrong);
  endtask

  // Window memory model with random ready and fixed read latency
  int unsigned stall_percent = 0;
  logic        pipe_valid_q      [READ_LATENCY];
  wmem_addr_t  pipe_addr_q       [READ_LATENCY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ready <= 1'b0;
      for (int k = 0; k < READ_LATENCY; k++) begin
        pipe_valid_q[k] <= 1'b0;
      end
    end else begin
      rd_ready <= stall_percent == 0 || $urandom_range(99) >= stall_percent;
      pipe_valid_q[0] <= rd_valid && rd_ready;
      pipe_addr_q[0] <= rd_addr;
      for (int k = 1; k < READ_LATENCY; k++) begin
        pipe_valid_q[k] <= pipe_valid_q[k-1];
        pipe_addr_q[k]  <= pipe_addr_q[k-1];
      end
    end
  end

  assign rd_data_valid = pipe_valid_q[READ_LATENCY-1];
  assign rd_data = rd_data_valid ? memory[pipe_addr_q[READ_LATENCY-1]] : 'x;

  // Cycle counter
  longint unsigned cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // Jobs in submission order, and the one running
  int unsigned     submitted             [$];
  int unsigned     running               [$];
  int              current = -1;
  int unsigned     current_start = 0;
  int unsigned     running_start         [$];
  int unsigned     seen_detections       [int unsigned];
  int unsigned     next_detection = 0;
  int unsigned     detections = 0;
  int unsigned     detection_errors = 0;
  longint unsigned start_cycle           [$];
  longint unsigned last_result_cycle = 0;
  int unsigned     results = 0;
  bit              check_spacing = 1'b0;

  task automatic fail(string message);
    errors++;
    $error("tb: %s", message);
  endtask

  // Follow the engine's job starts
  always @(posedge clk_i) begin
    if (rst_ni && u_dut.start) begin
      if (submitted.size() == 0) begin
        fail("engine started a job that was never submitted");
      end else begin
        current = int'(submitted.pop_front());
        current_start++;
        next_detection = first_detection[current];
        seen_detections[current_start] = 0;
        running.push_back(current);
        running_start.push_back(current_start);
        start_cycle.push_back(cycle);
      end
    end
  end

  // Compare every map cell of the bursts in use
  int unsigned map_cells = 0;
  int unsigned map_errors = 0;

  for (genvar m = 0; m < MAPS; m++) begin : g_check_map
    int unsigned map_index;

    assign map_index = current * JOB_CELLS + m * MAP_CELLS +
        u_dut.g_map[m].u_map.cell_row_o * MAP_BINS + u_dut.g_map[m].u_map.cell_bin_o;

    always @(posedge clk_i) begin
      if (rst_ni && u_dut.g_map[m].u_map.cell_valid_o && m < job_bursts[current]) begin
        map_cells++;
        if (u_dut.g_map[m].u_map.cell_value_o !== expect_map[map_index]) begin
          map_errors++;
          if (map_errors <= 10) begin
            fail($sformatf(
                 "job %0d map %0d cell row %0d bin %0d: %0h, expected %0h",
                 current,
                 m,
                 u_dut.g_map[m].u_map.cell_row_o,
                 u_dut.g_map[m].u_map.cell_bin_o,
                 u_dut.g_map[m].u_map.cell_value_o,
                 expect_map[map_index]
                 ));
          end
        end
      end
    end
  end

  // Check that the pipelines of unused bursts read no copy, feed zero to the combine and
  // leave their row rings unused
  int unsigned idle_errors = 0;

  if (COMBINE_EN) begin : g_check_rings
    for (genvar m = 0; m < MAPS; m++) begin : g_ring
      always @(posedge clk_i) begin
        if (rst_ni && current >= 0 && u_dut.run_q && !u_dut.start && m >= job_bursts[current] &&
            u_dut.g_combine.u_combine.enabled_q[m]) begin
          idle_errors++;
          if (idle_errors <= 10) begin
            fail($sformatf("job %0d: row ring %0d of an unused burst is enabled", current, m));
          end
        end
      end
    end
  end

  for (genvar m = 0; m < MAPS; m++) begin : g_check_idle
    always @(posedge clk_i) begin
      if (rst_ni && current >= 0 && u_dut.run_q && !u_dut.start && m >= job_bursts[current]) begin
        if (u_dut.snap_re[m] || u_dut.g_map[m].u_map.cell_valid_o || u_dut.used_value[m] != '0)
        begin
          idle_errors++;
          if (idle_errors <= 10) begin
            fail($sformatf("job %0d: map %0d of an unused burst is not idle", current, m));
          end
        end
      end
    end
  end

  // Compare every combined cell with its hypothesis and blocked flag
  int unsigned combined_cells = 0;
  int unsigned combined_errors = 0;

  if (COMBINE_EN) begin : g_check_combined
    int unsigned combined_index;
    logic [39:0] combined;

    assign combined_index = current * COMBINED_CELLS +
        u_dut.g_combine.u_combine.cell_row_o * MAP_BINS + u_dut.g_combine.u_combine.cell_bin_o;
    assign combined = {
      2'b00,
      u_dut.g_combine.u_combine.cell_blocked_o,
      u_dut.g_combine.u_combine.cell_hypothesis_o,
      u_dut.g_combine.u_combine.cell_value_o
    };

    always @(posedge clk_i) begin
      if (rst_ni && u_dut.g_combine.u_combine.cell_valid_o) begin
        combined_cells++;
        if (combined !== expect_combined[combined_index]) begin
          combined_errors++;
          if (combined_errors <= 10) begin
            fail($sformatf(
                 "job %0d combined row %0d bin %0d: %0h, expected %0h (blocked, hypothesis, value)",
                 current,
                 u_dut.g_combine.u_combine.cell_row_o,
                 u_dut.g_combine.u_combine.cell_bin_o,
                 combined,
                 expect_combined[combined_index]
                 ));
          end
        end
      end
    end
  end

  // Compare every detection, in scan order
  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_cfar.det_valid_o) begin
      detections++;
      if (next_detection >= first_detection[current+1] ||
          u_dut.u_cfar.det_o !== expect_detection[next_detection]) begin
        detection_errors++;
        if (detection_errors <= 10) begin
          fail($sformatf(
               "job %0d detection row %0d bin %0d hypothesis %0d value %0h noise %0h, expected %0s",
               current,
               u_dut.u_cfar.det_o.row,
               u_dut.u_cfar.det_o.bin,
               u_dut.u_cfar.det_o.hypothesis,
               u_dut.u_cfar.det_o.value,
               u_dut.u_cfar.det_o.noise,
               next_detection >= first_detection[current+1] ? "none" : $sformatf(
                   "row %0d bin %0d hypothesis %0d value %0h noise %0h",
                   expect_detection[next_detection].row,
                   expect_detection[next_detection].bin,
                   expect_detection[next_detection].hypothesis,
                   expect_detection[next_detection].value,
                   expect_detection[next_detection].noise
               )
               ));
        end
      end
      next_detection++;
      seen_detections[current_start]++;
    end
  end

  // Time each result from its start, and back-to-back results from each other
  logic result_valid_q = 1'b0;
  int unsigned timed = 0;
  longint unsigned submit_cycle[$];

  always @(posedge clk_i) begin
    result_valid_q <= rst_ni && result_valid;
    if (rst_ni && result_valid && !result_valid_q) begin
      if (start_cycle.size() == 0) begin
        fail("result without a started job");
      end else begin
        automatic int unsigned id = running[0];
        if (cycle - start_cycle[0] != job_cycles[id] + 1) begin
          fail($sformatf(
               "job %0d: result %0d cycles after its start pulse, expected %0d",
               id,
               cycle - start_cycle[0],
               job_cycles[id] + 1
               ));
        end
        if (check_spacing && last_result_cycle != 0 &&
            cycle - last_result_cycle != job_cycles[id]) begin
          fail($sformatf(
               "job %0d: results %0d cycles apart, expected %0d",
               id,
               cycle - last_result_cycle,
               job_cycles[id]
               ));
        end

        // Check the four-burst, 17-hypothesis job against the 20 ms target
        if (submit_cycle.size() != 0) begin
          automatic longint unsigned taken = cycle - submit_cycle[0];
          if (job_bursts[id] == MAX_BURSTS && job_hypotheses[id] == MAX_HYPOTHESES) begin
            $display(
                "tb: job %0d (four bursts, 17 hypotheses) done %0d cycles (%0d us) after submission",
                id, taken, taken / 450);
            if (taken > T4_CYCLES) begin
              fail($sformatf("job %0d: %0d cycles from submission, past 20 ms", id, taken));
            end
          end
        end
      end
      if (submit_cycle.size() != 0) void'(submit_cycle.pop_front());
      timed++;
      last_result_cycle = cycle;
    end

    // Check results as they are taken
    if (rst_ni && result_valid && result_ready) begin
      automatic int unsigned id = running.pop_front();
      automatic int unsigned errors_before = errors;
      automatic int unsigned seen = seen_detections[running_start.pop_front()];
      void'(start_cycle.pop_front());
      if (result.job !== acq_job_t'(job_table[id])) fail($sformatf("job %0d: job not echoed", id));
      if (result.count !== 4'(expect_count[id])) begin
        fail($sformatf("job %0d: count %0d, expected %0d", id, result.count, expect_count[id]));
      end
      for (int p = 0; p < MAX_PEAKS; p++) begin
        if (result.peaks[p] !== expect_peaks[id][p]) begin
          fail($sformatf(
               {
                 "job %0d peak %0d: row %0d bin %0d value %0h noise %0h, ",
                 "expected row %0d bin %0d value %0h noise %0h"
               },
               id,
               p,
               result.peaks[p].row,
               result.peaks[p].bin,
               result.peaks[p].value,
               result.peaks[p].noise,
               expect_peaks[id][p].row,
               expect_peaks[id][p].bin,
               expect_peaks[id][p].value,
               expect_peaks[id][p].noise
               ));
        end
      end
      if (seen != first_detection[id+1] - first_detection[id]) begin
        fail($sformatf(
             "job %0d: %0d detections, expected %0d",
             id,
             seen,
             first_detection[id+1] - first_detection[id]
             ));
      end
      if (result.cycles !== 20'(job_cycles[id])) begin
        fail($sformatf("job %0d: cycles %0d", id, result.cycles));
      end
      if (errors == errors_before) checks++;
      results++;
      $display("tb: cycle %0d job %0d done, %0d peaks, top row %0d bin %0d", cycle, id,
               result.count, result.peaks[0].row, result.peaks[0].bin);
    end
  end

  // Drive one job, changing inputs on the falling edge to stay clear of the sampling edge
  task automatic submit(int unsigned id, bit at_once = 1'b0);
    if (!at_once) @(negedge clk_i);
    job_valid = 1'b1;
    job = acq_job_t'(job_table[id]);
    carrier_freq = job_carrier[id];
    while (!job_ready) @(negedge clk_i);
    submitted.push_back(id);
    submit_cycle.push_back(cycle);
    @(negedge clk_i);
    job_valid = 1'b0;
    job = 'x;
  endtask

  task automatic wait_idle();
    while (submitted.size() != 0 || running.size() != 0) @(posedge clk_i);
    repeat (4) @(posedge clk_i);
  endtask

  task automatic reset_engine(int unsigned cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (cycles) @(negedge clk_i);
    submitted.delete();
    running.delete();
    running_start.delete();
    start_cycle.delete();
    submit_cycle.delete();
    current = -1;
    last_result_cycle = 0;
    rst_ni = 1'b1;
  endtask

  // Random result stalls when asked for
  int unsigned result_stall_percent = 0;

  always @(posedge clk_i) begin
    result_ready <= result_stall_percent == 0 || $urandom_range(99) >= result_stall_percent;
  end

  initial begin
    job_valid = 1'b0;
    job = 'x;
    result_ready = 1'b1;
    load_vectors();
    check_guard_rows();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    // Back-to-back jobs, no stalls, spacing checked
    $display("tb: back-to-back jobs");
    check_spacing = 1'b1;
    for (int j = 0; j < job_count; j++) submit(j);
    wait_idle();
    check_spacing = 1'b0;
    if (timed != job_count) fail($sformatf("%0d of %0d results timed", timed, job_count));

    // Read and result backpressure
    $display("tb: read and result backpressure");
    stall_percent = 70;
    result_stall_percent = 60;
    submit(1);
    submit(3);
    submit(6);
    wait_idle();
    stall_percent = 0;
    result_stall_percent = 0;

    // Reset during a load, during a run and with a result waiting
    $display("tb: reset in mid-job");
    stall_percent = 50;
    submit(0);
    repeat (60) @(posedge clk_i);
    reset_engine(3);
    submit(2);
    submit(4);
    while (!(u_dut.run_q && u_dut.cycle_q == 16'd9000)) @(posedge clk_i);
    reset_engine(2);
    result_stall_percent = 100;
    submit(5);
    while (!result_valid) @(posedge clk_i);
    repeat (20) @(posedge clk_i);
    reset_engine(1);
    result_stall_percent = 0;
    stall_percent = 0;

    // A job in the first cycle after reset
    $display("tb: job in the first cycle after reset");
    reset_engine(1);
    if (!job_ready) fail("job not ready in the first cycle after reset");
    submit(1, 1'b1);
    wait_idle();

    if (map_cells == 0) fail("no map cells seen");
    if (COMBINE_EN && combined_cells == 0) fail("no combined cells seen");
    $display("tb: %0d map cells compared, %0d wrong", map_cells, map_errors);
    $display("tb: %0d cycles with an unused pipeline not idle", idle_errors);
    $display("tb: %0d combined cells compared, %0d wrong", combined_cells, combined_errors);
    $display("tb: %0d detections compared, %0d wrong", detections, detection_errors);
    $display("tb: %0d passed, %0d failed", checks, errors);
    if (errors != 0) $error("tb: FAILED");
    $finish;
  end

  // Give up on a hang
  initial begin
    #(2 * 1_500_000);
    $fatal(1, "tb: time-out");
  end

endmodule
