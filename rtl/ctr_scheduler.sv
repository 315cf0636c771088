// Acquisition scheduler

`include "ctr_assert.svh"

module ctr_scheduler
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  sample_time_t                          now_i,
    input  chan_cfg_t    [NUM_CHANNELS-1:0]       chan_cfg_i,
    input  client_t      [NUM_CHANNELS-1:0]       chan_owner_i,
    input  generation_t  [NUM_CHANNELS-1:0]       chan_generation_i,
    input  lock_state_e  [NUM_CHANNELS-1:0]       chan_lock_i,
    input  logic         [ NUM_CLIENTS-1:0][ 3:0] client_weight_i,
    input  logic         [ NUM_CLIENTS-1:0][ 3:0] slot_quota_i,
    input  logic                                  set_cmd_valid_i,
    input  set_cmd_t                              set_cmd_i,
    output set_status_t  [    NUM_SETS-1:0]       set_status_o,
    output logic         [ NUM_CLIENTS-1:0]       search_full_o,
    output logic         [ NUM_CLIENTS-1:0][ 2:0] quota_hold_o,
    input  logic                                  acq_window_valid_i,
    input  acq_window_t                           acq_window_i,
    output logic                                  reserve_valid_o,
    output client_t                               reserve_client_o,
    output logic         [             2:0]       reserve_count_o,
    input  logic                                  reserve_done_i,
    input  logic                                  reserve_granted_i,
    input  buffer_t      [  MAX_BURSTS-1:0]       reserve_buffers_i,
    output logic                                  free_valid_o,
    output buffer_t                               free_buffer_o,
    output logic                                  open_valid_o,
    input  logic                                  open_ready_i,
    output window_desc_t                          open_o,
    output logic                                  update_valid_o,
    output nco_update_t                           update_o,
    output logic                                  abort_valid_o,
    output slot_t                                 abort_slot_o,
    input  logic         [   NUM_SLOTS-1:0]       slot_settled_i,
    input  logic                                  snap_close_valid_i,
    output logic                                  snap_close_ready_o,
    input  close_event_t                          snap_close_i,
    output logic                                  job_valid_o,
    input  logic                                  job_ready_i,
    output acq_job_t                              job_o,
    input  logic                                  eng_result_valid_i,
    output logic                                  eng_result_ready_o,
    input  acq_result_t                           eng_result_i,
    input  logic                                  trk_job_valid_i,
    input  logic                                  trk_job_ready_i,
    output logic                                  ver_job_valid_o,
    input  logic                                  ver_job_ready_i,
    output corr_job_t                             ver_job_o,
    input  logic                                  ver_result_valid_i,
    output logic                                  ver_result_ready_o,
    input  corr_result_t                          ver_result_i,
    output logic                                  handoff_valid_o,
    input  logic                                  handoff_ready_i,
    output handoff_t                              handoff_o,
    input  logic                                  handoff_ack_valid_i,
    input  handoff_ack_t                          handoff_ack_i,
    output logic                                  acq_report_valid_o,
    output acq_report_t                           acq_report_o,
    output logic                                  acq_report_search_o,
    output set_id_t                               acq_report_set_o,
    output logic         [ NUM_CLIENTS-1:0][15:0] offer_skips_o
);

  localparam int unsigned FIRST_DEPTH = NUM_STORES * MAX_BURSTS;
  localparam int unsigned FIRST_ADDR_W = $clog2(FIRST_DEPTH);
  localparam int unsigned BURST_W = $clog2(MAX_BURSTS);
  localparam int unsigned FREE_PORTS = 4;
  localparam int unsigned FREE_CAPTURE = 0;
  localparam int unsigned FREE_DISPATCH = 1;
  localparam int unsigned FREE_VERIFY = 2;
  localparam int unsigned FREE_SETS = 3;

  // Leave the lock state unread, because every window and job carries its own
  // generation, and a slot's settling shows in its close. The deficits and the
  // longest tracking wait are kept for the testbench.
  // verilator lint_off UNUSEDSIGNAL
  lock_state_e [NUM_CHANNELS-1:0] unused_lock;
  logic [NUM_SLOTS-1:0] unused_settled;
  deficit_t [NUM_CLIENTS-1:0] deficits;
  logic [15:0] longest_wait;
  // verilator lint_on UNUSEDSIGNAL

  assign unused_lock = chan_lock_i;
  assign unused_settled = slot_settled_i;

  chan_job_t [NUM_CHANNELS-1:0] jobs;
  logic [1:0] set_valid;
  channel_t [1:0] set_channel;
  job_state_e [1:0] set_state;

  // Kept snapshots
  logic queue_push;
  channel_t queue_channel;
  client_t queue_client;
  logic first_write;
  logic [FIRST_ADDR_W-1:0] first_waddr;
  first_sample_t first_wdata;
  logic first_read;
  logic [FIRST_ADDR_W-1:0] first_raddr;
  first_sample_t first_rdata;
  logic last_write;
  store_t last_waddr;
  last_snapshot_t last_wdata;
  logic dispatch_last_read;
  store_t dispatch_last_addr;
  logic verify_last_read;
  store_t verify_last_addr;
  last_snapshot_t last_rdata;

  // Retained sets and searches
  store_t [NUM_CHANNELS-1:0] chan_store;
  store_t [NUM_SETS-1:0] set_store;
  buffer_t [NUM_SETS-1:0][MAX_BURSTS-1:0] set_buffers;
  logic [NUM_CLIENTS-1:0] search_push;
  search_t search;
  logic [1:0] search_done;
  set_index_t [1:0] search_done_set;
  client_t retain_client;
  channel_t retain_channel;
  logic retain_hit;
  logic retain_valid;
  buffer_t [MAX_BURSTS-1:0] retain_buffers;
  logic [2:0] retain_bursts;
  decim_t retain_decim;

  // Engine hand-over and charges
  flight_t flight;
  logic charge_valid;
  deficit_t charge;
  logic trk_wait;

  // Buffer release
  logic [FREE_PORTS-1:0] free_request;
  logic [FREE_PORTS-1:0] free_grant;
  free_request_t [FREE_PORTS-1:0] free_requests;
  logic free_active_q;
  logic [FREE_PORTS-1:0] free_port_q;
  free_request_t free_list_q;
  logic [BURST_W-1:0] free_index_q;
  logic free_last;

  // Captures, collections and the channel table
  ctr_sched_capture #(
      .COMBINE_EN(COMBINE_EN)
  ) u_capture (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .now_i             (now_i),
      .chan_cfg_i        (chan_cfg_i),
      .chan_generation_i (chan_generation_i),
      .slot_quota_i      (slot_quota_i),
      .chan_store_i      (chan_store),
      .acq_window_valid_i(acq_window_valid_i),
      .acq_window_i      (acq_window_i),
      .reserve_valid_o   (reserve_valid_o),
      .reserve_client_o  (reserve_client_o),
      .reserve_count_o   (reserve_count_o),
      .reserve_done_i    (reserve_done_i),
      .reserve_granted_i (reserve_granted_i),
      .reserve_buffers_i (reserve_buffers_i),
      .quota_hold_o      (quota_hold_o),
      .open_valid_o      (open_valid_o),
      .open_ready_i      (open_ready_i),
      .open_o            (open_o),
      .update_valid_o    (update_valid_o),
      .update_o          (update_o),
      .abort_valid_o     (abort_valid_o),
      .abort_slot_o      (abort_slot_o),
      .snap_close_valid_i(snap_close_valid_i),
      .snap_close_ready_o(snap_close_ready_o),
      .snap_close_i      (snap_close_i),
      .queue_push_o      (queue_push),
      .queue_channel_o   (queue_channel),
      .queue_client_o    (queue_client),
      .first_write_o     (first_write),
      .first_addr_o      (first_waddr),
      .first_data_o      (first_wdata),
      .last_write_o      (last_write),
      .last_addr_o       (last_waddr),
      .last_data_o       (last_wdata),
      .jobs_o            (jobs),
      .set_valid_i       (set_valid),
      .set_channel_i     (set_channel),
      .set_state_i       (set_state),
      .free_valid_o      (free_request[FREE_CAPTURE]),
      .free_o            (free_requests[FREE_CAPTURE]),
      .free_grant_i      (free_grant[FREE_CAPTURE]),
      .skips_o           (offer_skips_o)
  );

  // First sample time and grid offset of every burst of every store
  ctr_ram_1r1w #(
      .WIDTH($bits(first_sample_t)),
      .DEPTH(FIRST_DEPTH)
  ) u_first_times (
      .clk_i  (clk_i),
      .we_i   (first_write),
      .waddr_i(first_waddr),
      .wdata_i(first_wdata),
      .re_i   (first_read),
      .raddr_i(first_raddr),
      .rdata_o(first_rdata)
  );

  // Last snapshot of every store, verification reads first
  ctr_ram_1r1w #(
      .WIDTH($bits(last_snapshot_t)),
      .DEPTH(NUM_STORES)
  ) u_last_snapshots (
      .clk_i  (clk_i),
      .we_i   (last_write),
      .waddr_i(last_waddr),
      .wdata_i(last_wdata),
      .re_i   (dispatch_last_read || verify_last_read),
      .raddr_i(verify_last_read ? verify_last_addr : dispatch_last_addr),
      .rdata_o(last_rdata)
  );

  // Retained sets
  ctr_sched_sets u_sets (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .chan_generation_i(chan_generation_i),
      .cmd_valid_i      (set_cmd_valid_i),
      .cmd_i            (set_cmd_i),
      .retain_client_i  (retain_client),
      .retain_channel_i (retain_channel),
      .retain_hit_o     (retain_hit),
      .retain_valid_i   (retain_valid),
      .retain_buffers_i (retain_buffers),
      .retain_bursts_i  (retain_bursts),
      .retain_decim_i   (retain_decim),
      .search_push_o    (search_push),
      .search_o         (search),
      .search_done_i    (search_done),
      .search_done_set_i(search_done_set),
      .status_o         (set_status_o),
      .buffers_o        (set_buffers),
      .search_full_o    (search_full_o),
      .chan_store_o     (chan_store),
      .set_store_o      (set_store),
      .free_valid_o     (free_request[FREE_SETS]),
      .free_o           (free_requests[FREE_SETS]),
      .free_grant_i     (free_grant[FREE_SETS]),
      .free_done_i      (free_last && free_port_q[FREE_SETS])
  );

  // Client queues and weighted dispatch to the engine
  ctr_sched_dispatch u_dispatch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .chan_cfg_i       (chan_cfg_i),
      .chan_owner_i     (chan_owner_i),
      .chan_generation_i(chan_generation_i),
      .client_weight_i  (client_weight_i),
      .jobs_i           (jobs),
      .chan_store_i     (chan_store),
      .set_store_i      (set_store),
      .set_status_i     (set_status_o),
      .set_buffers_i    (set_buffers),
      .queue_push_i     (queue_push),
      .queue_channel_i  (queue_channel),
      .queue_client_i   (queue_client),
      .search_push_i    (search_push),
      .search_i         (search),
      .first_read_o     (first_read),
      .first_addr_o     (first_raddr),
      .first_data_i     (first_rdata),
      .last_read_o      (dispatch_last_read),
      .last_addr_o      (dispatch_last_addr),
      .last_grant_i     (dispatch_last_read && !verify_last_read),
      .last_data_i      (last_rdata),
      .job_valid_o      (job_valid_o),
      .job_ready_i      (job_ready_i),
      .job_o            (job_o),
      .flight_o         (flight),
      .charge_valid_i   (charge_valid),
      .charge_client_i  (eng_result_i.job.client),
      .charge_i         (charge),
      .deficit_o        (deficits),
      .set_valid_o      (set_valid[0]),
      .set_channel_o    (set_channel[0]),
      .set_state_o      (set_state[0]),
      .search_done_o    (search_done[0]),
      .search_done_set_o(search_done_set[0]),
      .free_valid_o     (free_request[FREE_DISPATCH]),
      .free_o           (free_requests[FREE_DISPATCH]),
      .free_grant_i     (free_grant[FREE_DISPATCH])
  );

  // Charge the reported cycles less the estimate taken at hand-over
  assign charge_valid = eng_result_valid_i && eng_result_ready_o;
  assign charge = deficit_t'(job_estimate(
      eng_result_i.job.guard_rows
  )) - deficit_t'(eng_result_i.cycles);

  // Verification, hand-off and report
  ctr_sched_verify u_verify (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .now_i              (now_i),
      .chan_cfg_i         (chan_cfg_i),
      .chan_owner_i       (chan_owner_i),
      .chan_generation_i  (chan_generation_i),
      .flight_push_i      (job_valid_o && job_ready_i),
      .flight_i           (flight),
      .eng_result_valid_i (eng_result_valid_i),
      .eng_result_ready_o (eng_result_ready_o),
      .eng_result_i       (eng_result_i),
      .last_read_o        (verify_last_read),
      .last_addr_o        (verify_last_addr),
      .last_grant_i       (verify_last_read),
      .last_data_i        (last_rdata),
      .trk_wait_i         (trk_wait),
      .ver_job_valid_o    (ver_job_valid_o),
      .ver_job_ready_i    (ver_job_ready_i),
      .ver_job_o          (ver_job_o),
      .ver_result_valid_i (ver_result_valid_i),
      .ver_result_ready_o (ver_result_ready_o),
      .ver_result_i       (ver_result_i),
      .handoff_valid_o    (handoff_valid_o),
      .handoff_ready_i    (handoff_ready_i),
      .handoff_o          (handoff_o),
      .handoff_ack_valid_i(handoff_ack_valid_i),
      .handoff_ack_i      (handoff_ack_i),
      .acq_report_valid_o (acq_report_valid_o),
      .acq_report_o       (acq_report_o),
      .acq_report_search_o(acq_report_search_o),
      .acq_report_set_o   (acq_report_set_o),
      .retain_client_o    (retain_client),
      .retain_channel_o   (retain_channel),
      .retain_hit_i       (retain_hit),
      .retain_valid_o     (retain_valid),
      .retain_buffers_o   (retain_buffers),
      .retain_bursts_o    (retain_bursts),
      .retain_decim_o     (retain_decim),
      .search_done_o      (search_done[1]),
      .search_done_set_o  (search_done_set[1]),
      .set_valid_o        (set_valid[1]),
      .set_channel_o      (set_channel[1]),
      .set_state_o        (set_state[1]),
      .free_valid_o       (free_request[FREE_VERIFY]),
      .free_o             (free_requests[FREE_VERIFY]),
      .free_grant_i       (free_grant[FREE_VERIFY])
  );

  // Correlator reservation
  ctr_sched_reserve u_reserve (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .trk_job_valid_i   (trk_job_valid_i),
      .trk_job_ready_i   (trk_job_ready_i),
      .ver_job_valid_i   (ver_job_valid_o),
      .ver_job_ready_i   (ver_job_ready_i),
      .ver_result_valid_i(ver_result_valid_i),
      .ver_result_ready_i(ver_result_ready_o),
      .trk_wait_o        (trk_wait),
      .longest_wait_o    (longest_wait)
  );

  // Grant one release at a time, verification first
  always_comb begin
    free_grant = '0;
    if (!free_active_q) begin
      if (free_request[FREE_VERIFY]) begin
        free_grant[FREE_VERIFY] = 1'b1;
      end else if (free_request[FREE_DISPATCH]) begin
        free_grant[FREE_DISPATCH] = 1'b1;
      end else if (free_request[FREE_SETS]) begin
        free_grant[FREE_SETS] = 1'b1;
      end else if (free_request[FREE_CAPTURE]) begin
        free_grant[FREE_CAPTURE] = 1'b1;
      end
    end
  end

  // Return the granted buffers one per cycle
  assign free_last = free_active_q && 3'(free_index_q) + 3'd1 == free_list_q.count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_active_q <= 1'b0;
      free_port_q   <= '0;
      free_list_q   <= '0;
      free_index_q  <= '0;
    end else if (|free_grant) begin
      free_active_q <= 1'b1;
      free_port_q   <= free_grant;
      free_index_q  <= '0;
      for (int unsigned r = 0; r < FREE_PORTS; r++) begin
        if (free_grant[r]) begin
          free_list_q <= free_requests[r];
        end
      end
    end else if (free_active_q) begin
      free_index_q <= free_index_q + 1'b1;
      if (free_last) begin
        free_active_q <= 1'b0;
      end
    end
  end

  assign free_valid_o  = free_active_q;
  assign free_buffer_o = free_list_q.buffer[free_index_q];

`ifndef SYNTHESIS
  // Buffers held by jobs and sets, for the release check
  logic [NUM_BUFFERS-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (reserve_done_i && reserve_granted_i) begin
        for (int unsigned k = 0; k < MAX_BURSTS; k++) begin
          if (3'(k) < reserve_count_o) begin
            held_q[reserve_buffers_i[k]] <= 1'b1;
          end
        end
      end
      if (free_valid_o) begin
        held_q[free_buffer_o] <= 1'b0;
      end
    end
  end
`endif

  // Check jobs, buffers and releases
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(FreeHeldBuffer, !free_valid_o || held_q[free_buffer_o])
  `CTR_ASSERT(FreeCountValid,
              !free_active_q || (free_list_q.count != '0 && free_list_q.count <= 3'(MAX_BURSTS)))
  `CTR_ASSERT(GrantFreeBuffers,
              !(reserve_done_i && reserve_granted_i) || !held_q[reserve_buffers_i[0]])
  `CTR_ASSERT(OneGrant, $onehot0(free_grant))
  `CTR_ASSERT(SetDifferentChannels, !(&set_valid) || set_channel[0] != set_channel[1])
  `CTR_ASSERT(RetainOnlyWithoutFree, !retain_valid || !free_request[FREE_VERIFY])
  `CTR_ASSERT_KNOWN(JobValidKnown, job_valid_o)
  `CTR_ASSERT_KNOWN(OpenValidKnown, open_valid_o)
  `CTR_ASSERT_KNOWN(VerifyValidKnown, ver_job_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
