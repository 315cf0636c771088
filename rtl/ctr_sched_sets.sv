// Scheduler retained snapshot sets

`include "ctr_assert.svh"

module ctr_sched_sets
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  generation_t   [NUM_CHANNELS-1:0]                 chan_generation_i,
    input  logic                                             cmd_valid_i,
    input  set_cmd_t                                         cmd_i,
    input  client_t                                          retain_client_i,
    input  channel_t                                         retain_channel_i,
    output logic                                             retain_hit_o,
    input  logic                                             retain_valid_i,
    input  buffer_t       [  MAX_BURSTS-1:0]                 retain_buffers_i,
    input  logic          [             2:0]                 retain_bursts_i,
    input  decim_t                                           retain_decim_i,
    output logic          [ NUM_CLIENTS-1:0]                 search_push_o,
    output search_t                                          search_o,
    input  logic          [             1:0]                 search_done_i,
    input  set_index_t    [             1:0]                 search_done_set_i,
    output set_status_t   [    NUM_SETS-1:0]                 status_o,
    output buffer_t       [    NUM_SETS-1:0][MAX_BURSTS-1:0] buffers_o,
    output logic          [ NUM_CLIENTS-1:0]                 search_full_o,
    output store_t        [NUM_CHANNELS-1:0]                 chan_store_o,
    output store_t        [    NUM_SETS-1:0]                 set_store_o,
    output logic                                             free_valid_o,
    output free_request_t                                    free_o,
    input  logic                                             free_grant_i,
    input  logic                                             free_done_i
);

  localparam int unsigned CLIENT_COUNT_W = $clog2(SEARCH_DEPTH + 1);

  // Set table and stores
  set_status_t [NUM_SETS-1:0] sets_q;
  buffer_t [NUM_SETS-1:0][MAX_BURSTS-1:0] buffers_q;
  store_t [NUM_CHANNELS-1:0] chan_store_q;
  store_t [NUM_SETS-1:0] set_store_q;
  logic [NUM_CLIENTS-1:0][CLIENT_COUNT_W-1:0] client_searches_q;

  // Release in progress
  logic release_active_q;
  logic release_wait_q;
  set_index_t release_set_q;
  logic release_found;
  set_index_t release_next;

  // Command decode
  set_index_t cmd_set;
  logic cmd_retain;
  logic cmd_search;
  logic cmd_release;
  logic retain_found;
  set_index_t retain_set;

  assign cmd_set = {cmd_i.client, cmd_i.set};
  assign cmd_retain = cmd_valid_i && cmd_i.op == SET_OP_RETAIN;
  assign cmd_search = cmd_valid_i && cmd_i.op == SET_OP_SEARCH;
  assign cmd_release = cmd_valid_i && cmd_i.op == SET_OP_RELEASE;

  // Find the armed set of a finishing job, unless it is released in this cycle
  always_comb begin
    retain_found = 1'b0;
    retain_set   = '0;
    for (int s = SETS_PER_CLIENT - 1; s >= 0; s--) begin
      if (sets_q[{retain_client_i, set_id_t'(s)}].state == SET_ARMED &&
          sets_q[{retain_client_i, set_id_t'(s)}].channel == retain_channel_i &&
          !(cmd_release && cmd_set == {retain_client_i, set_id_t'(s)})) begin
        retain_found = 1'b1;
        retain_set   = {retain_client_i, set_id_t'(s)};
      end
    end
  end

  assign retain_hit_o = retain_found;

  // Pick the next set to release
  always_comb begin
    release_found = 1'b0;
    release_next  = '0;
    for (int s = NUM_SETS - 1; s >= 0; s--) begin
      if (sets_q[s].state == SET_RELEASING) begin
        release_found = 1'b1;
        release_next  = set_index_t'(s);
      end
    end
  end

  // Apply commands, retains, finished searches and releases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sets_q <= '0;
      buffers_q <= '0;
      client_searches_q <= '0;
      release_active_q <= 1'b0;
      release_wait_q <= 1'b0;
      release_set_q <= '0;
      for (int unsigned n = 0; n < NUM_CHANNELS; n++) begin
        chan_store_q[n] <= store_t'(n);
      end
      for (int unsigned s = 0; s < NUM_SETS; s++) begin
        set_store_q[s] <= store_t'(NUM_CHANNELS + s);
      end
    end else begin
      if (cmd_retain) begin
        sets_q[cmd_set].state   <= SET_ARMED;
        sets_q[cmd_set].channel <= cmd_i.channel;
      end
      if (cmd_release) begin
        sets_q[cmd_set].state <= (sets_q[cmd_set].state == SET_ARMED) ? SET_FREE : SET_RELEASING;
      end

      // Hand the channel's store to the set and take the set's spare one
      if (retain_valid_i) begin
        sets_q[retain_set].state <= SET_HELD;
        sets_q[retain_set].bursts <= retain_bursts_i;
        sets_q[retain_set].decim <= retain_decim_i;
        buffers_q[retain_set] <= retain_buffers_i;
        set_store_q[retain_set] <= chan_store_q[channel_entry(retain_channel_i)];
        chan_store_q[retain_channel_i] <= set_store_q[retain_set];
      end

      // Count searches per set and per client
      for (int unsigned s = 0; s < NUM_SETS; s++) begin
        sets_q[s].searches <= sets_q[s].searches +
            search_count_t'(cmd_search && cmd_set == set_index_t'(s)) -
            search_count_t'(search_done_i[0] && search_done_set_i[0] == set_index_t'(s)) -
            search_count_t'(search_done_i[1] && search_done_set_i[1] == set_index_t'(s));
      end
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        client_searches_q[c] <= client_searches_q[c] +
            CLIENT_COUNT_W'(cmd_search && cmd_i.client == client_t'(c)) -
            CLIENT_COUNT_W'(search_done_i[0] && client_t'(search_done_set_i[0] >> $clog2(
            SETS_PER_CLIENT)) == client_t'(c)) - CLIENT_COUNT_W
            '(search_done_i[1] &&
              client_t'(search_done_set_i[1] >> $clog2(SETS_PER_CLIENT)) == client_t'(c));
      end

      // Return a released set's buffers one set at a time. The set reads free
      // only once its last buffer is back, so BUF_IN_USE never lags the state.
      if (!release_active_q && !release_wait_q && release_found) begin
        release_active_q <= 1'b1;
        release_set_q <= release_next;
      end else if (release_active_q && free_grant_i) begin
        release_active_q <= 1'b0;
        release_wait_q   <= 1'b1;
      end else if (release_wait_q && free_done_i) begin
        release_wait_q <= 1'b0;
        sets_q[release_set_q].state <= SET_FREE;
      end
    end
  end

  // Queue a search for the client
  always_comb begin
    search_push_o = '0;
    search_push_o[cmd_i.client] = cmd_search;
    search_o.set = cmd_i.set;
    search_o.channel = cmd_i.channel;
    search_o.generation = chan_generation_i[channel_entry(cmd_i.channel)];
    search_o.rate = cmd_i.rate;
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_full
    assign search_full_o[c] = 32'(client_searches_q[c]) >= SEARCH_DEPTH;
  end

  assign free_valid_o = release_active_q;
  assign free_o.buffer = buffers_q[release_set_q];
  assign free_o.count = sets_q[release_set_q].bursts;

  assign status_o = sets_q;
  assign buffers_o = buffers_q;
  assign chan_store_o = chan_store_q;
  assign set_store_o = set_store_q;

  // Check the set rules kept by the register checks
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(RetainOnlyFreeSet, !cmd_retain || sets_q[cmd_set].state == SET_FREE)
  `CTR_ASSERT(SearchOnlyHeldSet, !cmd_search || sets_q[cmd_set].state == SET_HELD)
  `CTR_ASSERT(SearchRoom, !cmd_search || !search_full_o[cmd_i.client])
  `CTR_ASSERT(
      ReleaseArmedOrIdleSet,
      !cmd_release || sets_q[cmd_set].state == SET_ARMED || (sets_q[cmd_set].state == SET_HELD && sets_q[cmd_set].searches == '0))
  `CTR_ASSERT(RetainArmedSet, !retain_valid_i || retain_found)
  `CTR_ASSERT(
      ReleaseHasBuffers,
      !release_active_q || (sets_q[release_set_q].bursts != '0 && sets_q[release_set_q].state == SET_RELEASING))
  `CTR_ASSERT(ReleaseWaitsOnReleasingSet,
              !release_wait_q || sets_q[release_set_q].state == SET_RELEASING)
  `CTR_ASSERT(ReleaseDoneAfterGrant, !free_done_i || release_wait_q)
  `CTR_ASSERT(SearchDoneCounted, !search_done_i[0] || sets_q[search_done_set_i[0]].searches != '0)
  `CTR_ASSERT_HANDSHAKE(FreeStable, free_valid_o, free_grant_i, free_o)
  // verilator lint_on SYNCASYNCNET

endmodule
