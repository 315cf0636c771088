// Record scoreboard

module ctr_scoreboard
  import ctr_pkg::*;
  import ctr_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB writes that set up rings and channels
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic                  pready_i,
    input logic                  pslverr_i,

    // Burst addresses
    input logic                  awvalid_i,
    input logic                  awready_i,
    input logic [  AXI_ID_W-1:0] awid_i,
    input logic [AXI_ADDR_W-1:0] awaddr_i,

    // Completed bursts from the memory
    input logic                           done_valid_i,
    input logic          [  AXI_ID_W-1:0] done_id_i,
    input logic          [AXI_ADDR_W-1:0] done_addr_i,
    input record_words_t                  done_data_i,
    input logic          [           1:0] done_resp_i
);

  // Bursts may already be waiting for AWREADY when a ring stops
  localparam longint unsigned STOP_SLACK = 2;

  typedef struct {
    int unsigned   index;
    record_words_t words;
    record_words_t mask;
  } expected_t;

  // Ring and channel state seen on the bus
  logic            [AXI_ADDR_W-1:0] ring_base       [ NUM_CLIENTS];
  int unsigned                      ring_size_log2  [ NUM_CLIENTS];
  bit                               ring_enabled    [ NUM_CLIENTS];
  bit                               ring_stopped    [ NUM_CLIENTS];
  longint unsigned                  ring_off_cycle  [ NUM_CLIENTS];
  int unsigned                      issued          [ NUM_CLIENTS];
  int unsigned                      owner           [NUM_CHANNELS];
  bit                               channel_enabled [NUM_CHANNELS];
  bit                               seq_known       [NUM_CHANNELS];
  logic            [          31:0] seq_next        [NUM_CHANNELS];
  int unsigned                      starts_pending  [NUM_CHANNELS];

  // Records and counts
  record_words_t                    records         [ NUM_CLIENTS] [$];
  int unsigned                      record_index    [ NUM_CLIENTS] [$];
  int unsigned                      okay_count      [ NUM_CLIENTS];
  int unsigned                      after_stop_count[ NUM_CLIENTS];
  int unsigned                      error_count     [ NUM_CLIENTS];
  int unsigned                      gaps            [ NUM_CLIENTS];

  // Expected values from a case
  expected_t                        expected        [ NUM_CLIENTS] [$];
  int unsigned                      expected_head   [ NUM_CLIENTS];
  int unsigned                      expected_drops  [ NUM_CLIENTS];
  bit                               head_given      [ NUM_CLIENTS];
  bit                               drops_given     [ NUM_CLIENTS];
  bit                               case_loaded;

  longint unsigned                  now;
  longint unsigned                  aw_start;
  bit                               aw_waiting;
  bit                               verbose;
  int unsigned                      passed;
  int unsigned                      failed;

  initial begin
    passed = 0;
    failed = 0;
    now = 0;
    verbose = 1'b0;
    case_loaded = 1'b0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      head_given[c] = 1'b0;
      drops_given[c] = 1'b0;
      okay_count[c] = 0;
      after_stop_count[c] = 0;
      error_count[c] = 0;
      gaps[c] = 0;
    end
  end

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("scoreboard: %s", what);
    end
  endfunction

  // Return every snooped setting to its reset value
  function automatic void reset_state();
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ring_base[c] = '0;
      ring_size_log2[c] = RING_SIZE_LOG2_MIN;
      ring_enabled[c] = 1'b0;
      ring_stopped[c] = 1'b0;
      ring_off_cycle[c] = 0;
      issued[c] = 0;
    end
    for (int n = 0; n < NUM_CHANNELS; n++) begin
      owner[n] = 0;
      channel_enabled[n] = 1'b0;
      seq_known[n] = 1'b0;
      seq_next[n] = '0;
      starts_pending[n] = 0;
    end
    aw_waiting = 1'b0;
  endfunction

  // Follow a completed APB write
  function automatic void snoop_write(input apb_addr_t addr, input apb_data_t data);
    int unsigned page;
    int unsigned offset;
    int unsigned client;
    int unsigned channel;
    page   = int'(addr[15:12]);
    offset = int'(addr[11:0]) & ~3;
    if (page == 0) begin
      if (offset >= 'h100 && offset < 'h140) begin
        client = (offset - 'h100) / 16;
        case (offset % 16)
          0: ring_base[client][31:0] = {data[31:5], 5'b0};
          4: ring_base[client][AXI_ADDR_W-1:32] = data[AXI_ADDR_W-33:0];
          8: ring_size_log2[client] = int'(data[4:0]);
          default: ;
        endcase
      end else if (offset >= 'h200 && offset < 'h200 + 4 * NUM_CHANNELS) begin
        owner[(offset-'h200)/4] = int'(data[1:0]);
      end
    end else if (page <= NUM_CLIENTS) begin
      client = page - 1;
      if (offset == int'(RING_CTRL)) begin
        if (data[0] && (!ring_enabled[client] || ring_stopped[client])) begin
          issued[client] = 0;
          ring_stopped[client] = 1'b0;
          ring_enabled[client] = 1'b1;
        end else if (!data[0] && ring_enabled[client]) begin
          ring_enabled[client]   = 1'b0;
          ring_off_cycle[client] = now;
        end
      end else if (offset >= 'h400 && offset < 'h400 + 'h40 * NUM_CHANNELS && offset % 'h40 == 0) begin
        channel = (offset - 'h400) / 'h40;
        // A restart can come before the last records of the run it stops, so the
        // new run begins at its first record below the old run's next sequence number
        if (data[0] && !channel_enabled[channel]) begin
          if (seq_known[channel]) begin
            starts_pending[channel]++;
          end else begin
            seq_known[channel] = 1'b1;
            seq_next[channel]  = '0;
          end
        end
        channel_enabled[channel] = data[0];
      end
    end
  endfunction

  // Check a burst address against its ring
  function automatic void check_address(input int unsigned client,
                                        input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-1:0] slot;
    logic [AXI_ADDR_W-1:0] want;
    slot = AXI_ADDR_W'(issued[client] % (1 << ring_size_log2[client]));
    want = ring_base[client] + slot * RECORD_BYTES;
    check(addr == want, $sformatf(
          "client %0d burst %0d since enable at %h, ring slot %0d at %h expected",
          client,
          issued[client],
          addr,
          slot,
          want
          ));
    check(
        (ring_enabled[client] && !ring_stopped[client]) ||
              aw_start <= ring_off_cycle[client] + STOP_SLACK,
        $sformatf(
        "client %0d burst at %h issued while its ring is disabled or stopped", client, addr));
    issued[client]++;
  endfunction

  // Check one record that completed with OKAY
  function automatic void take_record(input int unsigned client, input logic [AXI_ADDR_W-1:0] addr,
                                      input record_words_t words);
    record_t record;
    int unsigned channel;
    int unsigned index;
    expected_t want;

    record  = unpack_record(words);
    channel = int'(record.channel);
    index   = int'((addr - ring_base[client]) / AXI_ADDR_W'(RECORD_BYTES));
    records[client].push_back(words);
    record_index[client].push_back(index);
    okay_count[client]++;
    if (verbose) begin
      $display("scoreboard: client %0d slot %0d channel %0d seq %0d lock %0d miss %0d", client,
               index, channel, record.seq, record.lock_state, record.miss_reason);
    end

    // Structure
    check(channel < NUM_CHANNELS && owner[channel] == client, $sformatf(
          "client %0d ring holds a record of channel %0d owned by client %0d",
          client,
          channel,
          channel < NUM_CHANNELS ? owner[channel] : 0
          ));
    check(record.reserved == '0, $sformatf(
          "client %0d record %0d has reserved bits %h", client, index, record.reserved));
    if (channel < NUM_CHANNELS) begin
      if (starts_pending[channel] != 0 && record.seq < seq_next[channel]) begin
        starts_pending[channel]--;
        gaps[client] += int'(record.seq);
      end else if (seq_known[channel]) begin
        check(record.seq >= seq_next[channel], $sformatf(
              "channel %0d seq %0d after seq %0d", channel, record.seq, seq_next[channel] - 1));
        if (record.seq > seq_next[channel]) begin
          gaps[client] += int'(record.seq - seq_next[channel]);
        end
      end
      seq_known[channel] = 1'b1;
      seq_next[channel]  = record.seq + 1;
    end

    // Model comparison
    if (case_loaded) begin
      if (expected[client].size() == 0) begin
        check(1'b0, $sformatf(
              "client %0d record in slot %0d not expected (channel %0d seq %0d)",
              client,
              index,
              channel,
              record.seq
              ));
      end else begin
        want = expected[client].pop_front();
        check(index == want.index, $sformatf(
              "client %0d record in slot %0d, expected slot %0d", client, index, want.index));
        for (int w = 0; w < RECORD_BEATS; w++) begin
          check((words[w] & ~want.mask[w]) == (want.words[w] & ~want.mask[w]), $sformatf(
                "client %0d slot %0d word %0d: %h, expected %h (mask %h)",
                client,
                index,
                w,
                words[w],
                want.words[w],
                want.mask[w]
                ));
        end
      end
    end
  endfunction

  // Bus monitor
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
    end else begin
      now++;

      // Completed register writes
      if (psel_i && penable_i && pready_i && pwrite_i && !pslverr_i) begin
        snoop_write(paddr_i, pwdata_i);
      end

      // Burst addresses
      if (awvalid_i && !aw_waiting) aw_start = now;
      if (awvalid_i && awready_i) begin
        check_address(int'(awid_i), awaddr_i);
        aw_waiting = 1'b0;
      end else begin
        aw_waiting = awvalid_i;
      end

      // Completed bursts
      if (done_valid_i) begin
        if (done_resp_i != 2'b00) begin
          error_count[done_id_i]++;
          ring_stopped[done_id_i]   = 1'b1;
          ring_off_cycle[done_id_i] = now;
          $display("scoreboard: client %0d burst at %h answered with error %b", done_id_i,
                   done_addr_i, done_resp_i);
        end else if (ring_stopped[done_id_i]) begin
          after_stop_count[done_id_i]++;
        end else begin
          take_record(int'(done_id_i), done_addr_i, done_data_i);
        end
      end
    end
  end

  // Read expected.txt of a case
  task automatic load_expected(input string path);
    int file;
    string line;
    string kind;
    int count;
    int unsigned client;
    int unsigned index;
    record_words_t words;
    record_words_t mask;
    // Scan words into an unpacked array and copy them over, because Verilator
    // emits C++ that cannot take the address of a packed slice as a scan target.
    logic [AXI_DATA_W-1:0] fields[RECORD_BEATS];
    expected_t entry;
    int unsigned total;

    mask  = '0;
    total = 0;
    file  = $fopen(path, "r");
    if (file == 0) begin
      check(1'b0, $sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      count = $sscanf(line, "%s", kind);
      if (count != 1) continue;
      if (kind == "REC") begin
        count = $sscanf(
            line,
            "%s %d %d %h %h %h %h",
            kind,
            client,
            index,
            fields[0],
            fields[1],
            fields[2],
            fields[3]
        );
        for (int beat = 0; beat < RECORD_BEATS; beat++) words[beat] = fields[beat];
        if (count == 7 && client < NUM_CLIENTS) begin
          entry.index = index;
          entry.words = words;
          entry.mask  = mask;
          expected[client].push_back(entry);
          total++;
        end else begin
          check(1'b0, $sformatf("bad line in %s: %s", path, line));
        end
      end else if (kind == "MASK") begin
        count = $sscanf(line, "%s %h %h %h %h", kind, fields[0], fields[1], fields[2], fields[3]);
        for (int beat = 0; beat < RECORD_BEATS; beat++) mask[beat] = fields[beat];
        if (count != 5) check(1'b0, $sformatf("bad line in %s: %s", path, line));
      end else if (kind == "HEAD") begin
        count = $sscanf(line, "%s %d %d", kind, client, index);
        if (count == 3 && client < NUM_CLIENTS) begin
          expected_head[client] = index;
          head_given[client] = 1'b1;
        end else begin
          check(1'b0, $sformatf("bad line in %s: %s", path, line));
        end
      end else if (kind == "DROPS") begin
        count = $sscanf(line, "%s %d %d", kind, client, index);
        if (count == 3 && client < NUM_CLIENTS) begin
          expected_drops[client] = index;
          drops_given[client] = 1'b1;
        end else begin
          check(1'b0, $sformatf("bad line in %s: %s", path, line));
        end
      end else if (kind.substr(0, 0) != "#") begin
        check(1'b0, $sformatf("bad line in %s: %s", path, line));
      end
    end
    $fclose(file);
    case_loaded = 1'b1;
    $display("scoreboard: %0d expected records from %s", total, path);
  endtask

  // Compare end-of-case counters read over APB
  function automatic void final_counts(input int unsigned client, input apb_data_t head,
                                       input apb_data_t drops);
    if (head_given[client]) begin
      check(head == expected_head[client], $sformatf(
            "client %0d HEAD %0d, expected %0d", client, head, expected_head[client]));
    end
    if (drops_given[client]) begin
      check(drops == expected_drops[client], $sformatf(
            "client %0d DROP_COUNT %0d, expected %0d", client, drops, expected_drops[client]));
    end
    check(gaps[client] <= drops, $sformatf(
          "client %0d rings miss %0d sequence numbers but count %0d drops",
          client,
          gaps[client],
          drops
          ));
    if (case_loaded) begin
      check(expected[client].size() == 0, $sformatf(
            "client %0d: %0d expected records never written", client, expected[client].size()));
    end
  endfunction

  // Forget records of earlier steps
  function automatic void clear_records();
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      records[c].delete();
      record_index[c].delete();
      okay_count[c] = 0;
      after_stop_count[c] = 0;
      error_count[c] = 0;
      gaps[c] = 0;
    end
  endfunction

endmodule
