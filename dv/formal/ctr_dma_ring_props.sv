// DMA ring invariants

module ctr_dma_ring_props
  import ctr_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                enable_i,
    input logic         [ 4:0] size_log2_i,
    input logic         [31:0] tail_i,
    input logic                push_i,
    input logic                accept_o,
    input logic                issue_i,
    input logic                response_i,
    input logic                response_error_i,
    input logic         [ 4:0] write_ptr_q,
    input logic         [ 4:0] read_ptr_q,
    input logic         [ 4:0] queued_q,
    input logic         [ 2:0] outstanding_q,
    input logic         [31:0] head_q,
    input logic         [31:0] reserved_q,
    input logic                accept_q,
    input logic         [31:0] drops_q,
    input logic         [ 5:0] drop_add_q,
    input logic                stopped_q,
    input logic                enable_q,
    input ring_status_t        status_o
);

  logic [31:0] pushes_q;
  logic [31:0] okays_q;
  logic [31:0] ring_size;
  logic        running;
  logic        okay;

  assign ring_size = 32'(1) << size_log2_i;
  assign running = enable_i && enable_q && !stopped_q;
  assign okay = response_i && !response_error_i && !stopped_q;

  // Count records offered and records written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushes_q <= '0;
      okays_q  <= '0;
    end else begin
      pushes_q <= pushes_q + 32'(push_i);
      okays_q  <= okays_q + 32'(okay);
    end
  end

  // Proved forms, one expression each
  RingConserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pushes_q == okays_q + drops_q + 32'(drop_add_q) + 32'(queued_q) +
      (stopped_q ? 32'd0 : 32'(outstanding_q)));
  RingQueueBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queued_q) <= RECORD_QUEUE_DEPTH);
  RingOutstandingBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) <= MAX_OUTSTANDING);
  RingReservedCoversHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !running || reserved_q + 32'(accept_q) - head_q == 32'(queued_q) + 32'(outstanding_q));
  RingOccupancyBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !running || reserved_q + 32'(accept_q) - tail_i <= ring_size);
  RingHeadBehindReserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !running || head_q - tail_i <= reserved_q + 32'(accept_q) - tail_i);
  RingHeadWithinTail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !running || head_q - tail_i <= ring_size);
  RingQueueInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(read_ptr_q) + 32'(queued_q) == 32'(write_ptr_q) ||
      32'(read_ptr_q) + 32'(queued_q) == 32'(write_ptr_q) + RECORD_QUEUE_DEPTH);
  RingPointersInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(read_ptr_q) < RECORD_QUEUE_DEPTH && 32'(write_ptr_q) < RECORD_QUEUE_DEPTH);
  RingStoppedIssuesNothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue_i && (stopped_q || !enable_i)));

`ifndef FORMAL
  // Simulation forms
  RingHeadWithinTailSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i && enable_q && !stopped_q |-> head_q - tail_i <= ring_size);
  RingDropCounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && !accept_o |=> drop_add_q != '0);
  RingHeadOnOkay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(enable_i && !enable_q) |=> head_q == $past(
      head_q
  ) + 32'($past(
      okay
  )));
  RingErrorStops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      response_i && response_error_i && enable_i |=> stopped_q && queued_q == '0);

  // Cover points
  RingFullDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_i && running && !accept_o);
  RingErrorWithOutstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      response_i && response_error_i && !stopped_q && outstanding_q > 3'd1);
  RingFourOutstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) == MAX_OUTSTANDING);
  RingDisableWithOutstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      !enable_i && enable_q && outstanding_q != '0);
`endif

endmodule
