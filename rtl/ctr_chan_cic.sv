// Channelizer lane CIC decimators

`include "ctr_assert.svh"

module ctr_chan_cic
  import ctr_pkg::*;
#(
    parameter int unsigned MIX_W = 15
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot step, one cycle ahead of its mixer output
    input logic                    valid_i,
    input logic        [      3:0] slot_i,
    input logic                    flush_i,
    input logic                    decimate_i,
    input decim_t                  decim_i,
    input logic signed [MIX_W-1:0] mix_i_i,
    input logic signed [MIX_W-1:0] mix_q_i,

    // Normalized decimated sample
    output logic       out_valid_o,
    output logic [3:0] out_slot_o,
    output iq_t        out_sample_o
);

  localparam int unsigned SLOTS = SLOTS_PER_LANE;
  localparam int unsigned ORDER = 4;
  localparam int unsigned PARTS = 2;
  localparam int unsigned CIC_W = 48;
  localparam int unsigned HALF_W = CIC_W / 2;
  localparam int unsigned ROUND_W = SAMPLE_W + 1;
  localparam int unsigned GAIN_SHIFT = 14;
  localparam int unsigned SCALED_W = ROUND_W - 1 + SAMPLE_W;
  localparam int unsigned DECIM_SHIFT_MIN = 23;
  localparam int unsigned DECIM_SHIFTS = 9;

  typedef logic [CIC_W-1:0] cic_word_t;
  typedef logic [HALF_W-1:0] half_t;

  // Integrator and comb state of every slot, read through these
  cic_word_t       integ_state  [SLOTS][PARTS] [ORDER];
  cic_word_t       delay_state  [SLOTS][PARTS] [ORDER];

  // Read the integrators, zero after a flush (stage R)
  logic            r_valid_q;
  logic      [3:0] r_slot_q;
  logic            r_flush_q;
  logic            r_decimate_q;
  decim_t          r_decim_q;
  cic_word_t       r_old_q      [PARTS][ORDER];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    r_slot_q     <= slot_i;
    r_flush_q    <= flush_i;
    r_decimate_q <= decimate_i;
    for (int p = 0; p < PARTS; p++) begin
      for (int n = 0; n < ORDER; n++) begin
        r_old_q[p][n] <= flush_i ? '0 : integ_state[slot_i][p][n];
      end
    end
  end

  // Add low halves (stage A)
  logic              a_valid_q;
  logic   [     3:0] a_slot_q;
  logic              a_flush_q;
  logic              a_decimate_q;
  decim_t            a_decim_q;
  logic   [HALF_W:0] a_low_q      [PARTS][ORDER];
  half_t             a_old_hi_q   [PARTS][ORDER];
  half_t             a_add_hi_q   [PARTS][ORDER];

  for (genvar p = 0; p < PARTS; p++) begin : g_part_a
    cic_word_t old_word[ORDER];
    cic_word_t addend  [ORDER];

    for (genvar n = 0; n < ORDER; n++) begin : g_order
      assign old_word[n] = r_old_q[p][n];
      if (n == 0) begin : g_first
        assign addend[n] = (p == 0) ? CIC_W'(mix_i_i) : CIC_W'(mix_q_i);
      end else begin : g_next
        assign addend[n] = old_word[n-1];
      end

      always_ff @(posedge clk_i) begin
        a_low_q[p][n]    <= {1'b0, old_word[n][HALF_W-1:0]} + {1'b0, addend[n][HALF_W-1:0]};
        a_old_hi_q[p][n] <= old_word[n][CIC_W-1:HALF_W];
        a_add_hi_q[p][n] <= addend[n][CIC_W-1:HALF_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a_slot_q     <= r_slot_q;
    a_flush_q    <= r_flush_q;
    a_decimate_q <= r_decimate_q;
  end

  // Carry the decimation only with a decimated sample, so the gain table
  // input holds between them
  always_ff @(posedge clk_i) begin
    if (valid_i && decimate_i) begin
      r_decim_q <= decim_i;
    end
    if (r_valid_q && r_decimate_q) begin
      a_decim_q <= r_decim_q;
    end
  end

  // Add high halves and write the integrators back (stage B)
  // The sum fans out to every slot's integrators, so the high half is added
  // in two quarters, the upper quarter chosen by the lower carry.
  localparam int unsigned QUARTER_W = HALF_W / 2;

  function automatic half_t add_high(half_t a, half_t b, logic carry);
    logic [QUARTER_W:0] low;
    logic [HALF_W-QUARTER_W-1:0] high_zero;
    logic [HALF_W-QUARTER_W-1:0] high_one;
    low = {1'b0, a[QUARTER_W-1:0]} + {1'b0, b[QUARTER_W-1:0]} + (QUARTER_W + 1)'(carry);
    high_zero = a[HALF_W-1:QUARTER_W] + b[HALF_W-1:QUARTER_W];
    high_one = a[HALF_W-1:QUARTER_W] + b[HALF_W-1:QUARTER_W] + 1'b1;
    return {low[QUARTER_W] ? high_one : high_zero, low[QUARTER_W-1:0]};
  endfunction

  cic_word_t integ_next[PARTS][ORDER];

  for (genvar p = 0; p < PARTS; p++) begin : g_part_b
    for (genvar n = 0; n < ORDER; n++) begin : g_order
      assign integ_next[p][n] = {
        add_high(a_old_hi_q[p][n], a_add_hi_q[p][n], a_low_q[p][n][HALF_W]),
        a_low_q[p][n][HALF_W-1:0]
      };
    end
  end

  // Comb pipeline
  // Each comb level subtracts its low half in one stage and its high half in
  // the next, so no 48-bit difference sits in one stage.
  localparam int unsigned COMB_STAGES = ORDER + 1;

  logic             comb_valid_q [COMB_STAGES+1];
  logic      [ 3:0] comb_slot_q  [COMB_STAGES+1];
  logic      [ 4:0] comb_shift_q [COMB_STAGES+1];
  logic      [15:0] comb_gain_q  [COMB_STAGES+1];
  cic_word_t        comb_word_q  [COMB_STAGES+1] [PARTS][ORDER+1];
  cic_word_t        comb_delay_q [COMB_STAGES+1] [PARTS][  ORDER];
  logic             comb_borrow_q[COMB_STAGES+1] [PARTS][  ORDER];

  // Load the comb stages only for a decimated sample
  logic             comb_start;

  assign comb_start = a_valid_q && a_decimate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comb_valid_q[0] <= 1'b0;
    end else begin
      comb_valid_q[0] <= comb_start;
    end
  end

  // Look up the gain early and carry it beside the combs
  logic [ 4:0] gain_shift;
  logic [15:0] gain_word;

  ctr_chan_gain_table u_gain_table (
      .decim_i(a_decim_q),
      .shift_o(gain_shift),
      .gain_o (gain_word)
  );

  always_ff @(posedge clk_i) begin
    if (comb_start) begin
      comb_slot_q[0]  <= a_slot_q;
      comb_shift_q[0] <= gain_shift;
      comb_gain_q[0]  <= gain_word;
    end
  end

  // Read the comb delays beside the last integrator add
  for (genvar p = 0; p < PARTS; p++) begin : g_part_c0
    always_ff @(posedge clk_i) begin
      if (comb_start) begin
        comb_word_q[0][p][0] <= integ_next[p][ORDER-1];
        for (int n = 1; n <= ORDER; n++) begin
          comb_word_q[0][p][n] <= '0;
        end
        for (int n = 0; n < ORDER; n++) begin
          comb_borrow_q[0][p][n] <= 1'b0;
          comb_delay_q[0][p][n]  <= delay_state[a_slot_q][p][n];
        end
      end
    end
  end

  for (genvar st = 0; st < COMB_STAGES; st++) begin : g_comb_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        comb_valid_q[st+1] <= 1'b0;
      end else begin
        comb_valid_q[st+1] <= comb_valid_q[st];
      end
    end

    always_ff @(posedge clk_i) begin
      if (comb_valid_q[st]) begin
        comb_slot_q[st+1]  <= comb_slot_q[st];
        comb_shift_q[st+1] <= comb_shift_q[st];
        comb_gain_q[st+1]  <= comb_gain_q[st];
      end
    end

    for (genvar p = 0; p < PARTS; p++) begin : g_part
      for (genvar n = 0; n < ORDER; n++) begin : g_order
        cic_word_t subtrahend;
        cic_word_t minuend;

        assign subtrahend = comb_delay_q[st][p][n];
        assign minuend = comb_word_q[st][p][n];

        always_ff @(posedge clk_i) begin
          if (comb_valid_q[st]) begin
            comb_delay_q[st+1][p][n] <= subtrahend;
            if (st == n) begin
              {comb_borrow_q[st+1][p][n], comb_word_q[st+1][p][n+1][HALF_W-1:0]} <=
                  {1'b0, minuend[HALF_W-1:0]} - {1'b0, subtrahend[HALF_W-1:0]};
              comb_word_q[st+1][p][n+1][CIC_W-1:HALF_W] <= '0;
            end else if (st == n + 1) begin
              comb_borrow_q[st+1][p][n] <= 1'b0;
              comb_word_q[st+1][p][n+1] <= {
                minuend[CIC_W-1:HALF_W] - subtrahend[CIC_W-1:HALF_W] -
                    half_t'(comb_borrow_q[st][p][n]),
                comb_word_q[st][p][n+1][HALF_W-1:0]
              };
            end else begin
              comb_borrow_q[st+1][p][n] <= comb_borrow_q[st][p][n];
              comb_word_q[st+1][p][n+1] <= comb_word_q[st][p][n+1];
            end
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (comb_valid_q[st]) begin
          comb_word_q[st+1][p][0] <= comb_word_q[st][p][0];
        end
      end
    end
  end

  // Write back integrators, comb delays and flush clears
  // Keep each slot's state in its own flops, cleared by a flush instead of reset
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    cic_word_t integ_q     [PARTS][ORDER];
    cic_word_t delay_q     [PARTS][ORDER];
    logic      integ_write;
    logic      delay_write;
    logic      delay_clear;

    assign integ_write = a_valid_q && (a_slot_q == 4'(s));
    assign delay_write = comb_valid_q[COMB_STAGES] && (comb_slot_q[COMB_STAGES] == 4'(s));
    assign delay_clear = a_valid_q && a_flush_q && (a_slot_q == 4'(s));

    always_ff @(posedge clk_i) begin
      if (integ_write) begin
        integ_q <= integ_next;
      end
      if (delay_write) begin
        for (int p = 0; p < PARTS; p++) begin
          for (int n = 0; n < ORDER; n++) begin
            delay_q[p][n] <= comb_word_q[COMB_STAGES][p][n];
          end
        end
      end else if (delay_clear) begin
        delay_q <= '{default: '0};
      end
    end

    assign integ_state[s] = integ_q;
    assign delay_state[s] = delay_q;
  end

  // Take 17 bits at the shift and round to 16 bits (stage N1)
  logic                       n1_valid_q;
  logic        [         3:0] n1_slot_q;
  logic        [        15:0] n1_gain_q;
  logic signed [SAMPLE_W-1:0] n1_rounded_q[PARTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n1_valid_q <= 1'b0;
    end else begin
      n1_valid_q <= comb_valid_q[COMB_STAGES];
    end
  end

  always_ff @(posedge clk_i) begin
    if (comb_valid_q[COMB_STAGES]) begin
      n1_slot_q <= comb_slot_q[COMB_STAGES];
      n1_gain_q <= comb_gain_q[COMB_STAGES];
    end
  end

  for (genvar p = 0; p < PARTS; p++) begin : g_part_n1
    cic_word_t result;

    assign result = comb_word_q[COMB_STAGES][p][ORDER];

    // The table keeps the shift within 23 to 31
    logic [ROUND_W-1:0] top;

    always_comb begin
      top = result[DECIM_SHIFT_MIN-1+:ROUND_W];
      for (int k = 1; k < DECIM_SHIFTS; k++) begin
        if (comb_shift_q[COMB_STAGES] == 5'(DECIM_SHIFT_MIN + k)) begin
          top = result[DECIM_SHIFT_MIN+k-1+:ROUND_W];
        end
      end
    end

    logic signed [ROUND_W-1:0] bumped;

    assign bumped = $signed(top) + ROUND_W'(1);

    always_ff @(posedge clk_i) begin
      if (comb_valid_q[COMB_STAGES]) begin
        n1_rounded_q[p] <= SAMPLE_W'(bumped >>> 1);
      end
    end
  end

  // Scale by the gain word (stages N2 and N3)
  logic                       n2_valid_q;
  logic        [         3:0] n2_slot_q;
  logic                       n3_valid_q;
  logic        [         3:0] n3_slot_q;
  logic signed [SCALED_W-1:0] n3_scaled  [PARTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n2_valid_q <= 1'b0;
      n3_valid_q <= 1'b0;
    end else begin
      n2_valid_q <= n1_valid_q;
      n3_valid_q <= n2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (n1_valid_q) begin
      n2_slot_q <= n1_slot_q;
    end
    if (n2_valid_q) begin
      n3_slot_q <= n2_slot_q;
    end
  end

  for (genvar p = 0; p < PARTS; p++) begin : g_part_n2
    ctr_mult #(
        .A_W    (SAMPLE_W),
        .B_W    (SAMPLE_W),
        .LATENCY(2)
    ) u_gain_mult (
        .clk_i(clk_i),
        .a_i  (n1_rounded_q[p]),
        .b_i  ($signed(n1_gain_q)),
        .p_o  (n3_scaled[p])
    );
  end

  // Round and saturate (stage N4)
  logic signed [           SCALED_W-1:0] scaled_round[PARTS];
  logic signed [SCALED_W-GAIN_SHIFT-1:0] scaled_top  [PARTS];
  logic signed [           SAMPLE_W-1:0] saturated   [PARTS];

  for (genvar p = 0; p < PARTS; p++) begin : g_part_n4
    assign scaled_round[p] = n3_scaled[p] + SCALED_W'(1 << (GAIN_SHIFT - 1));
    assign scaled_top[p]   = scaled_round[p][SCALED_W-1:GAIN_SHIFT];

    always_comb begin
      if (scaled_top[p] > (SCALED_W - GAIN_SHIFT)'(32767)) begin
        saturated[p] = 16'sh7fff;
      end else if (scaled_top[p] < -(SCALED_W - GAIN_SHIFT)'(32768)) begin
        saturated[p] = -16'sh8000;
      end else begin
        saturated[p] = SAMPLE_W'(scaled_top[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= n3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (n3_valid_q) begin
      out_slot_o     <= n3_slot_q;
      out_sample_o.i <= saturated[0];
      out_sample_o.q <= saturated[1];
    end
  end

  // Checks
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(cic_shift_range, n1_valid_q |-> n1_gain_q >= 16'd16384)
  `CTR_ASSERT(cic_decimate_not_flush, valid_i && decimate_i |-> !flush_i)
  `CTR_ASSERT_KNOWN(cic_out_valid_known, out_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
