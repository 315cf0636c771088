// APB4 master

`include "ctr_assert.svh"

module ctr_apb_master
  import ctr_pkg::*;
  import ctr_tb_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  psel_o,
    output logic                  penable_o,
    output logic                  pwrite_o,
    output logic [APB_ADDR_W-1:0] paddr_o,
    output logic [APB_DATA_W-1:0] pwdata_o,
    output logic [           3:0] pstrb_o,
    output logic [           2:0] pprot_o,
    input  logic [APB_DATA_W-1:0] prdata_i,
    input  logic                  pready_i,
    input  logic                  pslverr_i
);

  // Every access has exactly one wait state, so a longer wait is an error
  localparam int unsigned READY_TIMEOUT = 16;

  typedef enum logic [2:0] {
    REQUEST_WRITE,
    REQUEST_WRITE_ERROR,
    REQUEST_READ,
    REQUEST_READ_EXPECT,
    REQUEST_READ_ERROR
  } request_kind_t;

  typedef struct {
    request_kind_t kind;
    apb_addr_t     addr;
    apb_data_t     data;
    apb_data_t     mask;
    logic [3:0]    strb;
    logic [2:0]    prot;
  } request_t;

  int unsigned passed;
  int unsigned failed;
  int unsigned transfers;

  // Request queue
  request_t    requests      [$];
  int unsigned issued;
  int unsigned served;
  apb_data_t   served_data;
  event        request_event;
  event        served_event;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("apb: %s", what);
    end
  endfunction

  // One transfer, setup phase from the next clock edge
  task automatic transfer(input bit write, input apb_addr_t addr, input apb_data_t wdata,
                          input logic [3:0] strb, input logic [2:0] prot, output apb_data_t rdata,
                          output bit error);
    int unsigned waited;

    // Drive setup phase
    @(posedge clk_i);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= write ? wdata : '0;
    pstrb_o <= write ? strb : 4'b0000;
    pprot_o <= prot;

    // Drive access phase
    @(posedge clk_i);
    penable_o <= 1'b1;

    // Wait for ready
    waited = 0;
    forever begin
      @(negedge clk_i);
      if (pready_i === 1'b1) break;
      waited++;
      if (waited == READY_TIMEOUT) begin
        failed++;
        $error("apb: no pready within %0d cycles at %h", READY_TIMEOUT, addr);
        break;
      end
    end
    rdata = prdata_i;
    error = (pslverr_i === 1'b1);

    // Return to idle on the completing edge
    @(posedge clk_i);
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    transfers++;
  endtask

  // Check the response against the request
  function automatic void check_response(input request_t item, input apb_data_t data,
                                         input bit error);
    case (item.kind)
      REQUEST_WRITE: begin
        check(!error, $sformatf("write %h = %h prot %0d refused", item.addr, item.data, item.prot));
      end
      REQUEST_WRITE_ERROR: begin
        check(error, $sformatf(
              "write %h = %h prot %0d strobes %b accepted, PSLVERR expected",
              item.addr,
              item.data,
              item.prot,
              item.strb
              ));
      end
      REQUEST_READ: begin
        check(!error, $sformatf("read %h prot %0d refused", item.addr, item.prot));
      end
      REQUEST_READ_EXPECT: begin
        check(!error, $sformatf("read %h prot %0d refused", item.addr, item.prot));
        check((data & item.mask) == (item.data & item.mask), $sformatf(
              "read %h: %h, expected %h under mask %h", item.addr, data, item.data, item.mask));
      end
      default: begin
        check(error, $sformatf("read %h prot %0d accepted, PSLVERR expected", item.addr, item.prot
              ));
        check(data == '0, $sformatf("refused read %h returned %h, zero expected", item.addr, data));
      end
    endcase
  endfunction

  // Serve the queue in order
  // The transfer and its clock waits stay in this one process, and the public
  // tasks only queue a request, because Verilator copies a task into every call.
  initial begin
    request_t  item;
    apb_data_t data;
    bit        error;

    passed = 0;
    failed = 0;
    transfers = 0;
    issued = 0;
    served = 0;
    served_data = '0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;

    forever begin
      while (requests.size() == 0) @(request_event);
      item = requests.pop_front();
      transfer(item.kind inside {REQUEST_WRITE, REQUEST_WRITE_ERROR}, item.addr, item.data,
               item.strb, item.prot, data, error);
      check_response(item, data, error);
      served_data = data;
      served++;
      ->served_event;
    end
  end

  // Queue a request and wait for its completing edge
  task automatic request(input request_t item, output apb_data_t data);
    int unsigned ticket;
    ticket = issued;
    issued++;
    requests.push_back(item);
    ->request_event;
    while (served <= ticket) @(served_event);
    data = served_data;
  endtask

  // Write, expect OKAY
  task automatic write(input apb_addr_t addr, input apb_data_t data,
                       input logic [2:0] prot = PROT_USER);
    apb_data_t rdata;
    request('{REQUEST_WRITE, addr, data, '1, 4'b1111, prot}, rdata);
  endtask

  // Write, expect PSLVERR
  task automatic write_error(input apb_addr_t addr, input apb_data_t data,
                             input logic [2:0] prot = PROT_USER, input logic [3:0] strb = 4'b1111);
    apb_data_t rdata;
    request('{REQUEST_WRITE_ERROR, addr, data, '1, strb, prot}, rdata);
  endtask

  // Read, expect OKAY, return data
  task automatic read(input apb_addr_t addr, output apb_data_t data,
                      input logic [2:0] prot = PROT_USER);
    request('{REQUEST_READ, addr, '0, '1, 4'b0000, prot}, data);
  endtask

  // Read, expect OKAY and masked data
  task automatic read_expect(input apb_addr_t addr, input apb_data_t expected,
                             input apb_data_t mask = '1, input logic [2:0] prot = PROT_USER);
    apb_data_t data;
    request('{REQUEST_READ_EXPECT, addr, expected, mask, 4'b0000, prot}, data);
  endtask

  // Read, expect PSLVERR and zero data
  task automatic read_error(input apb_addr_t addr, input logic [2:0] prot = PROT_USER);
    apb_data_t data;
    request('{REQUEST_READ_ERROR, addr, '0, '1, 4'b0000, prot}, data);
  endtask

  // Protocol checks
  `CTR_ASSERT(apb_setup_then_access, psel_o && !penable_o |=> psel_o && penable_o)
  `CTR_ASSERT(apb_enable_needs_select, penable_o |-> psel_o)
  `CTR_ASSERT(apb_access_stable, psel_o && penable_o && !pready_i |=> $stable
                                 ({pwrite_o, paddr_o, pwdata_o, pstrb_o, pprot_o}))
  `CTR_ASSERT(apb_one_wait_state, psel_o && !penable_o |=> !pready_i ##1 pready_i)
  `CTR_ASSERT(apb_response_known, psel_o && penable_o |-> !$isunknown({pready_i, pslverr_i}))
  `CTR_ASSERT(apb_read_data_known, psel_o && penable_o && pready_i && !pwrite_o |-> !$isunknown
                                   (prdata_i))

endmodule
