// Acquisition snapshot loader

`include "ctr_assert.svh"

module ctr_acq_loader
  import ctr_pkg::*;
#(
    parameter int unsigned MAPS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Jobs in
    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  acq_job_t job_i,

    // Window memory read port
    output logic       rd_valid_o,
    input  logic       rd_ready_i,
    output wmem_addr_t rd_addr_o,
    input  logic       rd_data_valid_i,
    input  wmem_data_t rd_data_i,

    // Loaded job, taken by the map pipeline
    output logic     loaded_valid_o,
    input  logic     loaded_take_i,
    output acq_job_t loaded_job_o,
    output logic     loaded_copy_o,

    // Copy freed at the end of its job
    input logic free_valid_i,
    input logic free_copy_i,

    // Snapshot copy read ports, one per map
    input  logic             snap_re_i  [MAPS],
    input  logic             snap_copy_i,
    input  logic       [7:0] snap_addr_i[MAPS],
    output wmem_data_t       snap_data_o[MAPS]
);

  localparam int unsigned COPIES = 2;
  localparam int unsigned WORD_W = 8;
  localparam int unsigned BURST_W = 2;

  typedef enum logic [1:0] {
    LOAD_IDLE = 2'd0,
    LOAD_BASE = 2'd1,
    LOAD_READ = 2'd2
  } load_state_e;

  load_state_e               state_q;
  logic        [ COPIES-1:0] busy_q;
  logic                      copy_q;
  logic                      loaded_q;
  logic        [BURST_W-1:0] burst_q;
  logic        [BURST_W-1:0] last_burst_q;
  acq_job_t                  job_q;
  buffer_t                   buffer_q;
  wmem_addr_t                base_q;
  wmem_addr_t                addr_q;
  logic        [ WORD_W-1:0] requested_q;
  logic        [ WORD_W-1:0] received_q;
  logic                      free_copy;
  logic                      accept;
  logic                      request;
  logic                      last_word;
  buffer_t                   buffer;
  logic        [BURST_W-1:0] first_burst;
  logic        [BURST_W-1:0] last_burst;

  // Load every burst for the combine, otherwise only the last
  if (MAPS > 1) begin : g_all_bursts
    assign first_burst = '0;
    assign last_burst  = BURST_W'(job_i.bursts - 3'd1);
  end else begin : g_last_burst
    assign first_burst = BURST_W'(job_i.bursts - 3'd1);
    assign last_burst  = first_burst;
  end

  assign buffer = job_i.buffer[first_burst];

  assign free_copy = busy_q[0];
  assign job_ready_o = state_q == LOAD_IDLE && !loaded_q && busy_q != '1;
  assign accept = job_valid_i && job_ready_o;
  assign request = rd_valid_o && rd_ready_i;
  assign last_word = rd_data_valid_i && received_q == 8'(BUFFER_WORDS - 1);

  // Load one buffer into a free copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LOAD_IDLE;
      busy_q <= '0;
      copy_q <= 1'b0;
      loaded_q <= 1'b0;
      burst_q <= '0;
      last_burst_q <= '0;
      job_q <= '0;
      buffer_q <= '0;
      base_q <= '0;
      addr_q <= '0;
      requested_q <= '0;
      received_q <= '0;
    end else begin
      if (free_valid_i) begin
        busy_q[free_copy_i] <= 1'b0;
      end
      if (loaded_take_i) begin
        loaded_q <= 1'b0;
      end

      unique case (state_q)
        LOAD_IDLE: begin
          if (accept) begin
            state_q <= LOAD_BASE;
            copy_q <= free_copy;
            busy_q[free_copy] <= 1'b1;
            job_q <= job_i;
            burst_q <= first_burst;
            last_burst_q <= last_burst;
            buffer_q <= buffer;
            base_q <= (wmem_addr_t'(buffer) << 7) + (wmem_addr_t'(buffer) << 6);
          end
        end
        LOAD_BASE: begin
          state_q <= LOAD_READ;
          addr_q <= base_q + (wmem_addr_t'(buffer_q) << 2);
          requested_q <= '0;
          received_q <= '0;
        end
        LOAD_READ: begin
          if (request) begin
            addr_q <= addr_q + 15'd1;
            requested_q <= requested_q + 8'd1;
          end
          if (rd_data_valid_i) begin
            received_q <= received_q + 8'd1;
          end
          if (last_word && burst_q != last_burst_q) begin
            state_q <= LOAD_BASE;
            burst_q <= burst_q + BURST_W'(1);
            buffer_q <= job_q.buffer[burst_q+BURST_W'(1)];
            base_q <= (wmem_addr_t'(job_q.buffer[burst_q+BURST_W'(1)]) << 7) +
                (wmem_addr_t'(job_q.buffer[burst_q+BURST_W'(1)]) << 6);
          end else if (last_word) begin
            state_q  <= LOAD_IDLE;
            loaded_q <= 1'b1;
          end
        end
        default: begin
          state_q <= LOAD_IDLE;
        end
      endcase
    end
  end

  assign rd_valid_o = state_q == LOAD_READ && requested_q != 8'(BUFFER_WORDS);
  assign rd_addr_o = addr_q;

  assign loaded_valid_o = loaded_q;
  assign loaded_job_o = job_q;
  assign loaded_copy_o = copy_q;

  // Keep both copies of a map in one RAM, the copy in the top address bit
  for (genvar m = 0; m < MAPS; m++) begin : g_copies
    logic write;

    if (MAPS > 1) begin : g_select
      assign write = rd_data_valid_i && burst_q == BURST_W'(m);
    end else begin : g_single
      assign write = rd_data_valid_i;
    end

    ctr_ram_1r1w #(
        .WIDTH(WMEM_DATA_W),
        .DEPTH(COPIES * 256)
    ) u_copies (
        .clk_i  (clk_i),
        .we_i   (write),
        .waddr_i({copy_q, received_q}),
        .wdata_i(rd_data_i),
        .re_i   (snap_re_i[m]),
        .raddr_i({snap_copy_i, snap_addr_i[m]}),
        .rdata_o(snap_data_o[m])
    );
  end

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Check the handshakes and the load
  `CTR_ASSERT_HANDSHAKE(read_request, rd_valid_o, rd_ready_i, rd_addr_o)
  `CTR_ASSERT_HANDSHAKE(job_in, job_valid_i, job_ready_o, job_i)
  `CTR_ASSERT(data_expected, rd_data_valid_i |-> state_q == LOAD_READ && received_q < requested_q)
  `CTR_ASSERT(take_loaded, loaded_take_i |-> loaded_q)
  `CTR_ASSERT(free_busy, free_valid_i |-> busy_q[free_copy_i])
  `CTR_ASSERT(bursts_range, job_valid_i |-> job_i.bursts >= 3'd1 && job_i.bursts <= 3'(MAX_BURSTS))
  // verilator lint_on SYNCASYNCNET

endmodule
