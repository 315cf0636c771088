// Measurement DMA unit testbench

`timescale 1ns / 1ps

module ctr_dma_tb;
  import ctr_pkg::*;

  localparam int unsigned CLIENTS = NUM_CLIENTS;
  localparam int unsigned MAX_STALL = 512;

  logic clk;
  logic rst_n;

  // Design ports
  logic record_valid;
  client_t record_client;
  record_t record;
  ring_cfg_t [CLIENTS-1:0] ring_cfg;
  ring_status_t [CLIENTS-1:0] ring_status;
  logic [CLIENTS-1:0][NUM_CHANNELS-1:0] record_queued;
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;

  ctr_dma u_dma (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .record_valid_i (record_valid),
      .record_client_i(record_client),
      .record_i       (record),
      .ring_cfg_i     (ring_cfg),
      .ring_status_o  (ring_status),
      .record_queued_o(record_queued),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Test bookkeeping
  int unsigned failures;
  int unsigned checks;
  int unsigned cycle;
  string test_name;

  // Memory model settings
  int unsigned b_latency[CLIENTS];
  int unsigned aw_stall_max;
  int unsigned w_stall_max;
  int unsigned stall_percent;
  int error_burst[CLIENTS];

  // Memory model state
  logic [63:0] memory[logic [AXI_ADDR_W-1:0]];
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ID_W-1:0]   id;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } aw_entry_t;
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic [1:0]            resp;
    int unsigned           due;
  } b_entry_t;
  aw_entry_t aw_queue[$];
  logic [63:0] w_queue[$];
  logic w_last_queue[$];
  b_entry_t b_queue[CLIENTS][$];
  int unsigned bursts_seen[CLIENTS];
  int unsigned aw_stall_left;
  int unsigned w_stall_left;
  logic [AXI_ID_W-1:0] aw_ids[$];

  // Scoreboard state
  record_t sent[CLIENTS][$];
  int unsigned sent_count[CLIENTS];
  int unsigned written[CLIENTS];
  int unsigned okay_total[CLIENTS];
  int unsigned errors_seen[CLIENTS];
  int last_seq[CLIENTS];
  logic model_stopped[CLIENTS];
  logic consumer_on;
  int unsigned consumer_delay;

  function automatic void fail(string message);
    failures++;
    $error("[%0d] %s: %s", cycle, test_name, message);
  endfunction

  function automatic void expect_equal(string what, longint unsigned actual,
                                       longint unsigned expected);
    checks++;
    if (actual != expected) begin
      fail($sformatf("%s is %0d, expected %0d", what, actual, expected));
    end
  endfunction

  // Count cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Stall the address and data channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      aw_stall_left <= 0;
      w_stall_left <= 0;
    end else begin
      if (aw_stall_left > 0) begin
        aw_stall_left <= aw_stall_left - 1;
        awready <= 1'b0;
      end else if (aw_stall_max > 0 && $urandom_range(99) < stall_percent) begin
        aw_stall_left <= $urandom_range(aw_stall_max - 1);
        awready <= 1'b0;
      end else begin
        awready <= 1'b1;
      end
      if (w_stall_left > 0) begin
        w_stall_left <= w_stall_left - 1;
        wready <= 1'b0;
      end else if (w_stall_max > 0 && $urandom_range(99) < stall_percent) begin
        w_stall_left <= $urandom_range(w_stall_max - 1);
        wready <= 1'b0;
      end else begin
        wready <= 1'b1;
      end
    end
  end

  // Take address and data beats, and answer complete bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      w_last_queue.delete();
      for (int c = 0; c < CLIENTS; c++) begin
        b_queue[c].delete();
      end
    end else begin
      if (awvalid && awready) begin
        aw_queue.push_back('{awaddr, awid, awlen, awsize, awburst});
        aw_ids.push_back(awid);
      end
      if (wvalid && wready) begin
        w_queue.push_back(wdata);
        w_last_queue.push_back(wlast);
        checks++;
        if (wstrb != 8'hff) begin
          fail("write strobes not all set");
        end
      end
      while (aw_queue.size() > 0 && w_queue.size() >= RECORD_BEATS) begin
        aw_entry_t entry;
        b_entry_t  response;
        entry = aw_queue.pop_front();
        checks++;
        if (entry.len != 8'd3 || entry.size != 3'd3 || entry.burst != 2'b01) begin
          fail($sformatf(
               "burst attributes len %0d size %0d burst %0d", entry.len, entry.size, entry.burst));
        end
        response.addr = entry.addr;
        response.due  = cycle + b_latency[entry.id];
        response.resp = 2'b00;
        if (error_burst[entry.id] == int'(bursts_seen[entry.id])) begin
          response.resp = 2'b10;
        end
        bursts_seen[entry.id]++;
        for (int beat = 0; beat < RECORD_BEATS; beat++) begin
          logic [63:0] data;
          logic last;
          data = w_queue.pop_front();
          last = w_last_queue.pop_front();
          if (last != (beat == RECORD_BEATS - 1)) begin
            fail($sformatf("wlast %0d on beat %0d", last, beat));
          end
          if (response.resp == 2'b00) begin
            memory[entry.addr+AXI_ADDR_W'(8*beat)] = data;
          end
        end
        b_queue[entry.id].push_back(response);
      end
    end
  end

  // Return write responses, each ID in order
  logic b_pick_valid;
  int   b_pick;
  int   b_rotate;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      b_rotate <= 0;
    end else begin
      if (bvalid && bready) begin
        score_response(int'(bid), bresp, b_queue[bid][0].addr);
        void'(b_queue[bid].pop_front());
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        b_pick_valid = 1'b0;
        b_pick = 0;
        for (int step = 0; step < CLIENTS; step++) begin
          int c;
          c = (b_rotate + step) % CLIENTS;
          if (!b_pick_valid && b_queue[c].size() > 0 && b_queue[c][0].due <= cycle) begin
            b_pick_valid = 1'b1;
            b_pick = c;
          end
        end
        if (b_pick_valid) begin
          bvalid <= 1'b1;
          bid <= AXI_ID_W'(b_pick);
          bresp <= b_queue[b_pick][0].resp;
          b_rotate <= (b_pick + 1) % CLIENTS;
        end
      end
    end
  end

  // Check a completed record against what was sent
  function automatic void score_response(int c, logic [1:0] resp, logic [AXI_ADDR_W-1:0] addr);
    record_t stored;
    int unsigned index;
    int unsigned size;
    if (resp != 2'b00) begin
      errors_seen[c]++;
      model_stopped[c] = 1'b1;
      return;
    end
    if (model_stopped[c]) begin
      return;
    end
    size = 1 << ring_cfg[c].size_log2;
    checks++;
    if (addr < ring_cfg[c].base || addr >= ring_cfg[c].base + AXI_ADDR_W'(32 * size)) begin
      fail($sformatf("client %0d wrote 0x%0h outside its ring", c, addr));
      return;
    end
    index = int'((addr - ring_cfg[c].base) >> 5);
    expect_equal($sformatf("client %0d ring index", c), index, written[c] % size);
    for (int beat = 0; beat < RECORD_BEATS; beat++) begin
      stored[64*beat+:64] = memory[addr+AXI_ADDR_W'(8*beat)];
    end
    checks++;
    if (int'(stored.seq) <= last_seq[c] || stored.seq >= sent[c].size()) begin
      fail($sformatf("client %0d record seq %0d after %0d", c, stored.seq, last_seq[c]));
    end else if (stored != sent[c][stored.seq]) begin
      fail($sformatf("client %0d record %0d data differs", c, stored.seq));
    end else begin
      last_seq[c] = int'(stored.seq);
    end
    written[c]++;
    okay_total[c]++;
  endfunction

  // Advance each enabled ring's tail behind its head
  // Software sees the cleared HEAD only a few cycles after it enables a ring,
  // so the consumer waits until the ring has been enabled for two cycles.
  logic [CLIENTS-1:0] enabled_1;
  logic [CLIENTS-1:0] enabled_2;

  always @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      enabled_1[c] <= ring_cfg[c].enable;
      enabled_2[c] <= enabled_1[c] && ring_cfg[c].enable;
    end
    if (rst_n && consumer_on && cycle % consumer_delay == 0) begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (ring_cfg[c].enable && enabled_2[c]) begin
          ring_cfg[c].tail <= ring_status[c].head;
        end
      end
    end
  end

  // Check that reset holds every valid low
  always @(posedge clk) begin
    if (!rst_n) begin
      if (awvalid || wvalid || bready) begin
        fail("AXI valid or ready high in reset");
      end
    end
  end

  // Model the queued-record bits
  // The model replays each cycle two cycles late, once the address offer
  // shows whether a burst was chosen in it, and then compares the bits of the
  // cycle after it.
  typedef struct {
    logic                                 record_valid;
    client_t                              client;
    channel_t                             channel;
    logic [CLIENTS-1:0]                   enable;
    logic [CLIENTS-1:0]                   error;
    logic [CLIENTS-1:0][31:0]             tail;
    logic [CLIENTS-1:0][4:0]              size_log2;
    logic                                 awvalid;
    logic [AXI_ID_W-1:0]                  awid;
    logic [CLIENTS-1:0][NUM_CHANNELS-1:0] queued;
  } bits_sample_t;

  logic bits_check_on;
  bits_sample_t bits_samples[$];
  int unsigned queue_model[CLIENTS][$];
  int unsigned queue_model_accepted[CLIENTS];
  logic queue_model_stopped[CLIENTS];
  logic queue_model_enable[CLIENTS];
  int unsigned bits_cycles;
  int unsigned bits_falls;
  int unsigned bits_drops;
  int unsigned bits_failures;

  function automatic logic [NUM_CHANNELS-1:0] model_bits(int c);
    logic [NUM_CHANNELS-1:0] bits;
    bits = '0;
    for (int n = 0; n < queue_model[c].size(); n++) begin
      bits[queue_model[c][n]] = 1'b1;
    end
    return bits;
  endfunction

  function automatic void replay_cycle(bits_sample_t now, bits_sample_t next, bits_sample_t later);
    logic [CLIENTS-1:0][NUM_CHANNELS-1:0] earlier;
    logic [CLIENTS-1:0][NUM_CHANNELS-1:0] expected;
    for (int c = 0; c < CLIENTS; c++) begin
      logic rise;
      logic offered;
      logic dropped;
      logic chosen;
      logic flush;
      earlier[c] = model_bits(c);
      rise = now.enable[c] && !queue_model_enable[c];
      queue_model_enable[c] = now.enable[c];
      if (rise) begin
        queue_model_accepted[c] = 0;
      end

      // Drop the record on a disabled, stopped or full ring or queue
      offered = now.record_valid && now.client == client_t'(c);
      dropped = !now.enable[c] || queue_model_stopped[c] || now.error[c] ||
          queue_model[c].size() == RECORD_QUEUE_DEPTH ||
          queue_model_accepted[c] - now.tail[c] == 32'(1) << now.size_log2[c];

      // Take the record of a burst chosen in this cycle
      chosen = later.awvalid && !next.awvalid && later.awid == AXI_ID_W'(c);
      if (chosen) begin
        if (queue_model[c].size() == 0) begin
          bits_failures++;
          fail($sformatf("client %0d burst chosen with no record queued", c));
        end else begin
          void'(queue_model[c].pop_front());
        end
      end

      // Empty the queue on a disable or a bus error
      flush = !now.enable[c] || (now.error[c] && !queue_model_stopped[c]);
      if (flush) begin
        if (chosen) begin
          bits_failures++;
          fail($sformatf("client %0d burst chosen in the cycle its queue was emptied", c));
        end
        queue_model[c].delete();
      end
      if (now.error[c]) begin
        queue_model_stopped[c] = 1'b1;
      end else if (rise) begin
        queue_model_stopped[c] = 1'b0;
      end

      if (offered && dropped) begin
        bits_drops++;
      end else if (offered) begin
        queue_model[c].push_back(int'(now.channel));
        queue_model_accepted[c]++;
      end
      expected[c] = model_bits(c);
      if (chosen) begin
        bits_falls += $countones(earlier[c] & ~expected[c]);
      end
    end

    bits_cycles++;
    if (next.queued != expected) begin
      bits_failures++;
      if (bits_failures <= 10) begin
        fail($sformatf("queued bits %h, expected %h", next.queued, expected));
      end else begin
        failures++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !bits_check_on) begin
      bits_samples.delete();
      for (int c = 0; c < CLIENTS; c++) begin
        queue_model[c].delete();
        queue_model_accepted[c] = 0;
        queue_model_stopped[c] = 1'b0;
        queue_model_enable[c] = 1'b0;
      end
    end else begin
      bits_sample_t now;
      now.record_valid = record_valid;
      now.client = record_client;
      now.channel = record.channel;
      for (int c = 0; c < CLIENTS; c++) begin
        now.enable[c] = ring_cfg[c].enable;
        now.error[c] = bvalid && bready && bid == AXI_ID_W'(c) && bresp[1];
        now.tail[c] = ring_cfg[c].tail;
        now.size_log2[c] = ring_cfg[c].size_log2;
      end
      now.awvalid = awvalid;
      now.awid = awid;
      now.queued = record_queued;
      bits_samples.push_back(now);
      if (bits_samples.size() == 3) begin
        replay_cycle(bits_samples[0], bits_samples[1], bits_samples[2]);
        void'(bits_samples.pop_front());
      end
    end
  end

  // Keep the last two cycles of the bits and the address valid
  logic [CLIENTS-1:0][NUM_CHANNELS-1:0] queued_1;
  logic [CLIENTS-1:0][NUM_CHANNELS-1:0] queued_2;
  logic awvalid_1;

  always @(posedge clk) begin
    queued_1  <= record_queued;
    queued_2  <= queued_1;
    awvalid_1 <= awvalid;
  end

  // Present queued records on the falling edge, one a cycle
  // The record port has this one driver. A send that cleared the valid after
  // its clock edge, followed at once by a send that set it again, puts two
  // nonblocking assignments on the valid in one time step, and some
  // simulators apply the one made inside the task after its timing control
  // last, which loses the second record.
  record_t pending[$];
  client_t pending_client[$];

  always @(negedge clk) begin
    if (!rst_n || pending.size() == 0) begin
      record_valid = 1'b0;
    end else begin
      record_valid  = 1'b1;
      record_client = pending_client.pop_front();
      record        = pending.pop_front();
    end
  end

  // Stimulus helpers
  task automatic send_record(int c);
    send_channel_record(c, c);
  endtask

  task automatic send_channel_record(int c, int channel);
    record_t value;
    value = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    value.channel = channel_t'(channel);
    value.seq = seq_t'(sent_count[c]);
    sent[c].push_back(value);
    sent_count[c]++;
    pending.push_back(value);
    pending_client.push_back(client_t'(c));
    @(posedge clk);
  endtask

  task automatic idle_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic configure(int c, logic [AXI_ADDR_W-1:0] base, int unsigned size_log2);
    ring_cfg[c].base <= base;
    ring_cfg[c].size_log2 <= 5'(size_log2);
    ring_cfg[c].tail <= '0;
    ring_cfg[c].enable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic enable_ring(int c);
    checks++;
    if (!ring_status[c].idle) begin
      fail($sformatf("client %0d enabled while not idle", c));
    end
    ring_cfg[c].tail   <= '0;
    ring_cfg[c].enable <= 1'b1;
    written[c] = 0;
    model_stopped[c] = 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_drained(int unsigned limit);
    int unsigned waited;
    int unsigned quiet;
    waited = 0;
    quiet  = 0;
    while (waited < limit) begin
      logic busy;
      busy = awvalid || wvalid || bvalid || record_valid || pending.size() > 0 ||
          aw_queue.size() > 0;
      for (int c = 0; c < CLIENTS; c++) begin
        if (b_queue[c].size() > 0) begin
          busy = 1'b1;
        end
      end
      quiet = busy ? 0 : quiet + 1;
      if (quiet == 16) begin
        return;
      end
      @(posedge clk);
      waited++;
    end
    fail("traffic did not drain");
  endtask

  task automatic reset_block();
    rst_n <= 1'b0;
    pending.delete();
    pending_client.delete();
    for (int c = 0; c < CLIENTS; c++) begin
      ring_cfg[c] <= '0;
      ring_cfg[c].size_log2 <= 5'd4;
      sent[c].delete();
      sent_count[c] = 0;
      written[c] = 0;
      okay_total[c] = 0;
      errors_seen[c] = 0;
      last_seq[c] = -1;
      model_stopped[c] = 1'b0;
      bursts_seen[c] = 0;
      b_latency[c] = 4;
      error_burst[c] = -1;
    end
    memory.delete();
    aw_ids.delete();
    aw_stall_max = 0;
    w_stall_max = 0;
    stall_percent = 0;
    consumer_on = 1'b1;
    consumer_delay = 16;
    idle_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Compare counters with the scoreboard
  task automatic check_counts(int c, int unsigned expected_drops);
    expect_equal($sformatf("client %0d head", c), ring_status[c].head, written[c]);
    expect_equal($sformatf("client %0d drops", c), ring_status[c].drops, expected_drops);
    expect_equal($sformatf("client %0d records conserved", c), okay_total[c] + ring_status[c].drops,
                 sent_count[c]);
    expect_equal($sformatf("client %0d errors", c), ring_status[c].errors, errors_seen[c]);
  endtask

  // Tests
  task automatic test_basic();
    test_name = "basic";
    $display("[%0d] test %s: 60 records on four rings", cycle, test_name);
    for (int c = 0; c < CLIENTS; c++) begin
      configure(c, AXI_ADDR_W'(40'h10_0000 * (c + 1)), 4 + c);
      enable_ring(c);
    end
    for (int n = 0; n < 60; n++) begin
      send_record($urandom_range(CLIENTS - 1));
      idle_cycles($urandom_range(12));
    end
    wait_drained(5000);
    for (int c = 0; c < CLIENTS; c++) begin
      check_counts(c, 0);
    end
  endtask

  task automatic test_wrap();
    test_name = "wrap";
    $display("[%0d] test %s: 100 records through a 16-record ring", cycle, test_name);
    configure(1, 40'h80_0000_0040, 4);
    enable_ring(1);
    consumer_delay = 4;
    for (int n = 0; n < 100; n++) begin
      send_record(1);
      idle_cycles(16);
    end
    wait_drained(5000);
    check_counts(1, 0);
    expect_equal("wrap count", ring_status[1].head, 100);
  endtask

  task automatic test_full();
    test_name = "full";
    $display("[%0d] test %s: a full ring drops only its own records", cycle, test_name);
    consumer_on = 1'b0;
    configure(0, 40'h20_0000, 4);
    configure(2, 40'h30_0000, 5);
    enable_ring(0);
    enable_ring(2);
    for (int n = 0; n < 40; n++) begin
      send_record(0);
      send_record(2);
      idle_cycles(3);
    end
    wait_drained(5000);
    check_counts(0, 24);
    check_counts(2, 8);
    ring_cfg[0].tail <= 32'd8;
    @(posedge clk);
    for (int n = 0; n < 10; n++) begin
      send_record(0);
      idle_cycles(6);
    end
    wait_drained(5000);
    check_counts(0, 26);
    expect_equal("head after tail advance", ring_status[0].head, 24);
  endtask

  task automatic test_bus_error();
    test_name = "bus_error";
    $display("[%0d] test %s: SLVERR on client 2 burst 5", cycle, test_name);
    for (int c = 0; c < CLIENTS; c++) begin
      configure(c, AXI_ADDR_W'(40'h100_0000 * (c + 1)), 6);
      enable_ring(c);
      b_latency[c] = 30 + 20 * c;
    end
    error_burst[2] = 5;
    for (int n = 0; n < 120; n++) begin
      send_record(n % CLIENTS);
      idle_cycles($urandom_range(4));
    end
    wait_drained(10000);
    expect_equal("client 2 stopped", ring_status[2].stopped, 1);
    expect_equal("client 2 head", ring_status[2].head, 5);
    expect_equal("client 2 errors", ring_status[2].errors, 1);
    check_counts(2, sent_count[2] - 5);
    for (int c = 0; c < CLIENTS; c++) begin
      if (c != 2) begin
        check_counts(c, 0);
        expect_equal($sformatf("client %0d stopped", c), ring_status[c].stopped, 0);
      end
    end

    $display("[%0d] test %s: restart the stopped ring", cycle, test_name);
    ring_cfg[2].enable <= 1'b0;
    idle_cycles(4);
    expect_equal("client 2 idle", ring_status[2].idle, 1);
    enable_ring(2);
    idle_cycles(2);
    expect_equal("client 2 restarted", ring_status[2].stopped, 0);
    for (int n = 0; n < 20; n++) begin
      send_record(2);
      idle_cycles(8);
    end
    wait_drained(10000);
    expect_equal("client 2 head after restart", ring_status[2].head, 20);
    expect_equal("client 2 drops after restart", ring_status[2].drops, sent_count[2] - 25);
  endtask

  task automatic test_disable_drain();
    int unsigned aw_before;
    int unsigned idle_seen;
    test_name = "disable_drain";
    $display("[%0d] test %s: disable with bursts outstanding", cycle, test_name);
    configure(3, 40'h40_0000, 6);
    enable_ring(3);
    b_latency[3] = 400;
    for (int n = 0; n < 20; n++) begin
      send_record(3);
    end
    idle_cycles(30);
    ring_cfg[3].enable <= 1'b0;
    @(posedge clk);
    aw_before = aw_ids.size();
    idle_seen = 0;
    for (int n = 0; n < 600; n++) begin
      @(posedge clk);
      if (ring_status[3].idle && idle_seen == 0) begin
        idle_seen = cycle;
        checks++;
        if (b_queue[3].size() != 0 || bvalid) begin
          fail("idle reported with responses outstanding");
        end
      end
    end
    checks++;
    if (idle_seen == 0) begin
      fail("ring never became idle");
    end
    checks++;
    if (aw_ids.size() > aw_before + 1) begin
      fail($sformatf("%0d bursts issued after disable", aw_ids.size() - aw_before));
    end
    check_counts(3, sent_count[3] - written[3]);
    expect_equal("records queued at disable dropped", ring_status[3].drops >= 10, 1);

    $display("[%0d] test %s: move the idle ring and enable it again", cycle, test_name);
    b_latency[3] = 4;
    configure(3, 40'h50_0000, 4);
    enable_ring(3);
    for (int n = 0; n < 5; n++) begin
      send_record(3);
      idle_cycles(10);
    end
    wait_drained(2000);
    expect_equal("head of the moved ring", ring_status[3].head, 5);
  endtask

  task automatic test_round_robin();
    int unsigned first;
    test_name = "round_robin";
    $display("[%0d] test %s: four queued clients served in turn", cycle, test_name);
    for (int c = 0; c < CLIENTS; c++) begin
      configure(c, AXI_ADDR_W'(40'h200_0000 * (c + 1)), 5);
      enable_ring(c);
    end
    aw_stall_max = 0;
    force awready = 1'b0;
    first = aw_ids.size();
    for (int n = 0; n < 3; n++) begin
      for (int c = CLIENTS - 1; c >= 0; c--) begin
        send_record(c);
      end
    end
    idle_cycles(100);
    release awready;
    wait_drained(3000);
    for (int n = 1; n < 12; n++) begin
      expect_equal("grant order", aw_ids[first+n], (aw_ids[first+n-1] + 1) % CLIENTS);
    end
    for (int c = 0; c < CLIENTS; c++) begin
      check_counts(c, 0);
    end
  endtask

  task automatic test_backpressure(int unsigned seed_rounds);
    test_name = "backpressure";
    $display("[%0d] test %s: ready stalls up to %0d cycles, per-client B latency", cycle,
             test_name, MAX_STALL);
    for (int c = 0; c < CLIENTS; c++) begin
      configure(c, AXI_ADDR_W'(40'h400_0000 * (c + 1)), 8);
      enable_ring(c);
    end
    b_latency[0]  = 10;
    b_latency[1]  = 300;
    b_latency[2]  = 1200;
    b_latency[3]  = 2400;
    aw_stall_max  = MAX_STALL;
    w_stall_max   = MAX_STALL;
    stall_percent = 1;
    for (int round = 0; round < seed_rounds; round++) begin
      for (int n = 0; n < 24; n++) begin
        send_record($urandom_range(CLIENTS - 1));
        idle_cycles(32);
      end
      idle_cycles(4000);
    end
    aw_stall_max = 0;
    w_stall_max  = 0;
    wait_drained(20000);
    for (int c = 0; c < CLIENTS; c++) begin
      check_counts(c, 0);
    end
  endtask

  task automatic test_random(int unsigned count);
    test_name = "random";
    $display("[%0d] test %s: %0d records, random stalls, latencies and tail updates", cycle,
             test_name, count);
    for (int c = 0; c < CLIENTS; c++) begin
      configure(c, AXI_ADDR_W'(40'h1000_0000 * (c + 1)), 4 + $urandom_range(2));
      enable_ring(c);
      b_latency[c] = $urandom_range(200);
    end
    aw_stall_max = 64;
    w_stall_max = 64;
    stall_percent = 3;
    consumer_delay = 50;
    for (int n = 0; n < count; n++) begin
      send_record($urandom_range(CLIENTS - 1));
      if ($urandom_range(3) == 0) begin
        idle_cycles($urandom_range(20));
      end
    end
    aw_stall_max = 0;
    w_stall_max  = 0;
    wait_drained(20000);
    for (int c = 0; c < CLIENTS; c++) begin
      check_counts(c, ring_status[c].drops);
      expect_equal($sformatf("client %0d within ring", c),
                   ring_status[c].head - ring_cfg[c].tail <= (1 << ring_cfg[c].size_log2), 1);
    end
  endtask

  task automatic test_reset_mid_burst();
    test_name = "reset_mid_burst";
    $display("[%0d] test %s: reset while a burst is on the bus", cycle, test_name);
    configure(0, 40'h60_0000, 4);
    enable_ring(0);
    w_stall_max   = 8;
    stall_percent = 30;
    for (int n = 0; n < 6; n++) begin
      send_record(0);
    end
    while (!(wvalid && !wlast)) begin
      @(posedge clk);
    end
    $display("[%0d] test %s: reset asserted", cycle, test_name);
    reset_block();
    expect_equal("drops after reset", ring_status[0].drops, 0);
    expect_equal("head after reset", ring_status[0].head, 0);
    configure(0, 40'h70_0000, 4);
    enable_ring(0);
    for (int n = 0; n < 10; n++) begin
      send_record(0);
      idle_cycles(5);
    end
    wait_drained(3000);
    check_counts(0, 0);
  endtask

  // Sweep the response latency so that the error meets every step of the
  // burst pipeline, including the cycle in which the failing client is picked
  task automatic test_error_at_pick();
    test_name = "error_at_pick";
    for (int unsigned latency = 3; latency <= 12; latency++) begin
      $display("[%0d] test %s: SLVERR on client 2 burst 2, response latency %0d", cycle, test_name,
               latency);
      configure(2, 40'h200_0000, 6);
      configure(3, 40'h300_0000, 6);
      enable_ring(2);
      enable_ring(3);
      b_latency[2] = latency;
      b_latency[3] = latency + 1;
      error_burst[2] = 2;
      for (int n = 0; n < 20; n++) begin
        send_record(2);
        send_record(3);
      end
      wait_drained(5000);
      expect_equal("client 2 stopped", ring_status[2].stopped, 1);
      expect_equal("client 2 head", ring_status[2].head, 2);
      check_counts(2, sent_count[2] - 2);
      check_counts(3, 0);
      expect_equal("client 3 stopped", ring_status[3].stopped, 0);
      reset_block();
    end
  endtask

  // Let the stalled address through and check the burst chosen next
  // The bit of its channel is still set in the cycle of the choice and
  // falls in the next cycle, unless a newer record of the channel is queued.
  task automatic pass_address(int c, int channel, logic falls);
    release awready;
    do begin
      @(posedge clk);
    end while (!(awvalid && awready));

    // Stall again after the edge, so that the handshake is not lost to a
    // force made in the same time step as the clock edge
    @(negedge clk);
    force awready = 1'b0;
    do begin
      @(posedge clk);
    end while (!(awvalid && !awvalid_1));
    expect_equal("client of the next burst", awid, c);
    expect_equal($sformatf("client %0d channel %0d bit in the cycle of the choice", c, channel),
                 queued_2[c][channel], 1);
    expect_equal($sformatf("client %0d channel %0d bit in the cycle after the choice", c, channel),
                 queued_1[c][channel], !falls);
  endtask

  function automatic logic [NUM_CHANNELS-1:0] channel_bit(int channel);
    return NUM_CHANNELS'(1) << channel;
  endfunction

  task automatic expect_bits(string what, logic [CLIENTS-1:0][NUM_CHANNELS-1:0] expected);
    for (int c = 0; c < CLIENTS; c++) begin
      expect_equal($sformatf("%s, client %0d bits", what, c), record_queued[c], expected[c]);
    end
  endtask

  task automatic test_queued_bits();
    logic [CLIENTS-1:0][NUM_CHANNELS-1:0] expected;
    logic [CLIENTS-1:0][NUM_CHANNELS-1:0] snapshot;
    int unsigned drops_before;
    int unsigned four_busy;
    test_name = "queued_bits";
    bits_check_on = 1'b1;
    bits_cycles = 0;
    bits_falls = 0;
    bits_drops = 0;
    bits_failures = 0;

    // Queue records of several channels in every client behind a stalled address
    $display("[%0d] test %s: records of several channels in four queues", cycle, test_name);
    for (int c = 0; c < CLIENTS; c++) begin
      configure(c, AXI_ADDR_W'(40'h300_0000 * (c + 1)), 6);
      enable_ring(c);
    end
    expect_bits("after enable", '0);
    aw_stall_max = 0;
    force awready = 1'b0;

    // The first record is chosen at once and holds the address channel
    send_channel_record(0, 20);
    send_channel_record(1, 5);
    send_channel_record(1, 9);
    send_channel_record(3, 5);
    send_channel_record(0, 23);
    send_channel_record(2, 0);
    send_channel_record(1, 5);
    send_channel_record(3, 17);
    idle_cycles(4);
    expected[0] = channel_bit(23);
    expected[1] = channel_bit(5) | channel_bit(9);
    expected[2] = channel_bit(0);
    expected[3] = channel_bit(5) | channel_bit(17);
    expect_bits("with seven records queued", expected);

    // Let the bursts out one at a time, round robin from client 1
    $display("[%0d] test %s: one burst at a time", cycle, test_name);
    pass_address(1, 5, 1'b0);
    pass_address(2, 0, 1'b1);
    pass_address(3, 5, 1'b1);
    pass_address(0, 23, 1'b1);
    pass_address(1, 9, 1'b1);
    pass_address(3, 17, 1'b1);
    expect_equal("client 1 channel 5 bit with its second record queued", record_queued[1][5], 1);
    pass_address(1, 5, 1'b1);
    expect_bits("with every record chosen", '0);
    release awready;
    wait_drained(3000);
    for (int c = 0; c < CLIENTS; c++) begin
      check_counts(c, 0);
    end
    reset_block();

    // Fill every client's outstanding bursts and queue four more records each
    $display("[%0d] test %s: a disable and a bus error clear only their own client", cycle,
             test_name);
    for (int c = 0; c < CLIENTS; c++) begin
      configure(c, AXI_ADDR_W'(40'h300_0000 * (c + 1)), 6);
      enable_ring(c);
    end
    b_latency[0] = 1500;
    b_latency[1] = 300;
    b_latency[2] = 300;
    b_latency[3] = 1500;
    error_burst[2] = 0;
    for (int n = 0; n < 8; n++) begin
      for (int c = 0; c < CLIENTS; c++) begin
        send_channel_record(c, (6 * c + 5 * n) % NUM_CHANNELS);
      end
    end
    idle_cycles(200);
    for (int c = 0; c < CLIENTS; c++) begin
      expected[c] = '0;
      for (int n = 4; n < 8; n++) begin
        expected[c] |= channel_bit((6 * c + 5 * n) % NUM_CHANNELS);
      end
    end
    expect_bits("with four records queued in each client", expected);

    // Disable client 1
    snapshot = record_queued;
    ring_cfg[1].enable <= 1'b0;
    @(posedge clk);
    expect_equal("client 1 bits in the cycle of the disable", record_queued[1], snapshot[1]);
    @(posedge clk);
    expected = snapshot;
    expected[1] = '0;
    expect_bits("in the cycle after the disable", expected);

    // A record for the disabled ring sets no bit
    idle_cycles(4);
    drops_before = ring_status[1].drops;
    send_channel_record(1, 11);
    idle_cycles(4);
    expect_bits("after a record for the disabled ring", expected);
    expect_equal("client 1 drops after a record for the disabled ring", ring_status[1].drops,
                 drops_before + 1);

    // Bus error on the first burst of client 2
    do begin
      @(posedge clk);
    end while (!(bvalid && bready && bid == 2'd2));
    expect_equal("client 2 response is an error", bresp, 2'b10);
    snapshot = record_queued;
    expect_equal("client 2 bits set in the cycle of the error", snapshot[2] != '0, 1);
    @(posedge clk);
    expected = snapshot;
    expected[2] = '0;
    expect_bits("in the cycle after the bus error", expected);

    // A record for the stopped ring sets no bit
    idle_cycles(2);
    drops_before = ring_status[2].drops;
    send_channel_record(2, 12);
    idle_cycles(4);
    expect_equal("client 2 stopped", ring_status[2].stopped, 1);
    expect_bits("after a record for the stopped ring", expected);
    expect_equal("client 2 drops after a record for the stopped ring", ring_status[2].drops,
                 drops_before + 1);
    wait_drained(10000);
    expect_bits("after the drain", '0);
    check_counts(0, 0);
    check_counts(3, 0);

    // Client 1 lost its four queued records and the late one, and client 2 its
    // failed burst, the three behind it, its four queued records and the late one
    expect_equal("client 1 drops", ring_status[1].drops, 5);
    expect_equal("client 2 drops", ring_status[2].drops, 9);
    expect_equal("client 2 errors", ring_status[2].errors, 1);
    reset_block();

    // A full queue drops the record of a channel that has none queued
    $display("[%0d] test %s: records dropped by a full queue and a full ring", cycle, test_name);
    configure(3, 40'h500_0000, 6);
    enable_ring(3);
    force awready = 1'b0;
    send_channel_record(3, 0);
    for (int channel = 0; channel < NUM_CHANNELS - 1; channel++) begin
      send_channel_record(3, channel);
    end
    send_channel_record(3, 0);
    idle_cycles(4);
    expect_equal("client 3 bits with a full queue", record_queued[3], 24'h7f_ffff);
    send_channel_record(3, 23);
    idle_cycles(4);
    expect_equal("client 3 bits after a record met the full queue", record_queued[3],
                 24'h7f_ffff);
    expect_equal("client 3 drops after a record met the full queue", ring_status[3].drops, 1);
    release awready;
    wait_drained(5000);
    check_counts(3, 1);

    // A full ring drops a record although its queue has room
    configure(0, 40'h600_0000, 4);
    enable_ring(0);
    consumer_on = 1'b0;
    force awready = 1'b0;
    for (int channel = 1; channel <= 16; channel++) begin
      send_channel_record(0, channel);
    end
    idle_cycles(4);
    expected = '0;
    for (int channel = 2; channel <= 16; channel++) begin
      expected[0] |= channel_bit(channel);
    end
    expect_bits("with the ring full", expected);
    send_channel_record(0, 17);
    idle_cycles(4);
    expect_bits("after a record met the full ring", expected);
    expect_equal("client 0 drops after a record met the full ring", ring_status[0].drops, 1);
    release awready;
    wait_drained(5000);
    check_counts(0, 1);
    reset_block();

    // Random traffic of all four clients, with a few channels repeated
    $display("[%0d] test %s: random records of four clients with stalls", cycle, test_name);
    for (int c = 0; c < CLIENTS; c++) begin
      configure(c, AXI_ADDR_W'(40'h300_0000 * (c + 1)), 6);
      enable_ring(c);
      b_latency[c] = $urandom_range(60);
    end
    aw_stall_max = 64;
    w_stall_max = 64;
    stall_percent = 1;
    consumer_delay = 20;
    error_burst[1] = 30;
    four_busy = 0;
    for (int n = 0; n < 500; n++) begin
      send_channel_record($urandom_range(CLIENTS - 1), $urandom_range(1) == 0 ?
                          $urandom_range(3) : $urandom_range(NUM_CHANNELS - 1));
      if (record_queued[0] != '0 && record_queued[1] != '0 && record_queued[2] != '0 &&
          record_queued[3] != '0) begin
        four_busy++;
      end
      if ($urandom_range(1) == 0) begin
        idle_cycles($urandom_range(16));
      end
    end
    aw_stall_max = 0;
    w_stall_max = 0;
    wait_drained(20000);
    expect_bits("after the random traffic", '0);
    expect_equal("cycles with bits set in all four clients", four_busy > 0, 1);
    for (int c = 0; c < CLIENTS; c++) begin
      $display("[%0d] test %s: client %0d wrote %0d records and dropped %0d", cycle, test_name, c,
               written[c], ring_status[c].drops);
      check_counts(c, ring_status[c].drops);
    end

    $display("[%0d] test %s: bits of %0d cycles compared, %0d falls after a choice,", cycle,
             test_name, bits_cycles, bits_falls);
    $display("[%0d] test %s: %0d records dropped, %0d mismatches", cycle, test_name, bits_drops,
             bits_failures);
    expect_equal("cycles compared", bits_cycles > 0, 1);
    bits_check_on = 1'b0;
  endtask

  initial begin
    string only;
    failures = 0;
    checks = 0;
    cycle = 0;
    test_name = "reset";
    rst_n = 1'b0;
    record_valid = 1'b0;
    record_client = '0;
    record = '0;
    bits_check_on = 1'b0;
    if (!$value$plusargs("TEST=%s", only)) begin
      only = "all";
    end
    reset_block();
    if (only == "all" || only == "basic") begin
      test_basic();
      reset_block();
    end
    if (only == "all" || only == "wrap") begin
      test_wrap();
      reset_block();
    end
    if (only == "all" || only == "full") begin
      test_full();
      reset_block();
    end
    if (only == "all" || only == "bus_error") begin
      test_bus_error();
      reset_block();
    end
    if (only == "all" || only == "error_at_pick") begin
      test_error_at_pick();
    end
    if (only == "all" || only == "disable_drain") begin
      test_disable_drain();
      reset_block();
    end
    if (only == "all" || only == "round_robin") begin
      test_round_robin();
      reset_block();
    end
    if (only == "all" || only == "backpressure") begin
      test_backpressure(3);
      reset_block();
    end
    if (only == "all" || only == "random") begin
      test_random(600);
      reset_block();
    end
    if (only == "all" || only == "queued_bits") begin
      test_queued_bits();
      reset_block();
    end
    if (only == "all" || only == "reset_mid_burst") begin
      test_reset_mid_burst();
    end
    $display("%0d checks, %0d failures", checks, failures);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) begin
      $error("DMA unit test failed");
    end
    $finish;
  end

endmodule
