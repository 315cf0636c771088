// One-read one-write RAM wrapper

module ctr_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 512
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // Map arrays over 4,096 bits to macros where the synthesis flow defines
  // CTR_RAM_MACROS. Simulation, lint and the whole-design read keep the array.
`ifdef CTR_RAM_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = WIDTH * DEPTH > FLOP_MAX_BITS;

  // Macro shapes, with footprints as the LEF outline plus a 2 um halo (um^2)
  localparam int unsigned KINDS = 3;
  localparam int unsigned KIND_DEPTH[KINDS] = '{128, 64, 32};
  localparam int unsigned KIND_WIDTH[KINDS] = '{64, 64, 46};
  localparam int unsigned KIND_FOOTPRINT[KINDS] = '{465, 396, 210};

  // Count the words that share one macro word, a power of two
  function automatic int unsigned fold_of(int unsigned kind);
    int unsigned fold = 1;
    for (int unsigned lanes = 2; lanes * WIDTH <= KIND_WIDTH[kind]; lanes = 2 * lanes) begin
      fold = lanes;
    end
    return fold;
  endfunction

  // Pick the shape whose tiling has the smallest footprint
  function automatic int unsigned pick_kind();
    int unsigned best = 0;
    int unsigned best_cost = '1;
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      int unsigned words = KIND_DEPTH[kind] * fold_of(kind);
      int unsigned columns = (WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind];
      int unsigned rows = (DEPTH + words - 1) / words;
      if (columns * rows * KIND_FOOTPRINT[kind] < best_cost) begin
        best = kind;
        best_cost = columns * rows * KIND_FOOTPRINT[kind];
      end
    end
    return best;
  endfunction
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
`ifdef CTR_RAM_MACROS
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned KIND = pick_kind();
    localparam int unsigned TILE_DEPTH = KIND_DEPTH[KIND];
    localparam int unsigned TILE_WIDTH = KIND_WIDTH[KIND];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned FOLD = fold_of(KIND);
    localparam int unsigned FOLD_W = $clog2(FOLD);
    localparam int unsigned LANE_W = FOLD > 1 ? FOLD_W : 1;
    localparam int unsigned LANE_BITS = TILE_WIDTH / FOLD;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH * FOLD - 1) / (TILE_DEPTH * FOLD);
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

    logic [     ADDR_W-1:0] word_waddr;
    logic [     ADDR_W-1:0] word_raddr;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [      ROW_W-1:0] write_row;
    logic [      ROW_W-1:0] read_row;
    logic [     LANE_W-1:0] write_lane;
    logic [     LANE_W-1:0] read_lane;
    logic [   PADDED_W-1:0] wdata_padded;
    logic [   PADDED_W-1:0] wmask;
    logic [   PADDED_W-1:0] row_rdata       [2**ROW_W];
    logic                   read_q;
    logic [      ROW_W-1:0] read_row_q;
    logic [     LANE_W-1:0] read_lane_q;
    logic [   PADDED_W-1:0] read_macro_word;
    logic [      WIDTH-1:0] read_word;
    logic [      WIDTH-1:0] hold_q;

    // Split the addresses into macro word and lane
    assign word_waddr = waddr_i >> FOLD_W;
    assign word_raddr = raddr_i >> FOLD_W;
    assign tile_waddr = TILE_ADDR_W'(word_waddr);
    assign tile_raddr = TILE_ADDR_W'(word_raddr);

    // Place narrow words side by side, written through the mask
    if (FOLD > 1) begin : g_lanes
      assign write_lane = waddr_i[FOLD_W-1:0];
      assign read_lane  = raddr_i[FOLD_W-1:0];

      for (genvar l = 0; l < FOLD; l++) begin : g_lane
        assign wdata_padded[l*LANE_BITS+:LANE_BITS] = LANE_BITS'(wdata_i);
        assign wmask[l*LANE_BITS+:LANE_BITS] = {LANE_BITS{write_lane == LANE_W'(l)}};
      end

      if (FOLD * LANE_BITS < PADDED_W) begin : g_spare
        assign wdata_padded[PADDED_W-1:FOLD*LANE_BITS] = '0;
        assign wmask[PADDED_W-1:FOLD*LANE_BITS] = '0;
      end
    end else begin : g_whole
      assign write_lane   = '0;
      assign read_lane    = '0;
      assign wdata_padded = PADDED_W'(wdata_i);
      assign wmask        = '1;
    end

    // Decode the tile row
    if (ROWS > 1) begin : g_rows
      assign write_row = ROW_W'(word_waddr >> TILE_ADDR_W);
      assign read_row  = ROW_W'(word_raddr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // Tile the macros
    // A read of the word written in the same cycle must return the old word,
    // as the array does, so the macro must read before it writes.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write_select;
      logic read_select;
      assign write_select = we_i && (write_row == ROW_W'(r));
      assign read_select  = re_i && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_select),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wmask[c*TILE_WIDTH+:TILE_WIDTH]),
              .rclk     (clk_i),
              .ren_in   (read_select),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_select),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wmask[c*TILE_WIDTH+:TILE_WIDTH]),
              .rclk     (clk_i),
              .ren_in   (read_select),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_select),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wmask[c*TILE_WIDTH+:TILE_WIDTH]),
              .rclk     (clk_i),
              .ren_in   (read_select),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Tie off row codes past the last row
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_unused_row
      assign row_rdata[r] = '0;
    end

    // Track the row and lane of the last read
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (re_i) begin
        read_row_q  <= read_row;
        read_lane_q <= read_lane;
      end
    end

    assign read_macro_word = row_rdata[read_row_q];

    // Select the lane of the last read
    if (FOLD > 1) begin : g_read_lanes
      logic [LANE_BITS-1:0] lane_words[FOLD];
      for (genvar l = 0; l < FOLD; l++) begin : g_lane
        assign lane_words[l] = read_macro_word[l*LANE_BITS+:LANE_BITS];
      end
      assign read_word = WIDTH'(lane_words[read_lane_q]);
    end else begin : g_read_whole
      assign read_word = read_macro_word[WIDTH-1:0];
    end

    // Hold the last read word in flops, because the macro output is not
    // guaranteed to hold while no read is issued.
    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= read_word;
      end
    end

    assign rdata_o = read_q ? read_word : hold_q;
`endif
  end else begin : g_array
    localparam int unsigned ROWS = 2 ** $clog2(DEPTH);

    // Give the array a row for every address code, so that no read can pass
    // its end. Rows past DEPTH are never written and read as zero, so
    // synthesis drops them.
    logic [WIDTH-1:0] mem_q[ROWS];
    logic [WIDTH-1:0] rdata_q;

    // A read of the address written in the same cycle returns the old word,
    // because the read samples the array before the write edge lands.
    always_ff @(posedge clk_i) begin
      if (we_i && 32'(waddr_i) < DEPTH) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= (32'(raddr_i) < DEPTH) ? mem_q[raddr_i] : '0;
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // Check addresses
  always_ff @(posedge clk_i) begin
    if (we_i && 32'(waddr_i) >= DEPTH) begin
      $error("%m: write address %0d past depth %0d", waddr_i, DEPTH);
    end
    if (re_i && 32'(raddr_i) >= DEPTH) begin
      $error("%m: read address %0d past depth %0d", raddr_i, DEPTH);
    end
  end
`endif

endmodule
