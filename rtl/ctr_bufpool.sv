// Snapshot buffer pool

`include "ctr_assert.svh"

module ctr_bufpool
  import ctr_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Quotas and use per client
    input  logic [NUM_CLIENTS-1:0][6:0] quota_i,
    output logic [NUM_CLIENTS-1:0][6:0] in_use_o,

    // Reservation
    input  logic                     reserve_valid_i,
    input  client_t                  reserve_client_i,
    input  logic    [           2:0] reserve_count_i,
    output logic                     reserve_done_o,
    output logic                     reserve_granted_o,
    output buffer_t [MAX_BURSTS-1:0] reserve_buffers_o,

    // Release
    input logic    free_valid_i,
    input buffer_t free_buffer_i
);

  localparam int unsigned POOL = NUM_POOL_BUFFERS;
  localparam int unsigned INDEX_W = $clog2(POOL);
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = POOL / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned MAX_COUNT = COMBINE_EN ? MAX_BURSTS : 1;
  localparam int unsigned STAGES = MAX_BURSTS;
  localparam int unsigned LAST = STAGES - 1;

  typedef logic [POOL-1:0] pool_mask_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [6:0] use_t;

  // Pool state
  pool_mask_t free_q;
  client_t [POOL-1:0] owner_q;
  use_t [NUM_CLIENTS-1:0] in_use_q;

  // Pick pipeline, one buffer per stage
  logic [STAGES-1:0] stage_valid_q;
  client_t [STAGES-1:0] stage_client_q;
  logic [STAGES-1:0][2:0] stage_count_q;
  pool_mask_t [STAGES-1:1] stage_remaining_q;
  index_t [STAGES-1:1][MAX_BURSTS-1:0] stage_picks_q;
  logic [STAGES-1:1][MAX_BURSTS-1:0] stage_found_q;

  pool_mask_t [STAGES-1:0] search;
  pool_mask_t [STAGES-2:0] pick_onehot;
  index_t [STAGES-1:0] pick_index;
  logic [STAGES-1:0] pick_found;

  // Decision
  logic busy;
  logic accept;
  logic count_ok;
  logic found_ok;
  logic quota_ok;
  logic grant;
  pool_mask_t grant_mask;
  index_t [MAX_BURSTS-1:0] final_picks;
  logic [MAX_BURSTS-1:0] final_found;
  client_t final_client;
  logic [2:0] final_count;

  // Free
  logic free_hit;
  index_t free_index;

  // Outputs
  logic done_q;
  logic granted_q;
  buffer_t [MAX_BURSTS-1:0] buffers_q;
  client_t done_client_q;

  // Lowest set bit of a pool mask, by groups of eight
  function automatic index_t lowest(input pool_mask_t mask);
    logic [ GROUPS-1:0] group_any;
    logic [GROUP_W-1:0] group;
    logic [  GROUP-1:0] bits;
    logic [GROUP_W-1:0] bit_index;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |mask[g*GROUP+:GROUP];
    end
    group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group = GROUP_W'(g);
      end
    end
    bits = mask[group*GROUP+:GROUP];
    bit_index = '0;
    for (int b = GROUP - 1; b >= 0; b--) begin
      if (bits[b]) begin
        bit_index = GROUP_W'(b);
      end
    end
    return {group, bit_index};
  endfunction

  // Take one request at a time
  assign busy   = |stage_valid_q;
  assign accept = reserve_valid_i && !busy;

  // Search for the next free buffer in each stage
  for (genvar stage = 0; stage < STAGES; stage++) begin : gen_pick
    if (stage == 0) begin : gen_first
      assign search[stage] = free_q;
    end else begin : gen_next
      assign search[stage] = stage_remaining_q[stage];
    end
    assign pick_found[stage] = (search[stage] != '0);
    assign pick_index[stage] = lowest(search[stage]);
    if (stage < LAST) begin : gen_onehot
      assign pick_onehot[stage] = pick_found[stage] ? (pool_mask_t'(1) << pick_index[stage]) : '0;
    end
  end

  // Move the request down the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], accept};
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      stage_client_q[0] <= reserve_client_i;
      stage_count_q[0]  <= reserve_count_i;
    end
  end

  for (genvar stage = 1; stage < STAGES; stage++) begin : gen_stage
    always_ff @(posedge clk_i) begin
      if (stage_valid_q[stage-1]) begin
        stage_client_q[stage] <= stage_client_q[stage-1];
        stage_count_q[stage] <= stage_count_q[stage-1];
        stage_remaining_q[stage] <= search[stage-1] & ~pick_onehot[stage-1];
      end
    end

    if (stage == 1) begin : gen_first
      always_ff @(posedge clk_i) begin
        if (stage_valid_q[0]) begin
          stage_picks_q[1] <= '0;
          stage_picks_q[1][0] <= pick_index[0];
          stage_found_q[1] <= '0;
          stage_found_q[1][0] <= pick_found[0];
        end
      end
    end else begin : gen_next
      always_ff @(posedge clk_i) begin
        if (stage_valid_q[stage-1]) begin
          stage_picks_q[stage] <= stage_picks_q[stage-1];
          stage_picks_q[stage][stage-1] <= pick_index[stage-1];
          stage_found_q[stage] <= stage_found_q[stage-1];
          stage_found_q[stage][stage-1] <= pick_found[stage-1];
        end
      end
    end
  end

  // Decide the request in the last stage
  always_comb begin
    final_picks = stage_picks_q[LAST];
    final_picks[LAST] = pick_index[LAST];
    final_found = stage_found_q[LAST];
    final_found[LAST] = pick_found[LAST];
  end

  assign final_client = stage_client_q[LAST];
  assign final_count = stage_count_q[LAST];
  assign count_ok = (final_count != '0) && (32'(final_count) <= MAX_COUNT);
  assign found_ok = count_ok && final_found[2'(final_count-1'b1)];
  assign quota_ok = ({1'b0, in_use_q[final_client]} + {5'b0, final_count}) <=
      {1'b0, quota_i[final_client]};
  assign grant = stage_valid_q[LAST] && count_ok && found_ok && quota_ok;

  always_comb begin
    grant_mask = '0;
    for (int k = 0; k < MAX_BURSTS; k++) begin
      if (32'(k) < 32'(final_count)) begin
        grant_mask[final_picks[k]] = 1'b1;
      end
    end
  end

  // Check the freed buffer
  assign free_index = index_t'(free_buffer_i - buffer_t'(NUM_TRACK_BUFFERS));
  assign free_hit = free_valid_i && (free_buffer_i >= buffer_t'(NUM_TRACK_BUFFERS)) &&
      (free_buffer_i < buffer_t'(NUM_BUFFERS)) && !free_q[free_index];

  // Update the bitmap, owners and counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q   <= '1;
      owner_q  <= '0;
      in_use_q <= '0;
    end else begin
      if (grant) begin
        for (int index = 0; index < POOL; index++) begin
          if (grant_mask[index]) begin
            owner_q[index] <= final_client;
          end
        end
      end
      free_q <= (free_q & ~(grant ? grant_mask : '0)) |
          (free_hit ? (pool_mask_t'(1) << free_index) : '0);
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        in_use_q[client] <= in_use_q[client] +
            ((grant && final_client == client_t'(client)) ? use_t'(final_count) : '0) -
            ((free_hit && owner_q[free_index] == client_t'(client)) ? use_t'(1) : '0);
      end
    end
  end

  // Report the outcome
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      granted_q <= 1'b0;
      buffers_q <= '0;
      done_client_q <= '0;
    end else begin
      done_q <= stage_valid_q[LAST];
      granted_q <= grant;
      done_client_q <= final_client;
      for (int k = 0; k < MAX_BURSTS; k++) begin
        buffers_q[k] <= (grant && 32'(k) < 32'(final_count)) ?
            buffer_t'(NUM_TRACK_BUFFERS) + buffer_t'(final_picks[k]) : '0;
      end
    end
  end

  assign reserve_done_o = done_q;
  assign reserve_granted_o = granted_q;
  assign reserve_buffers_o = buffers_q;
  assign in_use_o = in_use_q;

`ifndef SYNTHESIS
  // Count the buffers each client owns
  logic [NUM_CLIENTS-1:0][POOL-1:0] owned;

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      for (int index = 0; index < POOL; index++) begin
        owned[client][index] = !free_q[index] && owner_q[index] == client_t'(client);
      end
    end
  end
`endif

  // Waive the reset warning of the assertions, whose disable clause samples the
  // asynchronous reset
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(OneRequestAtATime, reserve_valid_i |-> !busy)
  `CTR_ASSERT(FreeWasAllocated, free_valid_i |-> free_hit)
  `CTR_ASSERT(GrantWithinQuota,
              done_q && granted_q |-> in_use_q[done_client_q] <= quota_i[done_client_q])
  `CTR_ASSERT(GrantDistinct, grant |-> $countones(grant_mask) == 32'(final_count))
  `CTR_ASSERT(GrantFree, grant |-> (grant_mask & ~free_q) == '0)
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : gen_check
    `CTR_ASSERT(InUseIsOwned, 32'(in_use_q[client]) == $countones(owned[client]))
  end
  `CTR_ASSERT_KNOWN(DoneKnown, reserve_done_o)
  // verilator lint_on SYNCASYNCNET

endmodule
