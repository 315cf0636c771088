// Register pages

`include "ctr_assert.svh"

module ctr_regs
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1,
    parameter bit CARRIER_PHASE_EN = 1'b1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  psel_i,
    input  logic                                  penable_i,
    input  logic                                  pwrite_i,
    input  logic         [  APB_ADDR_W-1:0]       paddr_i,
    input  logic         [  APB_DATA_W-1:0]       pwdata_i,
    input  logic         [             3:0]       pstrb_i,
    input  logic         [             2:0]       pprot_i,
    output logic         [  APB_DATA_W-1:0]       prdata_o,
    output logic                                  pready_o,
    output logic                                  pslverr_o,
    input  logic                                  pps_i,
    input  sample_time_t                          sample_count_i,
    input  logic         [             3:0]       frame_phase_i,
    input  logic                                  input_stall_i,
    output chan_cfg_t    [NUM_CHANNELS-1:0]       chan_cfg_o,
    output client_t      [NUM_CHANNELS-1:0]       chan_owner_o,
    output logic         [NUM_CHANNELS-1:0]       cfg_pending_o,
    output logic         [            31:0]       carrier_freq_o,
    output logic         [ NUM_CLIENTS-1:0][ 3:0] client_weight_o,
    output logic         [ NUM_CLIENTS-1:0][ 6:0] buf_quota_o,
    output logic         [ NUM_CLIENTS-1:0][ 3:0] slot_quota_o,
    input  logic         [ NUM_CLIENTS-1:0][ 6:0] buf_in_use_i,
    input  logic         [ NUM_CLIENTS-1:0][ 2:0] quota_hold_i,
    output logic                                  set_cmd_valid_o,
    output set_cmd_t                              set_cmd_o,
    input  set_status_t  [    NUM_SETS-1:0]       set_status_i,
    input  logic         [ NUM_CLIENTS-1:0]       search_full_i,
    input  logic                                  cfg_epoch_valid_i,
    input  channel_t                              cfg_epoch_channel_i,
    input  logic         [NUM_CHANNELS-1:0]       chan_busy_i,
    input  lock_state_e  [NUM_CHANNELS-1:0]       chan_lock_i,
    input  generation_t  [NUM_CHANNELS-1:0]       chan_generation_i,
    input  logic                                  lock_lost_valid_i,
    input  channel_t                              lock_lost_channel_i,
    output ring_cfg_t    [ NUM_CLIENTS-1:0]       ring_cfg_o,
    input  ring_status_t [ NUM_CLIENTS-1:0]       ring_status_i,
    input  logic                                  acq_report_valid_i,
    input  acq_report_t                           acq_report_i,
    input  logic                                  acq_report_search_i,
    input  set_id_t                               acq_report_set_i,
    input  logic         [ NUM_CLIENTS-1:0][15:0] offer_skips_i,
    output logic         [ NUM_CLIENTS-1:0]       irq_client_o,
    output logic                                  irq_mgmt_o
);


  // Access window of the client pages
  localparam int unsigned CHAN_WINDOW_FIRST = 16;
  localparam logic [11:0] CLIENT_CHAN_FIRST = 12'h400;
  localparam logic [11:0] CLIENT_CHAN_END = 12'hA00;
  localparam int unsigned CHANNEL_CODES = 1 << $bits(channel_t);

  // Access phases
  logic                                        access;
  logic                                        decode_cycle;
  logic                                        complete;

  // Access decode
  logic     [             2:0]                 page;
  logic     [            11:0]                 offset;
  logic                                        mgmt_page;
  logic                                        client_page;
  client_t                                     client;
  logic                                        chan_window;
  channel_t                                    chan_index;
  logic     [             3:0]                 chan_reg;

  // Access outcome
  logic                                        mgmt_hit;
  logic                                        mgmt_read_only;
  logic                                        mgmt_value_ok;
  logic     [            31:0]                 mgmt_read_value;
  logic                                        mgmt_late_refused;
  logic                                        page_hit;
  logic                                        page_read_only;
  logic                                        page_value_ok;
  logic     [            31:0]                 page_read_value;
  logic                                        page_late_refused;
  logic                                        hit;
  logic                                        read_only;
  logic                                        value_ok;
  logic                                        refused;
  logic     [            31:0]                 read_value;
  logic                                        accepted_read;
  logic                                        plain_read;

  // Access held for the completing cycle
  logic                                        ready_q;
  logic                                        held_write_q;
  logic                                        held_refused_q;
  logic                                        held_mgmt_q;
  logic                                        held_client_page_q;
  client_t                                     held_client_q;
  logic     [            11:0]                 held_offset_q;
  logic                                        held_chan_window_q;
  channel_t                                    held_chan_index_q;
  logic     [            31:0]                 read_data_q;
  logic                                        read_valid_q;
  logic                                        late_refused;
  logic                                        commit;

  // Tables shared by the pages
  client_t  [NUM_CHANNELS-1:0]                 owner;
  logic     [ NUM_CLIENTS-1:0][AXI_ADDR_W-1:0] ring_base;
  logic     [ NUM_CLIENTS-1:0][           4:0] ring_size;
  logic     [ NUM_CLIENTS-1:0][          31:0] ring_capacity;

  // Channel windows
  logic     [NUM_CHANNELS-1:0]                 chan_write;
  logic     [NUM_CHANNELS-1:0][          31:0] chan_rdata;
  logic     [NUM_CHANNELS-1:0]                 chan_enabled;

  // Register the request in the setup phase
  // APB holds the request from the setup phase to the end of the access, so
  // the decode can start from flops instead of the pins.
  logic     [  APB_ADDR_W-1:0]                 request_addr_q;
  logic                                        request_write_q;
  logic     [  APB_DATA_W-1:0]                 request_wdata_q;
  logic     [             3:0]                 request_strb_q;
  logic     [             2:0]                 request_prot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_addr_q  <= '0;
      request_write_q <= 1'b0;
      request_wdata_q <= '0;
      request_strb_q  <= '0;
      request_prot_q  <= '0;
    end else if (psel_i && !penable_i) begin
      request_addr_q  <= paddr_i;
      request_write_q <= pwrite_i;
      request_wdata_q <= pwdata_i;
      request_strb_q  <= pstrb_i;
      request_prot_q  <= pprot_i;
    end
  end

  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(
      ApbRequestStable,
      psel_i && penable_i |-> paddr_i == request_addr_q && pwrite_i == request_write_q && pwdata_i == request_wdata_q && pstrb_i == request_strb_q && pprot_i == request_prot_q)
  // verilator lint_on SYNCASYNCNET

  // Split the access phase
  // The first access cycle decodes and checks the access and holds the result,
  // and the second writes and answers from the held result. A write thus
  // never goes from the address pins to register state in one cycle.
  assign access = psel_i && penable_i;
  assign decode_cycle = access && !ready_q;
  assign complete = access && ready_q;

  // Decode the address
  assign page = request_addr_q[14:12];
  assign offset = {request_addr_q[11:2], 2'b00};
  assign mgmt_page = !request_addr_q[15] && page == 3'd0;
  assign client_page = !request_addr_q[15] && page >= 3'd1 && page <= 3'(NUM_CLIENTS);
  assign client = client_t'(page - 3'd1);
  assign chan_window = client_page && offset >= CLIENT_CHAN_FIRST && offset < CLIENT_CHAN_END;
  assign chan_index = channel_t'(offset[11:6] - 6'(CHAN_WINDOW_FIRST));
  assign chan_reg = offset[5:2];

  for (genvar n = 0; n < NUM_CHANNELS; n++) begin : g_enabled
    assign chan_enabled[n] = chan_cfg_o[n].enable;
  end

  // Pad the channel tables to every channel code
  // The decode reads them only for channels below NUM_CHANNELS, but the
  // padding keeps every read in range without a compare on the read path.
  client_t [CHANNEL_CODES-1:0]       owner_view;
  logic    [CHANNEL_CODES-1:0]       enabled_view;
  logic    [CHANNEL_CODES-1:0][31:0] rdata_view;
  decim_t  [CHANNEL_CODES-1:0]       decim_view;

  assign owner_view   = $bits(owner_view)'(owner);
  assign enabled_view = $bits(enabled_view)'(chan_enabled);
  assign rdata_view   = $bits(rdata_view)'(chan_rdata);
  for (genvar n = 0; n < CHANNEL_CODES; n++) begin : g_decim_view
    assign decim_view[n] = n < NUM_CHANNELS ? chan_cfg_o[n%NUM_CHANNELS].corr.decim : '0;
  end

  // Take the PPS fraction from the sample counter, not from the frame phase,
  // because accepted transfers need not line up with the frame
  // verilator lint_off UNUSEDSIGNAL
  logic [3:0] unused_frame_phase;
  assign unused_frame_phase = frame_phase_i;
  // verilator lint_on UNUSEDSIGNAL

  // Management page
  ctr_regs_mgmt #(
      .COMBINE_EN      (COMBINE_EN),
      .CARRIER_PHASE_EN(CARRIER_PHASE_EN)
  ) u_mgmt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .offset_i       (offset),
      .wdata_i        (request_wdata_q),
      .read_i         (plain_read && mgmt_page),
      .write_i        (commit && held_mgmt_q),
      .write_offset_i (held_offset_q),
      .hit_o          (mgmt_hit),
      .read_only_o    (mgmt_read_only),
      .value_ok_o     (mgmt_value_ok),
      .read_value_o   (mgmt_read_value),
      .late_refused_o (mgmt_late_refused),
      .pps_i          (pps_i),
      .sample_count_i (sample_count_i),
      .input_stall_i  (input_stall_i),
      .buf_in_use_i   (buf_in_use_i),
      .quota_hold_i   (quota_hold_i),
      .chan_busy_i    (chan_busy_i),
      .enabled_view_i (enabled_view),
      .ring_status_i  (ring_status_i),
      .carrier_freq_o (carrier_freq_o),
      .weight_o       (client_weight_o),
      .buf_quota_o    (buf_quota_o),
      .slot_quota_o   (slot_quota_o),
      .owner_o        (owner),
      .ring_base_o    (ring_base),
      .ring_size_o    (ring_size),
      .ring_capacity_o(ring_capacity),
      .irq_o          (irq_mgmt_o)
  );

  // Client pages and rings
  ctr_regs_pages #(
      .COMBINE_EN(COMBINE_EN)
  ) u_pages (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .offset_i           (offset),
      .client_i           (client),
      .chan_window_i      (chan_window),
      .chan_index_i       (chan_index),
      .chan_reg_i         (chan_reg),
      .wdata_i            (request_wdata_q),
      .decode_i           (decode_cycle),
      .read_i             (plain_read && client_page),
      .write_i            (commit && held_client_page_q),
      .write_client_i     (held_client_q),
      .write_offset_i     (held_offset_q),
      .hit_o              (page_hit),
      .read_only_o        (page_read_only),
      .value_ok_o         (page_value_ok),
      .read_value_o       (page_read_value),
      .late_refused_o     (page_late_refused),
      .sample_lsb_i       (sample_count_i[0]),
      .owner_view_i       (owner_view),
      .rdata_view_i       (rdata_view),
      .decim_view_i       (decim_view),
      .ring_base_i        (ring_base),
      .ring_size_i        (ring_size),
      .ring_capacity_i    (ring_capacity),
      .ring_cfg_o         (ring_cfg_o),
      .ring_status_i      (ring_status_i),
      .set_cmd_valid_o    (set_cmd_valid_o),
      .set_cmd_o          (set_cmd_o),
      .set_status_i       (set_status_i),
      .search_full_i      (search_full_i),
      .lock_lost_valid_i  (lock_lost_valid_i),
      .lock_lost_channel_i(lock_lost_channel_i),
      .acq_report_valid_i (acq_report_valid_i),
      .acq_report_i       (acq_report_i),
      .acq_report_search_i(acq_report_search_i),
      .acq_report_set_i   (acq_report_set_i),
      .offer_skips_i      (offer_skips_i),
      .irq_o              (irq_client_o)
  );

  // Take the outcome of the addressed page
  always_comb begin
    hit = 1'b0;
    read_only = 1'b0;
    value_ok = 1'b1;
    read_value = '0;
    if (mgmt_page) begin
      hit = mgmt_hit;
      read_only = mgmt_read_only;
      value_ok = mgmt_value_ok;
      read_value = mgmt_read_value;
    end
    if (client_page) begin
      hit = page_hit;
      read_only = page_read_only;
      value_ok = page_value_ok;
      read_value = page_read_value;
    end
  end

  // Decide the access
  // Only the privilege bit of PPROT matters, so the secure and instruction
  // bits are left unused.
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] protection;
  assign protection = request_prot_q;
  // verilator lint_on UNUSEDSIGNAL

  assign refused = !hit || (mgmt_page && !protection[0]) ||
      (request_write_q && (request_strb_q != 4'b1111 || read_only || !value_ok));
  assign accepted_read = decode_cycle && !request_write_q && !refused;

  // Take read side effects from the short decode of a read that is never
  // refused, to keep the refusal logic off these enables
  assign plain_read = decode_cycle && !request_write_q && (client_page || protection[0]);

  // Hold the decoded access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      held_write_q <= 1'b0;
      held_refused_q <= 1'b0;
      held_mgmt_q <= 1'b0;
      held_client_page_q <= 1'b0;
      held_client_q <= '0;
      held_offset_q <= '0;
      held_chan_window_q <= 1'b0;
      held_chan_index_q <= '0;
      read_valid_q <= 1'b0;
      read_data_q <= '0;
    end else begin
      ready_q <= decode_cycle;
      read_valid_q <= accepted_read;
      if (decode_cycle) begin
        read_data_q <= read_value;
        held_write_q <= request_write_q && !refused;
        held_refused_q <= refused;
        held_mgmt_q <= mgmt_page;
        held_client_page_q <= client_page;
        held_client_q <= client;
        held_offset_q <= offset;
        held_chan_window_q <= chan_window;
        held_chan_index_q <= chan_index;
      end
    end
  end

  // Answer from the held access and the late checks of the pages
  assign late_refused = held_write_q &&
      ((held_mgmt_q && mgmt_late_refused) || (held_client_page_q && page_late_refused));
  assign commit = complete && held_write_q;

  assign pready_o = ready_q;
  assign pslverr_o = complete && (held_refused_q || late_refused);
  // Zero the read data after the flop, so the refusal decode reaches one
  // register and not the enables of all 32 data bits
  assign prdata_o = read_valid_q ? read_data_q : '0;

  // Channel windows
  for (genvar n = 0; n < NUM_CHANNELS; n++) begin : g_chan
    assign chan_write[n] = commit && held_chan_window_q && held_chan_index_q == channel_t'(n);

    ctr_regs_chan u_chan (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .write_i      (chan_write[n]),
        .write_index_i(held_offset_q[5:2]),
        .read_index_i (chan_reg),
        .wdata_i      (request_wdata_q),
        .rdata_o      (chan_rdata[n]),
        .busy_i       (chan_busy_i[n]),
        .epoch_i      (cfg_epoch_valid_i && cfg_epoch_channel_i == channel_t'(n)),
        .lock_i       (chan_lock_i[n]),
        .generation_i (chan_generation_i[n]),
        .cfg_o        (chan_cfg_o[n]),
        .pending_o    (cfg_pending_o[n])
    );
  end

  assign chan_owner_o = owner;

  // Check the APB protocol
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `CTR_ASSERT(ApbWaitInFirstAccess, psel_i && !penable_i |=> !pready_o)
  `CTR_ASSERT(ApbReadyInSecondAccess, access && !pready_o |=> pready_o)
  `CTR_ASSERT(ApbReadyOnlyInAccess, pready_o |-> access)
  `CTR_ASSERT(RefusedReadsZero, pslverr_o |-> prdata_o == '0)
  `CTR_ASSERT_KNOWN(ReadyKnown, pready_o)
  // verilator lint_on SYNCASYNCNET

endmodule
