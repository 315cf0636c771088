// Buffer pool proof harness

module ctr_bufpool_formal
  import ctr_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic    [NUM_CLIENTS-1:0][6:0] quota_i,
    input logic                           reserve_valid_i,
    input client_t                        reserve_client_i,
    input logic    [            2:0]      reserve_count_i,
    input logic                           free_valid_i,
    input buffer_t                        free_buffer_i
);

  logic    [NUM_CLIENTS-1:0][6:0] in_use;
  logic                           reserve_done;
  logic                           reserve_granted;
  buffer_t [ MAX_BURSTS-1:0]      reserve_buffers;

  ctr_bufpool #(
      .COMBINE_EN(COMBINE_EN)
  ) u_pool (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .quota_i          (quota_i),
      .in_use_o         (in_use),
      .reserve_valid_i  (reserve_valid_i),
      .reserve_client_i (reserve_client_i),
      .reserve_count_i  (reserve_count_i),
      .reserve_done_o   (reserve_done),
      .reserve_granted_o(reserve_granted),
      .reserve_buffers_o(reserve_buffers),
      .free_valid_i     (free_valid_i),
      .free_buffer_i    (free_buffer_i)
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  StartInReset :
  assume property (@(posedge clk_i) !first_q || !rst_ni);

  // Request one reservation at a time and hold it until done
  logic pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (reserve_valid_i) begin
      pending_q <= 1'b1;
    end else if (reserve_done) begin
      pending_q <= 1'b0;
    end
  end

  PendingMatchesPool :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q == (u_pool.stage_valid_q != '0 || u_pool.done_q));

  OneInFlight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      {u_pool.stage_valid_q, u_pool.done_q}
  ) <= 1);

  OneReservation :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !reserve_valid_i || !pending_q);

  // Change a quota only between reservations and never below the buffers in use
  logic [NUM_CLIENTS-1:0][6:0] quota_q;

  always_ff @(posedge clk_i) begin
    quota_q <= quota_i;
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    QuotaKept :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        quota_i[c] == quota_q[c] || (!pending_q && !reserve_valid_i && quota_i[c] >= in_use[c]));
    QuotaInRange :
    assume property (@(posedge clk_i) 32'(quota_i[c]) <= NUM_POOL_BUFFERS);
  end

  // Reach the cases
  CoverQuotaRefusal :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_done && !reserve_granted && in_use[0] != '0);
  CoverFourBuffers :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_done && reserve_granted && reserve_buffers[3] != '0);
  CoverFreeAndGrant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_pool.grant && u_pool.free_hit);
  CoverQuotaFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_use[2] == quota_i[2] && in_use[2] != '0);

endmodule
