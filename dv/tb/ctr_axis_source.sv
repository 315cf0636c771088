// Sample stream source

`include "ctr_assert.svh"

module ctr_axis_source
  import ctr_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        tvalid_o,
    input  logic        tready_i,
    output logic [31:0] tdata_o,
    output logic        pps_o
);

  localparam int unsigned PPS_CYCLES = 8;

  // Cycle count read right after a rising edge is the number of earlier edges
  longint unsigned        cycle;
  longint unsigned        accepted;
  longint unsigned        held_off;
  longint unsigned        next_offer;
  longint unsigned        pps_rise_cycle;
  longint unsigned        pps_rise_accepted;
  logic            [31:0] samples           [$];
  logic            [31:0] noise_state;
  bit                     stop_request;
  bit                     running;
  int unsigned            passed;
  int unsigned            failed;

  initial begin
    cycle = 0;
    next_offer = 0;
    pps_rise_cycle = 0;
    pps_rise_accepted = 0;
    noise_state = 32'h2545_F491;
    stop_request = 1'b0;
    running = 1'b0;
    passed = 0;
    failed = 0;
    tvalid_o = 1'b0;
    tdata_o = '0;
    pps_o = 1'b0;
  end

  // Count edges, transfers and held-off cycles
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted <= 0;
      held_off <= 0;
    end else begin
      if (tvalid_o && tready_i) accepted <= accepted + 1;
      if (tvalid_o && !tready_i) held_off <= held_off + 1;
    end
  end

  // Restart pacing after a reset
  always @(negedge rst_ni) begin
    next_offer = 0;
  end

  // Seed the noise generator
  function automatic void seed_noise(input logic [31:0] seed);
    noise_state = (seed == 0) ? 32'h2545_F491 : seed;
  endfunction

  // Draw one noise sample, I and Q within +-256
  function automatic logic [31:0] noise_sample();
    logic [31:0] state;
    logic [11:0] in_phase;
    logic [11:0] quadrature;
    state = noise_state;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    noise_state = state;
    in_phase = 12'($signed(state[11:0]) >>> 3);
    quadrature = 12'($signed(state[27:16]) >>> 3);
    return {4'b0, quadrature, 4'b0, in_phase};
  endfunction

  // Load a sample file of one hex word a line
  task automatic load(input string path);
    int file;
    int status;
    logic [31:0] word;
    string line;
    samples.delete();
    file = $fopen(path, "r");
    if (file == 0) begin
      failed++;
      $error("source: cannot open %s", path);
      return;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      status = $sscanf(line, "%h", word);
      if (status == 1) samples.push_back(word);
    end
    $fclose(file);
    $display("source: %0d samples from %s", samples.size(), path);
  endtask

  // Raise PPS for eight cycles, the given number of edges from now
  task automatic pulse_pps(input int unsigned delay);
    repeat (delay) @(posedge clk_i);
    pps_o <= 1'b1;
    pps_rise_cycle = cycle;
    pps_rise_accepted = accepted;
    repeat (PPS_CYCLES) @(posedge clk_i);
    pps_o <= 1'b0;
  endtask

  // Offer one sample 16 cycles after the previous offer, and wait for its transfer
  task automatic send(input logic [31:0] data, input int pps_cycle = -1);
    @(posedge clk_i);
    while (cycle < next_offer) @(posedge clk_i);
    next_offer = cycle + longint'(CYCLES_PER_SAMPLE);
    tvalid_o <= 1'b1;
    tdata_o  <= data;

    // Start PPS within this sample
    if (pps_cycle >= 0) begin
      fork
        pulse_pps(pps_cycle);
      join_none
    end

    // Hold until ready
    do begin
      @(negedge clk_i);
    end while (tready_i !== 1'b1 && rst_ni);
    @(posedge clk_i);
    tvalid_o <= 1'b0;
  endtask

  // Hold the stream for extra cycles before the next sample
  task automatic gap(input int unsigned cycles);
    next_offer += longint'(cycles);
  endtask

  // Play noise at the nominal rate until the count or a stop
  task automatic stream_noise(input longint unsigned count = 0);
    longint unsigned sent;
    running = 1'b1;
    stop_request = 1'b0;
    sent = 0;
    while (!stop_request && (count == 0 || sent < count)) begin
      send(noise_sample());
      sent++;
    end
    running = 1'b0;
  endtask

  // Offer noise on every cycle until a stop, so the ingest FIFO fills
  task automatic flood();
    running = 1'b1;
    stop_request = 1'b0;
    @(posedge clk_i);
    tvalid_o <= 1'b1;
    tdata_o  <= noise_sample();
    forever begin
      @(negedge clk_i);
      if (!rst_ni) begin
        @(posedge clk_i);
        if (stop_request) break;
      end else if (tready_i === 1'b1) begin
        @(posedge clk_i);
        if (stop_request) break;
        tdata_o <= noise_sample();
      end else begin
        @(posedge clk_i);
      end
    end
    tvalid_o <= 1'b0;
    next_offer = cycle + longint'(CYCLES_PER_SAMPLE);
    running = 1'b0;
  endtask

  // Stop a background stream at its next sample
  task automatic stop();
    stop_request = 1'b1;
    while (running) @(posedge clk_i);
    stop_request = 1'b0;
  endtask

  // Stream rules
  `CTR_ASSERT_HANDSHAKE(axis, tvalid_o, tready_i, tdata_o)
  `CTR_ASSERT_KNOWN(axis_ready_known, tready_i)

endmodule
