// Window memory

`include "ctr_assert.svh"

module ctr_wmem
  import ctr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Capture writes
    input  logic       wr_valid_i,
    output logic       wr_ready_o,
    input  wmem_addr_t wr_addr_i,
    input  wmem_data_t wr_data_i,

    // Correlator reads
    input  logic       corr_rd_valid_i,
    output logic       corr_rd_ready_o,
    input  wmem_addr_t corr_rd_addr_i,
    output logic       corr_rd_data_valid_o,
    output wmem_data_t corr_rd_data_o,

    // Engine reads
    input  logic       eng_rd_valid_i,
    output logic       eng_rd_ready_o,
    input  wmem_addr_t eng_rd_addr_i,
    output logic       eng_rd_data_valid_o,
    output wmem_data_t eng_rd_data_o
);

  localparam int unsigned BANK_ROW_W = 11;
  localparam int unsigned BANK_WORDS = 2 ** BANK_ROW_W;
  localparam int unsigned NUM_BANKS = (WMEM_WORDS + BANK_WORDS - 1) / BANK_WORDS;
  localparam int unsigned BANK_W = WMEM_ADDR_W - BANK_ROW_W;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ROW_W-1:0] row_t;

  logic active_q;
  logic write;
  logic corr_read;
  logic eng_read;
  wmem_addr_t addr;
  bank_t bank;
  row_t row;
  logic [NUM_BANKS-1:0] bank_en;
  wmem_data_t [NUM_BANKS-1:0] bank_rdata;
  wmem_data_t bank_data;

  // Read pipeline
  logic corr_read_q;
  logic eng_read_q;
  bank_t bank_q;
  logic corr_data_valid_q;
  logic eng_data_valid_q;
  wmem_data_t read_data_q;

  // Accept no request while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Serve capture, then correlator, then engine
  assign wr_ready_o = active_q;
  assign corr_rd_ready_o = active_q && !wr_valid_i;
  assign eng_rd_ready_o = active_q && !wr_valid_i && !corr_rd_valid_i;

  assign write = wr_valid_i && wr_ready_o;
  assign corr_read = corr_rd_valid_i && corr_rd_ready_o;
  assign eng_read = eng_rd_valid_i && eng_rd_ready_o;

  always_comb begin
    if (write) begin
      addr = wr_addr_i;
    end else if (corr_read) begin
      addr = corr_rd_addr_i;
    end else begin
      addr = eng_rd_addr_i;
    end
  end

  assign bank = addr[WMEM_ADDR_W-1:BANK_ROW_W];
  assign row  = addr[BANK_ROW_W-1:0];

  // Split the array into macro-sized banks
  for (genvar index = 0; index < NUM_BANKS; index++) begin : gen_bank
    localparam int unsigned DEPTH = (index == NUM_BANKS - 1) ?
        WMEM_WORDS - index * BANK_WORDS : BANK_WORDS;
    localparam int unsigned DEPTH_W = $clog2(DEPTH);

    assign bank_en[index] = (write || corr_read || eng_read) && (bank == bank_t'(index));

    ctr_ram_sp #(
        .WIDTH(WMEM_DATA_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (bank_en[index]),
        .we_i   (write),
        .addr_i (row[DEPTH_W-1:0]),
        .wdata_i(wr_data_i),
        .rdata_o(bank_rdata[index])
    );
  end

  // Return read data two cycles after acceptance
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_read_q <= 1'b0;
      eng_read_q <= 1'b0;
      bank_q <= '0;
      corr_data_valid_q <= 1'b0;
      eng_data_valid_q <= 1'b0;
    end else begin
      corr_read_q <= corr_read;
      eng_read_q <= eng_read;
      bank_q <= bank;
      corr_data_valid_q <= corr_read_q;
      eng_data_valid_q <= eng_read_q;
    end
  end

  always_comb begin
    bank_data = bank_rdata[0];
    for (int index = 1; index < NUM_BANKS; index++) begin
      if (bank_q == bank_t'(index)) begin
        bank_data = bank_rdata[index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (corr_read_q || eng_read_q) begin
      read_data_q <= bank_data;
    end
  end

  assign corr_rd_data_valid_o = corr_data_valid_q;
  assign corr_rd_data_o = read_data_q;
  assign eng_rd_data_valid_o = eng_data_valid_q;
  assign eng_rd_data_o = read_data_q;

  // Waive the reset warning of the assertions, whose disable clause samples the
  // asynchronous reset
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(WriteInRange, wr_valid_i |-> 32'(wr_addr_i) < WMEM_WORDS)
  `CTR_ASSERT(CorrReadInRange, corr_rd_valid_i |-> 32'(corr_rd_addr_i) < WMEM_WORDS)
  `CTR_ASSERT(EngReadInRange, eng_rd_valid_i |-> 32'(eng_rd_addr_i) < WMEM_WORDS)
  `CTR_ASSERT(OneAccess, $onehot0({write, corr_read, eng_read}))
  `CTR_ASSERT(OneBank, $onehot0(bank_en))
  `CTR_ASSERT_HANDSHAKE(CorrRead, corr_rd_valid_i, corr_rd_ready_o, corr_rd_addr_i)
  `CTR_ASSERT_HANDSHAKE(EngRead, eng_rd_valid_i, eng_rd_ready_o, eng_rd_addr_i)
  `CTR_ASSERT_KNOWN(CorrDataValidKnown, corr_rd_data_valid_o)
  `CTR_ASSERT_KNOWN(EngDataValidKnown, eng_rd_data_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
