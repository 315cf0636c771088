// Channelizer unit testbench

module ctr_channelizer_tb;
  import ctr_pkg::*;

  // Build parameters, given to every unit test alike
  parameter bit COMBINE_EN = 1'b1;
  parameter bit CARRIER_PHASE_EN = 1'b1;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned DRAIN_CYCLES = 40 * CYCLES_PER_SAMPLE;

  typedef struct {
    int           segment;
    int           slot;
    logic [15:0]  i;
    logic [15:0]  q;
    sample_time_t stamp;
    sample_time_t sample_time;
    logic [31:0]  phase;
    logic [31:0]  cycles;
    logic [31:0]  freq;
    logic [31:0]  rate;
    logic         settled;
  } expect_t;

  typedef struct {
    int          segment;
    int          frame;
    int          offset;
    int          port;
    nco_update_t update;
  } stim_update_t;

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  // Design under test
  logic                         s_axis_tvalid;
  logic                         s_axis_tready;
  logic         [         31:0] s_axis_tdata;
  logic         [          3:0] frame_phase;
  logic                         frame_valid;
  iq_in_t                       frame_sample;
  sample_time_t                 frame_time;
  sample_time_t                 sample_count;
  logic                         input_stall;
  logic                         trk_update_valid;
  nco_update_t                  trk_update;
  logic                         acq_update_valid;
  nco_update_t                  acq_update;
  logic         [NUM_LANES-1:0] dec_valid;
  dec_sample_t  [NUM_LANES-1:0] dec;
  logic         [NUM_SLOTS-1:0] slot_settled;

  ctr_ingest u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .frame_phase_o  (frame_phase),
      .frame_valid_o  (frame_valid),
      .frame_sample_o (frame_sample),
      .frame_time_o   (frame_time),
      .sample_count_o (sample_count),
      .input_stall_o  (input_stall)
  );

  ctr_channelizer #(
      .CARRIER_PHASE_EN(CARRIER_PHASE_EN)
  ) u_channelizer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .frame_phase_i     (frame_phase),
      .frame_valid_i     (frame_valid),
      .frame_sample_i    (frame_sample),
      .frame_time_i      (frame_time),
      .trk_update_valid_i(trk_update_valid),
      .trk_update_i      (trk_update),
      .acq_update_valid_i(acq_update_valid),
      .acq_update_i      (acq_update),
      .dec_valid_o       (dec_valid),
      .dec_o             (dec),
      .slot_settled_o    (slot_settled)
  );

  // Stimulus and expected outputs
  string               case_dir;
  int                  seg_total;
  int                  seg_count         [        $];
  int                  seg_lead          [        $];
  int                  seg_cut           [        $];
  int                  seg_first         [        $];
  int                  sample_gap        [        $];
  logic         [11:0] sample_i          [        $];
  logic         [11:0] sample_q          [        $];
  stim_update_t        updates           [        $];
  expect_t             expected          [NUM_LANES]           [$];
  int                  errors = 0;
  int                  checked           [NUM_LANES] = '{0, 0};
  int                  settled_seen = 0;
  int                  stall_cycles = 0;
  int                  idle_frames = 0;
  sample_time_t        transfers = '0;
  sample_time_t        latest_frame = '0;

  task automatic load_case();
    int fd;
    int code;
    string tag;
    int count;
    int lead;
    int cut;
    int gap;
    int value_i;
    int value_q;
    int segment;
    int frame;
    int offset;
    int port;
    int slot;
    logic [47:0] epoch;
    logic [31:0] freq;
    logic [31:0] rate;
    int decim;
    expect_t item;
    int settled;

    fd = $fopen({case_dir, "/stream.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stream.txt", case_dir);
    seg_total = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s %d %d %d\n", tag, count, lead, cut);
      if (code != 4) break;
      seg_count.push_back(count);
      seg_lead.push_back(lead);
      seg_cut.push_back(cut);
      seg_first.push_back(sample_gap.size());
      seg_total++;
      for (int n = 0; n < count; n++) begin
        code = $fscanf(fd, "%d %h %h\n", gap, value_i, value_q);
        if (code != 3) $fatal(1, "short stream file");
        sample_gap.push_back(gap);
        sample_i.push_back(12'(value_i));
        sample_q.push_back(12'(value_q));
      end
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/updates.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/updates.txt", case_dir);
    while (!$feof(
        fd
    )) begin
      stim_update_t u;
      code = $fscanf(
          fd,
          "%d %d %d %d %d %h %h %h %h\n",
          segment,
          frame,
          offset,
          port,
          slot,
          epoch,
          freq,
          rate,
          decim
      );
      if (code != 9) break;
      u.segment = segment;
      u.frame = frame;
      u.offset = offset;
      u.port = port;
      u.update.slot = slot_t'(slot);
      u.update.epoch = epoch;
      u.update.freq = freq;
      u.update.rate = rate;
      u.update.decim = decim_t'(decim);
      updates.push_back(u);
    end
    $fclose(fd);

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      fd = $fopen($sformatf("%s/expected_lane%0d.txt", case_dir, lane), "r");
      if (fd == 0) $fatal(1, "cannot open expected outputs of lane %0d", lane);
      while (!$feof(
          fd
      )) begin
        code = $fscanf(
            fd,
            "%d %h %h %h %h %h %h %h %h %h %d\n",
            item.segment,
            item.slot,
            item.i,
            item.q,
            item.stamp,
            item.sample_time,
            item.phase,
            item.cycles,
            item.freq,
            item.rate,
            settled
        );
        if (code != 11) break;
        item.settled = settled[0];
        expected[lane].push_back(item);
      end
      $fclose(fd);
    end
    $display("tb: case %s: %0d segments, %0d samples, %0d updates, %0d + %0d expected outputs",
             case_dir, seg_total, sample_gap.size(), updates.size(), expected[0].size(),
             expected[1].size());
  endtask

  // Stream and update driver state
  int segment = 0;
  int accepted = 0;
  int gap_left = 0;
  int last_frame = -1;
  int since_frame = 0;
  int update_ptr = 0;
  int reset_left = 0;
  bit in_reset = 1'b1;
  bit first_after_reset = 1'b0;
  bit done = 1'b0;

  // Count accepted transfers at the clock edge
  always @(posedge clk_i) begin
    if (first_after_reset) begin
      first_after_reset <= 1'b0;
      if (!s_axis_tready) begin
        $error("tb: stream not ready in the first cycle after reset");
        errors++;
      end
    end
    if (rst_ni && s_axis_tvalid && s_axis_tready && segment < seg_total &&
        accepted < seg_count[segment]) begin
      accepted <= accepted + 1;
      if (accepted + 1 < seg_count[segment]) begin
        gap_left <= sample_gap[seg_first[segment]+accepted+1];
      end
    end
    if (!rst_ni && s_axis_tready) begin
      $error("tb: stream ready in reset");
      errors++;
    end

    // Track the time base
    if (!rst_ni) begin
      transfers <= '0;
      latest_frame <= '0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) transfers <= transfers + 1'b1;
      if (frame_valid) latest_frame <= frame_time;
      if (input_stall) stall_cycles++;
      if (frame_phase == 4'd0 && !frame_valid) idle_frames++;
      if (sample_count !== transfers) begin
        $error("tb: sample count %0d after %0d transfers", sample_count, transfers);
        errors++;
      end
      if (!frame_valid && frame_time !== latest_frame) begin
        $error("tb: frame time %0d between frames, latest sample %0d", frame_time, latest_frame);
        errors++;
      end
      if (input_stall !== (s_axis_tvalid && !s_axis_tready)) begin
        $error("tb: input stall wrong");
        errors++;
      end
    end
  end

  function automatic void check_output(int lane);
    expect_t e;
    dec_sample_t d;
    d = dec[lane];
    if (expected[lane].size() == 0) begin
      $error("tb: lane %0d delivered slot %0d with nothing expected", lane, d.slot);
      errors++;
      return;
    end
    e = expected[lane].pop_front();

    // The reduced build has no cycle count
    if (!CARRIER_PHASE_EN) e.cycles = '0;

    if (e.segment != segment || int'(d.slot) != e.slot || d.sample.i !== e.i ||
        d.sample.q !== e.q || d.stamp !== e.stamp || d.nco.sample_time !== e.sample_time ||
        d.nco.phase !== e.phase || d.nco.cycles !== e.cycles || d.nco.freq !== e.freq ||
        d.nco.rate !== e.rate || slot_settled[d.slot] !== e.settled) begin
      $display(
          "tb: got  slot %0d iq %h %h stamp %h t %h phase %h cycles %h freq %h rate %h settled %b",
          d.slot, d.sample.i, d.sample.q, d.stamp, d.nco.sample_time, d.nco.phase, d.nco.cycles,
          d.nco.freq, d.nco.rate, slot_settled[d.slot]);
      $display(
          "tb: want slot %0d iq %h %h stamp %h t %h phase %h cycles %h freq %h rate %h settled %b",
          e.slot, e.i, e.q, e.stamp, e.sample_time, e.phase, e.cycles, e.freq, e.rate, e.settled);
      $error("tb: lane %0d output %0d mismatch (segment %0d)", lane, checked[lane], e.segment);
      errors++;
    end
    if (e.settled) settled_seen++;
    checked[lane]++;
  endfunction

  // Check outputs, then drive the next cycle's inputs
  always @(negedge clk_i) begin
    if (rst_ni) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (dec_valid[lane]) check_output(lane);
      end
    end

    trk_update_valid <= 1'b0;
    acq_update_valid <= 1'b0;

    if (in_reset) begin
      if (reset_left > 0) begin
        reset_left <= reset_left - 1;
      end else if (!done) begin
        rst_ni <= 1'b1;
        in_reset <= 1'b0;
        first_after_reset <= s_axis_tvalid;
        last_frame <= -1;
        since_frame <= 0;
      end
    end else if (segment < seg_total) begin
      int frame_now;
      int since_now;
      frame_now = last_frame;
      since_now = since_frame + 1;
      if (frame_valid) begin
        frame_now = int'(frame_time);
        since_now = 0;
      end
      last_frame  <= frame_now;
      since_frame <= since_now;

      // Present the updates due in this cycle
      while (update_ptr < updates.size() && updates[update_ptr].segment == segment &&
             (updates[update_ptr].frame < frame_now ||
              (updates[update_ptr].frame == frame_now &&
               updates[update_ptr].offset <= since_now))) begin
        if (updates[update_ptr].frame != frame_now || updates[update_ptr].offset != since_now) begin
          $error("tb: update %0d missed its cycle", update_ptr);
          errors++;
        end else if (updates[update_ptr].port == 0) begin
          trk_update_valid <= 1'b1;
          trk_update <= updates[update_ptr].update;
        end else begin
          acq_update_valid <= 1'b1;
          acq_update <= updates[update_ptr].update;
        end
        update_ptr++;
      end

      // Reset in mid-stream at the cut
      if (seg_cut[segment] >= 0 && frame_now == seg_count[segment] - 1 &&
          since_now == seg_cut[segment]) begin
        $display("tb: reset after sample %0d of segment %0d, %0d cycles after its frame",
                 frame_now, segment, since_now);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (expected[lane].size() != 0 && expected[lane][0].segment == segment) begin
            $error("tb: lane %0d still expects %0d outputs of segment %0d at reset", lane,
                   expected[lane].size(), segment);
            errors++;
          end
        end
        rst_ni <= 1'b0;
        in_reset <= 1'b1;
        reset_left <= RESET_CYCLES;
        while (update_ptr < updates.size() && updates[update_ptr].segment == segment) update_ptr++;
        segment  <= segment + 1;
        accepted <= 0;
        gap_left <= (segment + 1 < seg_total) ? sample_gap[seg_first[segment+1]] : 0;
        if (segment + 1 >= seg_total) done <= 1'b1;
      end
    end

    // Stream
    s_axis_tvalid <= 1'b0;
    if (segment < seg_total) begin
      if (accepted < seg_count[segment]) begin
        if (gap_left > 0 && !in_reset) begin
          gap_left <= gap_left - 1;
        end else begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata <= {
            4'd0, sample_q[seg_first[segment]+accepted], 4'd0, sample_i[seg_first[segment]+accepted]
          };
        end
      end else if (seg_cut[segment] >= 0) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= $urandom;
      end
    end
  end

  // Run
  initial begin
    if (!$value$plusargs("CASE=%s", case_dir)) $fatal(1, "give +CASE=folder");
    load_case();
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    trk_update_valid = 1'b0;
    acq_update_valid = 1'b0;
    trk_update = '0;
    acq_update = '0;
    gap_left = seg_lead[0] + sample_gap[0];
    reset_left = RESET_CYCLES;

    // Bound the run, then wait for the last segment to be taken and delivered
    fork
      begin
        longint budget;
        budget = 20000;
        foreach (sample_gap[n]) budget += sample_gap[n] + 2 * CYCLES_PER_SAMPLE;
        foreach (seg_lead[n]) budget += seg_lead[n];
        repeat (budget) @(negedge clk_i);
        $error("tb: time-out after %0d cycles", budget);
        $display("0 passed, 1 failed");
        $finish;
      end
    join_none
    wait (segment == seg_total - 1 && !in_reset && accepted == seg_count[segment]);
    $display("tb: stream done at sample count %0d", sample_count);
    repeat (DRAIN_CYCLES) @(negedge clk_i);
    if (slot_settled == '0) $display("tb: no slot settled at the end");

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (expected[lane].size() != 0) begin
        $error("tb: lane %0d: %0d expected outputs never came", lane, expected[lane].size());
        errors++;
      end
    end
    $display(
        "tb: checked %0d + %0d outputs, %0d settled, %0d stall cycles, %0d empty frames, %0d errors",
        checked[0], checked[1], settled_seen, stall_cycles, idle_frames, errors);
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $error("tb: channelizer test failed");
      $display("0 passed, 1 failed");
    end
    $finish;
  end

  // Progress
  always @(posedge clk_i) begin
    if (frame_valid && frame_time[11:0] == 12'd0 && frame_time != 0) begin
      $display("tb: segment %0d at sample %0d, %0d + %0d outputs checked", segment, frame_time,
               checked[0], checked[1]);
    end
  end

endmodule
