// Interrupt cause tests, included in ctr_tb

localparam int unsigned STAGGER = 3001;
localparam int unsigned IRQ_EVENTS = 8;

// Pulses of one interrupt line while its status bit is cleared back to back
bit              hammer_on = 1'b0;
int unsigned     hammer_line;
apb_addr_t       hammer_addr;
longint unsigned hammer_last_write;
longint unsigned hammer_write_at_rise;
longint unsigned hammer_rise;
bit              hammer_high;
int unsigned     hammer_pulses;
int unsigned     hammer_same_cycle;

// A pulse whose length equals the distance between the clearing writes around
// it was set by an event in the cycle of the first write
always @(negedge clk_i) begin
  logic line;
  if (hammer_on) begin
    line = (hammer_line == NUM_CLIENTS) ? irq_mgmt : irq_client[hammer_line];
    if (line === 1'b1 && !hammer_high) begin
      hammer_high = 1'b1;
      hammer_rise = cycle;
      hammer_write_at_rise = hammer_last_write;
    end else if (line !== 1'b1 && hammer_high) begin
      hammer_high = 1'b0;
      hammer_pulses++;
      if (cycle - hammer_rise == hammer_last_write - hammer_write_at_rise) hammer_same_cycle++;
    end
    if (psel && penable && pready && pwrite && paddr == hammer_addr && pslverr !== 1'b1) begin
      hammer_last_write = cycle;
    end
  end
end

function automatic logic irq_line(input int unsigned line);
  return (line == NUM_CLIENTS) ? irq_mgmt : irq_client[line];
endfunction

task automatic hammer_start(input int unsigned line, input apb_addr_t addr);
  hammer_line = line;
  hammer_addr = addr;
  hammer_pulses = 0;
  hammer_same_cycle = 0;
  hammer_high = 1'b0;
  hammer_last_write = 0;
  hammer_on = 1'b1;
endtask

// Clear the bit back to back until the pulse count reaches the target
task automatic hammer_until(input int unsigned bit_index, input logic [2:0] prot,
                            input int unsigned target, input longint unsigned limit);
  // Shift the write cadence by one cycle per pulse so events meet every phase
  repeat (hammer_pulses % 4) @(posedge clk_i);
  while (hammer_pulses < target && u_source.accepted < limit) begin
    u_apb.write(hammer_addr, 32'h1 << bit_index, prot);
  end
endtask

task automatic hammer_stop(input string cause, input int unsigned events);
  hammer_on = 1'b0;
  note($sformatf("%s: %0d pulses for %0d events, %0d set in the cycle of a clearing write", cause,
                 hammer_pulses, events, hammer_same_cycle));
  check(hammer_pulses == events, $sformatf(
        "%s: %0d interrupt pulses for %0d events", cause, hammer_pulses, events));
  check(hammer_same_cycle >= 1, $sformatf(
        "%s: no event met a clearing write in its cycle, so set-wins was not exercised", cause));
endtask

// Status set with the enable off, then the line follows the enable and the clear
task automatic first_event(input int unsigned line, input apb_addr_t status_addr,
                           input apb_addr_t enable_addr, input int unsigned bit_index,
                           input logic [2:0] prot, input string cause);
  apb_data_t status;
  read_value(status_addr, status, prot);
  check(status[bit_index], $sformatf("%s: IRQ_STATUS %h without the bit", cause, status));
  check(irq_line(line) === 1'b0, $sformatf("%s: line high with its enable off", cause));
  u_apb.write(enable_addr, 32'h1 << bit_index, prot);
  repeat (2) @(posedge clk_i);
  @(negedge clk_i);
  check(irq_line(line) === 1'b1, $sformatf("%s: line low with status and enable set", cause));
  u_apb.write(status_addr, 32'h1 << bit_index, prot);
  repeat (2) @(posedge clk_i);
  @(negedge clk_i);
  check(irq_line(line) === 1'b0, $sformatf("%s: line high after the clear", cause));
  read_value(status_addr, status, prot);
  check(!status[bit_index], $sformatf("%s: IRQ_STATUS %h after the clear", cause, status));
endtask

// Wait for a register bit with a sample limit
task automatic wait_bit(input apb_addr_t addr, input int unsigned bit_index,
                        input logic [2:0] prot, input longint unsigned limit, input string what);
  apb_data_t data;
  do begin
    repeat (POLL_CYCLES) @(posedge clk_i);
    read_value(addr, data, prot);
  end while (!data[bit_index] && u_source.accepted < limit);
  check(data[bit_index], $sformatf("%s not seen by sample %0d", what, limit));
endtask

// Record dropped on a disabled ring
task automatic test_irq_drop();
  localparam int unsigned CLIENT = 1;
  localparam int unsigned CHANNELS = 4;
  longint unsigned start;
  apb_data_t count_before;
  apb_data_t count_after;

  start = u_source.accepted + START_LEAD;
  for (int k = 0; k < CHANNELS; k++) begin
    configure_channel(4 + k, CLIENT, start + k * STAGGER, 15);
  end
  start_stream();
  note("records of a disabled ring are dropped");
  wait_bit(client_addr(CLIENT, CLIENT_IRQ_STATUS), IRQ_DROP, PROT_USER, start + 2 * period,
           "drop status");
  first_event(CLIENT, client_addr(CLIENT, CLIENT_IRQ_STATUS), client_addr(
              CLIENT, CLIENT_IRQ_ENABLE), IRQ_DROP, PROT_USER, "drop");

  read_value(client_addr(CLIENT, DROP_COUNT), count_before);
  hammer_start(CLIENT, client_addr(CLIENT, CLIENT_IRQ_STATUS));
  for (int k = 1; k <= IRQ_EVENTS; k++) begin
    hammer_until(IRQ_DROP, PROT_USER, k, start + 5 * period);
  end
  read_value(client_addr(CLIENT, DROP_COUNT), count_after);
  hammer_stop("drop", count_after - count_before);
  u_source.stop();
endtask

// Error response on a ring, restarted after each error
task automatic test_irq_bus_error();
  localparam int unsigned CLIENT = 2;
  localparam int unsigned CHANNELS = 4;
  localparam int unsigned EVENTS = 6;
  longint unsigned start;
  apb_data_t count_before;
  apb_data_t count_after;
  apb_data_t status;

  configure_ring(CLIENT, 4);
  u_mem.inject_error(CLIENT, 0);
  start = u_source.accepted + START_LEAD;
  for (int k = 0; k < CHANNELS; k++) begin
    configure_channel(4 + k, CLIENT, start + k * STAGGER, 15);
  end
  start_stream();
  note("first burst answered with SLVERR");
  wait_bit(client_addr(CLIENT, CLIENT_IRQ_STATUS), IRQ_BUS_ERROR, PROT_USER, start + 2 * period,
           "bus error status");
  first_event(CLIENT, client_addr(CLIENT, CLIENT_IRQ_STATUS), client_addr(
              CLIENT, CLIENT_IRQ_ENABLE), IRQ_BUS_ERROR, PROT_USER, "bus error");

  note("restart the ring and fail its next burst, repeatedly");
  read_value(client_addr(CLIENT, ERROR_COUNT), count_before);
  hammer_start(CLIENT, client_addr(CLIENT, CLIENT_IRQ_STATUS));
  for (int k = 1; k <= EVENTS; k++) begin
    u_apb.write(client_addr(CLIENT, RING_CTRL), 32'h0);
    do read_value(client_addr(CLIENT, RING_STATUS), status); while (!status[RING_IDLE]);
    u_mem.inject_error(CLIENT, u_mem.aw_count[CLIENT]);
    u_apb.write(client_addr(CLIENT, RING_CTRL), 32'h1);
    hammer_until(IRQ_BUS_ERROR, PROT_USER, k, start + 6 * period);
  end
  read_value(client_addr(CLIENT, ERROR_COUNT), count_after);
  hammer_stop("bus error", count_after - count_before);
  u_source.stop();
endtask

// Occupancy waiting past IRQ_TIMEOUT
task automatic test_irq_timeout();
  localparam int unsigned CLIENT = 3;
  localparam int unsigned TIMEOUT = 200;
  longint unsigned start;
  longint unsigned restart;
  longint unsigned fired;
  apb_data_t head;
  apb_data_t status;

  configure_ring(CLIENT, 4);
  u_apb.write(client_addr(CLIENT, CLIENT_IRQ_TIMEOUT), TIMEOUT);
  start = u_source.accepted + START_LEAD;
  configure_channel(8, CLIENT, start, 15);
  start_stream();
  wait_bit(client_addr(CLIENT, RING_HEAD), 0, PROT_USER, start + 2 * period, "first record");

  note("status with the enable off");
  u_apb.write(client_addr(CLIENT, RING_TAIL), 32'h0);
  repeat ((TIMEOUT + 8) * CYCLES_PER_SAMPLE) @(posedge clk_i);
  first_event(CLIENT, client_addr(CLIENT, CLIENT_IRQ_STATUS), client_addr(
              CLIENT, CLIENT_IRQ_ENABLE), IRQ_TIMEOUT, PROT_USER, "timeout");

  note("timeout measured from a RING_TAIL write, then set once per wait");
  u_apb.write(client_addr(CLIENT, RING_TAIL), 32'h0);
  restart = u_source.accepted;
  while (irq_client[CLIENT] !== 1'b1 && u_source.accepted < restart + 4 * TIMEOUT) begin
    @(posedge clk_i);
  end
  fired = u_source.accepted;
  check(fired >= restart + TIMEOUT - 1 && fired <= restart + TIMEOUT + 2, $sformatf(
        "timeout set %0d samples after the RING_TAIL write, %0d expected", fired - restart,
        TIMEOUT));
  u_apb.write(client_addr(CLIENT, CLIENT_IRQ_STATUS), 32'h1 << IRQ_TIMEOUT);
  repeat (3 * TIMEOUT * CYCLES_PER_SAMPLE) @(posedge clk_i);
  check(irq_client[CLIENT] === 1'b0, "timeout set twice in one wait");

  note("an IRQ_TIMEOUT write restarts the count");
  u_apb.write(client_addr(CLIENT, CLIENT_IRQ_TIMEOUT), TIMEOUT);
  restart = u_source.accepted;
  while (irq_client[CLIENT] !== 1'b1 && u_source.accepted < restart + 4 * TIMEOUT) begin
    @(posedge clk_i);
  end
  fired = u_source.accepted;
  check(fired >= restart + TIMEOUT - 1 && fired <= restart + TIMEOUT + 2, $sformatf(
        "timeout set %0d samples after the IRQ_TIMEOUT write, %0d expected", fired - restart,
        TIMEOUT));
  u_apb.write(client_addr(CLIENT, CLIENT_IRQ_STATUS), 32'h1 << IRQ_TIMEOUT);

  note("clear back to back while restarted waits run out");
  hammer_start(CLIENT, client_addr(CLIENT, CLIENT_IRQ_STATUS));
  for (int k = 1; k <= IRQ_EVENTS; k++) begin
    u_apb.write(client_addr(CLIENT, RING_TAIL), 32'h0);
    hammer_until(IRQ_TIMEOUT, PROT_USER, k, u_source.accepted + 4 * TIMEOUT);
  end
  hammer_stop("timeout", IRQ_EVENTS);

  note("no timeout while the ring is empty");
  read_value(client_addr(CLIENT, RING_HEAD), head);
  u_apb.write(client_addr(CLIENT, RING_TAIL), head);
  u_apb.write(client_addr(CLIENT, CLIENT_IRQ_STATUS), 32'h1 << IRQ_TIMEOUT);
  repeat (3 * TIMEOUT * CYCLES_PER_SAMPLE) @(posedge clk_i);
  read_value(client_addr(CLIENT, CLIENT_IRQ_STATUS), status);
  check(!status[IRQ_TIMEOUT] && irq_client[CLIENT] === 1'b0, $sformatf(
        "timeout with an empty ring, IRQ_STATUS %h", status));
  u_source.stop();
endtask

// Acquisition results of cold one-burst channels
task automatic test_irq_acq_result();
  localparam int unsigned CLIENT = 0;
  localparam int unsigned CHANNELS = 6;
  localparam int unsigned SPACING = 5001;
  longint unsigned start;
  int unsigned count_before;
  int unsigned count_after;

  check(probe_bound, "the engine probe is not bound, so results cannot be counted");
  configure_ring(CLIENT, 8);
  give_all_slots(CLIENT);
  start = u_source.accepted + START_LEAD;
  for (int k = 0; k < CHANNELS; k++) begin
    setup_channel(k, CLIENT, start + k * SPACING, cold_setup(1));
  end
  start_stream();
  note("one-burst jobs of six cold channels");
  wait_bit(client_addr(CLIENT, CLIENT_IRQ_STATUS), IRQ_ACQ_RESULT, PROT_USER, start + 2 * period,
           "acquisition result status");
  first_event(CLIENT, client_addr(CLIENT, CLIENT_IRQ_STATUS), client_addr(
              CLIENT, CLIENT_IRQ_ENABLE), IRQ_ACQ_RESULT, PROT_USER, "acquisition result");
  u_apb.read_expect(client_addr(CLIENT, ACQ_STATUS), 32'h1, 32'h1);

  count_before = engine_results.size();
  hammer_start(CLIENT, client_addr(CLIENT, CLIENT_IRQ_STATUS));
  for (int k = 1; k <= IRQ_EVENTS; k++) begin
    hammer_until(IRQ_ACQ_RESULT, PROT_USER, k, start + 8 * period);
  end
  count_after = engine_results.size();
  hammer_stop("acquisition result", count_after - count_before);
  u_source.stop();
endtask

// Loss of lock of warm channels after one miss
task automatic test_irq_lock_loss();
  localparam int unsigned CLIENT = 3;
  localparam int unsigned CHANNELS = 8;
  longint unsigned start;
  apb_data_t status;

  configure_ring(CLIENT, 6);
  start = u_source.accepted + START_LEAD;
  for (int k = 0; k < CHANNELS; k++) begin
    configure_channel(8 + k, CLIENT, start + k * STAGGER, 1);
  end
  start_stream();
  note("eight warm channels lose lock at their first window");
  wait_bit(client_addr(CLIENT, CLIENT_IRQ_STATUS), IRQ_LOCK_LOST, PROT_USER, start + 2 * period,
           "loss of lock status");
  first_event(CLIENT, client_addr(CLIENT, CLIENT_IRQ_STATUS), client_addr(
              CLIENT, CLIENT_IRQ_ENABLE), IRQ_LOCK_LOST, PROT_USER, "loss of lock");

  hammer_start(CLIENT, client_addr(CLIENT, CLIENT_IRQ_STATUS));
  for (int k = 1; k < CHANNELS; k++) begin
    hammer_until(IRQ_LOCK_LOST, PROT_USER, k, start + 2 * period);
  end
  hammer_stop("loss of lock", CHANNELS - 1);

  // The specification gives no cycle for the STATUS update, so read it well after
  repeat (64 * CYCLES_PER_SAMPLE) @(posedge clk_i);
  for (int k = 0; k < CHANNELS; k++) begin
    read_value(chan_addr(CLIENT, 8 + k, CHAN_STATUS), status);
    check(status[1:0] == LOCK_ACQUIRING, $sformatf("channel %0d lock state %0d", 8 + k, status[1:0]
          ));
  end
  u_source.stop();
endtask

// PPS latch on the management page
task automatic test_irq_pps();
  localparam int unsigned SPACING = 300;

  start_stream();
  wait_for_sample(64);
  note("PPS with the enable off");
  fork
    u_source.pulse_pps(0);
  join_none
  repeat (64) @(posedge clk_i);
  first_event(NUM_CLIENTS, MGMT_IRQ_STATUS, MGMT_IRQ_ENABLE, MGMT_IRQ_PPS, PROT_PRIV, "PPS");

  note("PPS edges while the status is cleared back to back");
  hammer_start(NUM_CLIENTS, MGMT_IRQ_STATUS);
  fork
    for (int p = 0; p < IRQ_EVENTS; p++) begin
      repeat (SPACING + p) @(posedge clk_i);
      u_source.pulse_pps(0);
    end
    for (int k = 1; k <= IRQ_EVENTS; k++) begin
      hammer_until(MGMT_IRQ_PPS, PROT_PRIV, k, u_source.accepted + 1000);
    end
  join
  hammer_stop("PPS", IRQ_EVENTS);
  u_source.stop();
endtask
