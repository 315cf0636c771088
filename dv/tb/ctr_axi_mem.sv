// AXI4 write memory

`include "ctr_assert.svh"

module ctr_axi_mem
  import ctr_pkg::*;
  import ctr_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Write address
    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  logic [  AXI_ID_W-1:0] awid_i,
    input  logic [AXI_ADDR_W-1:0] awaddr_i,
    input  logic [           7:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,
    input  logic [           3:0] awcache_i,
    input  logic [           2:0] awprot_i,

    // Write data
    input  logic                  wvalid_i,
    output logic                  wready_o,
    input  logic [AXI_DATA_W-1:0] wdata_i,
    input  logic [           7:0] wstrb_i,
    input  logic                  wlast_i,

    // Write response
    output logic                bvalid_o,
    input  logic                bready_i,
    output logic [AXI_ID_W-1:0] bid_o,
    output logic [         1:0] bresp_o,

    // Completed bursts, one cycle each
    output logic                           done_valid_o,
    output logic          [  AXI_ID_W-1:0] done_id_o,
    output logic          [AXI_ADDR_W-1:0] done_addr_o,
    output record_words_t                  done_data_o,
    output logic          [           1:0] done_resp_o
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    bit                    error;
  } address_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [7:0]            strb;
    logic                  last;
  } beat_t;

  typedef struct {
    longint unsigned       due;
    logic [AXI_ADDR_W-1:0] addr;
    record_words_t         data;
    logic [1:0]            resp;
  } response_t;

  // Settings
  int unsigned b_latency[NUM_CLIENTS];
  int unsigned b_latency_max[NUM_CLIENTS];
  int unsigned aw_stall_max;
  int unsigned w_stall_max;
  int unsigned ready_period;
  int unsigned aw_ready_phase;
  int unsigned w_ready_phase;
  int unsigned stall_run_min;
  int unsigned stall_run_max;
  bit error_bursts[NUM_CLIENTS][int unsigned];

  // State
  logic [AXI_DATA_W-1:0] memory[logic [AXI_ADDR_W-4:0]];
  address_t addresses[$];
  beat_t beats[$];
  response_t responses[NUM_CLIENTS][$];
  longint unsigned now;
  int unsigned aw_count[NUM_CLIENTS];
  int unsigned b_count[NUM_CLIENTS];
  int unsigned outstanding[NUM_CLIENTS];
  int unsigned aw_stall_left;
  int unsigned w_stall_left;
  int unsigned longest_aw_stall;
  int unsigned longest_w_stall;
  int unsigned longest_b_latency;
  int unsigned aw_run_left;
  int unsigned w_run_left;
  int unsigned w_beat;
  int unsigned next_client;
  logic [31:0] stall_state;
  int unsigned passed;
  int unsigned failed;

  initial begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      b_latency[c] = 0;
      b_latency_max[c] = 0;
    end
    aw_stall_max = 0;
    w_stall_max  = 0;
    ready_period = 0;
    aw_ready_phase = 0;
    w_ready_phase = 0;
    stall_run_min = 0;
    stall_run_max = 0;
    stall_state  = 32'h9E37_79B9 ^ $urandom();
    if (stall_state == 0) stall_state = 32'h9E37_79B9;
    passed = 0;
    failed = 0;
    now = 0;
    longest_aw_stall = 0;
    longest_w_stall = 0;
    longest_b_latency = 0;
  end

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("axi: %s", what);
    end
  endfunction

  // Settings from tests and scripts
  function automatic void set_latency(input int unsigned client, input int unsigned cycles);
    b_latency[client] = cycles;
    b_latency_max[client] = cycles;
  endfunction

  // B latency drawn afresh for every burst
  function automatic void set_latency_range(input int unsigned client, input int unsigned low,
                                            input int unsigned high);
    b_latency[client] = low;
    b_latency_max[client] = high;
  endfunction

  // AWREADY and WREADY high in one cycle of every period, each at its own phase
  function automatic void set_ready_period(input int unsigned period, input int unsigned aw_phase,
                                           input int unsigned w_phase);
    ready_period = period;
    aw_ready_phase = aw_phase % period;
    w_ready_phase = w_phase % period;
  endfunction

  // AWREADY and WREADY low for random runs of low to high cycles, high for one cycle between runs
  function automatic void set_stall_runs(input int unsigned low, input int unsigned high);
    stall_run_min = low;
    stall_run_max = high;
  endfunction

  // Keep the largest stall bound given
  function automatic void set_stalls(input int unsigned aw_max, input int unsigned w_max);
    if (aw_max > aw_stall_max) aw_stall_max = aw_max;
    if (w_max > w_stall_max) w_stall_max = w_max;
  endfunction

  function automatic void clear_settings();
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      b_latency[c] = 0;
      b_latency_max[c] = 0;
      error_bursts[c].delete();
    end
    aw_stall_max = 0;
    w_stall_max  = 0;
    ready_period = 0;
    stall_run_min = 0;
    stall_run_max = 0;
  endfunction

  function automatic void inject_error(input int unsigned client, input int unsigned burst);
    error_bursts[client][burst] = 1'b1;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_word(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-4:0] index;
    index = addr[AXI_ADDR_W-1:3];
    return memory.exists(index) ? memory[index] : '0;
  endfunction

  function automatic record_words_t read_record(input logic [AXI_ADDR_W-1:0] addr);
    record_words_t words;
    for (int w = 0; w < RECORD_BEATS; w++) words[w] = read_word(addr + AXI_ADDR_W'(8 * w));
    return words;
  endfunction

  // Draw the next stall decision
  function automatic logic [31:0] draw();
    logic [31:0] state;
    state = stall_state;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    stall_state = state;
    return state;
  endfunction

  // Draw a stall run length
  function automatic int unsigned draw_run();
    return stall_run_min + draw() % (stall_run_max - stall_run_min + 1);
  endfunction

  // Pair one burst with its beats when its last beat has arrived
  function automatic void complete_burst();
    address_t address;
    response_t response;
    int last_index;
    logic [AXI_ADDR_W-4:0] index;
    logic [AXI_DATA_W-1:0] word;
    int unsigned latency;

    last_index = -1;
    for (int b = 0; b < beats.size(); b++) begin
      if (beats[b].last) begin
        last_index = b;
        break;
      end
    end
    if (addresses.size() == 0 || last_index < 0) return;

    address = addresses.pop_front();
    check(last_index + 1 == int'(address.len) + 1, $sformatf(
          "burst at %h has %0d beats, awlen %0d", address.addr, last_index + 1, address.len));
    latency = b_latency[address.id];
    if (b_latency_max[address.id] > latency) begin
      latency += draw() % (b_latency_max[address.id] - latency + 1);
    end
    if (latency > longest_b_latency) longest_b_latency = latency;
    response.due  = now + longint'(latency);
    response.addr = address.addr;
    response.resp = address.error ? RESP_SLVERR : RESP_OKAY;
    response.data = '0;

    // Write the beats unless the burst is refused
    for (int b = 0; b <= last_index; b++) begin
      beat_t beat;
      beat = beats.pop_front();
      if (b < RECORD_BEATS) response.data[b] = beat.data;
      if (!address.error) begin
        index = address.addr[AXI_ADDR_W-1:3] + (AXI_ADDR_W - 3)'(b);
        word  = memory.exists(index) ? memory[index] : '0;
        for (int k = 0; k < 8; k++) begin
          if (beat.strb[k]) word[8*k+:8] = beat.data[8*k+:8];
        end
        memory[index] = word;
      end
    end
    responses[address.id].push_back(response);
  endfunction

  // Channel handshakes, pairing, responses and stalls
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      done_valid_o <= 1'b0;
      done_id_o <= '0;
      done_addr_o <= '0;
      done_data_o <= '0;
      done_resp_o <= '0;
      addresses.delete();
      beats.delete();
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        responses[c].delete();
        aw_count[c] = 0;
        b_count[c] = 0;
        outstanding[c] = 0;
      end
      aw_stall_left = 0;
      w_stall_left = 0;
      aw_run_left = 0;
      w_run_left = 0;
      w_beat = 0;
      next_client = 0;
    end else begin
      now++;
      done_valid_o <= 1'b0;

      // Accept an address
      if (awvalid_i && awready_o) begin
        address_t address;
        address.id = awid_i;
        address.addr = awaddr_i;
        address.len = awlen_i;
        address.error = error_bursts[awid_i].exists(aw_count[awid_i]);
        if (address.error) begin
          $display("axi: burst %0d of client %0d at %h gets SLVERR", aw_count[awid_i], awid_i,
                   awaddr_i);
        end
        addresses.push_back(address);
        aw_count[awid_i]++;
        outstanding[awid_i]++;
        check(outstanding[awid_i] <= MAX_OUTSTANDING, $sformatf(
              "client %0d has %0d bursts outstanding", awid_i, outstanding[awid_i]));
      end

      // Accept a data beat
      if (wvalid_i && wready_o) begin
        beat_t beat;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        beats.push_back(beat);
        w_beat = wlast_i ? 0 : w_beat + 1;
      end
      complete_burst();

      // Retire a response, or offer the next one that is due
      if (bvalid_o && bready_i) begin
        response_t response;
        response = responses[bid_o].pop_front();
        done_valid_o <= 1'b1;
        done_id_o <= bid_o;
        done_addr_o <= response.addr;
        done_data_o <= response.data;
        done_resp_o <= response.resp;
        outstanding[bid_o]--;
        b_count[bid_o]++;
        bvalid_o <= 1'b0;
      end else if (!bvalid_o) begin
        for (int k = 0; k < NUM_CLIENTS; k++) begin
          int unsigned c;
          c = (next_client + k) % NUM_CLIENTS;
          if (responses[c].size() != 0 && responses[c][0].due <= now) begin
            bvalid_o <= 1'b1;
            bid_o <= AXI_ID_W'(c);
            bresp_o <= responses[c][0].resp;
            next_client = (c + 1) % NUM_CLIENTS;
            break;
          end
        end
      end

      // Stall the ready lines for bounded random runs
      if (aw_stall_left != 0) begin
        aw_stall_left--;
        awready_o <= 1'b0;
      end else if (aw_stall_max != 0 && draw() % 8 == 0) begin
        aw_stall_left = draw() % aw_stall_max;
        awready_o <= 1'b0;
        if (aw_stall_left + 1 > longest_aw_stall) longest_aw_stall = aw_stall_left + 1;
      end else begin
        awready_o <= 1'b1;
      end
      if (w_stall_left != 0) begin
        w_stall_left--;
        wready_o <= 1'b0;
      end else if (w_stall_max != 0 && draw() % 8 == 0) begin
        w_stall_left = draw() % w_stall_max;
        wready_o <= 1'b0;
        if (w_stall_left + 1 > longest_w_stall) longest_w_stall = w_stall_left + 1;
      end else begin
        wready_o <= 1'b1;
      end

      // Replace the ready lines by a fixed period or by random runs when either is set
      if (ready_period != 0) begin
        awready_o <= (now % ready_period) == aw_ready_phase;
        wready_o  <= (now % ready_period) == w_ready_phase;
        if (ready_period - 1 > longest_aw_stall) longest_aw_stall = ready_period - 1;
        if (ready_period - 1 > longest_w_stall) longest_w_stall = ready_period - 1;
      end else if (stall_run_max != 0) begin
        if (aw_run_left != 0) begin
          aw_run_left--;
          awready_o <= 1'b0;
        end else if (!awready_o) begin
          awready_o <= 1'b1;
        end else begin
          aw_run_left = draw_run();
          if (aw_run_left > longest_aw_stall) longest_aw_stall = aw_run_left;
          aw_run_left--;
          awready_o <= 1'b0;
        end
        if (w_run_left != 0) begin
          w_run_left--;
          wready_o <= 1'b0;
        end else if (!wready_o) begin
          wready_o <= 1'b1;
        end else begin
          w_run_left = draw_run();
          if (w_run_left > longest_w_stall) longest_w_stall = w_run_left;
          w_run_left--;
          wready_o <= 1'b0;
        end
      end
    end
  end

  // Protocol checks
  `CTR_ASSERT_HANDSHAKE(axi_aw, awvalid_i, awready_o, {awid_i, awaddr_i, awlen_i, awsize_i,
                                                       awburst_i, awcache_i, awprot_i})
  `CTR_ASSERT_HANDSHAKE(axi_w, wvalid_i, wready_o, {wdata_i, wstrb_i, wlast_i})
  `CTR_ASSERT(axi_aw_len, awvalid_i |-> awlen_i == 8'(RECORD_BEATS - 1))
  `CTR_ASSERT(axi_aw_size, awvalid_i |-> awsize_i == 3'd3)
  `CTR_ASSERT(axi_aw_incr, awvalid_i |-> awburst_i == BURST_INCR)
  `CTR_ASSERT(axi_aw_cache_prot, awvalid_i |-> awcache_i == 4'd0 && awprot_i == 3'd0)
  `CTR_ASSERT(axi_aw_aligned, awvalid_i |-> awaddr_i[4:0] == 5'd0)
  `CTR_ASSERT(axi_w_last_on_fourth, wvalid_i |-> wlast_i == (w_beat == RECORD_BEATS - 1))
  `CTR_ASSERT_KNOWN(axi_aw_valid_known, awvalid_i)
  `CTR_ASSERT_KNOWN(axi_w_valid_known, wvalid_i)
  `CTR_ASSERT_KNOWN(axi_b_ready_known, bready_i)

endmodule
