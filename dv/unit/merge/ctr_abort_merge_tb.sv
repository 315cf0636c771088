// Abort merge unit testbench

`timescale 1ns / 1ps

module ctr_abort_merge_tb;
  import ctr_pkg::*;

  localparam int unsigned HOLD_MAX = NUM_CHANNELS + 2 * NUM_ACQ_SLOTS;
  localparam int unsigned RANDOM_CYCLES = 30_000;
  localparam int unsigned BLOCK_CYCLES = 400;
  localparam int unsigned PROGRESS_CYCLES = 5_000;
  localparam longint unsigned WATCHDOG_CYCLES = 200_000;

  // Random traffic stops adding aborts once a held flag is this old, so that
  // every flag drains within NUM_ACQ_SLOTS more cycles and stays inside the bound
  localparam int unsigned AGE_LIMIT = HOLD_MAX - NUM_ACQ_SLOTS - 4;

  typedef logic [NUM_ACQ_SLOTS-1:0] flags_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  // Design ports
  logic trk_abort_valid;
  slot_t trk_abort_slot;
  logic acq_abort_valid;
  slot_t acq_abort_slot;
  logic acq_open_valid;
  logic acq_open_ready;
  slot_t acq_open_slot;
  logic abort_valid;
  slot_t abort_slot;

  ctr_abort_merge u_merge (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .trk_abort_valid_i(trk_abort_valid),
      .trk_abort_slot_i (trk_abort_slot),
      .acq_abort_valid_i(acq_abort_valid),
      .acq_abort_slot_i (acq_abort_slot),
      .acq_open_valid_i (acq_open_valid),
      .acq_open_ready_i (acq_open_ready),
      .acq_open_slot_i  (acq_open_slot),
      .abort_valid_o    (abort_valid),
      .abort_slot_o     (abort_slot)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Stop a run that hangs
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $error("watchdog: test still running after %0d cycles", cycle);
    $finish;
  end

  // Results
  int unsigned checks;
  int unsigned failures;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Reference model
  flags_t held;
  int unsigned age[NUM_ACQ_SLOTS];
  logic expect_valid;
  slot_t expect_slot;
  flags_t next_held;
  logic expect_dropped;

  int unsigned trk_sent;
  int unsigned acq_sent;
  int unsigned acq_dropped;
  int unsigned max_held;
  int unsigned max_age;
  int unsigned full_cycles;

  function automatic int acq_index(input slot_t slot);
    return int'(slot) - int'(FIRST_ACQ_SLOT);
  endfunction

  function automatic flags_t acq_flag(input slot_t slot);
    flags_t flag = '0;
    int index = acq_index(slot);
    if (index >= 0 && index < int'(NUM_ACQ_SLOTS)) begin
      flag[index] = 1'b1;
    end
    return flag;
  endfunction

  // Compute this cycle's output and the next held flags from the inputs
  function automatic void model_eval();
    flags_t wanted = held;
    if (acq_abort_valid) begin
      wanted |= acq_flag(acq_abort_slot);
    end
    expect_dropped = 1'b0;
    if (acq_open_valid && acq_open_ready) begin
      expect_dropped = (wanted & acq_flag(acq_open_slot)) != '0;
      wanted &= ~acq_flag(acq_open_slot);
    end
    next_held = wanted;
    expect_valid = 1'b0;
    expect_slot = '0;
    if (trk_abort_valid) begin
      expect_valid = 1'b1;
      expect_slot  = trk_abort_slot;
    end else begin
      for (int i = 0; i < int'(NUM_ACQ_SLOTS); i++) begin
        if (wanted[i]) begin
          expect_valid = 1'b1;
          expect_slot  = slot_t'(FIRST_ACQ_SLOT + i);
          next_held[i] = 1'b0;
          break;
        end
      end
    end
  endfunction

  // Take the clock edge into the model
  function automatic void model_update();
    int unsigned count = 0;
    for (int i = 0; i < int'(NUM_ACQ_SLOTS); i++) begin
      age[i] = next_held[i] ? age[i] + 1 : 0;
      count += next_held[i];
      if (age[i] > max_age) begin
        max_age = age[i];
      end
    end
    held = next_held;
    if (count > max_held) begin
      max_held = count;
    end
    if (count == NUM_ACQ_SLOTS) begin
      full_cycles++;
    end
  endfunction

  function automatic void model_reset();
    held = '0;
    next_held = '0;
    for (int i = 0; i < int'(NUM_ACQ_SLOTS); i++) begin
      age[i] = 0;
    end
  endfunction

  function automatic int unsigned oldest();
    int unsigned result = 0;
    for (int i = 0; i < int'(NUM_ACQ_SLOTS); i++) begin
      if (age[i] > result) begin
        result = age[i];
      end
    end
    return result;
  endfunction

  // Compare the outputs with the model, then step one clock. A directed case
  // also gives the value it expects, which checks the model itself.
  task automatic tick(input bit directed = 1'b0, input bit valid = 1'b0, input int slot = 0);
    string message;
    #0.5;
    if (!rst_n) begin
      model_reset();
    end
    model_eval();
    if (directed) begin
      message = $sformatf(
          "model gives valid %b slot %0d, the case expects valid %b slot %0d",
          expect_valid,
          expect_slot,
          valid,
          slot
      );
      check(expect_valid == valid && (!valid || int'(expect_slot) == slot), message);
    end
    message = $sformatf(
        "abort valid %b slot %0d, expected valid %b slot %0d",
        abort_valid,
        abort_slot,
        expect_valid,
        expect_slot
    );
    check(abort_valid === expect_valid && (!expect_valid || abort_slot === expect_slot), message);
    if (rst_n) begin
      if (trk_abort_valid) begin
        trk_sent++;
      end else if (expect_valid) begin
        acq_sent++;
      end
      if (expect_dropped) begin
        acq_dropped++;
      end
    end
    @(posedge clk);
    if (rst_n) begin
      model_update();
    end
    @(negedge clk);
  endtask

  task automatic tick_expect(input bit valid, input int slot);
    tick(1'b1, valid, slot);
  endtask

  task automatic idle();
    trk_abort_valid = 1'b0;
    acq_abort_valid = 1'b0;
    acq_open_valid  = 1'b0;
    acq_open_ready  = 1'b1;
  endtask

  task automatic drive(input int trk, input int acq, input int open = -1, input bit ready = 1'b1);
    trk_abort_valid = trk >= 0;
    trk_abort_slot  = trk >= 0 ? slot_t'(trk) : '0;
    acq_abort_valid = acq >= 0;
    acq_abort_slot  = acq >= 0 ? slot_t'(acq) : '0;
    acq_open_valid  = open >= 0;
    acq_open_ready  = ready;
    acq_open_slot   = open >= 0 ? slot_t'(open) : slot_t'(FIRST_ACQ_SLOT);
  endtask

  // Directed cases
  localparam int ACQ = FIRST_ACQ_SLOT;
  localparam int NONE = -1;

  task automatic test_trk_alone();
    $display("[%0d] tracking abort alone", cycle);
    drive(5, NONE);
    tick_expect(1, 5);
    drive(0, NONE);
    tick_expect(1, 0);
    drive(NUM_CHANNELS - 1, NONE);
    tick_expect(1, NUM_CHANNELS - 1);
    idle();
    tick_expect(0, 0);
  endtask

  task automatic test_acq_alone();
    $display("[%0d] acquisition abort alone", cycle);
    drive(NONE, ACQ + 3);
    tick_expect(1, ACQ + 3);
    idle();
    tick_expect(0, 0);
    drive(NONE, ACQ);
    tick_expect(1, ACQ);
    drive(NONE, ACQ + NUM_ACQ_SLOTS - 1);
    tick_expect(1, ACQ + NUM_ACQ_SLOTS - 1);
    idle();
    tick_expect(0, 0);
  endtask

  task automatic test_both();
    $display("[%0d] tracking and acquisition aborts in one cycle", cycle);
    drive(3, ACQ + 2);
    tick_expect(1, 3);
    idle();
    tick_expect(1, ACQ + 2);
    tick_expect(0, 0);

    // Send a new lower slot ahead of a held one
    drive(7, ACQ + 5);
    tick_expect(1, 7);
    drive(NONE, ACQ + 1);
    tick_expect(1, ACQ + 1);
    idle();
    tick_expect(1, ACQ + 5);
    tick_expect(0, 0);

    // Send a held slot in the same cycle as a new higher one
    drive(8, ACQ + 2);
    tick_expect(1, 8);
    drive(NONE, ACQ + 6);
    tick_expect(1, ACQ + 2);
    idle();
    tick_expect(1, ACQ + 6);
    tick_expect(0, 0);

    // Merge a repeated abort of a held slot into its flag
    drive(9, ACQ + 4);
    tick_expect(1, 9);
    drive(10, ACQ + 4);
    tick_expect(1, 10);
    drive(NONE, ACQ + 4);
    tick_expect(1, ACQ + 4);
    idle();
    tick_expect(0, 0);
  endtask

  task automatic test_several_held();
    int order[] = '{6, 1, 7, 3, 0};
    $display("[%0d] several held aborts, lowest slot first", cycle);
    foreach (order[i]) begin
      drive(11 + i, ACQ + order[i]);
      tick_expect(1, 11 + i);
    end
    idle();
    tick_expect(1, ACQ + 0);
    tick_expect(1, ACQ + 1);
    tick_expect(1, ACQ + 3);
    tick_expect(1, ACQ + 6);
    tick_expect(1, ACQ + 7);
    tick_expect(0, 0);

    // Hold every acquisition slot, highest first
    for (int i = NUM_ACQ_SLOTS - 1; i >= 0; i--) begin
      drive(i, ACQ + i);
      tick_expect(1, i);
    end
    idle();
    for (int i = 0; i < NUM_ACQ_SLOTS; i++) begin
      tick_expect(1, ACQ + i);
    end
    tick_expect(0, 0);
  endtask

  task automatic test_open_drops();
    $display("[%0d] held abort dropped by an open of its slot", cycle);
    drive(1, ACQ + 4);
    tick_expect(1, 1);
    drive(2, NONE, ACQ + 4);
    tick_expect(1, 2);
    idle();
    tick_expect(0, 0);

    // Drop a held flag in a cycle without a tracking abort
    drive(1, ACQ + 5);
    tick_expect(1, 1);
    drive(NONE, NONE, ACQ + 5);
    tick_expect(0, 0);

    // Drop an abort and an open of its slot in the same cycle
    drive(NONE, ACQ + 6, ACQ + 6);
    tick_expect(0, 0);
    drive(4, ACQ + 2, ACQ + 2);
    tick_expect(1, 4);
    idle();
    tick_expect(0, 0);

    // Drop one of several, held and new
    drive(5, ACQ + 1);
    tick_expect(1, 5);
    drive(6, ACQ + 3);
    tick_expect(1, 6);
    drive(NONE, ACQ + 7, ACQ + 1);
    tick_expect(1, ACQ + 3);
    drive(NONE, NONE, ACQ + 7);
    tick_expect(0, 0);
    idle();
    tick_expect(0, 0);

    // Keep the flag through an open that is not taken
    drive(7, ACQ + 4);
    tick_expect(1, 7);
    drive(8, NONE, ACQ + 4, 1'b0);
    tick_expect(1, 8);
    drive(NONE, NONE, ACQ + 4, 1'b0);
    tick_expect(1, ACQ + 4);
    drive(NONE, ACQ + 2, ACQ + 2, 1'b0);
    tick_expect(1, ACQ + 2);
    idle();
    tick_expect(0, 0);
  endtask

  task automatic test_open_other();
    $display("[%0d] open of another slot keeps a held abort", cycle);
    drive(9, ACQ + 4);
    tick_expect(1, 9);
    drive(10, NONE, ACQ + 5);
    tick_expect(1, 10);
    drive(11, NONE, ACQ + 3);
    tick_expect(1, 11);
    drive(NONE, NONE, ACQ + 0);
    tick_expect(1, ACQ + 4);
    idle();
    tick_expect(0, 0);

    // Open one slot while another is aborted in the same cycle
    drive(NONE, ACQ + 6, ACQ + 7);
    tick_expect(1, ACQ + 6);
    idle();
    tick_expect(0, 0);
  endtask

  task automatic test_back_to_back();
    $display("[%0d] back-to-back tracking aborts delay held aborts", cycle);
    drive(0, ACQ + 7);
    tick_expect(1, 0);
    drive(1, ACQ + 0);
    tick_expect(1, 1);
    for (int i = 2; i < NUM_CHANNELS; i++) begin
      drive(i, NONE);
      tick_expect(1, i);
    end
    for (int i = 0; i < NUM_ACQ_SLOTS; i++) begin
      drive(i, NONE);
      tick_expect(1, i);
    end
    drive(NONE, ACQ + 3);
    tick_expect(1, ACQ + 0);
    drive(12, NONE);
    tick_expect(1, 12);
    idle();
    tick_expect(1, ACQ + 3);
    drive(13, NONE);
    tick_expect(1, 13);
    idle();
    tick_expect(1, ACQ + 7);
    tick_expect(0, 0);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    idle();
    rst_n = 1'b0;
    model_reset();
    repeat (cycles) begin
      tick();
    end
    rst_n = 1'b1;
  endtask

  task automatic test_reset();
    $display("[%0d] reset with held flags", cycle);
    for (int i = 0; i < NUM_ACQ_SLOTS; i += 2) begin
      drive(i, ACQ + i + 1);
      tick_expect(1, i);
    end
    drive(20, ACQ + 0);
    tick_expect(1, 20);

    apply_reset(3);

    // Abort in the first cycle after reset
    drive(NONE, ACQ + 6);
    tick_expect(1, ACQ + 6);
    idle();
    tick_expect(0, 0);
    drive(14, ACQ + 5);
    tick_expect(1, 14);
    idle();
    tick_expect(1, ACQ + 5);
    tick_expect(0, 0);
  endtask

  // Random traffic
  int unsigned trk_percent;
  int unsigned abort_percent;
  int unsigned open_percent;
  int unsigned ready_percent;
  int unsigned garbage_percent;

  function automatic slot_t random_acq_slot();
    return slot_t'(FIRST_ACQ_SLOT + $urandom_range(NUM_ACQ_SLOTS - 1));
  endfunction

  function automatic slot_t random_held_slot();
    int candidates[$];
    for (int i = 0; i < int'(NUM_ACQ_SLOTS); i++) begin
      if (held[i]) begin
        candidates.push_back(i);
      end
    end
    return slot_t'(FIRST_ACQ_SLOT + candidates[$urandom_range(candidates.size()-1)]);
  endfunction

  task automatic random_block();
    int unsigned trk_choices  [] = '{0, 20, 50, 80, 95};
    int unsigned abort_choices[] = '{5, 25, 60, 90};
    int unsigned open_choices [] = '{0, 10, 40};
    int unsigned ready_choices[] = '{30, 70, 100};
    trk_percent = trk_choices[$urandom_range(trk_choices.size()-1)];
    abort_percent = abort_choices[$urandom_range(abort_choices.size()-1)];
    open_percent = open_choices[$urandom_range(open_choices.size()-1)];
    ready_percent = ready_choices[$urandom_range(ready_choices.size()-1)];
    garbage_percent = $urandom_range(1) == 1 ? 50 : 0;
  endtask

  // Draw one cycle's inputs. The open is held with its slot until it is taken.
  task automatic random_inputs();
    bit throttle = oldest() >= AGE_LIMIT;
    bit open_waiting = acq_open_valid && !acq_open_ready;

    trk_abort_valid = !throttle && $urandom_range(99) < trk_percent;
    if (trk_abort_valid) begin
      trk_abort_slot = slot_t'($urandom_range(NUM_CHANNELS - 1));
    end else if ($urandom_range(99) < garbage_percent) begin
      trk_abort_slot = slot_t'($urandom);
    end

    acq_abort_valid = !throttle && $urandom_range(99) < abort_percent;
    if (acq_abort_valid) begin
      acq_abort_slot = random_acq_slot();
    end else if ($urandom_range(99) < garbage_percent) begin
      acq_abort_slot = slot_t'($urandom);
    end

    if (!open_waiting) begin
      acq_open_valid = $urandom_range(99) < open_percent;
      if (acq_open_valid) begin
        // Open a held or just-aborted slot half of the time
        if (held != '0 && $urandom_range(1) == 1) begin
          acq_open_slot = random_held_slot();
        end else if (acq_abort_valid && $urandom_range(3) == 0) begin
          acq_open_slot = acq_abort_slot;
        end else begin
          acq_open_slot = random_acq_slot();
        end
      end else if ($urandom_range(99) < garbage_percent) begin
        acq_open_slot = slot_t'($urandom);
      end
    end
    acq_open_ready = $urandom_range(99) < ready_percent;
  endtask

  task automatic test_random(input int unsigned cycles, input int unsigned reset_at);
    bit reset_done = 1'b0;
    $display("[%0d] random traffic for %0d cycles", cycle, cycles);
    for (int unsigned n = 0; n < cycles; n++) begin
      if (n % BLOCK_CYCLES == 0) begin
        random_block();
      end
      if (!reset_done && n >= reset_at && $countones(held) >= 3) begin
        reset_done = 1'b1;
        $display("[%0d] reset in random traffic with %0d flags held", cycle, $countones(held));
        apply_reset($urandom_range(1, 4));
      end
      random_inputs();
      tick();
      if (n % PROGRESS_CYCLES == PROGRESS_CYCLES - 1) begin
        $display(
            "[%0d] %0d random cycles: %0d checks, %0d failures, %0d tracking and %0d acquisition aborts sent",
            cycle, n + 1, checks, failures, trk_sent, acq_sent);
      end
    end
    idle();
    repeat (NUM_ACQ_SLOTS + 1) begin
      tick();
    end
    check(reset_done, "reset in random traffic");
    check(held == '0, "flags drained after random traffic");
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    failures = 0;
    trk_sent = 0;
    acq_sent = 0;
    acq_dropped = 0;
    max_held = 0;
    max_age = 0;
    full_cycles = 0;
    trk_abort_slot = '0;
    acq_abort_slot = '0;
    acq_open_slot = slot_t'(FIRST_ACQ_SLOT);
    idle();
    rst_n = 1'b0;
    model_reset();
    @(negedge clk);
    apply_reset(4);

    test_trk_alone();
    test_acq_alone();
    test_both();
    test_several_held();
    test_open_drops();
    test_open_other();
    test_back_to_back();
    test_reset();
    test_random(RANDOM_CYCLES, RANDOM_CYCLES / 2);

    check(max_held == NUM_ACQ_SLOTS, $sformatf("at most %0d flags held at once", max_held));
    check(acq_dropped > 0, "no abort dropped by an open");
    check(max_age < HOLD_MAX, $sformatf("stimulus held a flag for %0d cycles", max_age));
    $display(
        "[%0d] aborts sent: %0d tracking, %0d acquisition; %0d dropped by opens; up to %0d flags held (%0d cycles with all); oldest flag %0d cycles, bound %0d",
        cycle, trk_sent, acq_sent, acq_dropped, max_held, full_cycles, max_age, HOLD_MAX);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) begin
      $error("abort merge unit test failed");
    end
    $finish;
  end

endmodule
