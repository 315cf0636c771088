// Register pages

`include "ctr_assert.svh"

module ctr_regs
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1,
    parameter bit CARRIER_PHASE_EN = 1'b1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 psel_i,
    input  logic                                 penable_i,
    input  logic                                 pwrite_i,
    input  logic         [  APB_ADDR_W-1:0]      paddr_i,
    input  logic         [  APB_DATA_W-1:0]      pwdata_i,
    input  logic         [             3:0]      pstrb_i,
    input  logic         [             2:0]      pprot_i,
    output logic         [  APB_DATA_W-1:0]      prdata_o,
    output logic                                 pready_o,
    output logic                                 pslverr_o,
    input  logic                                 pps_i,
    input  sample_time_t                         sample_count_i,
    input  logic         [             3:0]      frame_phase_i,
    input  logic                                 input_stall_i,
    output chan_cfg_t    [NUM_CHANNELS-1:0]      chan_cfg_o,
    output client_t      [NUM_CHANNELS-1:0]      chan_owner_o,
    output logic         [NUM_CHANNELS-1:0]      cfg_pending_o,
    output logic         [            31:0]      carrier_freq_o,
    output logic         [ NUM_CLIENTS-1:0][3:0] client_weight_o,
    output logic         [ NUM_CLIENTS-1:0][6:0] buf_quota_o,
    output logic         [ NUM_CLIENTS-1:0][3:0] slot_quota_o,
    input  logic         [ NUM_CLIENTS-1:0][6:0] buf_in_use_i,
    input  logic         [ NUM_CLIENTS-1:0][2:0] quota_hold_i,
    output logic                                 set_cmd_valid_o,
    output set_cmd_t                             set_cmd_o,
    input  set_status_t  [    NUM_SETS-1:0]      set_status_i,
    input  logic         [ NUM_CLIENTS-1:0]      search_full_i,
    input  logic                                 cfg_epoch_valid_i,
    input  channel_t                             cfg_epoch_channel_i,
    input  logic         [NUM_CHANNELS-1:0]      chan_busy_i,
    input  lock_state_e  [NUM_CHANNELS-1:0]      chan_lock_i,
    input  generation_t  [NUM_CHANNELS-1:0]      chan_generation_i,
    input  logic                                 lock_lost_valid_i,
    input  channel_t                             lock_lost_channel_i,
    output ring_cfg_t    [ NUM_CLIENTS-1:0]      ring_cfg_o,
    input  ring_status_t [ NUM_CLIENTS-1:0]      ring_status_i,
    input  logic                                 acq_report_valid_i,
    input  acq_report_t                          acq_report_i,
    input  logic                                 acq_report_search_i,
    input  set_id_t                              acq_report_set_i,
    output logic         [ NUM_CLIENTS-1:0]      irq_client_o,
    output logic                                 irq_mgmt_o
);

  // Register limits
  localparam logic [31:0] CARRIER_MIN = 32'd1_500_000_000;
  localparam logic [31:0] CARRIER_MAX = 32'd1_700_000_000;
  localparam logic [31:0] CARRIER_RESET = 32'd1_600_000_000;
  localparam int unsigned BUF_QUOTA_TOTAL = NUM_POOL_BUFFERS;
  localparam int unsigned SLOT_QUOTA_TOTAL = NUM_ACQ_SLOTS;
  localparam int unsigned BUF_QUOTA_MIN = COMBINE_EN ? MAX_BURSTS : 1;
  localparam logic [6:0] BUF_QUOTA_RESET = 7'(BUF_QUOTA_TOTAL / NUM_CLIENTS);
  localparam logic [3:0] SLOT_QUOTA_RESET = 4'(SLOT_QUOTA_TOTAL / NUM_CLIENTS);
  localparam int unsigned WEIGHT_MAX = 8;
  localparam int unsigned MGMT_IRQ_W = 2;
  localparam int unsigned CLIENT_IRQ_W = 6;
  localparam int unsigned CHAN_WINDOW_FIRST = 16;

  // Management register offsets
  localparam logic [11:0] MGMT_ID = 12'h000;
  localparam logic [11:0] MGMT_FEATURES = 12'h004;
  localparam logic [11:0] MGMT_CARRIER_FREQ = 12'h008;
  localparam logic [11:0] MGMT_INPUT_STATUS = 12'h00C;
  localparam logic [11:0] MGMT_IRQ_STATUS = 12'h010;
  localparam logic [11:0] MGMT_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] MGMT_SAMPLE_COUNT_LO = 12'h018;
  localparam logic [11:0] MGMT_SAMPLE_COUNT_HI = 12'h01C;
  localparam logic [11:0] MGMT_PPS_LO = 12'h020;
  localparam logic [11:0] MGMT_PPS_HI = 12'h024;
  localparam logic [7:0] MGMT_WEIGHT = 8'h04;
  localparam logic [7:0] MGMT_BUF_QUOTA = 8'h05;
  localparam logic [7:0] MGMT_SLOT_QUOTA = 8'h06;
  localparam logic [7:0] MGMT_BUF_IN_USE = 8'h07;
  localparam logic [5:0] MGMT_RING = 6'h04;
  localparam logic [1:0] RING_BASE_LO = 2'd0;
  localparam logic [1:0] RING_BASE_HI = 2'd1;
  localparam logic [1:0] RING_SIZE = 2'd2;
  localparam logic [1:0] RING_STATE = 2'd3;
  localparam logic [4:0] MGMT_OWNER = 5'h04;

  // Client register offsets
  localparam logic [11:0] CLIENT_RING_HEAD = 12'h000;
  localparam logic [11:0] CLIENT_RING_TAIL = 12'h004;
  localparam logic [11:0] CLIENT_RING_CTRL = 12'h008;
  localparam logic [11:0] CLIENT_RING_STATUS = 12'h00C;
  localparam logic [11:0] CLIENT_IRQ_STATUS = 12'h010;
  localparam logic [11:0] CLIENT_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] CLIENT_IRQ_THRESHOLD = 12'h018;
  localparam logic [11:0] CLIENT_IRQ_TIMEOUT = 12'h01C;
  localparam logic [11:0] CLIENT_DROP_COUNT = 12'h020;
  localparam logic [11:0] CLIENT_ERROR_COUNT = 12'h024;
  localparam logic [11:0] CLIENT_ACQ_STATUS = 12'h040;
  localparam logic [11:0] CLIENT_ACQ_HANDOFF_SEQ = 12'h044;
  localparam logic [11:0] CLIENT_PEAKS_FIRST = 12'h060;
  localparam logic [11:0] CLIENT_PEAKS_END = 12'h0A0;
  localparam logic [11:0] CLIENT_SET_CMD = 12'h100;
  localparam logic [11:0] CLIENT_SET_RATE = 12'h104;
  localparam logic [11:0] CLIENT_SET_RESULT = 12'h108;
  localparam logic [11:0] CLIENT_SET_STATUS_FIRST = 12'h110;
  localparam logic [11:0] CLIENT_SET_STATUS_END = 12'h120;
  localparam logic [11:0] CLIENT_CHAN_FIRST = 12'h400;
  localparam logic [11:0] CLIENT_CHAN_END = 12'hA00;

  // Channel register checked by value
  localparam logic [3:0] CHAN_STATUS = 4'd1;
  localparam logic [3:0] CHAN_FORMAT = 4'd4;
  localparam logic [3:0] CHAN_PERIOD = 4'd5;
  localparam logic [3:0] CHAN_ACQ = 4'd10;
  localparam logic [3:0] CHAN_LOCK = 4'd12;

  // Stored acquisition result
  typedef struct packed {
    logic                  valid;
    logic                  found;
    logic                  search;
    set_id_t               set;
    channel_t              channel;
    generation_t           generation;
    logic [3:0]            count;
    logic [15:0]           cn0;
    seq_t                  handoff_seq;
    peak_t [MAX_PEAKS-1:0] peaks;
  } acq_store_t;

  // Access phases
  logic                                              access;
  logic                                              decode_cycle;
  logic                                              complete;

  // Access decode
  logic         [             2:0]                   page;
  logic         [            11:0]                   offset;
  logic                                              mgmt_page;
  logic                                              client_page;
  client_t                                           client;
  logic                                              chan_window;
  channel_t                                          chan_index;
  logic         [             3:0]                   chan_reg;
  logic         [             4:0]                   owner_index;
  client_t                                           ring_client;
  client_t                                           quota_client;
  logic         [             2:0]                   peak_index;
  set_id_t                                           status_set;

  // Access outcome
  logic                                              hit;
  logic                                              read_only;
  logic                                              value_ok;
  logic                                              refused;
  logic         [            31:0]                   read_value;
  logic                                              accepted_read;
  logic                                              plain_read;

  // Access held for the completing cycle
  logic                                              ready_q;
  logic                                              held_write_q;
  logic                                              held_refused_q;
  logic                                              held_mgmt_q;
  logic                                              held_client_page_q;
  client_t                                           held_client_q;
  logic         [            11:0]                   held_offset_q;
  logic                                              held_chan_window_q;
  channel_t                                          held_chan_index_q;
  logic         [            31:0]                   read_data_q;
  client_t                                           held_quota_client;
  client_t                                           held_ring_client;
  logic         [             4:0]                   held_owner_index;
  logic                                              buf_quota_short;
  logic                                              owner_busy;
  logic                                              late_refused;
  logic                                              commit;

  // Register state
  logic         [            31:0]                   carrier_freq_q;
  logic                                              input_status_q;
  logic         [ NUM_CLIENTS-1:0][             3:0] weight_q;
  logic         [ NUM_CLIENTS-1:0][             6:0] buf_quota_q;
  logic         [ NUM_CLIENTS-1:0][             3:0] slot_quota_q;
  client_t      [NUM_CHANNELS-1:0]                   owner_q;
  ring_cfg_t    [ NUM_CLIENTS-1:0]                   ring_q;
  logic         [ NUM_CLIENTS-1:0]                   ring_enable_q;
  logic         [ NUM_CLIENTS-1:0][  AXI_ADDR_W-1:0] ring_base_q;
  logic         [ NUM_CLIENTS-1:0][             4:0] ring_size_q;
  logic         [ NUM_CLIENTS-1:0][            31:0] ring_tail_q;
  logic         [ NUM_CLIENTS-1:0][            31:0] ring_threshold_q;
  logic         [ NUM_CLIENTS-1:0][            31:0] timeout_q;
  logic         [ NUM_CLIENTS-1:0][            31:0] set_rate_q;
  acq_store_t   [ NUM_CLIENTS-1:0]                   acq_q;
  logic         [            15:0]                   count_high_q;
  logic         [            19:0]                   pps_high_q;
  logic                                              sample_bit_q;

  // Channel windows
  logic         [NUM_CHANNELS-1:0]                   chan_write;
  logic         [NUM_CHANNELS-1:0][            31:0] chan_rdata;
  logic         [NUM_CHANNELS-1:0]                   chan_enabled;

  // Sums and checks
  logic         [             8:0]                   buf_quota_sum;
  logic         [             4:0]                   slot_quota_sum;
  logic         [ NUM_CLIENTS-1:0][            31:0] head_q;
  logic         [ NUM_CLIENTS-1:0]                   ring_enable_last_q;
  logic         [ NUM_CLIENTS-1:0][            31:0] occupancy_q;
  logic         [ NUM_CLIENTS-1:0]                   ring_full;
  logic         [ NUM_CLIENTS-1:0]                   tail_in_range;
  logic         [ NUM_CLIENTS-1:0]                   threshold_in_range;
  logic         [ NUM_CLIENTS-1:0]                   tail_in_range_q;
  logic                                              tail_overrun;
  logic         [            31:0]                   feature_word;

  // Set commands
  set_op_e                                           command_op;
  set_id_t                                           command_set;
  channel_t                                          command_channel;
  // Only the state, ratio and search count of the named set are checked
  // verilator lint_off UNUSEDSIGNAL
  set_status_t                                       command_status;
  // verilator lint_on UNUSEDSIGNAL
  logic                                              command_owned;
  logic                                              command_armed_elsewhere;
  logic                                              command_ok;

  // PPS latch
  sample_time_t                                      pps_count;
  logic         [             3:0]                   pps_phase;
  logic                                              pps_latched;

  // Interrupts
  logic         [  MGMT_IRQ_W-1:0]                   mgmt_events;
  logic         [  MGMT_IRQ_W-1:0]                   mgmt_status;
  logic         [  MGMT_IRQ_W-1:0]                   mgmt_enable;
  logic                                              mgmt_clear;
  logic                                              mgmt_enable_write;
  logic         [ NUM_CLIENTS-1:0][CLIENT_IRQ_W-1:0] client_status;
  logic         [ NUM_CLIENTS-1:0][CLIENT_IRQ_W-1:0] client_enable;
  logic                                              sample_tick;

  // Register the request in the setup phase
  // APB holds the request from the setup phase to the end of the access, so
  // the decode can start from flops instead of the pins.
  logic         [  APB_ADDR_W-1:0]                   request_addr_q;
  logic                                              request_write_q;
  logic         [  APB_DATA_W-1:0]                   request_wdata_q;
  logic         [             3:0]                   request_strb_q;
  logic         [             2:0]                   request_prot_q;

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
  assign owner_index = offset[6:2];
  assign ring_client = offset[5:4];
  assign quota_client = offset[3:2];
  assign peak_index = offset[5:3] + 3'd4;
  assign status_set = offset[3:2];

  for (genvar n = 0; n < NUM_CHANNELS; n++) begin : g_enabled
    assign chan_enabled[n] = chan_cfg_o[n].enable;
  end

  // Pad the channel tables to every channel code
  // The decode reads them only for channels below NUM_CHANNELS, but the
  // padding keeps every read in range without a compare on the read path.
  localparam int unsigned CHANNEL_CODES = 1 << $bits(channel_t);
  client_t [CHANNEL_CODES-1:0]       owner_view;
  logic    [CHANNEL_CODES-1:0]       enabled_view;
  logic    [CHANNEL_CODES-1:0][31:0] rdata_view;
  decim_t  [CHANNEL_CODES-1:0]       decim_view;

  assign owner_view   = $bits(owner_view)'(owner_q);
  assign enabled_view = $bits(enabled_view)'(chan_enabled);
  assign rdata_view   = $bits(rdata_view)'(chan_rdata);
  for (genvar n = 0; n < CHANNEL_CODES; n++) begin : g_decim_view
    assign decim_view[n] = n < NUM_CHANNELS ? chan_cfg_o[n%NUM_CHANNELS].corr.decim : '0;
  end

  // Add up the quotas
  always_comb begin
    buf_quota_sum  = '0;
    slot_quota_sum = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      buf_quota_sum  = buf_quota_sum + 9'(buf_quota_q[c]);
      slot_quota_sum = slot_quota_sum + 5'(slot_quota_q[c]);
    end
  end

  // Register each ring's head and occupancy
  // The head copy lags by one cycle and the occupancy by two. The head only
  // grows between enables, so a stale copy can refuse a tail write but never
  // admits a wrong one. The copy is zeroed in the first enabled cycle because
  // the ring clears its head only at the end of that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      ring_enable_last_q <= '0;
      occupancy_q <= '0;
    end else begin
      ring_enable_last_q <= ring_enable_q;
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        head_q[c] <= ring_enable_q[c] && !ring_enable_last_q[c] ? '0 : ring_status_i[c].head;
        occupancy_q[c] <= head_q[c] - ring_tail_q[c];
      end
    end
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_occupancy
    assign ring_full[c] = occupancy_q[c] >= 32'(1) << ring_size_q[c];

    assign threshold_in_range[c] = request_wdata_q >= 32'd1 && request_wdata_q <= 32'(1) << ring_size_q[c];

    // Compare the new tail with the tail and head rather than subtract, to
    // keep the write data path short. The range wraps when the head has.
    assign tail_in_range[c] = head_q[c] >= ring_tail_q[c] ?
        request_wdata_q >= ring_tail_q[c] && request_wdata_q <= head_q[c] :
        request_wdata_q >= ring_tail_q[c] || request_wdata_q <= head_q[c];
  end

  always_comb begin
    feature_word = '0;
    feature_word[0] = COMBINE_EN;
    feature_word[1] = CARRIER_PHASE_EN;
    feature_word[12:8] = 5'(NUM_CHANNELS);
    feature_word[18:16] = 3'(NUM_CLIENTS);
    feature_word[27:24] = 4'(NUM_ACQ_SLOTS);
  end

  // Check a set command against the owner table and the client's own sets
  assign command_op = set_op_e'(request_wdata_q[1:0]);
  assign command_set = request_wdata_q[5:4];
  assign command_channel = request_wdata_q[12:8];
  assign command_status = set_status_i[{client, command_set}];
  assign command_owned = command_channel < channel_t'(NUM_CHANNELS) &&
      owner_q[command_channel] == client;

  always_comb begin
    command_armed_elsewhere = 1'b0;
    for (int unsigned s = 0; s < SETS_PER_CLIENT; s++) begin
      if (set_status_i[{client, set_id_t'(s)}].state == SET_ARMED &&
          set_status_i[{client, set_id_t'(s)}].channel == command_channel) begin
        command_armed_elsewhere = 1'b1;
      end
    end
  end

  always_comb begin
    case (command_op)
      SET_OP_RETAIN: begin
        command_ok = command_owned && command_status.state == SET_FREE && !command_armed_elsewhere;
      end
      SET_OP_SEARCH: begin
        command_ok = command_owned && command_status.state == SET_HELD &&
            decim_view[command_channel] == command_status.decim &&
            !search_full_i[client];
      end
      SET_OP_RELEASE: begin
        command_ok = command_status.state == SET_ARMED ||
            (command_status.state == SET_HELD && command_status.searches == '0);
      end
      default: command_ok = 1'b0;
    endcase
  end

  // Look up the register, its rules and its value
  always_comb begin
    hit = 1'b0;
    read_only = 1'b0;
    value_ok = 1'b1;
    read_value = '0;

    if (mgmt_page) begin
      case (offset)
        MGMT_ID: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value = BLOCK_ID;
        end
        MGMT_FEATURES: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value = feature_word;
        end
        MGMT_CARRIER_FREQ: begin
          hit = 1'b1;
          value_ok = request_wdata_q >= CARRIER_MIN && request_wdata_q <= CARRIER_MAX;
          read_value = carrier_freq_q;
        end
        MGMT_INPUT_STATUS: begin
          hit = 1'b1;
          read_value = 32'(input_status_q);
        end
        MGMT_IRQ_STATUS: begin
          hit = 1'b1;
          read_value = 32'(mgmt_status);
        end
        MGMT_IRQ_ENABLE: begin
          hit = 1'b1;
          read_value = 32'(mgmt_enable);
        end
        MGMT_SAMPLE_COUNT_LO: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value = sample_count_i[31:0];
        end
        MGMT_SAMPLE_COUNT_HI: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value = 32'(count_high_q);
        end
        MGMT_PPS_LO: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value = pps_count[31:0];
        end
        MGMT_PPS_HI: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value = 32'(pps_high_q);
        end
        default: begin
          if (offset[11:4] == MGMT_WEIGHT) begin
            hit = 1'b1;
            value_ok = request_wdata_q >= 32'd1 && request_wdata_q <= 32'(WEIGHT_MAX);
            read_value = 32'(weight_q[quota_client]);
          end else if (offset[11:4] == MGMT_BUF_QUOTA) begin
            hit = 1'b1;
            value_ok = request_wdata_q <= 32'(BUF_QUOTA_TOTAL) &&
                (request_wdata_q == '0 || request_wdata_q >= 32'(BUF_QUOTA_MIN)) &&
                buf_quota_sum - 9'(buf_quota_q[quota_client]) + 9'(request_wdata_q[6:0]) <=
                9'(BUF_QUOTA_TOTAL);
            read_value = 32'(buf_quota_q[quota_client]);
          end else if (offset[11:4] == MGMT_SLOT_QUOTA) begin
            hit = 1'b1;
            value_ok = request_wdata_q <= 32'(SLOT_QUOTA_TOTAL) &&
                slot_quota_sum - 5'(slot_quota_q[quota_client]) + 5'(request_wdata_q[3:0]) <=
                5'(SLOT_QUOTA_TOTAL);
            read_value = 32'(slot_quota_q[quota_client]);
          end else if (offset[11:4] == MGMT_BUF_IN_USE) begin
            hit = 1'b1;
            read_only = 1'b1;
            read_value = 32'(buf_in_use_i[quota_client]);
          end else if (offset[11:6] == MGMT_RING) begin
            hit = 1'b1;
            unique case (offset[3:2])
              RING_BASE_LO: begin
                value_ok   = ring_status_i[ring_client].idle;
                read_value = {ring_q[ring_client].base[31:5], 5'b0};
              end
              RING_BASE_HI: begin
                value_ok   = ring_status_i[ring_client].idle;
                read_value = 32'(ring_q[ring_client].base[AXI_ADDR_W-1:32]);
              end
              RING_SIZE: begin
                value_ok = ring_status_i[ring_client].idle &&
                    request_wdata_q >= 32'(RING_SIZE_LOG2_MIN) && request_wdata_q <= 32'(RING_SIZE_LOG2_MAX);
                read_value = 32'(ring_q[ring_client].size_log2);
              end
              RING_STATE: begin
                read_only  = 1'b1;
                read_value = 32'(ring_status_i[ring_client].idle);
              end
              default: ;
            endcase
          end else if (offset[11:7] == MGMT_OWNER && owner_index < 5'(NUM_CHANNELS)) begin
            hit = 1'b1;
            value_ok = !enabled_view[owner_index];
            read_value = 32'(owner_view[owner_index]);
          end
        end
      endcase
    end

    if (client_page) begin
      case (offset)
        CLIENT_RING_HEAD: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value = ring_status_i[client].head;
        end
        CLIENT_RING_TAIL: begin
          hit = 1'b1;
          read_value = ring_q[client].tail;
        end
        CLIENT_RING_CTRL: begin
          hit = 1'b1;
          value_ok = !request_wdata_q[0] || ring_q[client].enable || ring_status_i[client].idle;
          read_value = 32'(ring_q[client].enable);
        end
        CLIENT_RING_STATUS: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value[0] = ring_q[client].enable;
          read_value[1] = ring_status_i[client].idle;
          read_value[2] = ring_status_i[client].stopped;
          read_value[3] = ring_full[client];
        end
        CLIENT_IRQ_STATUS: begin
          hit = 1'b1;
          read_value = 32'(client_status[client]);
        end
        CLIENT_IRQ_ENABLE: begin
          hit = 1'b1;
          read_value = 32'(client_enable[client]);
        end
        CLIENT_IRQ_THRESHOLD: begin
          hit = 1'b1;
          value_ok = threshold_in_range[client];
          read_value = ring_q[client].irq_threshold;
        end
        CLIENT_IRQ_TIMEOUT: begin
          hit = 1'b1;
          read_value = timeout_q[client];
        end
        CLIENT_DROP_COUNT: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value = ring_status_i[client].drops;
        end
        CLIENT_ERROR_COUNT: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value = ring_status_i[client].errors;
        end
        CLIENT_ACQ_STATUS: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value[0] = acq_q[client].valid;
          read_value[1] = acq_q[client].found;
          read_value[6:2] = acq_q[client].channel;
          read_value[11:8] = acq_q[client].generation;
          read_value[15:12] = acq_q[client].count;
          read_value[31:16] = acq_q[client].cn0;
        end
        CLIENT_ACQ_HANDOFF_SEQ: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value = acq_q[client].handoff_seq;
        end
        CLIENT_SET_CMD: begin
          hit = 1'b1;
          value_ok = command_ok;
        end
        CLIENT_SET_RATE: begin
          hit = 1'b1;
          read_value = set_rate_q[client];
        end
        CLIENT_SET_RESULT: begin
          hit = 1'b1;
          read_only = 1'b1;
          read_value[0] = acq_q[client].search;
          read_value[5:4] = acq_q[client].set;
        end
        default: begin
          if (offset >= CLIENT_SET_STATUS_FIRST && offset < CLIENT_SET_STATUS_END) begin
            hit = 1'b1;
            read_only = 1'b1;
            read_value[1:0] = set_status_i[{client, status_set}].state;
            read_value[6:2] = set_status_i[{client, status_set}].channel;
            read_value[10:8] = set_status_i[{client, status_set}].bursts;
            read_value[15:12] = 4'(set_status_i[{client, status_set}].searches);
            read_value[24:16] = set_status_i[{client, status_set}].decim;
          end else if (offset >= CLIENT_PEAKS_FIRST && offset < CLIENT_PEAKS_END) begin
            hit = 1'b1;
            read_only = 1'b1;
            if (!offset[2]) begin
              read_value[5:0]   = acq_q[client].peaks[peak_index].row;
              read_value[15:8]  = acq_q[client].peaks[peak_index].bin;
              read_value[20:16] = acq_q[client].peaks[peak_index].hypothesis;
            end else begin
              read_value = acq_q[client].peaks[peak_index].value;
            end
          end else if (chan_window) begin
            hit = owner_view[chan_index] == client;
            read_only = chan_reg == CHAN_STATUS;
            read_value = rdata_view[chan_index];
            unique case (chan_reg)
              CHAN_FORMAT: begin
                value_ok = request_wdata_q[6:0] >= 7'(PREAMBLE_MIN) &&
                    request_wdata_q[6:0] <= 7'(PREAMBLE_MAX) &&
                    request_wdata_q[16:8] >= 9'(DECIM_MIN) && request_wdata_q[16:8] <= 9'(DECIM_MAX) &&
                    request_wdata_q[30:24] >= 7'(MIN_OFFSETS) && request_wdata_q[30:24] <= 7'(MAX_OFFSETS);
              end
              CHAN_PERIOD: begin
                value_ok = request_wdata_q >= 32'(PERIOD_MIN);
              end
              CHAN_ACQ: begin
                value_ok = request_wdata_q[2:0] >= 3'd1 &&
                    request_wdata_q[2:0] <= 3'(COMBINE_EN ? MAX_BURSTS : 1) &&
                    request_wdata_q[12:8] >= 5'd1 && request_wdata_q[12:8] <= 5'(MAX_HYPOTHESES) &&
                    request_wdata_q[18:16] <= 3'(MAX_VERIFY);
              end
              CHAN_LOCK: begin
                value_ok = request_wdata_q[19:16] != 4'd0;
              end
              default: ;
            endcase
          end
        end
      endcase
    end
  end

  // Take the PPS fraction from the sample counter, not from the frame phase,
  // because accepted transfers need not line up with the frame
  // verilator lint_off UNUSEDSIGNAL
  logic [3:0] unused_frame_phase;
  assign unused_frame_phase = frame_phase_i;
  // verilator lint_on UNUSEDSIGNAL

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
      tail_in_range_q <= '0;
      read_data_q <= '0;
    end else begin
      ready_q <= decode_cycle;
      read_data_q <= accepted_read ? read_value : '0;
      if (decode_cycle) begin
        held_write_q <= request_write_q && !refused;
        held_refused_q <= refused;
        held_mgmt_q <= mgmt_page;
        held_client_page_q <= client_page;
        held_client_q <= client;
        held_offset_q <= offset;
        held_chan_window_q <= chan_window;
        held_chan_index_q <= chan_index;
        tail_in_range_q <= tail_in_range;
      end
    end
  end

  assign held_quota_client = held_offset_q[3:2];
  assign held_ring_client = held_offset_q[5:4];
  assign held_owner_index = held_offset_q[6:2];

  // Apply the late checks in the completing cycle
  // Buffers in use and channel busy change without an APB write, so they are
  // checked in the cycle of the write itself. The tail range was compared in
  // the first cycle and is applied here to keep it off the refusal path. Each
  // late check holds back only the register it guards.
  assign buf_quota_short = {1'b0, request_wdata_q[6:0]} <
      8'(buf_in_use_i[held_quota_client]) + 8'(quota_hold_i[held_quota_client]);
  assign owner_busy = held_owner_index < 5'(NUM_CHANNELS) && chan_busy_i[held_owner_index];
  assign tail_overrun = !tail_in_range_q[held_client_q];
  assign late_refused = held_write_q &&
      ((held_mgmt_q && held_offset_q[11:4] == MGMT_BUF_QUOTA && buf_quota_short) ||
       (held_mgmt_q && held_offset_q[11:7] == MGMT_OWNER && owner_busy) ||
       (held_client_page_q && held_offset_q == CLIENT_RING_TAIL && tail_overrun));
  assign commit = complete && held_write_q;

  assign pready_o = ready_q;
  assign pslverr_o = complete && (held_refused_q || late_refused);
  assign prdata_o = read_data_q;

  // Write the management page
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_freq_q <= CARRIER_RESET;
      weight_q <= '{default: 4'd1};
      buf_quota_q <= '{default: BUF_QUOTA_RESET};
      slot_quota_q <= '{default: SLOT_QUOTA_RESET};
      owner_q <= '0;
      ring_base_q <= '0;
      ring_size_q <= '{default: 5'(RING_SIZE_LOG2_MIN)};
    end else if (commit && held_mgmt_q) begin
      if (held_offset_q == MGMT_CARRIER_FREQ) begin
        carrier_freq_q <= request_wdata_q;
      end
      if (held_offset_q[11:4] == MGMT_WEIGHT) begin
        weight_q[held_quota_client] <= request_wdata_q[3:0];
      end
      if (held_offset_q[11:4] == MGMT_BUF_QUOTA && !buf_quota_short) begin
        buf_quota_q[held_quota_client] <= request_wdata_q[6:0];
      end
      if (held_offset_q[11:4] == MGMT_SLOT_QUOTA) begin
        slot_quota_q[held_quota_client] <= request_wdata_q[3:0];
      end
      if (held_offset_q[11:6] == MGMT_RING && held_offset_q[3:2] == RING_BASE_LO) begin
        ring_base_q[held_ring_client][31:5] <= request_wdata_q[31:5];
      end
      if (held_offset_q[11:6] == MGMT_RING && held_offset_q[3:2] == RING_BASE_HI) begin
        ring_base_q[held_ring_client][AXI_ADDR_W-1:32] <= request_wdata_q[AXI_ADDR_W-33:0];
      end
      if (held_offset_q[11:6] == MGMT_RING && held_offset_q[3:2] == RING_SIZE) begin
        ring_size_q[held_ring_client] <= request_wdata_q[4:0];
      end
      if (held_offset_q[11:7] == MGMT_OWNER && !owner_busy) begin
        owner_q[held_owner_index] <= request_wdata_q[1:0];
      end
    end
  end

  // Write the client pages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_enable_q <= '0;
      ring_tail_q <= '0;
      ring_threshold_q <= '{default: 32'd1};
      timeout_q <= '0;
      set_rate_q <= '0;
    end else if (commit && held_client_page_q) begin
      if (held_offset_q == CLIENT_RING_TAIL && !tail_overrun) begin
        ring_tail_q[held_client_q] <= request_wdata_q;
      end
      if (held_offset_q == CLIENT_RING_CTRL) begin
        ring_enable_q[held_client_q] <= request_wdata_q[0];
        if (request_wdata_q[0] && !ring_enable_q[held_client_q]) begin
          ring_tail_q[held_client_q] <= '0;
        end
      end
      if (held_offset_q == CLIENT_IRQ_THRESHOLD) begin
        ring_threshold_q[held_client_q] <= request_wdata_q;
      end
      if (held_offset_q == CLIENT_IRQ_TIMEOUT) begin
        timeout_q[held_client_q] <= request_wdata_q;
      end
      if (held_offset_q == CLIENT_SET_RATE) begin
        set_rate_q[held_client_q] <= request_wdata_q;
      end
    end
  end

  // Hold the high words for the next read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_high_q <= '0;
      pps_high_q   <= '0;
    end else if (plain_read && mgmt_page) begin
      if (offset == MGMT_SAMPLE_COUNT_LO) begin
        count_high_q <= sample_count_i[47:32];
      end
      if (offset == MGMT_PPS_LO) begin
        pps_high_q <= {pps_phase, pps_count[47:32]};
      end
    end
  end

  // Latch PPS
  ctr_pps u_pps (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pps_i         (pps_i),
      .sample_count_i(sample_count_i),
      .count_o       (pps_count),
      .phase_o       (pps_phase),
      .latched_o     (pps_latched)
  );

  // Keep the input hold-off flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_status_q <= 1'b0;
    end else begin
      input_status_q <= input_stall_i ||
          (input_status_q && !(commit && held_mgmt_q && held_offset_q == MGMT_INPUT_STATUS &&
                               request_wdata_q[0]));
    end
  end

  // Keep the last acquisition result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        if (acq_report_valid_i && acq_report_i.client == client_t'(c)) begin
          acq_q[c].valid <= 1'b1;
          acq_q[c].found <= acq_report_i.found;
          acq_q[c].search <= acq_report_search_i;
          acq_q[c].set <= acq_report_set_i;
          acq_q[c].channel <= acq_report_i.channel;
          acq_q[c].generation <= acq_report_i.generation;
          acq_q[c].count <= acq_report_i.count;
          acq_q[c].cn0 <= acq_report_i.cn0;
          acq_q[c].handoff_seq <= acq_report_i.handoff_seq;
          acq_q[c].peaks <= acq_report_i.peaks;
        end else if (plain_read && client_page && client == client_t'(c) &&
                     offset == CLIENT_ACQ_STATUS) begin
          acq_q[c].valid <= 1'b0;
        end
      end
    end
  end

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

  // Count input samples for the timeouts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_bit_q <= 1'b0;
    end else begin
      sample_bit_q <= sample_count_i[0];
    end
  end

  assign sample_tick = sample_count_i[0] != sample_bit_q;

  // Ring interrupts of each client
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    logic page_write;
    logic restart;
    logic acq_result;
    logic lock_lost;
    logic clear;
    logic enable_write;

    assign page_write = commit && held_client_page_q && held_client_q == client_t'(c);
    assign restart = page_write && ((held_offset_q == CLIENT_RING_TAIL && !tail_overrun) ||
                                    held_offset_q == CLIENT_RING_CTRL ||
                                    held_offset_q == CLIENT_IRQ_TIMEOUT);
    assign acq_result = acq_report_valid_i && acq_report_i.client == client_t'(c);
    assign lock_lost = lock_lost_valid_i && owner_view[lock_lost_channel_i] == client_t'(c);
    assign clear = page_write && held_offset_q == CLIENT_IRQ_STATUS;
    assign enable_write = page_write && held_offset_q == CLIENT_IRQ_ENABLE;

    ctr_regs_client u_client (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .enable_i          (ring_enable_q[c]),
        .occupancy_i       (occupancy_q[c]),
        .threshold_i       (ring_threshold_q[c]),
        .timeout_i         (timeout_q[c]),
        .status_i          (ring_status_i[c]),
        .sample_tick_i     (sample_tick),
        .restart_i         (restart),
        .acq_result_i      (acq_result),
        .lock_lost_i       (lock_lost),
        .clear_i           (clear),
        .irq_enable_write_i(enable_write),
        .wdata_i           (request_wdata_q[CLIENT_IRQ_W-1:0]),
        .irq_status_o      (client_status[c]),
        .irq_enable_o      (client_enable[c]),
        .irq_o             (irq_client_o[c])
    );
  end

  // Management interrupts
  assign mgmt_events = {input_stall_i, pps_latched};
  assign mgmt_clear = commit && held_mgmt_q && held_offset_q == MGMT_IRQ_STATUS;
  assign mgmt_enable_write = commit && held_mgmt_q && held_offset_q == MGMT_IRQ_ENABLE;

  ctr_regs_irq #(
      .WIDTH(MGMT_IRQ_W)
  ) u_mgmt_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (mgmt_events),
      .clear_i       (mgmt_clear),
      .enable_write_i(mgmt_enable_write),
      .wdata_i       (request_wdata_q[MGMT_IRQ_W-1:0]),
      .status_o      (mgmt_status),
      .enable_o      (mgmt_enable),
      .irq_o         (irq_mgmt_o)
  );

  // Drive the configuration
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      ring_q[c].enable = ring_enable_q[c];
      ring_q[c].base = ring_base_q[c];
      ring_q[c].size_log2 = ring_size_q[c];
      ring_q[c].tail = ring_tail_q[c];
      ring_q[c].irq_threshold = ring_threshold_q[c];
    end
  end

  // Pass an accepted set command to the scheduler
  assign set_cmd_valid_o = commit && held_client_page_q && held_offset_q == CLIENT_SET_CMD;
  assign set_cmd_o.op = command_op;
  assign set_cmd_o.client = held_client_q;
  assign set_cmd_o.set = command_set;
  assign set_cmd_o.channel = command_channel;
  assign set_cmd_o.rate = set_rate_q[held_client_q];

  assign chan_owner_o = owner_q;
  assign carrier_freq_o = carrier_freq_q;
  assign client_weight_o = weight_q;
  assign buf_quota_o = buf_quota_q;
  assign slot_quota_o = slot_quota_q;
  assign ring_cfg_o = ring_q;

  // Check the APB protocol and the register invariants
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `CTR_ASSERT(ApbWaitInFirstAccess, psel_i && !penable_i |=> !pready_o)
  `CTR_ASSERT(ApbReadyInSecondAccess, access && !pready_o |=> pready_o)
  `CTR_ASSERT(ApbReadyOnlyInAccess, pready_o |-> access)
  `CTR_ASSERT(RefusedReadsZero, pslverr_o |-> prdata_o == '0)
  `CTR_ASSERT(BufQuotaSum, buf_quota_sum <= 9'(BUF_QUOTA_TOTAL))
  `CTR_ASSERT(SlotQuotaSum, slot_quota_sum <= 5'(SLOT_QUOTA_TOTAL))
  `CTR_ASSERT_KNOWN(ReadyKnown, pready_o)
  for (genvar n = 0; n < NUM_CHANNELS; n++) begin : g_owner_check
    `CTR_ASSERT(OwnerStableWhileEnabled, chan_enabled[n] |=> $stable(owner_q[n]))
  end
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_quota_check
    `CTR_ASSERT(BufQuotaMinimum, buf_quota_q[c] == '0 || buf_quota_q[c] >= 7'(BUF_QUOTA_MIN))
    `CTR_ASSERT(BufQuotaCoversUse, buf_in_use_i[c] <= buf_quota_q[c])
    `CTR_ASSERT(
        RingSizeRange,
        ring_size_q[c] >= 5'(RING_SIZE_LOG2_MIN) && ring_size_q[c] <= 5'(RING_SIZE_LOG2_MAX))
    `CTR_ASSERT(RingMovesOnlyWhenIdle,
                !ring_status_i[c].idle |=> $stable(ring_q[c].base) && $stable(ring_q[c].size_log2))
  end
  // verilator lint_on SYNCASYNCNET

endmodule
