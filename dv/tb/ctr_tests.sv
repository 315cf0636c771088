// Directed tests, included in ctr_tb

// Channel settings of the directed tests
localparam int unsigned TEST_PREAMBLE_LEN = 32;
localparam int unsigned TEST_DECIM = 64;
localparam int unsigned TEST_OFFSETS = 16;
localparam logic [31:0] TEST_PREAMBLE = 32'h1ACF_FC1D;
localparam longint unsigned START_LEAD = 12288;
localparam longint unsigned STOP_MARGIN = 1024;
localparam int unsigned DRAIN_CYCLES = 100_000;
localparam int unsigned POLL_CYCLES = 256;

// Lock threshold that noise never reaches (127 dB-Hz in 8.8)
localparam int unsigned UNREACHABLE_CN0 = 32'h7F00;

localparam apb_data_t RING_BASE_STEP = 32'h0010_0000;

// Ring of a client in the directed tests
function automatic logic [AXI_ADDR_W-1:0] test_ring_base(input int unsigned client);
  return AXI_ADDR_W'(40'h10_0000_0000) + AXI_ADDR_W'(RING_BASE_STEP) * client;
endfunction

task automatic configure_ring(input int unsigned client, input int unsigned size_log2);
  logic [AXI_ADDR_W-1:0] base;
  base = test_ring_base(client);
  u_apb.write(ring_base_lo_addr(client), base[31:0], PROT_PRIV);
  u_apb.write(ring_base_hi_addr(client), apb_data_t'(base[AXI_ADDR_W-1:32]), PROT_PRIV);
  u_apb.write(ring_size_addr(client), size_log2, PROT_PRIV);
  u_apb.write(client_addr(client, RING_CTRL), 32'd1);
endtask

// Warm-start a channel on the noise stream, first window at start
task automatic configure_channel(input int unsigned channel, input int unsigned client,
                                 input longint unsigned start, input int unsigned misses,
                                 input bit warm = 1'b1, input int unsigned bursts = 1);
  u_apb.write(owner_addr(channel), client, PROT_PRIV);
  u_apb.write(chan_addr(client, channel, CHAN_PREAMBLE_LO), TEST_PREAMBLE);
  u_apb.write(chan_addr(client, channel, CHAN_PREAMBLE_HI), 32'h0);
  u_apb.write(chan_addr(client, channel, CHAN_FORMAT), format_word(
              TEST_PREAMBLE_LEN, TEST_DECIM, TEST_OFFSETS));
  u_apb.write(chan_addr(client, channel, CHAN_PERIOD), period);
  u_apb.write(chan_addr(client, channel, CHAN_START_LO), start[31:0]);
  u_apb.write(chan_addr(client, channel, CHAN_START_HI), apb_data_t'(start[47:32]));
  u_apb.write(chan_addr(client, channel, CHAN_CENTRE_FREQ), 32'h0);
  u_apb.write(chan_addr(client, channel, CHAN_CENTRE_RATE), 32'h0);
  u_apb.write(chan_addr(client, channel, CHAN_ACQ), acq_word(bursts, 1, 0, 1, 3));
  u_apb.write(chan_addr(client, channel, CHAN_CFAR_THRESHOLD), 32'hFFFF);
  u_apb.write(chan_addr(client, channel, CHAN_LOCK), lock_word(UNREACHABLE_CN0, misses));
  u_apb.write(chan_addr(client, channel, CHAN_GAIN_TIME), 32'h0100);
  u_apb.write(chan_addr(client, channel, CHAN_GAIN_FREQ), 32'h0100);
  u_apb.write(chan_addr(client, channel, CHAN_GAIN_RATE), 32'h0100);
  u_apb.write(chan_addr(client, channel, CHAN_CTRL), {30'b0, warm, 1'b1});
endtask

// Stream control
task automatic start_stream();
  fork
    u_source.stream_noise(0);
  join_none
  @(posedge clk_i);
endtask

task automatic wait_for_sample(input longint unsigned target);
  while (u_source.accepted < target) @(posedge clk_i);
endtask

// Stream up to the sample before the next window and let the records drain
task automatic run_windows(input longint unsigned start, input int unsigned windows);
  longint unsigned target;
  target = start + longint'(windows) * period - STOP_MARGIN;
  note($sformatf("streaming to sample %0d (%0d windows from %0d)", target, windows, start));
  while (u_source.accepted < target) begin
    repeat (CYCLES_PER_SAMPLE * 4096) begin
      @(posedge clk_i);
      if (u_source.accepted >= target) break;
    end
    note($sformatf(
         "sample %0d, records %0d %0d %0d %0d",
         u_source.accepted,
         u_scoreboard.okay_count[0],
         u_scoreboard.okay_count[1],
         u_scoreboard.okay_count[2],
         u_scoreboard.okay_count[3]
         ));
  end
  u_source.stop();
  note("stream stopped, draining");
  repeat (DRAIN_CYCLES) @(posedge clk_i);
endtask

task automatic read_value(input apb_addr_t addr, output apb_data_t data,
                          input logic [2:0] prot = PROT_USER);
  u_apb.read(addr, data, prot);
endtask

// Read HEAD and DROP_COUNT and run the structural end checks
task automatic ring_counts(input int unsigned client, output apb_data_t head,
                           output apb_data_t drops);
  read_value(client_addr(client, RING_HEAD), head);
  read_value(client_addr(client, DROP_COUNT), drops);
  note($sformatf(
       "client %0d: HEAD %0d DROP_COUNT %0d, %0d records seen",
       client,
       head,
       drops,
       u_scoreboard.okay_count[client]
       ));
  u_scoreboard.final_counts(client, head, drops);
endtask

// Wait until a channel has left processing
task automatic wait_channel_idle(input int unsigned client, input int unsigned channel,
                                 input longint unsigned limit);
  apb_data_t status;
  longint unsigned waited;
  waited = 0;
  forever begin
    read_value(chan_addr(client, channel, CHAN_STATUS), status);
    if (!status[CHAN_BUSY] || waited >= limit) break;
    repeat (POLL_CYCLES) @(posedge clk_i);
    waited += longint'(POLL_CYCLES);
  end
  check(!status[CHAN_BUSY], $sformatf("channel %0d still busy after %0d cycles", channel, waited));
endtask

// Register reset values
task automatic test_regs_reset();
  note("management page");
  u_apb.read_expect(MGMT_ID, BLOCK_ID, '1, PROT_PRIV);
  u_apb.read_expect(MGMT_FEATURES, features_word(COMBINE_EN, CARRIER_PHASE_EN), '1, PROT_PRIV);
  u_apb.read_expect(MGMT_CARRIER_FREQ, CARRIER_FREQ_RESET, '1, PROT_PRIV);
  u_apb.read_expect(MGMT_INPUT_STATUS, 32'h0, '1, PROT_PRIV);
  u_apb.read_expect(MGMT_IRQ_STATUS, 32'h0, '1, PROT_PRIV);
  u_apb.read_expect(MGMT_IRQ_ENABLE, 32'h0, '1, PROT_PRIV);
  u_apb.read_expect(MGMT_SAMPLE_COUNT_LO, 32'h0, '1, PROT_PRIV);
  u_apb.read_expect(MGMT_SAMPLE_COUNT_HI, 32'h0, '1, PROT_PRIV);
  u_apb.read_expect(MGMT_PPS_LO, 32'h0, '1, PROT_PRIV);
  u_apb.read_expect(MGMT_PPS_HI, 32'h0, '1, PROT_PRIV);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    u_apb.read_expect(weight_addr(c), 32'd1, '1, PROT_PRIV);
    u_apb.read_expect(buf_quota_addr(c), 32'd16, '1, PROT_PRIV);
    u_apb.read_expect(slot_quota_addr(c), 32'd2, '1, PROT_PRIV);
    u_apb.read_expect(buf_in_use_addr(c), 32'd0, '1, PROT_PRIV);
    u_apb.read_expect(ring_base_lo_addr(c), 32'h0, '1, PROT_PRIV);
    u_apb.read_expect(ring_base_hi_addr(c), 32'h0, '1, PROT_PRIV);
    u_apb.read_expect(ring_size_addr(c), RING_SIZE_LOG2_MIN, '1, PROT_PRIV);
    u_apb.read_expect(ring_state_addr(c), 32'h1, '1, PROT_PRIV);
  end
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    u_apb.read_expect(owner_addr(n), 32'h0, '1, PROT_PRIV);
  end

  note("client pages");
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    u_apb.read_expect(client_addr(c, RING_HEAD), 32'h0);
    u_apb.read_expect(client_addr(c, RING_TAIL), 32'h0);
    u_apb.read_expect(client_addr(c, RING_CTRL), 32'h0);
    u_apb.read_expect(client_addr(c, RING_STATUS), 32'h1 << RING_IDLE);
    u_apb.read_expect(client_addr(c, CLIENT_IRQ_STATUS), 32'h0);
    u_apb.read_expect(client_addr(c, CLIENT_IRQ_ENABLE), 32'h0);
    u_apb.read_expect(client_addr(c, CLIENT_IRQ_THRESHOLD), 32'h1);
    u_apb.read_expect(client_addr(c, CLIENT_IRQ_TIMEOUT), 32'h0);
    u_apb.read_expect(client_addr(c, DROP_COUNT), 32'h0);
    u_apb.read_expect(client_addr(c, ERROR_COUNT), 32'h0);
    u_apb.read_expect(client_addr(c, OFFER_SKIPS), 32'h0);
    u_apb.read_expect(client_addr(c, ACQ_STATUS), 32'h0);
    u_apb.read_expect(client_addr(c, ACQ_HANDOFF_SEQ), 32'h0);
    for (int k = 0; k < MAX_PEAKS; k++) begin
      u_apb.read_expect(client_addr(c, apb_addr_t'(32'(PEAK_POS) + 8 * k)), 32'h0);
      u_apb.read_expect(client_addr(c, apb_addr_t'(32'(PEAK_VALUE) + 8 * k)), 32'h0);
    end
    u_apb.read_expect(client_addr(c, SET_CMD), 32'h0);
    u_apb.read_expect(client_addr(c, SET_RATE), 32'h0);
    u_apb.read_expect(client_addr(c, SET_RESULT), 32'h0);
    for (int s = 0; s < NUM_SETS; s++) begin
      u_apb.read_expect(client_addr(c, apb_addr_t'(32'(SET_STATUS) + 4 * s)), 32'h0);
    end
  end

  note("channel registers of client 0");
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    for (int offset = 0; offset < 'h40; offset += 4) begin
      u_apb.read_expect(chan_addr(0, n, apb_addr_t'(offset)), CHAN_RESET[offset/4]);
    end
  end
endtask

// Privilege, fences, unmapped addresses, strobes, read-only and range rules
task automatic test_regs_access();
  apb_addr_t unmapped_mgmt[$];
  apb_addr_t unmapped_client[$];
  apb_addr_t read_only_mgmt[$];
  apb_addr_t read_only_client[$];
  apb_data_t neighbour_before[2];
  apb_data_t strobe_before;

  note("management page needs PPROT[0]");
  u_apb.read_error(MGMT_ID, PROT_USER);
  u_apb.read_error(MGMT_CARRIER_FREQ, 3'b010);
  u_apb.read_error(MGMT_CARRIER_FREQ, 3'b110);
  u_apb.write_error(MGMT_CARRIER_FREQ, CARRIER_FREQ_MIN, PROT_USER);
  u_apb.write_error(owner_addr(3), 32'd1, 3'b100);
  u_apb.write_error(ring_base_lo_addr(0), 32'h1000, PROT_USER);
  u_apb.read_expect(MGMT_CARRIER_FREQ, CARRIER_FREQ_RESET, '1, PROT_PRIV);
  u_apb.read_expect(owner_addr(3), 32'd0, '1, PROT_PRIV);
  u_apb.read_expect(ring_base_lo_addr(0), 32'h0, '1, PROT_PRIV);
  u_apb.read_expect(MGMT_ID, BLOCK_ID, '1, 3'b111);

  note("channel windows are fenced by ownership");
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    u_apb.read_expect(chan_addr(0, n, CHAN_CTRL), 32'h0);
    u_apb.read_error(chan_addr(1 + n % 3, n, CHAN_CTRL));
  end
  read_value(chan_addr(0, 4, CHAN_PERIOD), neighbour_before[0]);
  read_value(chan_addr(0, 6, CHAN_PERIOD), neighbour_before[1]);
  u_apb.write(chan_addr(0, 5, CHAN_PERIOD), 32'd33000);
  u_apb.read_expect(chan_addr(0, 5, CHAN_PERIOD), 32'd33000);
  u_apb.write_error(chan_addr(1, 5, CHAN_PERIOD), 32'd40000);
  u_apb.read_expect(chan_addr(0, 5, CHAN_PERIOD), 32'd33000);
  u_apb.write(owner_addr(5), 32'd1, PROT_PRIV);
  u_apb.read_expect(owner_addr(5), 32'd1, '1, PROT_PRIV);
  u_apb.read_error(chan_addr(0, 5, CHAN_PERIOD));
  u_apb.write_error(chan_addr(0, 5, CHAN_PERIOD), 32'd50000);
  u_apb.write(chan_addr(1, 5, CHAN_PERIOD), 32'd40000);
  u_apb.read_expect(chan_addr(1, 5, CHAN_PERIOD), 32'd40000);
  u_apb.read_error(chan_addr(3, 5, CHAN_PERIOD));
  u_apb.read_expect(chan_addr(0, 4, CHAN_PERIOD), neighbour_before[0]);
  u_apb.read_expect(chan_addr(0, 6, CHAN_PERIOD), neighbour_before[1]);
  u_apb.write(owner_addr(23), 32'd3, PROT_PRIV);
  u_apb.read_expect(chan_addr(3, 23, CHAN_CTRL), 32'h0);
  u_apb.read_error(chan_addr(0, 23, CHAN_CTRL));
  u_apb.write(owner_addr(5), 32'd0, PROT_PRIV);
  u_apb.write(owner_addr(23), 32'd0, PROT_PRIV);

  note("unmapped addresses");
  unmapped_mgmt = '{
      16'h028,
      16'h03C,
      16'h080,
      16'h0FC,
      16'h140,
      16'h1FC,
      16'h260,
      16'h800,
      16'hFFC
  };
  unmapped_client = '{
      16'h02C,
      16'h03C,
      16'h048,
      16'h05C,
      16'h0A0,
      16'h0FC,
      16'h10C,
      16'h120,
      16'h3FC,
      16'hA00,
      16'hA40,
      16'hFFC
  };
  foreach (unmapped_mgmt[k]) begin
    u_apb.read_error(unmapped_mgmt[k], PROT_PRIV);
    u_apb.write_error(unmapped_mgmt[k], 32'h1, PROT_PRIV);
  end
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    foreach (unmapped_client[k]) begin
      u_apb.read_error(client_addr(c, unmapped_client[k]));
      u_apb.write_error(client_addr(c, unmapped_client[k]), 32'h1);
    end
  end
  u_apb.read_error(16'h5000, PROT_PRIV);
  u_apb.read_error(16'h5000, PROT_USER);
  u_apb.write_error(16'h5000, 32'h1, PROT_PRIV);
  u_apb.read_error(16'h6404, PROT_USER);
  u_apb.read_error(16'h8000, PROT_PRIV);
  u_apb.write_error(16'hFFFC, 32'h1, PROT_USER);

  note("partial strobes");
  read_value(chan_addr(0, 7, CHAN_PERIOD), strobe_before);
  u_apb.write_error(MGMT_IRQ_ENABLE, 32'h3, PROT_PRIV, 4'b0001);
  u_apb.write_error(MGMT_CARRIER_FREQ, CARRIER_FREQ_MIN, PROT_PRIV, 4'b0111);
  u_apb.write_error(client_addr(2, CLIENT_IRQ_ENABLE), 32'h3F, PROT_USER, 4'b1110);
  u_apb.write_error(chan_addr(0, 7, CHAN_PERIOD), 32'h1234_5678, PROT_USER, 4'b0011);
  u_apb.write_error(chan_addr(0, 7, CHAN_PERIOD), 32'h1234_5678, PROT_USER, 4'b0000);
  u_apb.read_expect(MGMT_IRQ_ENABLE, 32'h0, '1, PROT_PRIV);
  u_apb.read_expect(MGMT_CARRIER_FREQ, CARRIER_FREQ_RESET, '1, PROT_PRIV);
  u_apb.read_expect(client_addr(2, CLIENT_IRQ_ENABLE), 32'h0);
  u_apb.read_expect(chan_addr(0, 7, CHAN_PERIOD), strobe_before);

  note("writes to read-only registers");
  read_only_mgmt = '{
      MGMT_ID,
      MGMT_FEATURES,
      MGMT_SAMPLE_COUNT_LO,
      MGMT_SAMPLE_COUNT_HI,
      MGMT_PPS_LO,
      MGMT_PPS_HI,
      buf_in_use_addr(0),
      buf_in_use_addr(3),
      ring_state_addr(0),
      ring_state_addr(2)
  };
  read_only_client = '{
      RING_HEAD,
      RING_STATUS,
      DROP_COUNT,
      ERROR_COUNT,
      OFFER_SKIPS,
      ACQ_STATUS,
      ACQ_HANDOFF_SEQ,
      PEAK_POS,
      apb_addr_t'(32'(PEAK_VALUE) + 8 * 7),
      SET_RESULT,
      SET_STATUS,
      apb_addr_t'(32'(SET_STATUS) + 4 * 3),
      apb_addr_t'(32'h400 + 32'(CHAN_STATUS)),
      apb_addr_t'(32'h400 + 32'h40 * 23 + 32'(CHAN_STATUS))
  };
  foreach (read_only_mgmt[k]) u_apb.write_error(read_only_mgmt[k], 32'h5A5A_5A5A, PROT_PRIV);
  foreach (read_only_client[k]) u_apb.write_error(client_addr(1, read_only_client[k]), 32'h1);
  u_apb.read_expect(MGMT_ID, BLOCK_ID, '1, PROT_PRIV);
  u_apb.read_expect(MGMT_FEATURES, features_word(COMBINE_EN, CARRIER_PHASE_EN), '1, PROT_PRIV);
  u_apb.read_expect(client_addr(1, RING_HEAD), 32'h0);
  u_apb.read_expect(client_addr(1, OFFER_SKIPS), 32'h0);

  note("values out of range");
  u_apb.write_error(MGMT_CARRIER_FREQ, CARRIER_FREQ_MIN - 1, PROT_PRIV);
  u_apb.write_error(MGMT_CARRIER_FREQ, CARRIER_FREQ_MAX + 1, PROT_PRIV);
  u_apb.write_error(MGMT_CARRIER_FREQ, 32'h0, PROT_PRIV);
  u_apb.read_expect(MGMT_CARRIER_FREQ, CARRIER_FREQ_RESET, '1, PROT_PRIV);
  u_apb.write(MGMT_CARRIER_FREQ, CARRIER_FREQ_MIN, PROT_PRIV);
  u_apb.read_expect(MGMT_CARRIER_FREQ, CARRIER_FREQ_MIN, '1, PROT_PRIV);
  u_apb.write(MGMT_CARRIER_FREQ, CARRIER_FREQ_MAX, PROT_PRIV);
  u_apb.read_expect(MGMT_CARRIER_FREQ, CARRIER_FREQ_MAX, '1, PROT_PRIV);
  u_apb.write(MGMT_CARRIER_FREQ, CARRIER_FREQ_RESET, PROT_PRIV);
  u_apb.write_error(weight_addr(1), 32'd0, PROT_PRIV);
  u_apb.write_error(weight_addr(1), 32'd9, PROT_PRIV);
  u_apb.write(weight_addr(1), 32'd8, PROT_PRIV);
  u_apb.read_expect(weight_addr(1), 32'd8, '1, PROT_PRIV);
  u_apb.write(weight_addr(1), 32'd1, PROT_PRIV);
  u_apb.write_error(ring_size_addr(2), 32'd3, PROT_PRIV);
  u_apb.write_error(ring_size_addr(2), 32'd17, PROT_PRIV);
  u_apb.write(ring_size_addr(2), 32'd16, PROT_PRIV);
  u_apb.read_expect(ring_size_addr(2), 32'd16, '1, PROT_PRIV);
  u_apb.write(ring_size_addr(2), 32'd4, PROT_PRIV);
  u_apb.write(ring_base_lo_addr(2), 32'h1234_567F, PROT_PRIV);
  u_apb.read_expect(ring_base_lo_addr(2), 32'h1234_5660, '1, PROT_PRIV);
  u_apb.write(ring_base_hi_addr(2), 32'h0000_00AB, PROT_PRIV);
  u_apb.read_expect(ring_base_hi_addr(2), 32'h0000_00AB, 32'hFF, PROT_PRIV);
  u_apb.write(ring_base_lo_addr(2), 32'h0, PROT_PRIV);
  u_apb.write(ring_base_hi_addr(2), 32'h0, PROT_PRIV);
  u_apb.write_error(client_addr(0, CLIENT_IRQ_THRESHOLD), 32'd0);
  u_apb.write_error(client_addr(0, CLIENT_IRQ_THRESHOLD), 32'd17);
  u_apb.write(client_addr(0, CLIENT_IRQ_THRESHOLD), 32'd16);
  u_apb.read_expect(client_addr(0, CLIENT_IRQ_THRESHOLD), 32'd16);
  u_apb.write(client_addr(0, CLIENT_IRQ_THRESHOLD), 32'd1);
  u_apb.write_error(client_addr(0, RING_TAIL), 32'd1);
  u_apb.write_error(client_addr(0, RING_TAIL), 32'hFFFF_FFFF);
  u_apb.write(client_addr(0, RING_TAIL), 32'd0);
  u_apb.read_expect(client_addr(0, RING_TAIL), 32'd0);

  note("channel values out of range");
  u_apb.write(chan_addr(0, 9, CHAN_FORMAT), format_word(32, 64, 16));
  u_apb.write_error(chan_addr(0, 9, CHAN_FORMAT), format_word(31, 64, 16));
  u_apb.write_error(chan_addr(0, 9, CHAN_FORMAT), format_word(65, 64, 16));
  u_apb.write_error(chan_addr(0, 9, CHAN_FORMAT), format_word(32, 63, 16));
  u_apb.write_error(chan_addr(0, 9, CHAN_FORMAT), format_word(32, 257, 16));
  u_apb.write_error(chan_addr(0, 9, CHAN_FORMAT), format_word(32, 64, 2));
  u_apb.write_error(chan_addr(0, 9, CHAN_FORMAT), format_word(32, 64, 65));
  u_apb.read_expect(chan_addr(0, 9, CHAN_FORMAT), format_word(32, 64, 16));
  u_apb.write(chan_addr(0, 9, CHAN_FORMAT), format_word(64, 256, 64));
  u_apb.read_expect(chan_addr(0, 9, CHAN_FORMAT), format_word(64, 256, 64));
  u_apb.write(chan_addr(0, 9, CHAN_FORMAT), format_word(32, 64, MIN_OFFSETS));
  u_apb.read_expect(chan_addr(0, 9, CHAN_FORMAT), format_word(32, 64, MIN_OFFSETS));
  u_apb.write(chan_addr(0, 9, CHAN_LOCK), lock_word(32'h2800, 15));
  u_apb.write_error(chan_addr(0, 9, CHAN_LOCK), lock_word(32'h2800, 0));
  u_apb.read_expect(chan_addr(0, 9, CHAN_LOCK), lock_word(32'h2800, 15));
  u_apb.write(chan_addr(0, 9, CHAN_ACQ), acq_word(1, 17, 4, 2, 3));
  u_apb.write_error(chan_addr(0, 9, CHAN_ACQ), acq_word(0, 1, 0, 2, 3));
  u_apb.write_error(chan_addr(0, 9, CHAN_ACQ), acq_word(5, 1, 0, 2, 3));
  u_apb.write_error(chan_addr(0, 9, CHAN_ACQ), acq_word(1, 0, 0, 2, 3));
  u_apb.write_error(chan_addr(0, 9, CHAN_ACQ), acq_word(1, 18, 0, 2, 3));
  u_apb.write_error(chan_addr(0, 9, CHAN_ACQ), acq_word(1, 1, 5, 2, 3));
  if (COMBINE_EN) begin
    u_apb.write(chan_addr(0, 9, CHAN_ACQ), acq_word(4, 17, 4, 2, 3));
    u_apb.read_expect(chan_addr(0, 9, CHAN_ACQ), acq_word(4, 17, 4, 2, 3));
  end else begin
    u_apb.write_error(chan_addr(0, 9, CHAN_ACQ), acq_word(2, 1, 0, 2, 3));
    u_apb.read_expect(chan_addr(0, 9, CHAN_ACQ), acq_word(1, 17, 4, 2, 3));
  end
endtask

// Quota, weight and owner write rules
task automatic test_quota_owner();
  longint unsigned start;

  note("buffer quotas sum to at most 64");
  u_apb.write_error(buf_quota_addr(0), 32'd17, PROT_PRIV);
  u_apb.write_error(buf_quota_addr(0), 32'd65, PROT_PRIV);
  u_apb.write(buf_quota_addr(1), 32'd12, PROT_PRIV);
  u_apb.write(buf_quota_addr(0), 32'd20, PROT_PRIV);
  u_apb.write_error(buf_quota_addr(0), 32'd21, PROT_PRIV);
  u_apb.read_expect(buf_quota_addr(0), 32'd20, '1, PROT_PRIV);
  u_apb.write(buf_quota_addr(0), 32'd0, PROT_PRIV);
  u_apb.write(buf_quota_addr(1), 32'd32, PROT_PRIV);
  u_apb.read_expect(buf_quota_addr(1), 32'd32, '1, PROT_PRIV);
  u_apb.write(buf_quota_addr(1), 32'd16, PROT_PRIV);

  note("a non-zero buffer quota is at least 4 with the ramp combine");
  if (COMBINE_EN) begin
    u_apb.write_error(buf_quota_addr(0), 32'd3, PROT_PRIV);
    u_apb.write_error(buf_quota_addr(0), 32'd1, PROT_PRIV);
    u_apb.read_expect(buf_quota_addr(0), 32'd0, '1, PROT_PRIV);
  end else begin
    u_apb.write(buf_quota_addr(0), 32'd3, PROT_PRIV);
    u_apb.write(buf_quota_addr(0), 32'd1, PROT_PRIV);
    u_apb.read_expect(buf_quota_addr(0), 32'd1, '1, PROT_PRIV);
  end
  u_apb.write(buf_quota_addr(0), 32'd4, PROT_PRIV);
  u_apb.read_expect(buf_quota_addr(0), 32'd4, '1, PROT_PRIV);
  u_apb.write(buf_quota_addr(0), 32'd16, PROT_PRIV);

  note("slot quotas sum to at most 8");
  u_apb.write_error(slot_quota_addr(0), 32'd3, PROT_PRIV);
  u_apb.write_error(slot_quota_addr(0), 32'd9, PROT_PRIV);
  u_apb.write(slot_quota_addr(1), 32'd1, PROT_PRIV);
  u_apb.write(slot_quota_addr(0), 32'd3, PROT_PRIV);
  u_apb.read_expect(slot_quota_addr(0), 32'd3, '1, PROT_PRIV);
  u_apb.write(slot_quota_addr(2), 32'd0, PROT_PRIV);
  u_apb.write(slot_quota_addr(3), 32'd0, PROT_PRIV);
  u_apb.write(slot_quota_addr(0), 32'd7, PROT_PRIV);
  u_apb.write_error(slot_quota_addr(1), 32'd2, PROT_PRIV);
  u_apb.write(slot_quota_addr(0), 32'd2, PROT_PRIV);
  u_apb.write(slot_quota_addr(1), 32'd2, PROT_PRIV);
  u_apb.write(slot_quota_addr(2), 32'd2, PROT_PRIV);
  u_apb.write(slot_quota_addr(3), 32'd2, PROT_PRIV);

  note("weights 1 to 8");
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    u_apb.write_error(weight_addr(c), 32'd0, PROT_PRIV);
    u_apb.write(weight_addr(c), 32'(8 - c), PROT_PRIV);
    u_apb.read_expect(weight_addr(c), 32'(8 - c), '1, PROT_PRIV);
  end

  note("owner changes only while the channel is disabled and idle");
  configure_ring(0, 6);
  start = u_source.accepted + START_LEAD;
  configure_channel(2, 0, start, 3);
  start_stream();
  u_apb.write_error(owner_addr(2), 32'd1, PROT_PRIV);
  u_apb.read_expect(owner_addr(2), 32'd0, '1, PROT_PRIV);
  u_apb.read_expect(chan_addr(0, 2, CHAN_CTRL), 32'h3, 32'h1);
  wait_for_sample(start + TEST_PREAMBLE_LEN * 4 * TEST_DECIM / 2);
  u_apb.write_error(owner_addr(2), 32'd1, PROT_PRIV);
  u_apb.write(chan_addr(0, 2, CHAN_CTRL), 32'h0);
  wait_channel_idle(0, 2, 64'd4_000_000);
  u_apb.write(owner_addr(2), 32'd1, PROT_PRIV);
  u_apb.read_expect(owner_addr(2), 32'd1, '1, PROT_PRIV);
  u_apb.read_error(chan_addr(0, 2, CHAN_CTRL));
  u_apb.read_expect(chan_addr(1, 2, CHAN_CTRL), 32'h0, 32'h1);
  u_source.stop();
endtask

// A quota below the buffers in use is refused
task automatic test_quota_in_use();
  longint unsigned start;
  longint unsigned limit;
  apb_data_t in_use;
  int unsigned bursts;

  bursts = COMBINE_EN ? 4 : 1;
  start  = u_source.accepted + START_LEAD;
  configure_ring(0, 6);
  configure_channel(0, 0, start, 3, 1'b0, bursts);
  start_stream();

  // Wait for a collection to reserve its buffers
  limit  = start + 2 * longint'(period);
  in_use = 0;
  while (in_use == 0 && u_source.accepted < limit) begin
    repeat (POLL_CYCLES) @(posedge clk_i);
    read_value(buf_in_use_addr(0), in_use, PROT_PRIV);
  end
  note($sformatf("client 0 holds %0d buffers at sample %0d", in_use, u_source.accepted));
  check(in_use == bursts, $sformatf(
        "BUF_IN_USE[0] %0d while collecting, %0d expected", in_use, bursts));
  if (in_use != 0) begin
    u_apb.write_error(buf_quota_addr(0), 32'd0, PROT_PRIV);
    u_apb.read_expect(buf_quota_addr(0), 32'd16, '1, PROT_PRIV);
    if (!COMBINE_EN) u_apb.write_error(buf_quota_addr(0), in_use - 1, PROT_PRIV);
    u_apb.write(buf_quota_addr(0), in_use, PROT_PRIV);
    u_apb.read_expect(buf_quota_addr(0), in_use, '1, PROT_PRIV);
    u_apb.write(buf_quota_addr(0), 32'd16, PROT_PRIV);
  end
  u_source.stop();
endtask

// Ring base and size change only while the ring is idle
task automatic test_ring_idle();
  longint unsigned start;
  int unsigned bursts_before;
  longint unsigned waited;
  apb_data_t state;
  apb_data_t head;
  apb_data_t drops;

  note("idle ring takes base and size");
  u_apb.read_expect(ring_state_addr(0), 32'h1, 32'h1, PROT_PRIV);
  configure_ring(0, 5);
  u_apb.read_expect(ring_state_addr(0), 32'h0, 32'h1, PROT_PRIV);
  u_apb.read_expect(client_addr(0, RING_STATUS), 32'h1, 32'h3);
  u_apb.write_error(ring_base_lo_addr(0), 32'h0200_0000, PROT_PRIV);
  u_apb.write_error(ring_base_hi_addr(0), 32'h0, PROT_PRIV);
  u_apb.write_error(ring_size_addr(0), 32'd6, PROT_PRIV);
  u_apb.read_expect(ring_size_addr(0), 32'd5, '1, PROT_PRIV);
  u_apb.write(client_addr(0, RING_CTRL), 32'h0);
  u_apb.read_expect(ring_state_addr(0), 32'h1, 32'h1, PROT_PRIV);
  u_apb.write(ring_size_addr(0), 32'd6, PROT_PRIV);

  note("ring with a burst outstanding is not idle");
  u_mem.set_latency(0, 20_000);
  u_apb.write(client_addr(0, RING_CTRL), 32'h1);
  start = u_source.accepted + START_LEAD;
  configure_channel(0, 0, start, 15);
  start_stream();
  while (u_mem.aw_count[0] == 0 && u_source.accepted < start + 2 * period) @(posedge clk_i);
  check(u_mem.aw_count[0] != 0, "no record burst within two periods");
  bursts_before = u_mem.b_count[0];
  u_apb.write(client_addr(0, RING_CTRL), 32'h0);
  u_apb.read_expect(ring_state_addr(0), 32'h0, 32'h1, PROT_PRIV);
  u_apb.write_error(ring_base_lo_addr(0), 32'h0300_0000, PROT_PRIV);
  u_apb.write_error(ring_size_addr(0), 32'd4, PROT_PRIV);
  waited = 0;
  do begin
    repeat (POLL_CYCLES) @(posedge clk_i);
    waited += longint'(POLL_CYCLES);
    read_value(ring_state_addr(0), state, PROT_PRIV);
  end while (!state[0] && waited < 100_000);
  check(u_mem.b_count[0] > bursts_before, "ring idle before its outstanding response");
  check(state[0], "ring not idle after its responses");
  u_apb.write(ring_base_lo_addr(0), 32'h0300_0000, PROT_PRIV);
  u_apb.write(ring_size_addr(0), 32'd4, PROT_PRIV);
  u_apb.write(chan_addr(0, 0, CHAN_CTRL), 32'h0);
  u_source.stop();
  ring_counts(0, head, drops);
endtask

`ifdef CTR_SAMPLE_COUNT_PATH
// Preset the sample counter for one cycle
task automatic preset_sample_time(input logic [TIME_W-1:0] value);
  @(posedge clk_i);
  force `CTR_SAMPLE_COUNT_PATH = value;
`ifdef CTR_SAMPLE_INDEX_PATH
  // The index of the next sample into the channelizer moves with the count
  force `CTR_SAMPLE_INDEX_PATH = value;
`endif
  @(posedge clk_i);
  release `CTR_SAMPLE_COUNT_PATH;
`ifdef CTR_SAMPLE_INDEX_PATH
  release `CTR_SAMPLE_INDEX_PATH;
`endif
endtask
`endif

// Sample counter read across a carry of its low word
task automatic test_sample_count_carry();
`ifdef CTR_SAMPLE_COUNT_PATH
  logic [TIME_W-1:0] preset;
  apb_data_t low;
  apb_data_t high;
  longint unsigned value;
  longint unsigned previous;

  note("preset the sample counter below the carry");
  preset = 48'h0000_FFFF_FFF0;
  preset_sample_time(preset);
  start_stream();
  previous = preset;
  repeat (400) begin
    u_apb.read(MGMT_SAMPLE_COUNT_LO, low, PROT_PRIV);
    u_apb.read(MGMT_SAMPLE_COUNT_HI, high, PROT_PRIV);
    value = {high[15:0], low};
    check(value >= previous && value <= previous + 2, $sformatf(
          "sample count %h after %h", value, previous));
    check(high[31:16] == 16'h0, $sformatf("SAMPLE_COUNT_HI %h has upper bits", high));
    previous = value;
  end
  check(previous > 48'h0001_0000_0000, $sformatf("count %h did not pass the carry", previous));
  u_source.stop();
`else
  check(1'b0, "sample counter carry needs CTR_SAMPLE_COUNT_PATH, the counter's hierarchical name");
`endif
endtask

// APB access and stream transfer in the first cycle after reset
task automatic test_first_cycle();
  apb_data_t data;
  bit accepted_first;

  note("write and transfer in the first cycle");
  reset_assert();
  repeat (RESET_CYCLES) @(posedge clk_i);
  fork
    reset_release();
    u_apb.write(MGMT_IRQ_ENABLE, 32'h1, PROT_PRIV);
    u_source.send(32'h0123_0456);
    begin
      @(posedge clk_i);
      @(negedge clk_i);
      accepted_first = (s_axis_tready === 1'b1);
    end
  join
  check(accepted_first, "TREADY low in the first cycle after reset");
  u_apb.read_expect(MGMT_IRQ_ENABLE, 32'h1, '1, PROT_PRIV);
  u_apb.read_expect(MGMT_SAMPLE_COUNT_LO, 32'd1, '1, PROT_PRIV);

  note("read in the first cycle");
  reset_assert();
  repeat (RESET_CYCLES) @(posedge clk_i);
  fork
    reset_release();
    u_apb.read_expect(MGMT_ID, BLOCK_ID, '1, PROT_PRIV);
  join
  u_apb.read_expect(MGMT_IRQ_ENABLE, 32'h0, '1, PROT_PRIV);

  note("client page write and refused access in the first cycle");
  reset_assert();
  repeat (RESET_CYCLES) @(posedge clk_i);
  fork
    reset_release();
    u_apb.write(client_addr(2, CLIENT_IRQ_ENABLE), 32'h21);
  join
  u_apb.read_expect(client_addr(2, CLIENT_IRQ_ENABLE), 32'h21);
  reset_assert();
  repeat (RESET_CYCLES) @(posedge clk_i);
  fork
    reset_release();
    u_apb.read_error(MGMT_ID, PROT_USER);
  join
  read_value(client_addr(2, CLIENT_IRQ_ENABLE), data);
  check(data == 32'h0, $sformatf("client IRQ_ENABLE %h after reset", data));
endtask

// Reset in mid-traffic, then records resume after re-configuration
task automatic test_reset_traffic();
  longint unsigned start;
  apb_data_t head;
  apb_data_t drops;

  note("two rings running, reset during an outstanding burst");
  for (int c = 0; c < 2; c++) configure_ring(c, 4);
  u_mem.set_latency(0, 5_000);
  start = u_source.accepted + START_LEAD;
  configure_channel(0, 0, start, 15);
  configure_channel(1, 1, start, 15);
  start_stream();
  while (u_mem.aw_count[0] == 0 && u_source.accepted < start + 2 * period) @(posedge clk_i);
  check(u_mem.aw_count[0] != 0, "no record burst within two periods");
  repeat (2) @(posedge clk_i);
  note($sformatf("reset with %0d bursts outstanding", u_mem.outstanding[0]));
  reset_assert();
  repeat (20) @(posedge clk_i);
  fork
    reset_release();
    u_apb.read_expect(MGMT_ID, BLOCK_ID, '1, PROT_PRIV);
  join
  u_source.stop();
  u_mem.clear_settings();
  u_scoreboard.clear_records();

  note("registers back at reset values");
  u_apb.read_expect(owner_addr(1), 32'd0, '1, PROT_PRIV);
  u_apb.read_expect(ring_size_addr(0), RING_SIZE_LOG2_MIN, '1, PROT_PRIV);
  u_apb.read_expect(ring_state_addr(0), 32'h1, '1, PROT_PRIV);
  u_apb.read_expect(client_addr(0, RING_HEAD), 32'h0);
  u_apb.read_expect(client_addr(0, DROP_COUNT), 32'h0);
  u_apb.read_expect(chan_addr(0, 0, CHAN_CTRL), 32'h0);
  u_apb.read_expect(MGMT_SAMPLE_COUNT_LO, 32'(u_source.accepted), '1, PROT_PRIV);

  note("re-configure and run three windows");
  for (int c = 0; c < 2; c++) configure_ring(c, 4);
  start = u_source.accepted + START_LEAD;
  configure_channel(0, 0, start, 15);
  configure_channel(1, 1, start, 15);
  start_stream();
  run_windows(start, 3);
  for (int c = 0; c < 2; c++) begin
    ring_counts(c, head, drops);
    check(head == 3 && drops == 0, $sformatf(
          "client %0d HEAD %0d DROP_COUNT %0d, 3 and 0 expected", c, head, drops));
    for (int k = 0; k < u_scoreboard.records[c].size(); k++) begin
      record_t record;
      record = unpack_record(u_scoreboard.records[c][k]);
      check(record.seq == k && u_scoreboard.record_index[c][k] == k, $sformatf(
            "client %0d record %0d: seq %0d in slot %0d",
            c,
            k,
            record.seq,
            u_scoreboard.record_index[c][k]
            ));
    end
  end
endtask

// Warm start on a stream without signal
task automatic test_warm_no_signal();
  localparam int unsigned MISSES = 2;
  localparam int unsigned WINDOWS = MISSES + 3;
  longint unsigned start;
  apb_data_t head;
  apb_data_t drops;
  apb_data_t data;
  record_t record;

  configure_ring(1, 4);
  start = u_source.accepted + START_LEAD;
  configure_channel(4, 1, start, MISSES);
  start_stream();
  run_windows(start, WINDOWS);

  ring_counts(1, head, drops);
  check(head == WINDOWS && drops == 0, $sformatf(
        "HEAD %0d DROP_COUNT %0d, %0d and 0 expected", head, drops, WINDOWS));
  check(u_scoreboard.records[1].size() == WINDOWS, $sformatf(
        "%0d records, one per window (%0d) expected", u_scoreboard.records[1].size(), WINDOWS));
  for (int k = 0; k < u_scoreboard.records[1].size(); k++) begin
    record = unpack_record(u_scoreboard.records[1][k]);
    note($sformatf(
         "record %0d: toa %h lock %0d miss %0d misses %0d flags %h",
         record.seq,
         record.toa,
         record.lock_state,
         record.miss_reason,
         record.misses,
         record.flags
         ));
    check(record.channel == 4 && record.seq == k, $sformatf(
          "record %0d is channel %0d seq %0d", k, record.channel, record.seq));
    check(!record.flags[FLAG_MEASURED] && record.miss_reason != MISS_NONE, $sformatf(
          "record %0d measured on noise", k));
    check(record.toa == toa_t'((start + longint'(k) * period) << TOA_FRAC_W), $sformatf(
          "record %0d toa %h, predicted %h",
          k,
          record.toa,
          (start + longint'(k) * period) << TOA_FRAC_W
          ));
    check(record.doppler == 0 && record.doppler_rate == 0, $sformatf(
          "record %0d Doppler %0d rate %0d with zero centre", k, record.doppler, record.doppler_rate
          ));
    if (k < MISSES) begin
      check(int'(record.misses) == k + 1, $sformatf(
            "record %0d counts %0d misses, %0d expected", k, record.misses, k + 1));
      check(record.miss_reason inside {MISS_LOW_CN0, MISS_EDGE, MISS_NOT_SETTLED}, $sformatf(
            "record %0d miss reason %0d", k, record.miss_reason));
    end
    if (k < MISSES - 1) begin
      check(record.lock_state != LOCK_ACQUIRING, $sformatf(
            "record %0d: lock lost after %0d misses", k, k + 1));
    end else begin
      check(record.lock_state == LOCK_ACQUIRING, $sformatf(
            "record %0d: lock state %0d after %0d misses", k, record.lock_state, k + 1));
    end
    if (k >= MISSES) begin
      check(record.miss_reason == MISS_ACQUIRING, $sformatf(
            "record %0d of an acquiring channel has miss reason %0d", k, record.miss_reason));
    end
  end
  read_value(client_addr(1, CLIENT_IRQ_STATUS), data);
  check(data[IRQ_LOCK_LOST], $sformatf("loss of lock not flagged, IRQ_STATUS %h", data));
  check(!data[IRQ_DROP] && !data[IRQ_BUS_ERROR], $sformatf("IRQ_STATUS %h", data));
  u_apb.read_expect(chan_addr(1, 4, CHAN_STATUS), 32'(LOCK_ACQUIRING), 32'h3);
endtask

// One ring full while the others run
task automatic test_ring_full();
  localparam int unsigned FULL_CHANNELS = 6;
  localparam int unsigned RING_RECORDS = 16;
  localparam int unsigned WINDOWS = 4;
  longint unsigned start;
  apb_data_t head[NUM_CLIENTS];
  apb_data_t drops[NUM_CLIENTS];
  apb_data_t data;
  record_t record;

  note("six channels on client 0 with a 16-record ring, one channel on each other client");
  for (int c = 0; c < NUM_CLIENTS; c++) configure_ring(c, 4);
  start = u_source.accepted + START_LEAD;
  for (int n = 0; n < FULL_CHANNELS; n++) configure_channel(n, 0, start, 15);
  for (int c = 1; c < NUM_CLIENTS; c++) configure_channel(FULL_CHANNELS + c, c, start, 15);
  start_stream();
  run_windows(start, WINDOWS);

  for (int c = 0; c < NUM_CLIENTS; c++) ring_counts(c, head[c], drops[c]);
  check(head[0] == RING_RECORDS, $sformatf("full ring HEAD %0d", head[0]));
  check(head[0] + drops[0] == FULL_CHANNELS * WINDOWS, $sformatf(
        "client 0 HEAD %0d + DROP_COUNT %0d, %0d windows closed",
        head[0],
        drops[0],
        FULL_CHANNELS * WINDOWS
        ));
  for (int c = 1; c < NUM_CLIENTS; c++) begin
    check(head[c] == WINDOWS && drops[c] == 0, $sformatf(
          "client %0d HEAD %0d DROP_COUNT %0d beside a full ring", c, head[c], drops[c]));
  end
  u_apb.read_expect(client_addr(0, RING_STATUS), 32'h1 << RING_FULL, 32'h1 << RING_FULL);
  u_apb.read_expect(client_addr(1, RING_STATUS), 32'h0, 32'h1 << RING_FULL);
  read_value(client_addr(0, CLIENT_IRQ_STATUS), data);
  check(data[IRQ_DROP], $sformatf("client 0 drop not flagged, IRQ_STATUS %h", data));
  for (int c = 1; c < NUM_CLIENTS; c++) begin
    read_value(client_addr(c, CLIENT_IRQ_STATUS), data);
    check(!data[IRQ_DROP], $sformatf("client %0d flags a drop, IRQ_STATUS %h", c, data));
  end

  // Same-sample closes leave in channel order
  for (int k = 0; k < u_scoreboard.records[0].size(); k++) begin
    record = unpack_record(u_scoreboard.records[0][k]);
    check(int'(record.channel) == k % FULL_CHANNELS && record.seq == k / FULL_CHANNELS, $sformatf(
          "ring slot %0d holds channel %0d seq %0d", k, record.channel, record.seq));
  end

  note("free the ring and run one more window");
  u_apb.write(client_addr(0, RING_TAIL), RING_RECORDS);
  u_apb.read_expect(client_addr(0, RING_STATUS), 32'h0, 32'h1 << RING_FULL);
  for (int c = 1; c < NUM_CLIENTS; c++) u_apb.write(client_addr(c, RING_TAIL), head[c]);
  start_stream();
  run_windows(start, WINDOWS + 1);
  ring_counts(0, head[0], drops[0]);
  check(head[0] == RING_RECORDS + FULL_CHANNELS, $sformatf(
        "client 0 HEAD %0d after freeing, %0d expected", head[0], RING_RECORDS + FULL_CHANNELS));
  check(u_scoreboard.gaps[0] == drops[0], $sformatf(
        "client 0 sequence gaps %0d, DROP_COUNT %0d", u_scoreboard.gaps[0], drops[0]));
  for (int c = 1; c < NUM_CLIENTS; c++) begin
    ring_counts(c, head[c], drops[c]);
    check(head[c] == WINDOWS + 1 && drops[c] == 0, $sformatf(
          "client %0d HEAD %0d DROP_COUNT %0d", c, head[c], drops[c]));
  end
endtask

// A bus error stops one ring and the others carry on
task automatic test_bus_error();
  localparam int unsigned ERROR_CLIENT = 1;
  localparam int unsigned ERROR_BURST = 1;
  localparam int unsigned WINDOWS = 4;
  longint unsigned start;
  apb_data_t head[NUM_CLIENTS];
  apb_data_t drops[NUM_CLIENTS];
  apb_data_t data;

  for (int c = 0; c < NUM_CLIENTS; c++) configure_ring(c, 4);
  u_mem.inject_error(ERROR_CLIENT, ERROR_BURST);
  start = u_source.accepted + START_LEAD;
  for (int c = 0; c < NUM_CLIENTS; c++) configure_channel(c, c, start, 15);
  start_stream();
  run_windows(start, WINDOWS);

  for (int c = 0; c < NUM_CLIENTS; c++) ring_counts(c, head[c], drops[c]);
  check(head[ERROR_CLIENT] == ERROR_BURST, $sformatf(
        "HEAD %0d after an error on burst %0d", head[ERROR_CLIENT], ERROR_BURST));
  check(head[ERROR_CLIENT] + drops[ERROR_CLIENT] == WINDOWS, $sformatf(
        "HEAD %0d + DROP_COUNT %0d, %0d records emitted",
        head[ERROR_CLIENT],
        drops[ERROR_CLIENT],
        WINDOWS
        ));
  u_apb.read_expect(client_addr(ERROR_CLIENT, RING_STATUS), 32'h1 << RING_STOPPED,
                    32'h1 << RING_STOPPED);
  u_apb.read_expect(client_addr(ERROR_CLIENT, ERROR_COUNT), 32'd1);
  read_value(client_addr(ERROR_CLIENT, CLIENT_IRQ_STATUS), data);
  check(data[IRQ_BUS_ERROR], $sformatf("bus error not flagged, IRQ_STATUS %h", data));
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    if (c == ERROR_CLIENT) continue;
    check(head[c] == WINDOWS && drops[c] == 0, $sformatf(
          "client %0d HEAD %0d DROP_COUNT %0d beside a bus error", c, head[c], drops[c]));
    u_apb.read_expect(client_addr(c, ERROR_COUNT), 32'd0);
    u_apb.read_expect(client_addr(c, RING_STATUS), 32'h0, 32'h1 << RING_STOPPED);
  end

  note("restart the stopped ring by disabling and enabling it");
  u_apb.write(client_addr(ERROR_CLIENT, RING_CTRL), 32'h0);
  u_apb.read_expect(ring_state_addr(ERROR_CLIENT), 32'h1, 32'h1, PROT_PRIV);
  u_apb.write(client_addr(ERROR_CLIENT, RING_CTRL), 32'h1);
  u_apb.read_expect(client_addr(ERROR_CLIENT, RING_STATUS), 32'h1 << RING_ENABLED,
                    (32'h1 << RING_ENABLED) | (32'h1 << RING_STOPPED));
  u_apb.read_expect(client_addr(ERROR_CLIENT, RING_HEAD), 32'd0);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    if (c != ERROR_CLIENT) u_apb.write(client_addr(c, RING_TAIL), head[c]);
  end
  start_stream();
  run_windows(start, WINDOWS + 1);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    ring_counts(c, head[c], drops[c]);
    check(head[c] == (c == ERROR_CLIENT ? 1 : WINDOWS + 1), $sformatf(
          "client %0d HEAD %0d after the restart", c, head[c]));
  end
endtask

// Per-ring backpressure within the stall bound loses nothing
task automatic test_backpressure();
  localparam int unsigned CHANNELS_PER_CLIENT = 3;
  localparam int unsigned WINDOWS = 3;
  localparam int unsigned STALL_BOUND = 512;
  int unsigned latency[NUM_CLIENTS] = '{0, 300, 3_000, 20_000};
  longint unsigned start;
  apb_data_t head;
  apb_data_t drops;
  record_t record;

  u_mem.set_stalls(STALL_BOUND, STALL_BOUND);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    u_mem.set_latency(c, latency[c]);
    configure_ring(c, 6);
  end
  start = u_source.accepted + START_LEAD;
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    for (int k = 0; k < CHANNELS_PER_CLIENT; k++) begin
      configure_channel(c * CHANNELS_PER_CLIENT + k, c, start, 15);
    end
  end
  start_stream();
  run_windows(start, WINDOWS);
  note($sformatf(
       "longest stalls: AWREADY %0d, WREADY %0d cycles",
       u_mem.longest_aw_stall,
       u_mem.longest_w_stall
       ));
  check(
      u_mem.longest_aw_stall > STALL_BOUND / 2 && u_mem.longest_aw_stall <= STALL_BOUND &&
            u_mem.longest_w_stall > STALL_BOUND / 2 && u_mem.longest_w_stall <= STALL_BOUND,
      $sformatf(
      "stalls of %0d and %0d cycles do not reach toward the bound of %0d",
      u_mem.longest_aw_stall,
      u_mem.longest_w_stall,
      STALL_BOUND
      ));
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    ring_counts(c, head, drops);
    check(head == CHANNELS_PER_CLIENT * WINDOWS && drops == 0, $sformatf(
          "client %0d with B latency %0d: HEAD %0d DROP_COUNT %0d", c, latency[c], head, drops));
    for (int k = 0; k < u_scoreboard.records[c].size(); k++) begin
      record = unpack_record(u_scoreboard.records[c][k]);
      check(
          int'(record.channel) == c * CHANNELS_PER_CLIENT + k % CHANNELS_PER_CLIENT &&
                  record.seq == k / CHANNELS_PER_CLIENT,
          $sformatf(
          "client %0d slot %0d holds channel %0d seq %0d", c, k, record.channel, record.seq));
    end
  end
endtask

// PPS latch to 1/16 sample
task automatic test_pps_latch();
  localparam int unsigned PULSES = 17;
  localparam int unsigned SPACING = 40 * CYCLES_PER_SAMPLE + 1;
  longint unsigned rise[PULSES];
  longint unsigned latched[PULSES];
  longint unsigned first_cycle;
  longint unsigned count;
  apb_data_t low;
  apb_data_t high;
  apb_data_t status;

  u_apb.write(MGMT_IRQ_ENABLE, 32'h1 << MGMT_IRQ_PPS, PROT_PRIV);
  start_stream();
  wait_for_sample(64);
  first_cycle = u_source.cycle + 32;
  for (int p = 0; p < PULSES; p++) begin
    while (u_source.cycle < first_cycle + p * SPACING) @(posedge clk_i);
    fork
      u_source.pulse_pps(0);
    join_none
    repeat (64) @(posedge clk_i);
    rise[p] = u_source.pps_rise_cycle;
    check(irq_mgmt === 1'b1, $sformatf("PPS %0d: irq_mgmt_o low", p));
    u_apb.read(MGMT_PPS_LO, low, PROT_PRIV);
    u_apb.read(MGMT_PPS_HI, high, PROT_PRIV);
    count = {16'h0, high[15:0], low};
    latched[p] = (count << 4) | longint'(high[19:16]);
    check(count + 1 >= u_source.pps_rise_accepted && count <= u_source.pps_rise_accepted + 1,
          $sformatf(
          "PPS %0d latched sample %0d, %0d transfers before the edge",
          p,
          count,
          u_source.pps_rise_accepted
          ));
    if (p > 0) begin
      check(latched[p] - latched[p-1] == rise[p] - rise[p-1], $sformatf(
            "PPS %0d: latch moved %0d sixteenths for %0d cycles",
            p,
            latched[p] - latched[p-1],
            rise[p] - rise[p-1]
            ));
    end
    read_value(MGMT_IRQ_STATUS, status, PROT_PRIV);
    check(status[MGMT_IRQ_PPS], $sformatf("PPS %0d: IRQ_STATUS %h", p, status));
    u_apb.write(MGMT_IRQ_STATUS, 32'h1 << MGMT_IRQ_PPS, PROT_PRIV);
    u_apb.read_expect(MGMT_IRQ_STATUS, 32'h0, 32'h1 << MGMT_IRQ_PPS, PROT_PRIV);
  end
  u_source.stop();

  note("PPS edge in the last two cycles of reset");
  for (int last = 1; last <= 2; last++) begin
    reset_assert();
    repeat (RESET_CYCLES) @(posedge clk_i);
    fork
      u_source.pulse_pps(0);
    join_none
    repeat (last - 1) @(posedge clk_i);
    reset_release();
    repeat (64) @(posedge clk_i);
    u_apb.read_expect(MGMT_IRQ_STATUS, 32'h0, 32'h1 << MGMT_IRQ_PPS, PROT_PRIV);
    u_apb.read_expect(MGMT_PPS_LO, 32'h0, '1, PROT_PRIV);
    u_apb.read_expect(MGMT_PPS_HI, 32'h0, '1, PROT_PRIV);
  end
endtask

// Interrupt status set by an event in the cycle of its clearing write
task automatic test_irq_set_clear();
  localparam int unsigned WATCH_CYCLES = 12;
  bit irq_dropped;

  note("hold the stream off so the held-off event fires every cycle");
  u_apb.write(MGMT_IRQ_ENABLE, 32'h1 << MGMT_IRQ_HELD_OFF, PROT_PRIV);
  u_apb.read_expect(MGMT_IRQ_STATUS, 32'h0, '1, PROT_PRIV);
  check(irq_mgmt === 1'b0, "irq_mgmt_o high with no status");
  fork
    u_source.flood();
  join_none
  repeat (200) @(posedge clk_i);
  u_apb.read_expect(MGMT_INPUT_STATUS, 32'h1, 32'h1, PROT_PRIV);
  u_apb.read_expect(MGMT_IRQ_STATUS, 32'h1 << MGMT_IRQ_HELD_OFF, 32'h1 << MGMT_IRQ_HELD_OFF,
                    PROT_PRIV);
  check(irq_mgmt === 1'b1, "irq_mgmt_o low with held-off status enabled");

  // Clear while held off, away from the one accepting cycle of each sample
  for (int trial = 0; trial < 4; trial++) begin
    do @(negedge clk_i); while (!(s_axis_tvalid && s_axis_tready));
    repeat (2 + trial) @(posedge clk_i);
    irq_dropped = 1'b0;
    fork
      u_apb.write(MGMT_IRQ_STATUS, 32'h1 << MGMT_IRQ_HELD_OFF, PROT_PRIV);
      repeat (WATCH_CYCLES) begin
        @(negedge clk_i);
        if (irq_mgmt !== 1'b1) irq_dropped = 1'b1;
      end
    join
    check(!irq_dropped, $sformatf("trial %0d: irq_mgmt_o fell when clearing during hold-off", trial
          ));
    u_apb.read_expect(MGMT_IRQ_STATUS, 32'h1 << MGMT_IRQ_HELD_OFF, 32'h1 << MGMT_IRQ_HELD_OFF,
                      PROT_PRIV);
  end
  u_source.stop();

  note("clear after the stream drains");
  repeat (64 * CYCLES_PER_SAMPLE) @(posedge clk_i);
  u_apb.write(MGMT_IRQ_STATUS, 32'h1 << MGMT_IRQ_HELD_OFF, PROT_PRIV);
  u_apb.write(MGMT_INPUT_STATUS, 32'h1, PROT_PRIV);
  u_apb.read_expect(MGMT_IRQ_STATUS, 32'h0, 32'h1 << MGMT_IRQ_HELD_OFF, PROT_PRIV);
  u_apb.read_expect(MGMT_INPUT_STATUS, 32'h0, 32'h1, PROT_PRIV);
  repeat (2) @(posedge clk_i);
  check(irq_mgmt === 1'b0, "irq_mgmt_o high after clearing");

  note("status without enable raises no interrupt");
  u_apb.write(MGMT_IRQ_ENABLE, 32'h0, PROT_PRIV);
  fork
    u_source.flood();
  join_none
  repeat (200) @(posedge clk_i);
  u_apb.read_expect(MGMT_IRQ_STATUS, 32'h1 << MGMT_IRQ_HELD_OFF, 32'h1 << MGMT_IRQ_HELD_OFF,
                    PROT_PRIV);
  check(irq_mgmt === 1'b0, "irq_mgmt_o high with its status bit disabled");
  u_source.stop();
endtask

// Client interrupt on occupancy, set over a clearing write
task automatic test_irq_threshold();
  localparam int unsigned CLIENT = 2;
  localparam int unsigned WATCH_CYCLES = 12;
  longint unsigned start;
  apb_data_t head;
  apb_data_t drops;
  bit irq_dropped;

  configure_ring(CLIENT, 4);
  u_apb.write(client_addr(CLIENT, CLIENT_IRQ_THRESHOLD), 32'd1);
  u_apb.write(client_addr(CLIENT, CLIENT_IRQ_ENABLE), 32'h1 << IRQ_OCCUPANCY);
  repeat (4) @(posedge clk_i);
  check(irq_client === '0, $sformatf("irq_client_o %b with empty rings", irq_client));
  start = u_source.accepted + START_LEAD;
  configure_channel(3, CLIENT, start, 15);
  start_stream();
  while (u_scoreboard.okay_count[CLIENT] == 0 && u_source.accepted < start + 2 * period) begin
    @(posedge clk_i);
  end
  check(u_scoreboard.okay_count[CLIENT] != 0, "no record within two periods");
  repeat (8) @(posedge clk_i);
  check(irq_client === 4'(1 << CLIENT), $sformatf(
        "irq_client_o %b with one record in ring %0d", irq_client, CLIENT));
  u_apb.read_expect(client_addr(CLIENT, CLIENT_IRQ_STATUS), 32'h1 << IRQ_OCCUPANCY,
                    32'h1 << IRQ_OCCUPANCY);

  note("clear while the occupancy stays at the threshold");
  for (int trial = 0; trial < 4; trial++) begin
    irq_dropped = 1'b0;
    fork
      u_apb.write(client_addr(CLIENT, CLIENT_IRQ_STATUS), 32'h1 << IRQ_OCCUPANCY);
      repeat (WATCH_CYCLES) begin
        @(negedge clk_i);
        if (irq_client[CLIENT] !== 1'b1) irq_dropped = 1'b1;
      end
    join
    check(!irq_dropped, $sformatf(
          "trial %0d: irq_client_o[%0d] fell on a clear at the threshold", trial, CLIENT));
  end
  u_apb.read_expect(client_addr(CLIENT, CLIENT_IRQ_STATUS), 32'h1 << IRQ_OCCUPANCY,
                    32'h1 << IRQ_OCCUPANCY);

  note("consume the records, then the clear holds");
  read_value(client_addr(CLIENT, RING_HEAD), head);
  u_apb.write(client_addr(CLIENT, RING_TAIL), head);
  repeat (4) @(posedge clk_i);
  u_apb.write(client_addr(CLIENT, CLIENT_IRQ_STATUS), 32'h1 << IRQ_OCCUPANCY);
  u_apb.read_expect(client_addr(CLIENT, CLIENT_IRQ_STATUS), 32'h0, 32'h1 << IRQ_OCCUPANCY);
  repeat (2) @(posedge clk_i);
  check(irq_client === '0, $sformatf("irq_client_o %b after the ring was consumed", irq_client));
  u_source.stop();
  ring_counts(CLIENT, head, drops);
endtask

// Test names
task automatic run_test(input string name);
  case (name)
    "generation_running": test_generation_running();
    "generation_queued": test_generation_queued();
    "regs_reset": test_regs_reset();
    "regs_access": test_regs_access();
    "quota_owner": test_quota_owner();
    "quota_in_use": test_quota_in_use();
    "ring_idle": test_ring_idle();
    "sample_count_carry": test_sample_count_carry();
    "first_cycle": test_first_cycle();
    "reset_traffic": test_reset_traffic();
    "warm_no_signal": test_warm_no_signal();
    "ring_full": test_ring_full();
    "bus_error": test_bus_error();
    "backpressure": test_backpressure();
    "pps_latch": test_pps_latch();
    "irq_set_clear": test_irq_set_clear();
    "irq_threshold": test_irq_threshold();
    "start_catch_up_slow_bus": test_start_catch_up(60, 1'b0);
    "start_catch_up_long_stalls": test_start_catch_up(250, 1'b1);
    "start_warm_latch": test_start_warm_latch();
    "pacing_stop_catch_up": test_pacing_stop_catch_up();
    "pacing_stop_tracking": test_pacing_stop_tracking();
    "pacing_restart_storm": test_pacing_restart_storm();
    "pacing_handoff_held": test_pacing_handoff_held();
    default: run_more_tests(name);
  endcase
endtask
