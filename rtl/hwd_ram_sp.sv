// ============================================================================
// hwd_ram_sp.sv  Single-port RAM tiled from fakeram7 macros
// ============================================================================

module hwd_ram_sp #(
    parameter int DEPTH  = 2048,
    parameter int WIDTH  = 72,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------
  // The macro with the fewest tiled bits wins, then the one with fewer tiles.
  localparam int NUM_KINDS = 6;
  localparam int KIND_2048X39 = 0;
  localparam int KIND_256X34 = 1;
  localparam int KIND_256X32 = 2;
  localparam int KIND_128X64 = 3;
  localparam int KIND_64X256 = 4;
  localparam int KIND_256X256 = 5;

  localparam int KIND_DEPTH[NUM_KINDS] = '{2048, 256, 256, 128, 64, 256};
  localparam int KIND_WIDTH[NUM_KINDS] = '{39, 34, 32, 64, 256, 256};

  function automatic int tiles(input int macro_depth, input int macro_width);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width);
  endfunction

  function automatic int best_kind();
    int best;
    int best_tiles;
    int best_bits;
    int count;
    best       = 0;
    best_tiles = tiles(KIND_DEPTH[0], KIND_WIDTH[0]);
    best_bits  = best_tiles * KIND_DEPTH[0] * KIND_WIDTH[0];
    for (int kind = 1; kind < NUM_KINDS; kind++) begin
      count = tiles(KIND_DEPTH[kind], KIND_WIDTH[kind]);
      if (count * KIND_DEPTH[kind] * KIND_WIDTH[kind] < best_bits ||
          (count * KIND_DEPTH[kind] * KIND_WIDTH[kind] == best_bits && count < best_tiles)) begin
        best       = kind;
        best_tiles = count;
        best_bits  = count * KIND_DEPTH[kind] * KIND_WIDTH[kind];
      end
    end
    return best;
  endfunction

  localparam int KIND = best_kind();
  localparam int MACRO_DEPTH = KIND_DEPTH[KIND];
  localparam int MACRO_WIDTH = KIND_WIDTH[KIND];
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = ROWS > 1 ? ADDR_W - MACRO_ADDR_W : 1;
  localparam int LOW_W = ADDR_W < MACRO_ADDR_W ? ADDR_W : MACRO_ADDR_W;
  localparam logic [ADDR_W:0] DEPTH_LIMIT = DEPTH[ADDR_W:0];
  localparam int PAD_W = COLS * MACRO_WIDTH;
  localparam int ROW_SLOTS = 1 << ROW_W;

  // --------------------------------------------------------------------------
  // Row select
  // --------------------------------------------------------------------------
  logic [MACRO_ADDR_W-1:0]            macro_addr;
  logic [       ROW_W-1:0]            row;
  logic [       ROW_W-1:0]            row_r;
  logic [       PAD_W-1:0]            wdata_pad;
  logic [   ROW_SLOTS-1:0][PAD_W-1:0] rdata_row;

  always_comb begin
    macro_addr            = '0;
    macro_addr[LOW_W-1:0] = i_addr[LOW_W-1:0];
    wdata_pad             = '0;
    wdata_pad[WIDTH-1:0]  = i_wdata;
  end

  if (ROWS > 1) begin : g_rows
    assign row = i_addr[ADDR_W-1:MACRO_ADDR_W];

    // Read data follows the row of the last read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) row_r <= row;
    end
  end else begin : g_one_row
    assign row   = '0;
    assign row_r = '0;
  end

  assign o_rdata = rdata_row[row_r][WIDTH-1:0];

  // Row slots past the last row read as zero
  for (genvar slot = ROWS; slot < ROW_SLOTS; slot++) begin : g_empty_row
    assign rdata_row[slot] = '0;
  end

  // --------------------------------------------------------------------------
  // Macro tiles
  // --------------------------------------------------------------------------
  for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
    localparam logic [ROW_W-1:0] ROW_ID = row_index;

    logic select;

    assign select = i_en && row == ROW_ID;

    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic [MACRO_WIDTH-1:0] wd;
      logic [MACRO_WIDTH-1:0] rd;

      assign wd = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
      assign rdata_row[row_index][col*MACRO_WIDTH+:MACRO_WIDTH] = rd;

      if (KIND == KIND_2048X39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .rd_out (rd),
            .addr_in(macro_addr),
            .we_in  (i_we),
            .wd_in  (wd),
            .clk    (i_clk),
            .ce_in  (select)
        );
      end else if (KIND == KIND_256X34) begin : g_256x34
        fakeram7_256x34 u_macro (
            .rd_out (rd),
            .addr_in(macro_addr),
            .we_in  (i_we),
            .wd_in  (wd),
            .clk    (i_clk),
            .ce_in  (select)
        );
      end else if (KIND == KIND_256X32) begin : g_256x32
        fakeram7_256x32 u_macro (
            .rd_out (rd),
            .addr_in(macro_addr),
            .we_in  (i_we),
            .wd_in  (wd),
            .clk    (i_clk),
            .ce_in  (select)
        );
      end else if (KIND == KIND_128X64) begin : g_128x64
        fakeram7_128x64 u_macro (
            .rd_out (rd),
            .addr_in(macro_addr),
            .we_in  (i_we),
            .wd_in  (wd),
            .clk    (i_clk),
            .ce_in  (select)
        );
      end else if (KIND == KIND_64X256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .rd_out (rd),
            .addr_in(macro_addr),
            .we_in  (i_we),
            .wd_in  (wd),
            .clk    (i_clk),
            .ce_in  (select)
        );
      end else if (KIND == KIND_256X256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .rd_out (rd),
            .addr_in(macro_addr),
            .we_in  (i_we),
            .wd_in  (wd),
            .clk    (i_clk),
            .ce_in  (select)
        );
      end else begin : g_no_macro
        $error("hwd_ram_sp: no macro kind %0d", KIND);
      end
    end
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_en) assert (!$isunknown({i_we, i_addr}));
  end

  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> {1'b0, i_addr} < DEPTH_LIMIT);
`endif

endmodule
