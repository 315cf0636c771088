// Acquisition scheduler

`include "ctr_assert.svh"

module ctr_scheduler
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  sample_time_t                         now_i,
    input  chan_cfg_t    [NUM_CHANNELS-1:0]      chan_cfg_i,
    input  client_t      [NUM_CHANNELS-1:0]      chan_owner_i,
    input  generation_t  [NUM_CHANNELS-1:0]      chan_generation_i,
    input  lock_state_e  [NUM_CHANNELS-1:0]      chan_lock_i,
    input  logic         [ NUM_CLIENTS-1:0][3:0] client_weight_i,
    input  logic         [ NUM_CLIENTS-1:0][3:0] slot_quota_i,
    input  logic                                 acq_window_valid_i,
    input  acq_window_t                          acq_window_i,
    output logic                                 reserve_valid_o,
    output client_t                              reserve_client_o,
    output logic         [             2:0]      reserve_count_o,
    input  logic                                 reserve_done_i,
    input  logic                                 reserve_granted_i,
    input  buffer_t      [  MAX_BURSTS-1:0]      reserve_buffers_i,
    output logic                                 free_valid_o,
    output buffer_t                              free_buffer_o,
    output logic                                 open_valid_o,
    input  logic                                 open_ready_i,
    output window_desc_t                         open_o,
    output logic                                 update_valid_o,
    output nco_update_t                          update_o,
    input  logic         [   NUM_SLOTS-1:0]      slot_settled_i,
    input  logic                                 snap_close_valid_i,
    output logic                                 snap_close_ready_o,
    input  close_event_t                         snap_close_i,
    output logic                                 job_valid_o,
    input  logic                                 job_ready_i,
    output acq_job_t                             job_o,
    input  logic                                 eng_result_valid_i,
    output logic                                 eng_result_ready_o,
    input  acq_result_t                          eng_result_i,
    output logic                                 ver_job_valid_o,
    input  logic                                 ver_job_ready_i,
    output corr_job_t                            ver_job_o,
    input  logic                                 ver_result_valid_i,
    output logic                                 ver_result_ready_o,
    input  corr_result_t                         ver_result_i,
    output logic                                 handoff_valid_o,
    input  logic                                 handoff_ready_i,
    output handoff_t                             handoff_o,
    input  logic                                 handoff_ack_valid_i,
    input  handoff_ack_t                         handoff_ack_i,
    output logic                                 acq_report_valid_o,
    output acq_report_t                          acq_report_o
);

  localparam int unsigned FIRST_DEPTH = NUM_CHANNELS * MAX_BURSTS;
  localparam int unsigned FIRST_ADDR_W = $clog2(FIRST_DEPTH);
  localparam int unsigned BURST_W = $clog2(MAX_BURSTS);

  // Leave the owner and lock state unread, because every window and job
  // carries its own client and generation. Dispatch is plain round robin, so
  // the weights are unread too, and a slot's settling shows in its close.
  // verilator lint_off UNUSEDSIGNAL
  client_t [NUM_CHANNELS-1:0] unused_owner;
  lock_state_e [NUM_CHANNELS-1:0] unused_lock;
  logic [NUM_CLIENTS-1:0][3:0] unused_weight;
  logic [NUM_SLOTS-1:0] unused_settled;
  logic [NUM_CLIENTS-1:0][15:0] skips;
  // verilator lint_on UNUSEDSIGNAL

  assign unused_owner = chan_owner_i;
  assign unused_lock = chan_lock_i;
  assign unused_weight = client_weight_i;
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
  sample_time_t first_wdata;
  logic first_read;
  logic [FIRST_ADDR_W-1:0] first_raddr;
  sample_time_t first_rdata;
  logic last_write;
  channel_t last_waddr;
  last_snapshot_t last_wdata;
  logic dispatch_last_read;
  channel_t dispatch_last_addr;
  logic verify_last_read;
  channel_t verify_last_addr;
  last_snapshot_t last_rdata;

  // Buffer release
  logic [2:0] free_request;
  logic [2:0] free_grant;
  free_request_t [2:0] free_requests;
  logic free_active_q;
  free_request_t free_list_q;
  logic [BURST_W-1:0] free_index_q;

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
      .acq_window_valid_i(acq_window_valid_i),
      .acq_window_i      (acq_window_i),
      .reserve_valid_o   (reserve_valid_o),
      .reserve_client_o  (reserve_client_o),
      .reserve_count_o   (reserve_count_o),
      .reserve_done_i    (reserve_done_i),
      .reserve_granted_i (reserve_granted_i),
      .reserve_buffers_i (reserve_buffers_i),
      .open_valid_o      (open_valid_o),
      .open_ready_i      (open_ready_i),
      .open_o            (open_o),
      .update_valid_o    (update_valid_o),
      .update_o          (update_o),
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
      .free_valid_o      (free_request[0]),
      .free_o            (free_requests[0]),
      .free_grant_i      (free_grant[0]),
      .skips_o           (skips)
  );

  // First sample time of every burst
  ctr_ram_1r1w #(
      .WIDTH(TIME_W),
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

  // Last snapshot of every collection, verification reads first
  ctr_ram_1r1w #(
      .WIDTH($bits(last_snapshot_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_last_snapshots (
      .clk_i  (clk_i),
      .we_i   (last_write),
      .waddr_i(last_waddr),
      .wdata_i(last_wdata),
      .re_i   (dispatch_last_read || verify_last_read),
      .raddr_i(verify_last_read ? verify_last_addr : dispatch_last_addr),
      .rdata_o(last_rdata)
  );

  // Client queues and dispatch to the engine
  ctr_sched_dispatch #(
      .COMBINE_EN(COMBINE_EN)
  ) u_dispatch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .chan_cfg_i       (chan_cfg_i),
      .chan_generation_i(chan_generation_i),
      .jobs_i           (jobs),
      .queue_push_i     (queue_push),
      .queue_channel_i  (queue_channel),
      .queue_client_i   (queue_client),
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
      .set_valid_o      (set_valid[0]),
      .set_channel_o    (set_channel[0]),
      .set_state_o      (set_state[0]),
      .free_valid_o     (free_request[1]),
      .free_o           (free_requests[1]),
      .free_grant_i     (free_grant[1])
  );

  // Verification, hand-off and report
  ctr_sched_verify u_verify (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .now_i              (now_i),
      .chan_cfg_i         (chan_cfg_i),
      .chan_generation_i  (chan_generation_i),
      .eng_result_valid_i (eng_result_valid_i),
      .eng_result_ready_o (eng_result_ready_o),
      .eng_result_i       (eng_result_i),
      .last_read_o        (verify_last_read),
      .last_addr_o        (verify_last_addr),
      .last_grant_i       (verify_last_read),
      .last_data_i        (last_rdata),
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
      .set_valid_o        (set_valid[1]),
      .set_channel_o      (set_channel[1]),
      .set_state_o        (set_state[1]),
      .free_valid_o       (free_request[2]),
      .free_o             (free_requests[2]),
      .free_grant_i       (free_grant[2])
  );

  // Grant one release at a time, verification first
  always_comb begin
    free_grant = '0;
    if (!free_active_q) begin
      if (free_request[2]) begin
        free_grant[2] = 1'b1;
      end else if (free_request[1]) begin
        free_grant[1] = 1'b1;
      end else if (free_request[0]) begin
        free_grant[0] = 1'b1;
      end
    end
  end

  // Return the granted buffers one per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_active_q <= 1'b0;
      free_list_q   <= '0;
      free_index_q  <= '0;
    end else if (|free_grant) begin
      free_active_q <= 1'b1;
      free_index_q  <= '0;
      for (int unsigned r = 0; r < 3; r++) begin
        if (free_grant[r]) begin
          free_list_q <= free_requests[r];
        end
      end
    end else if (free_active_q) begin
      free_index_q <= free_index_q + 1'b1;
      if (3'(free_index_q) + 3'd1 == free_list_q.count) begin
        free_active_q <= 1'b0;
      end
    end
  end

  assign free_valid_o  = free_active_q;
  assign free_buffer_o = free_list_q.buffer[free_index_q];

`ifndef SYNTHESIS
  // Buffers held by jobs, for the release check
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
  `CTR_ASSERT(FreeHeldBuffer, free_valid_o |-> held_q[free_buffer_o])
  `CTR_ASSERT(FreeCountValid,
              free_active_q |-> free_list_q.count != '0 && free_list_q.count <= 3'(MAX_BURSTS))
  `CTR_ASSERT(GrantFreeBuffers,
              reserve_done_i && reserve_granted_i |-> !held_q[reserve_buffers_i[0]])
  `CTR_ASSERT(OneGrant, $onehot0(free_grant))
  `CTR_ASSERT(SetDifferentChannels, &set_valid |-> set_channel[0] != set_channel[1])
  `CTR_ASSERT_KNOWN(JobValidKnown, job_valid_o)
  `CTR_ASSERT_KNOWN(OpenValidKnown, open_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
