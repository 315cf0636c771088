// Channelizer lane NCOs

`include "ctr_assert.svh"

module ctr_chan_nco
  import ctr_pkg::*;
#(
    parameter bit CARRIER_PHASE_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot issue
    input logic               issue_valid_i,
    input logic         [3:0] issue_slot_i,
    input sample_time_t       issue_time_i,

    // Updates, port A winning a tie on one slot
    input logic              update_a_valid_i,
    input logic        [3:0] update_a_slot_i,
    input nco_update_t       update_a_i,
    input logic              update_b_valid_i,
    input logic        [3:0] update_b_slot_i,
    input nco_update_t       update_b_i,

    // Phase index one cycle after issue
    output logic [9:0] phase_index_o,

    // Sample result four cycles after issue
    output logic              step_valid_o,
    output logic       [ 3:0] step_slot_o,
    output logic              step_flush_o,
    output logic              step_decimate_o,
    output decim_t            step_decim_o,
    output nco_latch_t        step_latch_o,
    output logic       [13:0] step_delay_o,
    output logic              step_settled_o,
    output logic       [ 4:0] step_fill_o
);

  localparam int unsigned SLOTS = SLOTS_PER_LANE;
  localparam int unsigned HALF_W = TIME_W / 2;
  localparam logic [5:0] SETTLED_COUNT = 6'd34;

  // Slot state
  logic         [      31:0] phase_q             [SLOTS];
  logic         [      63:0] freq_acc_q          [SLOTS];
  logic signed  [      31:0] rate_q              [SLOTS];
  logic         [      31:0] cycles_q            [SLOTS];
  decim_t                    decim_q             [SLOTS];
  logic         [       7:0] count_q             [SLOTS];
  logic         [       5:0] dec_count_q         [SLOTS];
  logic         [ SLOTS-1:0] fresh_q;

  // Pending updates
  logic         [ SLOTS-1:0] pend_valid_q;
  logic         [ SLOTS-1:0] pend_gen_q;
  sample_time_t              pend_epoch_q        [SLOTS];
  logic signed  [      31:0] pend_freq_q         [SLOTS];
  logic signed  [      31:0] pend_rate_q         [SLOTS];
  decim_t                    pend_decim_q        [SLOTS];

  // Stage 1 registers
  logic                      s1_valid_q;
  logic         [       3:0] s1_slot_q;
  sample_time_t              s1_time_q;
  logic         [      31:0] s1_phase_q;
  logic         [      63:0] s1_freq_acc_q;
  logic signed  [      31:0] s1_rate_q;
  logic         [      31:0] s1_cycles_q;
  decim_t                    s1_decim_q;
  logic         [       7:0] s1_count_q;
  logic         [       5:0] s1_dec_count_q;
  logic                      s1_fresh_q;
  logic                      s1_pend_valid_q;
  logic                      s1_pend_gen_q;
  logic         [HALF_W-1:0] s1_epoch_hi_q;
  logic                      s1_borrow_q;
  logic signed  [      31:0] s1_pend_freq_q;
  logic signed  [      31:0] s1_pend_rate_q;
  decim_t                    s1_pend_decim_q;
  logic         [       9:0] s1_phase_index_q;

  // Stage 2 registers
  logic                      s2_valid_q;
  logic         [       3:0] s2_slot_q;
  sample_time_t              s2_time_q;
  logic         [      31:0] s2_phase_q;
  logic         [      63:0] s2_freq_acc_q;
  logic signed  [      31:0] s2_rate_q;
  logic         [      31:0] s2_cycles_q;
  decim_t                    s2_decim_q;
  logic         [       7:0] s2_count_q;
  logic         [       5:0] s2_dec_count_q;
  logic                      s2_pend_gen_q;
  logic                      s2_apply_q;
  logic                      s2_flush_q;
  logic signed  [      31:0] s2_pend_freq_q;
  logic signed  [      31:0] s2_pend_rate_q;
  decim_t                    s2_pend_decim_q;

  // Stage 3 registers
  logic                      s3_valid_q;
  logic         [       3:0] s3_slot_q;
  sample_time_t              s3_time_q;
  logic         [      31:0] s3_phase_q;
  logic         [      31:0] s3_phase_next_q;
  logic                      s3_phase_carry_q;
  logic         [      31:0] s3_freq_hi_q;
  logic         [      31:0] s3_freq_lo_next_q;
  logic                      s3_freq_carry_q;
  logic signed  [      31:0] s3_rate_cur_q;
  logic         [      31:0] s3_cycles_q;
  logic         [      31:0] s3_cycles_up_q;
  logic         [      31:0] s3_cycles_down_q;
  decim_t                    s3_decim_cur_q;
  logic         [       7:0] s3_count_next_q;
  logic         [       5:0] s3_dec_count_next_q;
  logic                      s3_decimate_q;
  logic                      s3_flush_q;
  logic         [      13:0] s3_delay_q;

  // Read the slot and start the epoch compare (stage 0)
  logic         [  HALF_W:0] epoch_lo_diff;
  logic         [       9:0] phase_round;

  assign epoch_lo_diff = {1'b0, issue_time_i[HALF_W-1:0]} -
                         {1'b0, pend_epoch_q[issue_slot_i][HALF_W-1:0]};
  assign phase_round = phase_q[issue_slot_i][31:22] + 10'(phase_q[issue_slot_i][21]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_slot_q        <= issue_slot_i;
    s1_time_q        <= issue_time_i;
    s1_phase_q       <= phase_q[issue_slot_i];
    s1_freq_acc_q    <= freq_acc_q[issue_slot_i];
    s1_rate_q        <= rate_q[issue_slot_i];
    s1_cycles_q      <= cycles_q[issue_slot_i];
    s1_decim_q       <= decim_q[issue_slot_i];
    s1_count_q       <= count_q[issue_slot_i];
    s1_dec_count_q   <= dec_count_q[issue_slot_i];
    s1_fresh_q       <= fresh_q[issue_slot_i];
    s1_pend_valid_q  <= pend_valid_q[issue_slot_i];
    s1_pend_gen_q    <= pend_gen_q[issue_slot_i];
    s1_epoch_hi_q    <= pend_epoch_q[issue_slot_i][TIME_W-1:HALF_W];
    s1_borrow_q      <= epoch_lo_diff[HALF_W];
    s1_pend_freq_q   <= pend_freq_q[issue_slot_i];
    s1_pend_rate_q   <= pend_rate_q[issue_slot_i];
    s1_pend_decim_q  <= pend_decim_q[issue_slot_i];
    s1_phase_index_q <= phase_round;
  end

  assign phase_index_o = s1_phase_index_q;

  // Finish the epoch compare and decide the update (stage 1)
  logic [HALF_W-1:0] epoch_hi_diff;
  logic              reached;
  logic              apply;

  assign epoch_hi_diff = s1_time_q[TIME_W-1:HALF_W] - s1_epoch_hi_q - HALF_W'(s1_borrow_q);
  assign reached = !epoch_hi_diff[HALF_W-1];
  assign apply = s1_pend_valid_q && reached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_slot_q       <= s1_slot_q;
    s2_time_q       <= s1_time_q;
    s2_phase_q      <= s1_phase_q;
    s2_freq_acc_q   <= s1_freq_acc_q;
    s2_rate_q       <= s1_rate_q;
    s2_cycles_q     <= s1_cycles_q;
    s2_decim_q      <= s1_decim_q;
    s2_count_q      <= s1_count_q;
    s2_dec_count_q  <= s1_dec_count_q;
    s2_pend_gen_q   <= s1_pend_gen_q;
    s2_apply_q      <= apply;
    s2_flush_q      <= s1_fresh_q || (apply && (s1_pend_decim_q != s1_decim_q));
    s2_pend_freq_q  <= s1_pend_freq_q;
    s2_pend_rate_q  <= s1_pend_rate_q;
    s2_pend_decim_q <= s1_pend_decim_q;
  end

  // Select the words, advance low halves, step the decimation counter (stage 2)
  logic        [31:0] freq_cur;
  logic signed [31:0] rate_cur;
  decim_t             decim_cur;
  logic        [ 7:0] count_cur;
  logic        [32:0] phase_sum_keep;
  logic        [32:0] phase_sum_new;
  logic        [32:0] phase_sum;
  logic        [32:0] freq_lo_sum_keep;
  logic        [32:0] freq_lo_sum;
  logic               decimate;
  logic        [ 5:0] dec_count_cur;
  logic        [13:0] delay;

  assign freq_cur = s2_apply_q ? s2_pend_freq_q : s2_freq_acc_q[63:32];
  assign rate_cur = s2_apply_q ? s2_pend_rate_q : s2_rate_q;
  assign decim_cur = s2_apply_q ? s2_pend_decim_q : s2_decim_q;
  assign count_cur = s2_flush_q ? 8'd0 : s2_count_q;
  assign dec_count_cur = s2_flush_q ? 6'd0 : s2_dec_count_q;

  // Add both ways and pick after, to keep the update's select off the adders.
  // A new frequency word has a zero fraction, so its low half needs no add.
  assign phase_sum_keep = {1'b0, s2_phase_q} + {1'b0, s2_freq_acc_q[63:32]};
  assign phase_sum_new = {1'b0, s2_phase_q} + {1'b0, s2_pend_freq_q};
  assign phase_sum = s2_apply_q ? phase_sum_new : phase_sum_keep;
  assign freq_lo_sum_keep = {1'b0, s2_freq_acc_q[31:0]} + {1'b0, s2_rate_q};
  assign freq_lo_sum = s2_apply_q ? {1'b0, s2_pend_rate_q} : freq_lo_sum_keep;
  assign decimate = ({1'b0, count_cur} == decim_cur - decim_t'(1));
  assign delay = {1'b0, decim_cur, 4'd0} + 14'(decim_cur) + 14'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_slot_q         <= s2_slot_q;
    s3_time_q         <= s2_time_q;
    s3_phase_q        <= s2_phase_q;
    s3_phase_next_q   <= phase_sum[31:0];
    s3_phase_carry_q  <= phase_sum[32];
    s3_freq_hi_q      <= freq_cur;
    s3_freq_lo_next_q <= freq_lo_sum[31:0];
    s3_freq_carry_q   <= freq_lo_sum[32];
    s3_rate_cur_q     <= rate_cur;
    s3_cycles_q       <= s2_cycles_q;
    s3_cycles_up_q    <= s2_cycles_q + 32'd1;
    s3_cycles_down_q  <= s2_cycles_q - 32'd1;
    s3_decim_cur_q    <= decim_cur;
    s3_count_next_q   <= decimate ? 8'd0 : count_cur + 8'd1;
    s3_decimate_q     <= decimate;
    s3_flush_q        <= s2_flush_q;
    s3_delay_q        <= delay;
    if (decimate && dec_count_cur != SETTLED_COUNT) begin
      s3_dec_count_next_q <= dec_count_cur + 6'd1;
    end else begin
      s3_dec_count_next_q <= dec_count_cur;
    end
  end

  // Advance high halves (stage 3)
  logic [31:0] freq_hi_next;
  logic [31:0] cycles_next;

  assign freq_hi_next = s3_freq_hi_q + {32{s3_rate_cur_q[31]}} + 32'(s3_freq_carry_q);

  // Pick the cycle count from sums formed a stage early, so that no add sits
  // between the carries and the sixteen slot counts
  always_comb begin
    cycles_next = s3_cycles_q;
    if (s3_phase_carry_q && !s3_freq_hi_q[31]) begin
      cycles_next = s3_cycles_up_q;
    end else if (!s3_phase_carry_q && s3_freq_hi_q[31]) begin
      cycles_next = s3_cycles_down_q;
    end
  end

  // Write back slot state sixteen cycles before the slot is read again
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic write_back;

    assign write_back = s3_valid_q && (s3_slot_q == 4'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[s]     <= '0;
        freq_acc_q[s]  <= '0;
        rate_q[s]      <= '0;
        decim_q[s]     <= decim_t'(DECIM_MIN);
        count_q[s]     <= '0;
        dec_count_q[s] <= '0;
        fresh_q[s]     <= 1'b1;
      end else if (write_back) begin
        phase_q[s]     <= s3_phase_next_q;
        freq_acc_q[s]  <= {freq_hi_next, s3_freq_lo_next_q};
        rate_q[s]      <= s3_rate_cur_q;
        decim_q[s]     <= s3_decim_cur_q;
        count_q[s]     <= s3_count_next_q;
        dec_count_q[s] <= s3_dec_count_next_q;
        fresh_q[s]     <= 1'b0;
      end
    end

    if (CARRIER_PHASE_EN) begin : g_cycles
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cycles_q[s] <= '0;
        end else if (write_back) begin
          cycles_q[s] <= cycles_next;
        end
      end
    end else begin : g_no_cycles
      assign cycles_q[s] = '0;
    end

    // Take a new update, or retire the applied one unless a newer one came in
    logic take_a;
    logic take_b;
    logic retire;

    assign take_a = update_a_valid_i && (update_a_slot_i == 4'(s));
    assign take_b = update_b_valid_i && (update_b_slot_i == 4'(s));
    assign retire = s2_valid_q && s2_apply_q && (s2_slot_q == 4'(s)) &&
                    (s2_pend_gen_q == pend_gen_q[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_valid_q[s] <= 1'b0;
        pend_gen_q[s]   <= 1'b0;
      end else if (take_a || take_b) begin
        pend_valid_q[s] <= 1'b1;
        pend_gen_q[s]   <= !pend_gen_q[s];
      end else if (retire) begin
        pend_valid_q[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take_a) begin
        pend_epoch_q[s] <= update_a_i.epoch;
        pend_freq_q[s]  <= update_a_i.freq;
        pend_rate_q[s]  <= update_a_i.rate;
        pend_decim_q[s] <= update_a_i.decim;
      end else if (take_b) begin
        pend_epoch_q[s] <= update_b_i.epoch;
        pend_freq_q[s]  <= update_b_i.freq;
        pend_rate_q[s]  <= update_b_i.rate;
        pend_decim_q[s] <= update_b_i.decim;
      end
    end
  end

  // The slot travels beside the update, so its field is not needed here
  logic unused_update_slots;

  assign unused_update_slots = ^{update_a_i.slot, update_b_i.slot};

  // Without the cycle count its sum is left unread
  logic unused_cycles;

  assign unused_cycles = ^cycles_next;

  // Report the step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_o <= 1'b0;
    end else begin
      step_valid_o <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    step_slot_o              <= s3_slot_q;
    step_flush_o             <= s3_flush_q;
    step_decimate_o          <= s3_decimate_q;
    step_decim_o             <= s3_decim_cur_q;
    step_latch_o.sample_time <= s3_time_q;
    step_latch_o.phase       <= s3_phase_q;
    step_latch_o.cycles      <= s3_cycles_q;
    step_latch_o.freq        <= s3_freq_hi_q;
    step_latch_o.rate        <= s3_rate_cur_q;
    step_delay_o             <= s3_delay_q;
    step_settled_o           <= (s3_dec_count_next_q == SETTLED_COUNT);
    step_fill_o              <= (s3_dec_count_next_q > 6'd31) ? 5'd31 : s3_dec_count_next_q[4:0];
  end

  // Checks
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(
      nco_decim_range,
      s3_valid_q |-> (s3_decim_cur_q >= decim_t'(DECIM_MIN)) && (s3_decim_cur_q <= decim_t'(DECIM_MAX)))
  `CTR_ASSERT(nco_count_range, s3_valid_q |-> {1'b0, s3_count_next_q} < s3_decim_cur_q)
  `CTR_ASSERT(nco_flush_not_decimate, s3_valid_q && s3_flush_q |-> !s3_decimate_q)
  `CTR_ASSERT(
      nco_update_decim_a,
      update_a_valid_i |-> (update_a_i.decim >= decim_t'(DECIM_MIN)) && (update_a_i.decim <= decim_t'(DECIM_MAX)))
  `CTR_ASSERT(
      nco_update_decim_b,
      update_b_valid_i |-> (update_b_i.decim >= decim_t'(DECIM_MIN)) && (update_b_i.decim <= decim_t'(DECIM_MAX)))
  `CTR_ASSERT_KNOWN(nco_step_valid_known, step_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
