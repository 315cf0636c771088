// Management register page

`include "ctr_assert.svh"

module ctr_regs_mgmt
  import ctr_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1,
    parameter bit CARRIER_PHASE_EN = 1'b1,
    localparam int unsigned CHANNEL_CODES = 1 << $bits(channel_t)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic         [             11:0]                 offset_i,
    input  logic         [             31:0]                 wdata_i,
    input  logic                                             read_i,
    input  logic                                             write_i,
    input  logic         [             11:0]                 write_offset_i,
    output logic                                             hit_o,
    output logic                                             read_only_o,
    output logic                                             value_ok_o,
    output logic         [             31:0]                 read_value_o,
    output logic                                             late_refused_o,
    input  logic                                             pps_i,
    input  sample_time_t                                     sample_count_i,
    input  logic                                             input_stall_i,
    input  logic         [  NUM_CLIENTS-1:0][           6:0] buf_in_use_i,
    input  logic         [  NUM_CLIENTS-1:0][           2:0] quota_hold_i,
    input  logic         [ NUM_CHANNELS-1:0]                 chan_busy_i,
    input  logic         [CHANNEL_CODES-1:0]                 enabled_view_i,
    input  ring_status_t [  NUM_CLIENTS-1:0]                 ring_status_i,
    output logic         [             31:0]                 carrier_freq_o,
    output logic         [  NUM_CLIENTS-1:0][           3:0] weight_o,
    output logic         [  NUM_CLIENTS-1:0][           6:0] buf_quota_o,
    output logic         [  NUM_CLIENTS-1:0][           3:0] slot_quota_o,
    output client_t      [ NUM_CHANNELS-1:0]                 owner_o,
    output logic         [  NUM_CLIENTS-1:0][AXI_ADDR_W-1:0] ring_base_o,
    output logic         [  NUM_CLIENTS-1:0][           4:0] ring_size_o,
    output logic         [  NUM_CLIENTS-1:0][          31:0] ring_capacity_o,
    output logic                                             irq_o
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
  localparam int unsigned IRQ_W = 2;

  // Register offsets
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

  // Access decode
  logic         [              4:0]                 owner_index;
  client_t                                          ring_client;
  client_t                                          quota_client;
  client_t                                          write_quota_client;
  client_t                                          write_ring_client;
  logic         [              4:0]                 write_owner_index;
  logic                                             buf_quota_short;
  logic                                             owner_busy;

  // Register state
  logic         [             31:0]                 carrier_freq_q;
  logic                                             input_status_q;
  logic         [  NUM_CLIENTS-1:0][           3:0] weight_q;
  logic         [  NUM_CLIENTS-1:0][           6:0] buf_quota_q;
  logic         [  NUM_CLIENTS-1:0][           3:0] slot_quota_q;
  client_t      [ NUM_CHANNELS-1:0]                 owner_q;
  logic         [  NUM_CLIENTS-1:0][AXI_ADDR_W-1:0] ring_base_q;
  logic         [  NUM_CLIENTS-1:0][           4:0] ring_size_q;
  logic         [  NUM_CLIENTS-1:0][          31:0] ring_capacity_q;
  logic         [             15:0]                 count_high_q;
  logic         [             19:0]                 pps_high_q;
  client_t      [CHANNEL_CODES-1:0]                 owner_view;

  // Sums and words
  logic         [              8:0]                 buf_quota_sum;
  logic         [              4:0]                 slot_quota_sum;
  logic         [             31:0]                 feature_word;

  // PPS latch and interrupts
  sample_time_t                                     pps_count;
  logic         [              3:0]                 pps_phase;
  logic                                             pps_latched;
  logic         [        IRQ_W-1:0]                 irq_events;
  logic         [        IRQ_W-1:0]                 irq_status;
  logic         [        IRQ_W-1:0]                 irq_enable;
  logic                                             irq_clear;
  logic                                             irq_enable_write;

  // Decode the indexed registers
  assign owner_index = offset_i[6:2];
  assign ring_client = offset_i[5:4];
  assign quota_client = offset_i[3:2];
  assign write_quota_client = write_offset_i[3:2];
  assign write_ring_client = write_offset_i[5:4];
  assign write_owner_index = write_offset_i[6:2];

  // Pad the owner table to every channel code
  assign owner_view = $bits(owner_view)'(owner_q);

  // Add up the quotas
  always_comb begin
    buf_quota_sum  = '0;
    slot_quota_sum = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      buf_quota_sum  = buf_quota_sum + 9'(buf_quota_q[c]);
      slot_quota_sum = slot_quota_sum + 5'(slot_quota_q[c]);
    end
  end

  always_comb begin
    feature_word = '0;
    feature_word[0] = COMBINE_EN;
    feature_word[1] = CARRIER_PHASE_EN;
    feature_word[12:8] = 5'(NUM_CHANNELS);
    feature_word[18:16] = 3'(NUM_CLIENTS);
    feature_word[27:24] = 4'(NUM_ACQ_SLOTS);
  end

  // Look up the register, its rules and its value
  always_comb begin
    hit_o = 1'b0;
    read_only_o = 1'b0;
    value_ok_o = 1'b1;
    read_value_o = '0;

    case (offset_i)
      MGMT_ID: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o = BLOCK_ID;
      end
      MGMT_FEATURES: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o = feature_word;
      end
      MGMT_CARRIER_FREQ: begin
        hit_o = 1'b1;
        value_ok_o = wdata_i >= CARRIER_MIN && wdata_i <= CARRIER_MAX;
        read_value_o = carrier_freq_q;
      end
      MGMT_INPUT_STATUS: begin
        hit_o = 1'b1;
        read_value_o = 32'(input_status_q);
      end
      MGMT_IRQ_STATUS: begin
        hit_o = 1'b1;
        read_value_o = 32'(irq_status);
      end
      MGMT_IRQ_ENABLE: begin
        hit_o = 1'b1;
        read_value_o = 32'(irq_enable);
      end
      MGMT_SAMPLE_COUNT_LO: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o = sample_count_i[31:0];
      end
      MGMT_SAMPLE_COUNT_HI: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o = 32'(count_high_q);
      end
      MGMT_PPS_LO: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o = pps_count[31:0];
      end
      MGMT_PPS_HI: begin
        hit_o = 1'b1;
        read_only_o = 1'b1;
        read_value_o = 32'(pps_high_q);
      end
      default: begin
        if (offset_i[11:4] == MGMT_WEIGHT) begin
          hit_o = 1'b1;
          value_ok_o = wdata_i >= 32'd1 && wdata_i <= 32'(WEIGHT_MAX);
          read_value_o = 32'(weight_q[quota_client]);
        end else if (offset_i[11:4] == MGMT_BUF_QUOTA) begin
          hit_o = 1'b1;
          value_ok_o = wdata_i <= 32'(BUF_QUOTA_TOTAL) &&
              (wdata_i == '0 || wdata_i >= 32'(BUF_QUOTA_MIN)) &&
              buf_quota_sum - 9'(buf_quota_q[quota_client]) + 9'(wdata_i[6:0]) <=
              9'(BUF_QUOTA_TOTAL);
          read_value_o = 32'(buf_quota_q[quota_client]);
        end else if (offset_i[11:4] == MGMT_SLOT_QUOTA) begin
          hit_o = 1'b1;
          value_ok_o = wdata_i <= 32'(SLOT_QUOTA_TOTAL) &&
              slot_quota_sum - 5'(slot_quota_q[quota_client]) + 5'(wdata_i[3:0]) <=
              5'(SLOT_QUOTA_TOTAL);
          read_value_o = 32'(slot_quota_q[quota_client]);
        end else if (offset_i[11:4] == MGMT_BUF_IN_USE) begin
          hit_o = 1'b1;
          read_only_o = 1'b1;
          read_value_o = 32'(buf_in_use_i[quota_client]);
        end else if (offset_i[11:6] == MGMT_RING) begin
          hit_o = 1'b1;
          unique case (offset_i[3:2])
            RING_BASE_LO: begin
              value_ok_o   = ring_status_i[ring_client].idle;
              read_value_o = {ring_base_q[ring_client][31:5], 5'b0};
            end
            RING_BASE_HI: begin
              value_ok_o   = ring_status_i[ring_client].idle;
              read_value_o = 32'(ring_base_q[ring_client][AXI_ADDR_W-1:32]);
            end
            RING_SIZE: begin
              value_ok_o = ring_status_i[ring_client].idle &&
                  wdata_i >= 32'(RING_SIZE_LOG2_MIN) && wdata_i <= 32'(RING_SIZE_LOG2_MAX);
              read_value_o = 32'(ring_size_q[ring_client]);
            end
            RING_STATE: begin
              read_only_o  = 1'b1;
              read_value_o = 32'(ring_status_i[ring_client].idle);
            end
            default: ;
          endcase
        end else if (offset_i[11:7] == MGMT_OWNER && owner_index < 5'(NUM_CHANNELS)) begin
          hit_o = 1'b1;
          value_ok_o = !enabled_view_i[owner_index];
          read_value_o = 32'(owner_view[owner_index]);
        end
      end
    endcase
  end

  // Apply the late checks in the completing cycle
  // Buffers in use and channel busy change without an APB write, so they are
  // checked in the cycle of the write itself. Each late check holds back only
  // the register it guards.
  assign buf_quota_short = {1'b0, wdata_i[6:0]} <
      8'(buf_in_use_i[write_quota_client]) + 8'(quota_hold_i[write_quota_client]);
  assign owner_busy = write_owner_index < 5'(NUM_CHANNELS) && chan_busy_i[write_owner_index];
  assign late_refused_o = (write_offset_i[11:4] == MGMT_BUF_QUOTA && buf_quota_short) ||
      (write_offset_i[11:7] == MGMT_OWNER && owner_busy);

  // Write the registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_freq_q <= CARRIER_RESET;
      weight_q <= '{default: 4'd1};
      buf_quota_q <= '{default: BUF_QUOTA_RESET};
      slot_quota_q <= '{default: SLOT_QUOTA_RESET};
      owner_q <= '0;
      ring_base_q <= '0;
      ring_size_q <= '{default: 5'(RING_SIZE_LOG2_MIN)};
      ring_capacity_q <= '{default: 32'(1) << RING_SIZE_LOG2_MIN};
    end else if (write_i) begin
      if (write_offset_i == MGMT_CARRIER_FREQ) begin
        carrier_freq_q <= wdata_i;
      end
      if (write_offset_i[11:4] == MGMT_WEIGHT) begin
        weight_q[write_quota_client] <= wdata_i[3:0];
      end
      if (write_offset_i[11:4] == MGMT_BUF_QUOTA && !buf_quota_short) begin
        buf_quota_q[write_quota_client] <= wdata_i[6:0];
      end
      if (write_offset_i[11:4] == MGMT_SLOT_QUOTA) begin
        slot_quota_q[write_quota_client] <= wdata_i[3:0];
      end
      if (write_offset_i[11:6] == MGMT_RING && write_offset_i[3:2] == RING_BASE_LO) begin
        ring_base_q[write_ring_client][31:5] <= wdata_i[31:5];
      end
      if (write_offset_i[11:6] == MGMT_RING && write_offset_i[3:2] == RING_BASE_HI) begin
        ring_base_q[write_ring_client][AXI_ADDR_W-1:32] <= wdata_i[AXI_ADDR_W-33:0];
      end
      if (write_offset_i[11:6] == MGMT_RING && write_offset_i[3:2] == RING_SIZE) begin
        ring_size_q[write_ring_client] <= wdata_i[4:0];
        ring_capacity_q[write_ring_client] <= 32'(1) << wdata_i[4:0];
      end
      if (write_offset_i[11:7] == MGMT_OWNER && !owner_busy) begin
        owner_q[write_owner_index] <= wdata_i[1:0];
      end
    end
  end

  // Hold the high words for the next read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_high_q <= '0;
      pps_high_q   <= '0;
    end else if (read_i) begin
      if (offset_i == MGMT_SAMPLE_COUNT_LO) begin
        count_high_q <= sample_count_i[47:32];
      end
      if (offset_i == MGMT_PPS_LO) begin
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
          (input_status_q && !(write_i && write_offset_i == MGMT_INPUT_STATUS && wdata_i[0]));
    end
  end

  // Raise the management interrupts
  assign irq_events = {input_stall_i, pps_latched};
  assign irq_clear = write_i && write_offset_i == MGMT_IRQ_STATUS;
  assign irq_enable_write = write_i && write_offset_i == MGMT_IRQ_ENABLE;

  ctr_regs_irq #(
      .WIDTH(IRQ_W)
  ) u_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (irq_events),
      .clear_i       (irq_clear),
      .enable_write_i(irq_enable_write),
      .wdata_i       (wdata_i[IRQ_W-1:0]),
      .status_o      (irq_status),
      .enable_o      (irq_enable),
      .irq_o         (irq_o)
  );

  assign carrier_freq_o = carrier_freq_q;
  assign weight_o = weight_q;
  assign buf_quota_o = buf_quota_q;
  assign slot_quota_o = slot_quota_q;
  assign owner_o = owner_q;
  assign ring_base_o = ring_base_q;
  assign ring_size_o = ring_size_q;

  // Decode the ring capacity with the size write
  // This keeps the size decoder out of the threshold clamp in the client pages.
  assign ring_capacity_o = ring_capacity_q;

  // Check the register invariants
  `CTR_ASSERT(BufQuotaSum, buf_quota_sum <= 9'(BUF_QUOTA_TOTAL))
  `CTR_ASSERT(SlotQuotaSum, slot_quota_sum <= 5'(SLOT_QUOTA_TOTAL))
  for (genvar n = 0; n < NUM_CHANNELS; n++) begin : g_owner_check
    `CTR_ASSERT(OwnerStableWhileEnabled, enabled_view_i[n] |=> $stable(owner_q[n]))
  end
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_quota_check
    `CTR_ASSERT(BufQuotaMinimum, buf_quota_q[c] == '0 || buf_quota_q[c] >= 7'(BUF_QUOTA_MIN))
    `CTR_ASSERT(BufQuotaCoversUse, buf_in_use_i[c] <= buf_quota_q[c])
    `CTR_ASSERT(
        RingSizeRange,
        ring_size_q[c] >= 5'(RING_SIZE_LOG2_MIN) && ring_size_q[c] <= 5'(RING_SIZE_LOG2_MAX))
    `CTR_ASSERT(CapacityMatchesSize, ring_capacity_q[c] == 32'(1) << ring_size_q[c])
    `CTR_ASSERT(RingMovesOnlyWhenIdle,
                !ring_status_i[c].idle |=> $stable(ring_base_q[c]) && $stable(ring_size_q[c]))
  end

endmodule
