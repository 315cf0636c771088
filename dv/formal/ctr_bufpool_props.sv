// Buffer pool ownership and quotas

module ctr_bufpool_props
  import ctr_pkg::*;
#(
    localparam int unsigned POOL    = NUM_POOL_BUFFERS,
    localparam int unsigned INDEX_W = $clog2(POOL)
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic    [NUM_CLIENTS-1:0][           6:0]              quota_i,
    input logic    [NUM_CLIENTS-1:0][           6:0]              in_use_q,
    input logic                                                   grant,
    input logic    [       POOL-1:0]                              grant_mask,
    input client_t                                                final_client,
    input logic    [            2:0]                              final_count,
    input logic    [       POOL-1:0]                              free_q,
    input client_t [       POOL-1:0]                              owner_q,
    input logic                                                   free_hit,
    input logic    [    INDEX_W-1:0]                              free_index,
    input logic    [            3:1][      POOL-1:0]              stage_remaining_q,
    input logic    [            3:1][MAX_BURSTS-1:0][INDEX_W-1:0] stage_picks_q,
    input logic    [            3:1][MAX_BURSTS-1:0]              stage_found_q,
    input logic    [            3:0]                              stage_valid_q,
    input logic                                                   done_q,
    input logic                                                   granted_q,
    input client_t                                                done_client_q
);

  // Keep an own record of each granted buffer and its client
  logic    [       POOL-1:0]      held_q;
  client_t [       POOL-1:0]      holder_q;
  logic    [NUM_CLIENTS-1:0][6:0] tally_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      holder_q <= '0;
      tally_q  <= '0;
    end else begin
      for (int index = 0; index < POOL; index++) begin
        if (grant && grant_mask[index]) begin
          held_q[index]   <= 1'b1;
          holder_q[index] <= final_client;
        end else if (free_hit && free_index == INDEX_W'(index)) begin
          held_q[index] <= 1'b0;
        end
      end
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        tally_q[c] <= tally_q[c] + ((grant && final_client == client_t'(c)) ? 7'(final_count) : 7'd0) -
            7'(free_hit && holder_q[free_index] == client_t'(c));
      end
    end
  end

  // Buffers each client holds by the record above
  logic [NUM_CLIENTS-1:0][POOL-1:0] held_by;

  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      for (int index = 0; index < POOL; index++) begin
        held_by[c][index] = held_q[index] && holder_q[index] == client_t'(c);
      end
    end
  end

  // Proved forms, one expression each
  PoolGrantOnlyFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grant || (grant_mask & ~free_q) == '0);
  PoolGrantDistinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grant || $countones(
      grant_mask
  ) == 32'(final_count));
  PoolHeldNotFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q == ~free_q);
  PoolGrantedAfterDone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(done_q && granted_q) || in_use_q[done_client_q] <= quota_i[done_client_q]);
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    PoolFreeCreditsOwner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_use_q[c] == tally_q[c]);
    PoolTallyCountsHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(tally_q[c]) == $countones(
        held_by[c]
    ));
    PoolWithinQuota :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_use_q[c] <= quota_i[c]);
  end
  // Picks in flight are free, distinct and taken in order
  for (genvar stage = 1; stage < 4; stage++) begin : g_stage
    PoolRemainingFree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !stage_valid_q[stage] || (stage_remaining_q[stage] & ~free_q) == '0);
    PoolEmptyAfterMiss :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !stage_valid_q[stage] || stage_found_q[stage][stage-1] || stage_remaining_q[stage] == '0);
    for (genvar k = 0; k < stage; k++) begin : g_pick
      PoolPickFree :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !stage_valid_q[stage] || !stage_found_q[stage][k] ||
          (free_q[stage_picks_q[stage][k]] && !stage_remaining_q[stage][stage_picks_q[stage][k]]));
      if (k > 0) begin : g_later
        PoolFoundInOrder :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !stage_valid_q[stage] || !stage_found_q[stage][k] || stage_found_q[stage][k-1]);
      end
      for (genvar j = 0; j < k; j++) begin : g_pair
        PoolPicksDistinct :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !stage_valid_q[stage] || !stage_found_q[stage][k] ||
            stage_picks_q[stage][k] != stage_picks_q[stage][j]);
      end
    end
  end

  for (genvar index = 0; index < POOL; index++) begin : g_buffer
    PoolOwnerKept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !held_q[index] || owner_q[index] == holder_q[index]);
  end

`ifndef FORMAL
  // Simulation forms
  PoolGrantOnlyFreeSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> (grant_mask & ~free_q) == '0);
  client_t freed_client;
  client_t freed_client_q;
  logic [6:0] freed_expect_q;

  assign freed_client = holder_q[free_index];

  always_ff @(posedge clk_i) begin
    freed_client_q <= freed_client;
    freed_expect_q <= in_use_q[freed_client] - 7'd1;
  end

  PoolFreeCreditsOwnerSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_hit && !grant |=> in_use_q[freed_client_q] == freed_expect_q);
  PoolWithinQuotaSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q && granted_q |-> in_use_q[done_client_q] <= quota_i[done_client_q]);

  // Cover points
  PoolRefusedByQuota :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_q && !granted_q);
  PoolGrantFourBuffers :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant && final_count == 3'd4);
  PoolGrantAndFree :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant && free_hit);
`endif

endmodule
