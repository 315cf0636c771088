// Top-level testbench

module ctr_tb
  import ctr_pkg::*;
  import ctr_tb_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1,
    parameter bit CARRIER_PHASE_EN = 1'b1
);

  localparam int unsigned RESET_CYCLES = 16;
  localparam longint unsigned DEFAULT_TIMEOUT = 64'd40_000_000;

  // Burst period of directed tests, in input samples (PERIOD_MIN)
  localparam int unsigned DEFAULT_PERIOD = 32768;

  logic                              clk_i;
  logic                              rst_ni;

  // Sample stream and PPS
  logic                              s_axis_tvalid;
  logic                              s_axis_tready;
  logic            [           31:0] s_axis_tdata;
  logic                              pps;

  // APB
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic            [ APB_ADDR_W-1:0] paddr;
  logic            [ APB_DATA_W-1:0] pwdata;
  logic            [            3:0] pstrb;
  logic            [            2:0] pprot;
  logic            [ APB_DATA_W-1:0] prdata;
  logic                              pready;
  logic                              pslverr;

  // AXI4 write
  logic                              awvalid;
  logic                              awready;
  logic            [   AXI_ID_W-1:0] awid;
  logic            [ AXI_ADDR_W-1:0] awaddr;
  logic            [            7:0] awlen;
  logic            [            2:0] awsize;
  logic            [            1:0] awburst;
  logic            [            3:0] awcache;
  logic            [            2:0] awprot;
  logic                              wvalid;
  logic                              wready;
  logic            [ AXI_DATA_W-1:0] wdata;
  logic            [            7:0] wstrb;
  logic                              wlast;
  logic                              bvalid;
  logic                              bready;
  logic            [   AXI_ID_W-1:0] bid;
  logic            [            1:0] bresp;

  // Interrupts
  logic            [NUM_CLIENTS-1:0] irq_client;
  logic                              irq_mgmt;

  // Completed bursts
  logic                              done_valid;
  logic            [   AXI_ID_W-1:0] done_id;
  logic            [ AXI_ADDR_W-1:0] done_addr;
  record_words_t                     done_data;
  logic            [            1:0] done_resp;

  // Run state
  longint unsigned                   cycle;
  longint unsigned                   timeout_cycles;
  int unsigned                       passed;
  int unsigned                       failed;
  bit                                reset_outputs_ok;
  bit                                reset_seen;
  int unsigned                       period;

  // The synthesized netlist has its build fixed and takes no parameters
