// Channelizer lane compensating FIR

`include "ctr_assert.svh"

module ctr_chan_fir
  import ctr_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot issue, one tap a sample
    input logic       issue_valid_i,
    input logic [3:0] issue_slot_i,

    // Decimation period completed
    input logic              start_valid_i,
    input logic       [ 3:0] start_slot_i,
    input nco_latch_t        start_latch_i,
    input logic       [13:0] start_delay_i,
    input logic              start_settled_i,
    input logic       [ 4:0] start_fill_i,

    // Slot flushed
    input logic       flush_valid_i,
    input logic [3:0] flush_slot_i,

    // Normalized CIC output into the history
    input logic       history_valid_i,
    input logic [3:0] history_slot_i,
    input iq_t        history_sample_i,

    // Decimated output
    output logic                             dec_valid_o,
    output dec_sample_t                      dec_o,
    output logic        [SLOTS_PER_LANE-1:0] settled_o
);

  localparam int unsigned SLOTS = SLOTS_PER_LANE;
  localparam int unsigned HISTORY = 32;
  localparam int unsigned DEPTH = SLOTS * HISTORY;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned OUT_SHIFT = 14;
  localparam int unsigned ROUNDED_W = ACC_W - OUT_SHIFT;
  localparam int unsigned HALF_W = TIME_W / 2;
  localparam logic [4:0] LAST_TAP = 5'(FIR_TAPS - 1);

  typedef enum logic [1:0] {
    FIR_IDLE  = 2'd0,
    FIR_ARMED = 2'd1,
    FIR_RUN   = 2'd2
  } fir_state_e;

  // Slot state
  fir_state_e               state_q          [SLOTS];
  logic        [       4:0] tap_q            [SLOTS];
  logic        [       4:0] base_q           [SLOTS];
  logic        [       4:0] fill_q           [SLOTS];
  logic        [       4:0] write_ptr_q      [SLOTS];
  logic        [ SLOTS-1:0] settled_q;

  // Output record of each slot, held from its decimation to its delivery
  nco_latch_t               latch_q          [SLOTS];
  logic        [      13:0] delay_q          [SLOTS];
  logic        [ SLOTS-1:0] record_settled_q;

  // Accumulators
  logic signed [ ACC_W-1:0] acc_i_q          [SLOTS];
  logic signed [ ACC_W-1:0] acc_q_q          [SLOTS];

  // History RAM, one 32-entry ring a slot
  logic                     ram_we;
  logic        [ADDR_W-1:0] ram_waddr;
  logic                     ram_re;
  logic        [ADDR_W-1:0] ram_raddr;
  iq_t                      ram_rdata;

  ctr_ram_1r1w #(
      .WIDTH(2 * SAMPLE_W),
      .DEPTH(DEPTH)
  ) u_history (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(history_sample_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  assign ram_we = history_valid_i;
  assign ram_waddr = {history_slot_i, base_q[history_slot_i]};

  // Read the slot's tap and address its history (stage M0)
  fir_state_e       issue_state;
  logic       [4:0] issue_tap;
  logic             issue_run;

  assign issue_state = state_q[issue_slot_i];
  assign issue_tap = tap_q[issue_slot_i];
  assign issue_run = issue_valid_i && (issue_state == FIR_RUN);
  assign ram_re = issue_run;
  assign ram_raddr = {issue_slot_i, base_q[issue_slot_i] - issue_tap};

  logic       m1_valid_q;
  logic [3:0] m1_slot_q;
  logic [4:0] m1_tap_q;
  logic       m1_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= issue_run;
    end
  end

  always_ff @(posedge clk_i) begin
    m1_slot_q <= issue_slot_i;
    m1_tap_q  <= issue_tap;
    m1_live_q <= issue_tap < fill_q[issue_slot_i];
  end

  // Register the history sample, zero before the flush (stage M1)
  logic                       m2_valid_q;
  logic        [         3:0] m2_slot_q;
  logic        [         4:0] m2_tap_q;
  logic signed [SAMPLE_W-1:0] m2_term_i_q;
  logic signed [SAMPLE_W-1:0] m2_term_q_q;
  logic signed [SAMPLE_W-1:0] m2_coef_q;
  logic signed [SAMPLE_W-1:0] coef;

  ctr_chan_fir_taps u_taps (
      .tap_i (m1_tap_q),
      .coef_o(coef)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_valid_q <= 1'b0;
    end else begin
      m2_valid_q <= m1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    m2_slot_q   <= m1_slot_q;
    m2_tap_q    <= m1_tap_q;
    m2_term_i_q <= m1_live_q ? ram_rdata.i : '0;
    m2_term_q_q <= m1_live_q ? ram_rdata.q : '0;
    m2_coef_q   <= coef;
  end

  // Weight the sample (stages M2 and M3)
  logic                        m3_valid_q;
  logic        [          3:0] m3_slot_q;
  logic        [          4:0] m3_tap_q;
  logic                        m4_valid_q;
  logic        [          3:0] m4_slot_q;
  logic        [          4:0] m4_tap_q;
  logic signed [PRODUCT_W-1:0] product_i;
  logic signed [PRODUCT_W-1:0] product_q;

  ctr_mult #(
      .A_W    (SAMPLE_W),
      .B_W    (SAMPLE_W),
      .LATENCY(2)
  ) u_mult_i (
      .clk_i(clk_i),
      .a_i  (m2_term_i_q),
      .b_i  (m2_coef_q),
      .p_o  (product_i)
  );

  ctr_mult #(
      .A_W    (SAMPLE_W),
      .B_W    (SAMPLE_W),
      .LATENCY(2)
  ) u_mult_q (
      .clk_i(clk_i),
      .a_i  (m2_term_q_q),
      .b_i  (m2_coef_q),
      .p_o  (product_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m3_valid_q <= 1'b0;
      m4_valid_q <= 1'b0;
    end else begin
      m3_valid_q <= m2_valid_q;
      m4_valid_q <= m3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    m3_slot_q <= m2_slot_q;
    m3_tap_q  <= m2_tap_q;
    m4_slot_q <= m3_slot_q;
    m4_tap_q  <= m3_tap_q;
  end

  // Read the slot's accumulator a stage early
  // A slot comes round every 16 cycles, so its previous tap was written long
  // before this read.
  logic signed [ACC_W-1:0] m4_base_i_q;
  logic signed [ACC_W-1:0] m4_base_q_q;

  always_ff @(posedge clk_i) begin
    m4_base_i_q <= (m3_tap_q == 5'd0) ? '0 : acc_i_q[m3_slot_q];
    m4_base_q_q <= (m3_tap_q == 5'd0) ? '0 : acc_q_q[m3_slot_q];
  end

  // Accumulate (stage M4)
  // The sum fans out to every slot's accumulator, so the add is split in
  // halves, the upper half chosen by the lower carry.
  function automatic logic [ACC_W-1:0] add_split(logic [ACC_W-1:0] a, logic [ACC_W-1:0] b);
    logic [  ACC_W/2:0] low;
    logic [ACC_W/2-1:0] high_zero;
    logic [ACC_W/2-1:0] high_one;
    low = {1'b0, a[ACC_W/2-1:0]} + {1'b0, b[ACC_W/2-1:0]};
    high_zero = a[ACC_W-1:ACC_W/2] + b[ACC_W-1:ACC_W/2];
    high_one = a[ACC_W-1:ACC_W/2] + b[ACC_W-1:ACC_W/2] + 1'b1;
    return {low[ACC_W/2] ? high_one : high_zero, low[ACC_W/2-1:0]};
  endfunction

  logic signed [ACC_W-1:0] sum_i;
  logic signed [ACC_W-1:0] sum_q;

  assign sum_i = add_split(m4_base_i_q, ACC_W'(product_i));
  assign sum_q = add_split(m4_base_q_q, ACC_W'(product_q));

  for (genvar s = 0; s < SLOTS; s++) begin : g_acc
    always_ff @(posedge clk_i) begin
      if (m4_valid_q && m4_slot_q == 4'(s)) begin
        acc_i_q[s] <= sum_i;
        acc_q_q[s] <= sum_q;
      end
    end
  end

  logic                    o0_valid_q;
  logic        [      3:0] o0_slot_q;
  logic signed [ACC_W-1:0] o0_sum_i_q;
  logic signed [ACC_W-1:0] o0_sum_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o0_valid_q <= 1'b0;
    end else begin
      o0_valid_q <= m4_valid_q && (m4_tap_q == LAST_TAP);
    end
  end

  always_ff @(posedge clk_i) begin
    if (m4_valid_q && (m4_tap_q == LAST_TAP)) begin
      o0_slot_q  <= m4_slot_q;
      o0_sum_i_q <= sum_i;
      o0_sum_q_q <= sum_q;
    end
  end

  // Round (stage O0)
  logic                        r_valid_q;
  logic        [          3:0] r_slot_q;
  logic signed [ROUNDED_W-1:0] r_i_q;
  logic signed [ROUNDED_W-1:0] r_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= o0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (o0_valid_q) begin
      r_slot_q <= o0_slot_q;
      r_i_q    <= ROUNDED_W'((o0_sum_i_q + ACC_W'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT);
      r_q_q    <= ROUNDED_W'((o0_sum_q_q + ACC_W'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT);
    end
  end

  // Saturate and start the stamp (stage O1)
  function automatic logic signed [SAMPLE_W-1:0] saturate(logic signed [ROUNDED_W-1:0] value);
    if (value > ROUNDED_W'(32767)) begin
      return 16'sh7fff;
    end else if (value < -ROUNDED_W'(32768)) begin
      return -16'sh8000;
    end
    return SAMPLE_W'(value);
  endfunction

  logic                  o1_valid_q;
  logic       [     3:0] o1_slot_q;
  iq_t                   o1_sample_q;
  nco_latch_t            o1_latch_q;
  logic       [HALF_W:0] o1_stamp_lo_q;
  logic                  o1_settled_q;
  logic       [HALF_W:0] stamp_lo;

  assign stamp_lo = {1'b0, latch_q[r_slot_q].sample_time[HALF_W-1:0]} -
                    {1'b0, HALF_W'(delay_q[r_slot_q])};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o1_valid_q <= 1'b0;
    end else begin
      o1_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      o1_slot_q     <= r_slot_q;
      o1_sample_q.i <= saturate(r_i_q);
      o1_sample_q.q <= saturate(r_q_q);
      o1_latch_q    <= latch_q[r_slot_q];
      o1_stamp_lo_q <= stamp_lo;
      o1_settled_q  <= record_settled_q[r_slot_q];
    end
  end

  // Finish the stamp and deliver (stage O2)
  logic [HALF_W-1:0] stamp_hi;

  assign stamp_hi = o1_latch_q.sample_time[TIME_W-1:HALF_W] - HALF_W'(o1_stamp_lo_q[HALF_W]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_o <= 1'b0;
    end else begin
      dec_valid_o <= o1_valid_q;
    end
  end

  // Load the record only when it is delivered, so the wide bus to the
  // capture holds between deliveries
  always_ff @(posedge clk_i) begin
    if (o1_valid_q) begin
      dec_o.slot   <= slot_t'(LANE * SLOTS) | slot_t'(o1_slot_q);
      dec_o.sample <= o1_sample_q;
      dec_o.stamp  <= {stamp_hi, o1_stamp_lo_q[HALF_W-1:0]};
      dec_o.nco    <= o1_latch_q;
    end
  end

  // Arm at decimation, run one tap a sample and settle on delivery
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic start;
    logic issue;
    logic flush;
    logic deliver;

    assign start   = start_valid_i && (start_slot_i == 4'(s));
    assign issue   = issue_valid_i && (issue_slot_i == 4'(s));
    assign flush   = flush_valid_i && (flush_slot_i == 4'(s));
    assign deliver = o1_valid_q && (o1_slot_q == 4'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[s]     <= FIR_IDLE;
        tap_q[s]       <= '0;
        base_q[s]      <= '0;
        fill_q[s]      <= '0;
        write_ptr_q[s] <= '0;
      end else if (start) begin
        state_q[s]     <= FIR_ARMED;
        tap_q[s]       <= '0;
        base_q[s]      <= write_ptr_q[s];
        fill_q[s]      <= start_fill_i;
        write_ptr_q[s] <= write_ptr_q[s] + 5'd1;
      end else if (issue) begin
        unique case (state_q[s])
          FIR_ARMED: begin
            state_q[s] <= FIR_RUN;
          end
          FIR_RUN: begin
            tap_q[s] <= tap_q[s] + 5'd1;
            if (tap_q[s] == LAST_TAP) begin
              state_q[s] <= FIR_IDLE;
            end
          end
          default: begin
          end
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      if (start) begin
        latch_q[s] <= start_latch_i;
        delay_q[s] <= start_delay_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        record_settled_q[s] <= 1'b0;
        settled_q[s]        <= 1'b0;
      end else begin
        if (flush) begin
          record_settled_q[s] <= 1'b0;
        end else if (start) begin
          record_settled_q[s] <= start_settled_i;
        end
        if (flush) begin
          settled_q[s] <= 1'b0;
        end else if (deliver && o1_settled_q) begin
          settled_q[s] <= 1'b1;
        end
      end
    end
  end

  assign settled_o = settled_q;

  // Checks
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(fir_start_idle, start_valid_i |-> state_q[start_slot_i] == FIR_IDLE)
  `CTR_ASSERT(fir_start_not_issue, start_valid_i && issue_valid_i |-> start_slot_i != issue_slot_i)
  `CTR_ASSERT(fir_history_armed, history_valid_i |-> state_q[history_slot_i] == FIR_ARMED)
  `CTR_ASSERT(fir_read_not_write, ram_re && ram_we |-> ram_raddr != ram_waddr)
  `CTR_ASSERT(fir_flush_not_start, flush_valid_i && start_valid_i |-> flush_slot_i != start_slot_i)
  `CTR_ASSERT_KNOWN(fir_dec_valid_known, dec_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
