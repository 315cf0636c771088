// Single-port RAM wrapper

module ctr_ram_sp #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 1024
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // Map arrays over 4,096 bits to macros where the synthesis flow defines
  // CTR_RAM_MACROS. Simulation, lint and the whole-design read keep the array.
`ifdef CTR_RAM_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = WIDTH * DEPTH > FLOP_MAX_BITS;

  // Macro shapes, with footprints as the LEF outline plus a 2 um halo (um^2)
  localparam int unsigned KINDS = 4;
  localparam int unsigned KIND_DEPTH[KINDS] = '{2048, 256, 128, 256};
  localparam int unsigned KIND_WIDTH[KINDS] = '{39, 64, 64, 32};
  localparam int unsigned KIND_FOOTPRINT[KINDS] = '{4151, 953, 530, 569};

  // Pick the shape whose tiling has the smallest footprint
  function automatic int unsigned pick_kind();
    int unsigned best = 0;
    int unsigned best_cost = '1;
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      int unsigned columns = (WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind];
      int unsigned rows = (DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind];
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
    localparam int unsigned KIND = pick_kind();
    localparam int unsigned TILE_DEPTH = KIND_DEPTH[KIND];
    localparam int unsigned TILE_WIDTH = KIND_WIDTH[KIND];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row;
    logic [   PADDED_W-1:0] wdata_padded;
    logic [   PADDED_W-1:0] row_rdata    [2**ROW_W];
    logic                   read_q;
    logic [      ROW_W-1:0] read_row_q;
    logic [      WIDTH-1:0] read_word;
    logic [      WIDTH-1:0] hold_q;

    // Split the address
    assign tile_addr    = TILE_ADDR_W'(addr_i);
    assign wdata_padded = PADDED_W'(wdata_i);

    // Decode the tile row
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr_i[$clog2(DEPTH)-1:TILE_ADDR_W]);
    end else begin : g_one_row
      assign row = '0;
    end

    // Tile the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;
      assign select = en_i && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 1) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 2) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Tie off row codes past the last row
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_unused_row
      assign row_rdata[r] = '0;
    end

    // Track the row of the last read
    always_ff @(posedge clk_i) begin
      read_q <= en_i && !we_i;
      if (en_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign read_word = row_rdata[read_row_q][WIDTH-1:0];

    // Hold the last read word in flops, because the macro output is not
    // guaranteed to hold through writes and idle cycles.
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

    // Read or write one word
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          if (32'(addr_i) < DEPTH) begin
            mem_q[addr_i] <= wdata_i;
          end
        end else begin
          rdata_q <= (32'(addr_i) < DEPTH) ? mem_q[addr_i] : '0;
        end
      end
    end

    // A write leaves the last read word on rdata_o, so read data is defined in every cycle
    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // Check addresses
  always_ff @(posedge clk_i) begin
    if (en_i && 32'(addr_i) >= DEPTH) begin
      $error("%m: address %0d past depth %0d", addr_i, DEPTH);
    end
  end
`endif

endmodule