`ifdef CTR_NETLIST
  ctr_top u_dut (
`else
  ctr_top #(
      .COMBINE_EN      (COMBINE_EN),
      .CARRIER_PHASE_EN(CARRIER_PHASE_EN)
  ) u_dut (
`endif
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .pps_i          (pps),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .irq_client_o   (irq_client),
      .irq_mgmt_o     (irq_mgmt)
  );

  ctr_axis_source u_source (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tvalid_o(s_axis_tvalid),
      .tready_i(s_axis_tready),
      .tdata_o (s_axis_tdata),
      .pps_o   (pps)
  );

  ctr_apb_master u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  ctr_axi_mem u_mem (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .awvalid_i   (awvalid),
      .awready_o   (awready),
      .awid_i      (awid),
      .awaddr_i    (awaddr),
      .awlen_i     (awlen),
      .awsize_i    (awsize),
      .awburst_i   (awburst),
      .awcache_i   (awcache),
      .awprot_i    (awprot),
      .wvalid_i    (wvalid),
      .wready_o    (wready),
      .wdata_i     (wdata),
      .wstrb_i     (wstrb),
      .wlast_i     (wlast),
      .bvalid_o    (bvalid),
      .bready_i    (bready),
      .bid_o       (bid),
      .bresp_o     (bresp),
      .done_valid_o(done_valid),
      .done_id_o   (done_id),
      .done_addr_o (done_addr),
      .done_data_o (done_data),
      .done_resp_o (done_resp)
  );

  ctr_scoreboard u_scoreboard (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pready_i    (pready),
      .pslverr_i   (pslverr),
      .awvalid_i   (awvalid),
      .awready_i   (awready),
      .awid_i      (awid),
      .awaddr_i    (awaddr),
      .done_valid_i(done_valid),
      .done_id_i   (done_id),
      .done_addr_i (done_addr),
      .done_data_i (done_data),
      .done_resp_i (done_resp)
  );

  // Clock, one time unit a half period
  initial begin
    clk_i = 1'b0;
    // First edge after the reset has fallen
    #2;
    forever #1 clk_i = ~clk_i;
  end

  // Count cycles and stop a hung run
  initial cycle = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle == timeout_cycles) begin
      failed++;
      $display("watchdog: no end after %0d cycles", timeout_cycles);
      summary();
      $fatal(1, "watchdog expired");
    end
  end

  // Watch the outputs that must be low in reset, from the first edge seen in reset
  always @(posedge clk_i) begin
    reset_seen <= !rst_ni;
  end

  always @(negedge clk_i) begin
    if (reset_seen && !rst_ni && (s_axis_tready !== 1'b0 || pready !== 1'b0 || awvalid !== 1'b0 ||
                    wvalid !== 1'b0 || bready !== 1'b0 || irq_client !== '0 ||
                    irq_mgmt !== 1'b0)) begin
      if (reset_outputs_ok) begin
        $error(
            "reset: outputs not low, tready %b pready %b awvalid %b wvalid %b bready %b irq %b %b",
            s_axis_tready, pready, awvalid, wvalid, bready, irq_client, irq_mgmt);
      end
      reset_outputs_ok = 1'b0;
    end
  end

  // Check that every control output is known once the first reset is left
  // (+KNOWN_OUTPUTS, for runs that start the netlist from unknown values)
  bit known_check;
  bit reset_left;
  int unsigned unknown_cycles;

  initial begin
    known_check = $test$plusargs("KNOWN_OUTPUTS");
    reset_left = 1'b0;
    unknown_cycles = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) reset_left <= 1'b1;
  end

  always @(negedge clk_i) begin
    if (known_check && reset_left && $isunknown(
            {s_axis_tready, pready, pslverr, awvalid, wvalid, bready, irq_client, irq_mgmt}
        )) begin
      unknown_cycles++;
      if (unknown_cycles <= 8) begin
        check(1'b0, $sformatf(
              "known: output unknown, tready %b pready %b pslverr %b awvalid %b wvalid %b bready %b irq %b %b",
              s_axis_tready, pready, pslverr, awvalid, wvalid, bready, irq_client, irq_mgmt));
      end
    end
  end

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  function automatic void note(input string what);
    $display("%0d: %s", cycle, what);
  endfunction

  // Print the total of every check
  function automatic void summary();
    int unsigned all_passed;
    int unsigned all_failed;
    all_passed = passed + u_apb.passed + u_source.passed + u_mem.passed + u_scoreboard.passed;
    all_failed = failed + u_apb.failed + u_source.failed + u_mem.failed + u_scoreboard.failed;
    $display(
        "checks: testbench %0d/%0d, apb %0d/%0d, stream %0d/%0d, memory %0d/%0d, scoreboard %0d/%0d (passed/failed)",
        passed, failed, u_apb.passed, u_apb.failed, u_source.passed, u_source.failed, u_mem.passed,
        u_mem.failed, u_scoreboard.passed, u_scoreboard.failed);
    $display("%0d passed, %0d failed", all_passed, all_failed);
  endfunction

  // Assert reset between clock edges and hold it
  task automatic reset_assert();
    @(negedge clk_i);
    reset_outputs_ok = 1'b1;
    rst_ni = 1'b0;
  endtask

  // Release reset on a rising edge
  task automatic reset_release();
    // Release between edges, as a reset synchronizer's output would settle
    @(negedge clk_i);
    rst_ni = 1'b1;
    check(reset_outputs_ok, "reset: an output was not low in reset");
  endtask

  task automatic apply_reset(input int unsigned cycles);
    reset_assert();
    repeat (cycles) @(posedge clk_i);
    reset_release();
  endtask

  // Sample count through the held high word
  task automatic read_sample_count(output longint unsigned count);
    apb_data_t low;
    apb_data_t high;
    u_apb.read(MGMT_SAMPLE_COUNT_LO, low, PROT_PRIV);
    u_apb.read(MGMT_SAMPLE_COUNT_HI, high, PROT_PRIV);
    count = {16'h0, high[15:0], low};
  endtask

  // Present sample count for the probes
  always @(posedge clk_i) begin
    sample_now = u_source.accepted;
  end

  `include "ctr_tests.sv"
  `include "ctr_sched_tests.sv"
  `include "ctr_irq_tests.sv"
  `include "ctr_load_test.sv"
  `include "ctr_corner_tests.sv"
  `include "ctr_limit_tests.sv"
  `include "ctr_start_tests.sv"
  `include "ctr_pacing_tests.sv"
  `include "ctr_restart_tests.sv"

  // One line of a case script
  typedef struct {
    longint unsigned index;
    string           command;
    string           line;
  } script_line_t;

  // Play a case from the reference model
  task automatic run_case(input string dir);
    script_line_t script[$];
    script_line_t entry;
    int file;
    int count;
    string line;
    int unsigned next;
    int pps_cycle;
    bit ended;
    int unsigned drain;
    apb_data_t head;
    apb_data_t drops;

    note($sformatf("case %s", dir));
    u_source.load({dir, "/samples.hex"});
    u_scoreboard.load_expected({dir, "/expected.txt"});

    // Read the script
    file = $fopen({dir, "/script.txt"}, "r");
    if (file == 0) begin
      check(1'b0, $sformatf("case: cannot open %s/script.txt", dir));
      return;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      count = $sscanf(line, "%d %s", entry.index, entry.command);
      if (count != 2) continue;
      entry.line = line;
      if (script.size() != 0 && entry.index < script[$].index) begin
        check(1'b0, $sformatf("case: script not sorted at %s", line));
      end
      script.push_back(entry);
    end
    $fclose(file);
    note($sformatf("case: %0d script lines, %0d samples", script.size(), u_source.samples.size()));

    // Play samples and commands
    next  = 0;
    ended = 1'b0;
    drain = 0;
    for (int unsigned i = 0; i <= u_source.samples.size() && !ended; i++) begin
      pps_cycle = -1;
      while (next < script.size() && script[next].index == longint'(i) && !ended) begin
        run_command(script[next], pps_cycle, ended, drain);
        next++;
      end
      if (ended || i == u_source.samples.size()) break;
      u_source.send(u_source.samples[i], pps_cycle);
      if (i % 16384 == 0) note($sformatf("case: sample %0d", i));
    end
    check(ended, "case: script has no END");
    check(next == script.size(), $sformatf(
          "case: %0d script lines past the last sample", script.size() - next));

    // Drain and compare
    note($sformatf("case: stream stopped, draining %0d samples", drain));
    repeat (drain * CYCLES_PER_SAMPLE) @(posedge clk_i);
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      u_apb.read(client_addr(c, RING_HEAD), head);
      u_apb.read(client_addr(c, DROP_COUNT), drops);
      note($sformatf("case: client %0d HEAD %0d DROP_COUNT %0d", c, head, drops));
      u_scoreboard.final_counts(c, head, drops);
    end
  endtask

  // Apply one script command
  task automatic run_command(input script_line_t entry, inout int pps_cycle, inout bit ended,
                             inout int unsigned drain);
    longint unsigned index;
    string command;
    int count;
    apb_data_t addr;
    apb_data_t data;
    apb_data_t mask;
    int unsigned prot;
    int unsigned first;
    int unsigned second;
    int unsigned third;
    int unsigned fourth;

    command = entry.command;
    if (command == "W" || command == "WE") begin
      count = $sscanf(entry.line, "%d %s %h %h %d", index, command, addr, data, prot);
      if (count != 5) begin
        check(1'b0, $sformatf("case: bad line %s", entry.line));
      end else if (command == "W") begin
        u_apb.write(apb_addr_t'(addr), data, 3'(prot));
      end else begin
        u_apb.write_error(apb_addr_t'(addr), data, 3'(prot));
      end
    end else if (command == "R") begin
      count = $sscanf(entry.line, "%d %s %h %h %h %d", index, command, addr, data, mask, prot);
      if (count != 6) check(1'b0, $sformatf("case: bad line %s", entry.line));
      else u_apb.read_expect(apb_addr_t'(addr), data, mask, 3'(prot));
    end else if (command == "RE") begin
      count = $sscanf(entry.line, "%d %s %h %d", index, command, addr, prot);
      if (count != 4) check(1'b0, $sformatf("case: bad line %s", entry.line));
      else u_apb.read_error(apb_addr_t'(addr), 3'(prot));
    end else if (command == "PPS") begin
      count = $sscanf(entry.line, "%d %s %d", index, command, first);
      if (count != 3 || first >= CYCLES_PER_SAMPLE) begin
        check(1'b0, $sformatf("case: bad line %s", entry.line));
      end else begin
        pps_cycle = int'(first);
      end
    end else if (command == "RESET") begin
      count = $sscanf(entry.line, "%d %s %d", index, command, first);
      if (count != 3) begin
        check(1'b0, $sformatf("case: bad line %s", entry.line));
      end else begin
        note($sformatf("case: reset for %0d cycles before sample %0d", first, entry.index));
        apply_reset(first);
      end
    end else if (command == "AXI") begin
      count =
          $sscanf(entry.line, "%d %s %d %d %d %d", index, command, first, second, third, fourth);
      if (count != 6 || first >= NUM_CLIENTS) begin
        check(1'b0, $sformatf("case: bad line %s", entry.line));
      end else begin
        u_mem.set_latency(first, second);
        u_mem.set_stalls(third, fourth);
      end
    end else if (command == "BERR") begin
      count = $sscanf(entry.line, "%d %s %d %d", index, command, first, second);
      if (count != 4 || first >= NUM_CLIENTS)
        check(1'b0, $sformatf("case: bad line %s", entry.line));
      else u_mem.inject_error(first, second);
    end else if (command == "GAP") begin
      count = $sscanf(entry.line, "%d %s %d", index, command, first);
      if (count != 3) check(1'b0, $sformatf("case: bad line %s", entry.line));
      else u_source.gap(first);
    end else if (command == "END") begin
      count = $sscanf(entry.line, "%d %s %d", index, command, first);
      if (count != 3) check(1'b0, $sformatf("case: bad line %s", entry.line));
      ended = 1'b1;
      drain = first;
    end else begin
      check(1'b0, $sformatf("case: unknown command %s", entry.line));
    end
  endtask

  `include "ctr_generation_tests.sv"

  // Select and run a test
  initial begin
    string test_name;
    string case_dir;
    longint unsigned random_seed;

    passed = 0;
    failed = 0;
    // Drive reset high, then low before the first clock edge, so the design
    // sees a falling edge whatever state it starts from
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    reset_outputs_ok = 1'b1;
    if (!$value$plusargs("TIMEOUT=%d", timeout_cycles)) timeout_cycles = DEFAULT_TIMEOUT;
    if (!$value$plusargs("PERIOD=%d", period)) period = DEFAULT_PERIOD;
    if ($value$plusargs("RANDOM_INIT=%d", random_seed)) begin
      $display("ctr_tb: design started from random state, seed %0d", random_seed);
    end
    if ($test$plusargs("VERBOSE")) u_scoreboard.verbose = 1'b1;
    $display("ctr_tb: COMBINE_EN %0d CARRIER_PHASE_EN %0d, time-out %0d cycles", COMBINE_EN,
             CARRIER_PHASE_EN, timeout_cycles);

    // Leave the first reset
    repeat (RESET_CYCLES) @(posedge clk_i);
    reset_release();

    if ($value$plusargs("CASE=%s", case_dir)) begin
      run_case(case_dir);
    end else if ($value$plusargs("TEST=%s", test_name)) begin
      note($sformatf("test %s", test_name));
      run_test(test_name);
    end else begin
      check(1'b0, "neither +TEST nor +CASE given");
    end

    if (known_check) begin
      $display("known: %0d cycles with an unknown control output after reset", unknown_cycles);
    end
    summary();
    $finish;
  end

endmodule
