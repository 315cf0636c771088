// Cetara-NAV top level

module ctr_top
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1,
    parameter bit CARRIER_PHASE_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Sample stream
    input  logic        s_axis_tvalid_i,
    output logic        s_axis_tready_o,
    input  logic [31:0] s_axis_tdata_i,

    // Timing strobe
    input logic pps_i,

    // Control
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Record writes
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [           7:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,

    // Interrupts
    output logic [NUM_CLIENTS-1:0] irq_client_o,
    output logic                   irq_mgmt_o
);

  // Time base
  logic                                              frame_valid;
  logic         [             3:0]                   frame_phase;
  iq_in_t                                            frame_sample;
  sample_time_t                                      frame_time;
  sample_time_t                                      sample_count;
  logic                                              input_stall;

  // Configuration
  chan_cfg_t    [NUM_CHANNELS-1:0]                   chan_cfg;
  client_t      [NUM_CHANNELS-1:0]                   chan_owner;
  logic         [NUM_CHANNELS-1:0]                   cfg_pending;
  logic         [            31:0]                   carrier_freq;
  logic         [ NUM_CLIENTS-1:0][             3:0] client_weight;
  logic         [ NUM_CLIENTS-1:0][             6:0] buf_quota;
  logic         [ NUM_CLIENTS-1:0][             6:0] buf_in_use;
  logic         [ NUM_CLIENTS-1:0][             3:0] slot_quota;
  logic         [ NUM_CLIENTS-1:0][             2:0] quota_hold;
  logic                                              set_cmd_valid;
  set_cmd_t                                          set_cmd;
  set_status_t  [    NUM_SETS-1:0]                   set_status;
  logic         [ NUM_CLIENTS-1:0]                   search_full;
  ring_cfg_t    [ NUM_CLIENTS-1:0]                   ring_cfg;
  ring_status_t [ NUM_CLIENTS-1:0]                   ring_status;
  logic         [ NUM_CLIENTS-1:0][NUM_CHANNELS-1:0] record_queued;

  // Channel state
  logic                                              cfg_epoch_valid;
  channel_t                                          cfg_epoch_channel;
  logic         [NUM_CHANNELS-1:0]                   chan_busy;
  lock_state_e  [NUM_CHANNELS-1:0]                   chan_lock;
  generation_t  [NUM_CHANNELS-1:0]                   chan_generation;
  logic                                              lock_lost_valid;
  channel_t                                          lock_lost_channel;

  // Slot control
  logic                                              trk_update_valid;
  nco_update_t                                       trk_update;
  logic                                              acq_update_valid;
  nco_update_t                                       acq_update;
  logic         [   NUM_SLOTS-1:0]                   slot_settled;
  logic         [   NUM_LANES-1:0]                   dec_valid;
  dec_sample_t  [   NUM_LANES-1:0]                   dec;

  // Window control
  logic                                              trk_open_valid;
  logic                                              trk_open_ready;
  window_desc_t                                      trk_open;
  logic                                              acq_open_valid;
  logic                                              acq_open_ready;
  window_desc_t                                      acq_open;
  logic                                              abort_valid;
  slot_t                                             abort_slot;
  logic                                              trk_abort_valid;
  slot_t                                             trk_abort_slot;
  logic                                              acq_abort_valid;
  slot_t                                             acq_abort_slot;
  logic                                              acq_window_valid;
  acq_window_t                                       acq_window;
  logic                                              trk_close_valid;
  logic                                              trk_close_ready;
  close_event_t                                      trk_close;
  logic                                              snap_close_valid;
  logic                                              snap_close_ready;
  close_event_t                                      snap_close;

  // Window memory ports
  logic                                              wr_valid;
  logic                                              wr_ready;
  wmem_addr_t                                        wr_addr;
  wmem_data_t                                        wr_data;
  logic                                              corr_rd_valid;
  logic                                              corr_rd_ready;
  wmem_addr_t                                        corr_rd_addr;
  logic                                              corr_rd_data_valid;
  wmem_data_t                                        corr_rd_data;
  logic                                              eng_rd_valid;
  logic                                              eng_rd_ready;
  wmem_addr_t                                        eng_rd_addr;
  logic                                              eng_rd_data_valid;
  wmem_data_t                                        eng_rd_data;

  // Buffer pool
  logic                                              reserve_valid;
  client_t                                           reserve_client;
  logic         [             2:0]                   reserve_count;
  logic                                              reserve_done;
  logic                                              reserve_granted;
  buffer_t      [  MAX_BURSTS-1:0]                   reserve_buffers;
  logic                                              free_valid;
  buffer_t                                           free_buffer;

  // Correlator
  logic                                              trk_job_valid;
  logic                                              trk_job_ready;
  corr_job_t                                         trk_job;
  logic                                              ver_job_valid;
  logic                                              ver_job_ready;
  corr_job_t                                         ver_job;
  logic                                              trk_result_valid;
  logic                                              trk_result_ready;
  corr_result_t                                      trk_result;
  logic                                              ver_result_valid;
  logic                                              ver_result_ready;
  corr_result_t                                      ver_result;

  // Acquisition
  logic                                              job_valid;
  logic                                              job_ready;
  acq_job_t                                          job;
  logic                                              eng_result_valid;
  logic                                              eng_result_ready;
  acq_result_t                                       eng_result;
  logic                                              handoff_valid;
  logic                                              handoff_ready;
  handoff_t                                          handoff;
  logic                                              handoff_ack_valid;
  handoff_ack_t                                      handoff_ack;
  logic                                              acq_report_valid;
  acq_report_t                                       acq_report;
  logic                                              acq_report_search;
  set_id_t                                           acq_report_set;
  logic         [ NUM_CLIENTS-1:0][            15:0] offer_skips;

  // Records
  logic                                              record_valid;
  client_t                                           record_client;
  record_t                                           record;

  // Sample ingest and sample counter
  ctr_ingest u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .frame_phase_o  (frame_phase),
      .frame_valid_o  (frame_valid),
      .frame_sample_o (frame_sample),
      .frame_time_o   (frame_time),
      .sample_count_o (sample_count),
      .input_stall_o  (input_stall)
  );

  // Slot NCOs, CICs and FIRs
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

  // Abort merge, tracking first
  ctr_abort_merge u_abort_merge (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .trk_abort_valid_i(trk_abort_valid),
      .trk_abort_slot_i (trk_abort_slot),
      .acq_abort_valid_i(acq_abort_valid),
      .acq_abort_slot_i (acq_abort_slot),
      .acq_open_valid_i (acq_open_valid),
      .acq_open_ready_i (acq_open_ready),
      .acq_open_slot_i  (acq_open.slot),
      .abort_valid_o    (abort_valid),
      .abort_slot_o     (abort_slot)
  );

  // Window capture and window queue
  ctr_wcapture u_wcapture (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .trk_open_valid_i  (trk_open_valid),
      .trk_open_ready_o  (trk_open_ready),
      .trk_open_i        (trk_open),
      .acq_open_valid_i  (acq_open_valid),
      .acq_open_ready_o  (acq_open_ready),
      .acq_open_i        (acq_open),
      .abort_valid_i     (abort_valid),
      .abort_slot_i      (abort_slot),
      .slot_settled_i    (slot_settled),
      .dec_valid_i       (dec_valid),
      .dec_i             (dec),
      .wr_valid_o        (wr_valid),
      .wr_ready_i        (wr_ready),
      .wr_addr_o         (wr_addr),
      .wr_data_o         (wr_data),
      .trk_close_valid_o (trk_close_valid),
      .trk_close_ready_i (trk_close_ready),
      .trk_close_o       (trk_close),
      .snap_close_valid_o(snap_close_valid),
      .snap_close_ready_i(snap_close_ready),
      .snap_close_o      (snap_close)
  );

  // Window memory
  ctr_wmem u_wmem (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .wr_valid_i          (wr_valid),
      .wr_ready_o          (wr_ready),
      .wr_addr_i           (wr_addr),
      .wr_data_i           (wr_data),
      .corr_rd_valid_i     (corr_rd_valid),
      .corr_rd_ready_o     (corr_rd_ready),
      .corr_rd_addr_i      (corr_rd_addr),
      .corr_rd_data_valid_o(corr_rd_data_valid),
      .corr_rd_data_o      (corr_rd_data),
      .eng_rd_valid_i      (eng_rd_valid),
      .eng_rd_ready_o      (eng_rd_ready),
      .eng_rd_addr_i       (eng_rd_addr),
      .eng_rd_data_valid_o (eng_rd_data_valid),
      .eng_rd_data_o       (eng_rd_data)
  );

  // Snapshot buffer pool
  ctr_bufpool #(
      .COMBINE_EN(COMBINE_EN)
  ) u_bufpool (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .quota_i          (buf_quota),
      .in_use_o         (buf_in_use),
      .reserve_valid_i  (reserve_valid),
      .reserve_client_i (reserve_client),
      .reserve_count_i  (reserve_count),
      .reserve_done_o   (reserve_done),
      .reserve_granted_o(reserve_granted),
      .reserve_buffers_o(reserve_buffers),
      .free_valid_i     (free_valid),
      .free_buffer_i    (free_buffer)
  );

  // Tracking windows enter the correlator in close order
  assign trk_job_valid   = trk_close_valid;
  assign trk_close_ready = trk_job_ready;
  always_comb begin
    trk_job = '0;
    trk_job.close = trk_close;
  end

  // Burst correlator
  ctr_correlator u_correlator (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .trk_job_valid_i   (trk_job_valid),
      .trk_job_ready_o   (trk_job_ready),
      .trk_job_i         (trk_job),
      .ver_job_valid_i   (ver_job_valid),
      .ver_job_ready_o   (ver_job_ready),
      .ver_job_i         (ver_job),
      .rd_valid_o        (corr_rd_valid),
      .rd_ready_i        (corr_rd_ready),
      .rd_addr_o         (corr_rd_addr),
      .rd_data_valid_i   (corr_rd_data_valid),
      .rd_data_i         (corr_rd_data),
      .trk_result_valid_o(trk_result_valid),
      .trk_result_ready_i(trk_result_ready),
      .trk_result_o      (trk_result),
      .ver_result_valid_o(ver_result_valid),
      .ver_result_ready_i(ver_result_ready),
      .ver_result_o      (ver_result)
  );

  // Tracking bank
  ctr_track #(
      .CARRIER_PHASE_EN(CARRIER_PHASE_EN)
  ) u_track (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .now_i              (frame_time),
      .chan_cfg_i         (chan_cfg),
      .chan_owner_i       (chan_owner),
      .carrier_freq_i     (carrier_freq),
      .cfg_pending_i      (cfg_pending),
      .cfg_epoch_valid_o  (cfg_epoch_valid),
      .cfg_epoch_channel_o(cfg_epoch_channel),
      .chan_busy_o        (chan_busy),
      .chan_lock_o        (chan_lock),
      .chan_generation_o  (chan_generation),
      .result_valid_i     (trk_result_valid),
      .result_ready_o     (trk_result_ready),
      .result_i           (trk_result),
      .handoff_valid_i    (handoff_valid),
      .handoff_ready_o    (handoff_ready),
      .handoff_i          (handoff),
      .handoff_ack_valid_o(handoff_ack_valid),
      .handoff_ack_o      (handoff_ack),
      .open_valid_o       (trk_open_valid),
      .open_ready_i       (trk_open_ready),
      .open_o             (trk_open),
      .abort_valid_o      (trk_abort_valid),
      .abort_slot_o       (trk_abort_slot),
      .acq_window_valid_o (acq_window_valid),
      .acq_window_o       (acq_window),
      .update_valid_o     (trk_update_valid),
      .update_o           (trk_update),
      .record_valid_o     (record_valid),
      .record_client_o    (record_client),
      .record_o           (record),
      .lock_lost_valid_o  (lock_lost_valid),
      .lock_lost_channel_o(lock_lost_channel),
      .record_queued_i    (record_queued)
  );

  // Acquisition engine
  ctr_acq_engine #(
      .COMBINE_EN(COMBINE_EN)
  ) u_acq_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .carrier_freq_i (carrier_freq),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_i          (job),
      .rd_valid_o     (eng_rd_valid),
      .rd_ready_i     (eng_rd_ready),
      .rd_addr_o      (eng_rd_addr),
      .rd_data_valid_i(eng_rd_data_valid),
      .rd_data_i      (eng_rd_data),
      .result_valid_o (eng_result_valid),
      .result_ready_i (eng_result_ready),
      .result_o       (eng_result)
  );

  // Scheduler
  ctr_scheduler #(
      .COMBINE_EN(COMBINE_EN)
  ) u_scheduler (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .now_i              (frame_time),
      .chan_cfg_i         (chan_cfg),
      .chan_owner_i       (chan_owner),
      .chan_generation_i  (chan_generation),
      .chan_lock_i        (chan_lock),
      .client_weight_i    (client_weight),
      .slot_quota_i       (slot_quota),
      .set_cmd_valid_i    (set_cmd_valid),
      .set_cmd_i          (set_cmd),
      .set_status_o       (set_status),
      .search_full_o      (search_full),
      .quota_hold_o       (quota_hold),
      .acq_window_valid_i (acq_window_valid),
      .acq_window_i       (acq_window),
      .reserve_valid_o    (reserve_valid),
      .reserve_client_o   (reserve_client),
      .reserve_count_o    (reserve_count),
      .reserve_done_i     (reserve_done),
      .reserve_granted_i  (reserve_granted),
      .reserve_buffers_i  (reserve_buffers),
      .free_valid_o       (free_valid),
      .free_buffer_o      (free_buffer),
      .open_valid_o       (acq_open_valid),
      .open_ready_i       (acq_open_ready),
      .open_o             (acq_open),
      .update_valid_o     (acq_update_valid),
      .update_o           (acq_update),
      .abort_valid_o      (acq_abort_valid),
      .abort_slot_o       (acq_abort_slot),
      .slot_settled_i     (slot_settled),
      .snap_close_valid_i (snap_close_valid),
      .snap_close_ready_o (snap_close_ready),
      .snap_close_i       (snap_close),
      .job_valid_o        (job_valid),
      .job_ready_i        (job_ready),
      .job_o              (job),
      .eng_result_valid_i (eng_result_valid),
      .eng_result_ready_o (eng_result_ready),
      .eng_result_i       (eng_result),
      .trk_job_valid_i    (trk_job_valid),
      .trk_job_ready_i    (trk_job_ready),
      .ver_job_valid_o    (ver_job_valid),
      .ver_job_ready_i    (ver_job_ready),
      .ver_job_o          (ver_job),
      .ver_result_valid_i (ver_result_valid),
      .ver_result_ready_o (ver_result_ready),
      .ver_result_i       (ver_result),
      .handoff_valid_o    (handoff_valid),
      .handoff_ready_i    (handoff_ready),
      .handoff_o          (handoff),
      .handoff_ack_valid_i(handoff_ack_valid),
      .handoff_ack_i      (handoff_ack),
      .acq_report_valid_o (acq_report_valid),
      .acq_report_o       (acq_report),
      .acq_report_search_o(acq_report_search),
      .acq_report_set_o   (acq_report_set),
      .offer_skips_o      (offer_skips)
  );

  // Measurement DMA
  ctr_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .record_valid_i (record_valid),
      .record_client_i(record_client),
      .record_i       (record),
      .ring_cfg_i     (ring_cfg),
      .ring_status_o  (ring_status),
      .record_queued_o(record_queued),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i)
  );

  // Registers, interrupts and PPS latch
  ctr_regs #(
      .COMBINE_EN      (COMBINE_EN),
      .CARRIER_PHASE_EN(CARRIER_PHASE_EN)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .pps_i              (pps_i),
      .sample_count_i     (sample_count),
      .frame_phase_i      (frame_phase),
      .input_stall_i      (input_stall),
      .chan_cfg_o         (chan_cfg),
      .chan_owner_o       (chan_owner),
      .cfg_pending_o      (cfg_pending),
      .carrier_freq_o     (carrier_freq),
      .client_weight_o    (client_weight),
      .buf_quota_o        (buf_quota),
      .slot_quota_o       (slot_quota),
      .buf_in_use_i       (buf_in_use),
      .quota_hold_i       (quota_hold),
      .set_cmd_valid_o    (set_cmd_valid),
      .set_cmd_o          (set_cmd),
      .set_status_i       (set_status),
      .search_full_i      (search_full),
      .cfg_epoch_valid_i  (cfg_epoch_valid),
      .cfg_epoch_channel_i(cfg_epoch_channel),
      .chan_busy_i        (chan_busy),
      .chan_lock_i        (chan_lock),
      .chan_generation_i  (chan_generation),
      .lock_lost_valid_i  (lock_lost_valid),
      .lock_lost_channel_i(lock_lost_channel),
      .ring_cfg_o         (ring_cfg),
      .ring_status_i      (ring_status),
      .acq_report_valid_i (acq_report_valid),
      .acq_report_i       (acq_report),
      .acq_report_search_i(acq_report_search),
      .acq_report_set_i   (acq_report_set),
      .offer_skips_i      (offer_skips),
      .irq_client_o       (irq_client_o),
      .irq_mgmt_o         (irq_mgmt_o)
  );

endmodule
