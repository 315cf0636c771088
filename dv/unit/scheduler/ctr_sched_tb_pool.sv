// Buffer pool model

`timescale 1ns / 1ps

module ctr_sched_tb_pool
  import ctr_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic    [NUM_CLIENTS-1:0][6:0] quota_i,
    output logic    [NUM_CLIENTS-1:0][6:0] in_use_o,
    input  logic                           reserve_valid_i,
    input  client_t                        reserve_client_i,
    input  logic    [            2:0]      reserve_count_i,
    output logic                           reserve_done_o,
    output logic                           reserve_granted_o,
    output buffer_t [ MAX_BURSTS-1:0]      reserve_buffers_o,
    input  logic                           free_valid_i,
    input  buffer_t                        free_buffer_i
);

  localparam int unsigned LATENCY = 4;

  bit allocated[NUM_BUFFERS];
  client_t owner[NUM_BUFFERS];
  int in_use[NUM_CLIENTS];
  int countdown;
  client_t request_client;
  int request_count;
  int errors;

  // Grant whole or refuse, a few cycles after the request
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (allocated[b]) allocated[b] = 1'b0;
      foreach (in_use[c]) in_use[c] = 0;
      countdown = 0;
      errors = 0;
      reserve_done_o <= 1'b0;
      reserve_granted_o <= 1'b0;
      reserve_buffers_o <= '0;
      in_use_o <= '0;
    end else begin
      reserve_done_o <= 1'b0;
      reserve_granted_o <= 1'b0;
      reserve_buffers_o <= '0;
      if (reserve_valid_i) begin
        if (countdown != 0) begin
          $error("pool: reservation while one is in progress");
          errors++;
        end
        countdown = LATENCY;
        request_client = reserve_client_i;
        request_count = int'(reserve_count_i);
      end else if (countdown != 0) begin
        countdown--;
        if (countdown == 0) begin
          int found;
          buffer_t picks[$];
          found = 0;
          picks.delete();
          for (int b = NUM_TRACK_BUFFERS; b < NUM_BUFFERS && found < request_count; b++) begin
            if (!allocated[b]) begin
              picks.push_back(buffer_t'(b));
              found++;
            end
          end
          reserve_done_o <= 1'b1;
          if (request_count >= 1 && found == request_count &&
              in_use[request_client] + request_count <= int'(quota_i[request_client])) begin
            reserve_granted_o <= 1'b1;
            foreach (picks[k]) begin
              allocated[picks[k]] = 1'b1;
              owner[picks[k]] = request_client;
              reserve_buffers_o[k] <= picks[k];
            end
            in_use[request_client] += request_count;
          end
        end
      end
      if (free_valid_i) begin
        if (free_buffer_i < buffer_t'(NUM_TRACK_BUFFERS) || !allocated[free_buffer_i]) begin
          $error("pool: free of buffer %0d that is not allocated", free_buffer_i);
          errors++;
        end else begin
          allocated[free_buffer_i] = 1'b0;
          in_use[owner[free_buffer_i]]--;
        end
      end
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        in_use_o[c] <= 7'(in_use[c]);
      end
    end
  end

endmodule
