// Client register pages and rings

`include "ctr_assert.svh"

module ctr_regs_pages
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1,
    localparam int unsigned CHANNEL_CODES = 1 << $bits(channel_t)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic         [             11:0]                 offset_i,
    input  client_t                                          client_i,
    input  logic                                             chan_window_i,
    input  channel_t                                         chan_index_i,
    input  logic         [              3:0]                 chan_reg_i,
    input  logic         [             31:0]                 wdata_i,
    input  logic                                             decode_i,
    input  logic                                             read_i,
    input  logic                                             write_i,
    input  client_t                                          write_client_i,
    input  logic         [             11:0]                 write_offset_i,
    output logic                                             hit_o,
    output logic                                             read_only_o,
    output logic                                             value_ok_o,
    output logic         [             31:0]                 read_value_o,
    output logic                                             late_refused_o,
    input  logic                                             sample_lsb_i,
    input  client_t      [CHANNEL_CODES-1:0]                 owner_view_i,
    input  logic         [CHANNEL_CODES-1:0][          31:0] rdata_view_i,
    input  decim_t       [CHANNEL_CODES-1:0]                 decim_view_i,
    input  logic         [  NUM_CLIENTS-1:0][AXI_ADDR_W-1:0] ring_base_i,
    input  logic         [  NUM_CLIENTS-1:0][           4:0] ring_size_i,
    input  logic         [  NUM_CLIENTS-1:0][          31:0] ring_capacity_i,
    output ring_cfg_t    [  NUM_CLIENTS-1:0]                 ring_cfg_o,
    input  ring_status_t [  NUM_CLIENTS-1:0]                 ring_status_i,
    output logic                                             set_cmd_valid_o,
    output set_cmd_t                                         set_cmd_o,
    input  set_status_t  [     NUM_SETS-1:0]                 set_status_i,
    input  logic         [  NUM_CLIENTS-1:0]                 search_full_i,
    input  logic                                             lock_lost_valid_i,
    input  channel_t                                         lock_lost_channel_i,
    input  logic                                             acq_report_valid_i,
    input  acq_report_t                                      acq_report_i,
    input  logic                                             acq_report_search_i,
    input  set_id_t                                          acq_report_set_i,
    input  logic         [  NUM_CLIENTS-1:0][          15:0] offer_skips_i,
    output logic         [  NUM_CLIENTS-1:0]                 irq_o
);

  localparam int unsigned IRQ_W = 6;

  // Register offsets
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
  localparam logic [11:0] CLIENT_OFFER_SKIPS = 12'h028;
  localparam logic [11:0] CLIENT_ACQ_STATUS = 12'h040;
  localparam logic [11:0] CLIENT_ACQ_HANDOFF_SEQ = 12'h044;
  localparam logic [11:0] CLIENT_PEAKS_FIRST = 12'h060;
  localparam logic [11:0] CLIENT_PEAKS_END = 12'h0A0;
  localparam logic [11:0] CLIENT_SET_CMD = 12'h100;
  localparam logic [11:0] CLIENT_SET_RATE = 12'h104;
  localparam logic [11:0] CLIENT_SET_RESULT = 12'h108;
  localparam logic [11:0] CLIENT_SET_STATUS_FIRST = 12'h110;
  localparam logic [11:0] CLIENT_SET_STATUS_END = 12'h120;

  // Channel registers checked by value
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

  // Access decode
  logic        [            2:0]            peak_index;
  set_id_t                                  status_set;

  // Register state
  ring_cfg_t   [NUM_CLIENTS-1:0]            ring_q;
  logic        [NUM_CLIENTS-1:0]            ring_enable_q;
  logic        [NUM_CLIENTS-1:0][     31:0] ring_tail_q;
  logic        [NUM_CLIENTS-1:0][     31:0] ring_threshold_q;
  logic        [NUM_CLIENTS-1:0][     31:0] timeout_q;
  logic        [NUM_CLIENTS-1:0][     31:0] set_rate_q;
  acq_store_t  [NUM_CLIENTS-1:0]            acq_q;

  // Ring checks
  logic        [NUM_CLIENTS-1:0][     31:0] head_q;
  logic        [NUM_CLIENTS-1:0]            ring_enable_last_q;
  logic        [NUM_CLIENTS-1:0][     31:0] occupancy_q;
  logic        [NUM_CLIENTS-1:0]            ring_full;
  logic        [NUM_CLIENTS-1:0][     31:0] ring_capacity;
  logic        [NUM_CLIENTS-1:0]            threshold_in_range;
  logic        [NUM_CLIENTS-1:0]            threshold_above_ring;
  logic        [NUM_CLIENTS-1:0]            tail_from_tail_q;
  logic        [NUM_CLIENTS-1:0]            tail_to_head_q;
  logic        [NUM_CLIENTS-1:0]            head_from_tail_q;
  logic                                     tail_in_range;
  logic                                     tail_overrun;

  // Set commands
  set_op_e                                  command_op;
  set_id_t                                  command_set;
  channel_t                                 command_channel;
  // Only the state, ratio and search count of the named set are checked
  // verilator lint_off UNUSEDSIGNAL
  set_status_t                              command_status;
  // verilator lint_on UNUSEDSIGNAL
  logic                                     command_owned;
  logic                                     command_armed_elsewhere;
  logic                                     command_ok;

  // Interrupts
  logic        [NUM_CLIENTS-1:0][IRQ_W-1:0] irq_status;
  logic        [NUM_CLIENTS-1:0][IRQ_W-1:0] irq_enable;
  logic                                     sample_bit_q;
  logic                                     sample_tick;

  assign peak_index = offset_i[5:3] + 3'd4;
  assign status_set = offset_i[3:2];

  // Register each ring's head and occupancy
  // The head copy lags by one cycle and the occupancy by two. The head only
  // grows between enables, so a stale copy can refuse a tail write but never
  // admits a wrong one. The copy is zeroed in the first enabled cycle because
  // the ring clears its head only at the end of that cycle.
  logic [NUM_CLIENTS-1:0][31:0] head_d;
  logic [NUM_CLIENTS-1:0][31:0] occupancy_d;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      head_d[c] = ring_enable_q[c] && !ring_enable_last_q[c] ? '0 : ring_status_i[c].head;
      occupancy_d[c] = head_q[c] - ring_tail_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      ring_enable_last_q <= '0;
      occupancy_q <= '0;
    end else begin
      ring_enable_last_q <= ring_enable_q;
      head_q <= head_d;
      occupancy_q <= occupancy_d;
    end
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_occupancy
    assign ring_capacity[c] = ring_capacity_i[c];
    assign ring_full[c] = occupancy_q[c] >= ring_capacity[c];

    assign threshold_in_range[c] = wdata_i >= 32'd1 && wdata_i <= ring_capacity[c];
    assign threshold_above_ring[c] = ring_threshold_q[c] > ring_capacity[c];
  end

  // Check a set command against the owner table and the client's own sets
  assign command_op = set_op_e'(wdata_i[1:0]);
  assign command_set = wdata_i[5:4];
  assign command_channel = wdata_i[12:8];
  assign command_status = set_status_i[{client_i, command_set}];
  assign command_owned = command_channel < channel_t'(NUM_CHANNELS) &&
      owner_view_i[command_channel] == client_i;

  always_comb begin
    command_armed_elsewhere = 1'b0;
    for (int unsigned s = 0; s < SETS_PER_CLIENT; s++) begin
      if (set_status_i[{client_i, set_id_t'(s)}].state == SET_ARMED &&
          set_status_i[{client_i, set_id_t'(s)}].channel == command_channel) begin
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
            decim_view_i[command_channel] == command_status.decim &&
            !search_full_i[client_i];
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
    hit_o = 1'b0;
    read_only_o = 1'b0;
    value_ok_o = 1'b1;
    read_value_o = '0;

    case (offset_i)
      CLIENT_RING_HEAD: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o = ring_status_i[client_i].head;
      end
      CLIENT_RING_TAIL: begin
        hit_o = 1'b1;
        read_value_o = ring_q[client_i].tail;
      end
      CLIENT_RING_CTRL: begin
        hit_o = 1'b1;
        value_ok_o = !wdata_i[0] || ring_q[client_i].enable || ring_status_i[client_i].idle;
        read_value_o = 32'(ring_q[client_i].enable);
      end
      CLIENT_RING_STATUS: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o[0] = ring_q[client_i].enable;
        read_value_o[1] = ring_status_i[client_i].idle;
        read_value_o[2] = ring_status_i[client_i].stopped;
        read_value_o[3] = ring_full[client_i];
      end
      CLIENT_IRQ_STATUS: begin
        hit_o = 1'b1;
        read_value_o = 32'(irq_status[client_i]);
      end
      CLIENT_IRQ_ENABLE: begin
        hit_o = 1'b1;
        read_value_o = 32'(irq_enable[client_i]);
      end
      CLIENT_IRQ_THRESHOLD: begin
        hit_o = 1'b1;
        value_ok_o = threshold_in_range[client_i];
        read_value_o = ring_q[client_i].irq_threshold;
      end
      CLIENT_IRQ_TIMEOUT: begin
        hit_o = 1'b1;
        read_value_o = timeout_q[client_i];
      end
      CLIENT_DROP_COUNT: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o = ring_status_i[client_i].drops;
      end
      CLIENT_ERROR_COUNT: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o = ring_status_i[client_i].errors;
      end
      CLIENT_OFFER_SKIPS: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o[15:0] = offer_skips_i[client_i];
      end
      CLIENT_ACQ_STATUS: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o[0] = acq_q[client_i].valid;
        read_value_o[1] = acq_q[client_i].found;
        read_value_o[6:2] = acq_q[client_i].channel;
        read_value_o[11:8] = acq_q[client_i].generation;
        read_value_o[15:12] = acq_q[client_i].count;
        read_value_o[31:16] = acq_q[client_i].cn0;
      end
      CLIENT_ACQ_HANDOFF_SEQ: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o = acq_q[client_i].handoff_seq;
      end
      CLIENT_SET_CMD: begin
        hit_o = 1'b1;
        value_ok_o = command_ok;
      end
      CLIENT_SET_RATE: begin
        hit_o = 1'b1;
        read_value_o = set_rate_q[client_i];
      end
      CLIENT_SET_RESULT: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o[0] = acq_q[client_i].search;
        read_value_o[5:4] = acq_q[client_i].set;
      end
      default: begin
        if (offset_i >= CLIENT_SET_STATUS_FIRST && offset_i < CLIENT_SET_STATUS_END) begin
          hit_o = 1'b1;
          read_only_o = 1'b1;
          read_value_o[1:0] = set_status_i[{client_i, status_set}].state;
          read_value_o[6:2] = set_status_i[{client_i, status_set}].channel;
          read_value_o[10:8] = set_status_i[{client_i, status_set}].bursts;
          read_value_o[15:12] = 4'(set_status_i[{client_i, status_set}].searches);
          read_value_o[24:16] = set_status_i[{client_i, status_set}].decim;
        end else if (offset_i >= CLIENT_PEAKS_FIRST && offset_i < CLIENT_PEAKS_END) begin
          hit_o = 1'b1;
          read_only_o = 1'b1;
          if (!offset_i[2]) begin
            read_value_o[5:0]   = acq_q[client_i].peaks[peak_index].row;
            read_value_o[15:8]  = acq_q[client_i].peaks[peak_index].bin;
            read_value_o[20:16] = acq_q[client_i].peaks[peak_index].hypothesis;
          end else begin
            read_value_o = acq_q[client_i].peaks[peak_index].value;
          end
        end else if (chan_window_i) begin
          hit_o = owner_view_i[chan_index_i] == client_i;
          read_only_o = chan_reg_i == CHAN_STATUS;
          read_value_o = rdata_view_i[chan_index_i];
          unique case (chan_reg_i)
            CHAN_FORMAT: begin
              value_ok_o = wdata_i[6:0] >= 7'(PREAMBLE_MIN) &&
                  wdata_i[6:0] <= 7'(PREAMBLE_MAX) &&
                  wdata_i[16:8] >= 9'(DECIM_MIN) && wdata_i[16:8] <= 9'(DECIM_MAX) &&
                  wdata_i[30:24] >= 7'(MIN_OFFSETS) && wdata_i[30:24] <= 7'(MAX_OFFSETS);
            end
            CHAN_PERIOD: begin
              value_ok_o = wdata_i >= 32'(PERIOD_MIN) && wdata_i <= 32'(PERIOD_MAX);
            end
            CHAN_ACQ: begin
              value_ok_o = wdata_i[2:0] >= 3'd1 &&
                  wdata_i[2:0] <= 3'(COMBINE_EN ? MAX_BURSTS : 1) &&
                  wdata_i[12:8] >= 5'd1 && wdata_i[12:8] <= 5'(MAX_HYPOTHESES) &&
                  wdata_i[18:16] <= 3'(MAX_VERIFY) && wdata_i[26:24] <= 3'(CFAR_REF_LOG2_MAX);
            end
            CHAN_LOCK: begin
              value_ok_o = wdata_i[19:16] != 4'd0;
            end
            default: ;
          endcase
        end
      end
    endcase
  end

  // Compare the new tail in the first cycle and apply it in the second
  // The new tail is compared with the tail and head rather than subtracted,
  // and each compare is registered alone, so that a stage holds one compare.
  // The range wraps when the head has.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_from_tail_q <= '0;
      tail_to_head_q   <= '0;
      head_from_tail_q <= '0;
    end else if (decode_i) begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        tail_from_tail_q[c] <= wdata_i >= ring_tail_q[c];
        tail_to_head_q[c]   <= wdata_i <= head_q[c];
        head_from_tail_q[c] <= head_q[c] >= ring_tail_q[c];
      end
    end
  end

  assign tail_in_range = head_from_tail_q[write_client_i] ?
      tail_from_tail_q[write_client_i] && tail_to_head_q[write_client_i] :
      tail_from_tail_q[write_client_i] || tail_to_head_q[write_client_i];
  assign tail_overrun = !tail_in_range;
  assign late_refused_o = write_offset_i == CLIENT_RING_TAIL && tail_overrun;

  // Write the registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_enable_q <= '0;
      ring_tail_q <= '0;
      timeout_q <= '0;
      set_rate_q <= '0;
    end else if (write_i) begin
      if (write_offset_i == CLIENT_RING_TAIL && !tail_overrun) begin
        ring_tail_q[write_client_i] <= wdata_i;
      end
      if (write_offset_i == CLIENT_RING_CTRL) begin
        ring_enable_q[write_client_i] <= wdata_i[0];
        if (wdata_i[0] && !ring_enable_q[write_client_i]) begin
          ring_tail_q[write_client_i] <= '0;
        end
      end
      if (write_offset_i == CLIENT_IRQ_TIMEOUT) begin
        timeout_q[write_client_i] <= wdata_i;
      end
      if (write_offset_i == CLIENT_SET_RATE) begin
        set_rate_q[write_client_i] <= wdata_i;
      end
    end
  end

  // Write the thresholds and clamp them to a smaller ring
  // The ring size changes only on a management write, so the clamp never
  // meets a threshold write, which is checked against the present size.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_threshold_q <= '{default: 32'd1};
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        if (write_i && write_client_i == client_t'(c) && write_offset_i == CLIENT_IRQ_THRESHOLD) begin
          ring_threshold_q[c] <= wdata_i;
        end else if (threshold_above_ring[c]) begin
          ring_threshold_q[c] <= ring_capacity[c];
        end
      end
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
        end else if (read_i && client_i == client_t'(c) && offset_i == CLIENT_ACQ_STATUS) begin
          acq_q[c].valid <= 1'b0;
        end
      end
    end
  end

  // Count input samples for the timeouts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_bit_q <= 1'b0;
    end else begin
      sample_bit_q <= sample_lsb_i;
    end
  end

  assign sample_tick = sample_lsb_i != sample_bit_q;

  // Ring interrupts of each client
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    logic page_write;
    logic restart;
    logic acq_result;
    logic lock_lost;
    logic clear;
    logic enable_write;

    assign page_write = write_i && write_client_i == client_t'(c);
    assign restart = page_write && ((write_offset_i == CLIENT_RING_TAIL && !tail_overrun) ||
                                    write_offset_i == CLIENT_RING_CTRL ||
                                    write_offset_i == CLIENT_IRQ_TIMEOUT);
    assign acq_result = acq_report_valid_i && acq_report_i.client == client_t'(c);
    assign lock_lost = lock_lost_valid_i && owner_view_i[lock_lost_channel_i] == client_t'(c);
    assign clear = page_write && write_offset_i == CLIENT_IRQ_STATUS;
    assign enable_write = page_write && write_offset_i == CLIENT_IRQ_ENABLE;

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
        .wdata_i           (wdata_i[IRQ_W-1:0]),
        .irq_status_o      (irq_status[c]),
        .irq_enable_o      (irq_enable[c]),
        .irq_o             (irq_o[c])
    );
  end

  // Drive the ring configuration
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      ring_q[c].enable = ring_enable_q[c];
      ring_q[c].base = ring_base_i[c];
      ring_q[c].size_log2 = ring_size_i[c];
      ring_q[c].tail = ring_tail_q[c];
      ring_q[c].irq_threshold = ring_threshold_q[c];
    end
  end

  assign ring_cfg_o = ring_q;

  // Pass an accepted set command to the scheduler
  assign set_cmd_valid_o = write_i && write_offset_i == CLIENT_SET_CMD;
  assign set_cmd_o.op = command_op;
  assign set_cmd_o.client = write_client_i;
  assign set_cmd_o.set = command_set;
  assign set_cmd_o.channel = command_channel;
  assign set_cmd_o.rate = set_rate_q[write_client_i];

  // Check the outputs
  `CTR_ASSERT_KNOWN(SetCommandKnown, set_cmd_valid_o)
  `CTR_ASSERT_KNOWN(IrqKnown, irq_o)

  // Check the thresholds
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_threshold_check
    `CTR_ASSERT(ThresholdNonZero, ring_threshold_q[c] != '0)
    `CTR_ASSERT(ThresholdClampedWhileIdle, threshold_above_ring[c] |-> !ring_enable_q[c])
    `CTR_ASSERT(ThresholdWithinRing, $stable(ring_size_i[c]) |-> !threshold_above_ring[c])
  end

endmodule
