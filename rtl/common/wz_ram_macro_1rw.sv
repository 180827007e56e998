// Single-port RAM tiled from the ASAP7 one-port SRAM macros.
module wz_ram_macro_1rw #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // TILE SHAPE
  function automatic int unsigned tile_count(input int unsigned tile_depth,
                                             input int unsigned tile_width);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width);
  endfunction

  // Macro areas in square micrometres from the platform LEF outlines
  localparam int unsigned NARROW_COST = tile_count(256, 32) * 351;
  localparam int unsigned MEDIUM_COST = tile_count(128, 64) * 361;
  localparam int unsigned WIDE_COST = tile_count(64, 256) * 1556;

  localparam int unsigned TILE_WIDTH =
      (WIDE_COST < MEDIUM_COST && WIDE_COST < NARROW_COST) ? 256 :
      (MEDIUM_COST < NARROW_COST) ? 64 : 32;
  localparam int unsigned TILE_DEPTH = (TILE_WIDTH == 256) ? 64 : (TILE_WIDTH == 64) ? 128 : 256;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;
  localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_W;

  // ADDRESS SPLIT
  logic [FULL_ADDR_W-1:0] addr_full;
  logic [      ROW_W-1:0] row;
  logic [TILE_ADDR_W-1:0] word;

  assign addr_full = FULL_ADDR_W'(addr_i);
  assign row = addr_full[FULL_ADDR_W-1-:ROW_W];
  assign word = addr_full[TILE_ADDR_W-1:0];

  // TILES
  logic [ROWS-1:0] tile_en;
  logic [PADDED_W-1:0] wr_data_padded;
  logic [PADDED_W-1:0] row_data[ROWS];

  assign wr_data_padded = PADDED_W'(wr_data_i);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    assign tile_en[r] = en_i && (row == ROW_W'(r));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (TILE_WIDTH == 256) begin : g_wide
        fakeram7_64x256 u_tile (
            .clk    (clk_i),
            .ce_in  (tile_en[r]),
            .we_in  (we_i),
            .addr_in(word),
            .wd_in  (wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE_WIDTH == 64) begin : g_medium
        fakeram7_128x64 u_tile (
            .clk    (clk_i),
            .ce_in  (tile_en[r]),
            .we_in  (we_i),
            .addr_in(word),
            .wd_in  (wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_narrow
        fakeram7_256x32 u_tile (
            .clk    (clk_i),
            .ce_in  (tile_en[r]),
            .we_in  (we_i),
            .addr_in(word),
            .wd_in  (wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  // READ SELECT
  // The row register moves only with a read, so the output holds across
  // writes and idle cycles as the behavioural model does.
  logic [ROW_W-1:0] row_q;

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      row_q <= row;
    end
  end

  assign rd_data_o = row_data[row_q][WIDTH-1:0];

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) $onehot0(tile_en))
  else $error("wz_ram_macro_1rw: more than one row enabled");
`endif

endmodule
