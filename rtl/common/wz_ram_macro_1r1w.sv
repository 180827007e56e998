// One-read one-write RAM tiled from the ASAP7 register-file macros.
module wz_ram_macro_1r1w #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 66,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  // TILE SHAPE
  function automatic int unsigned tile_count(input int unsigned tile_depth,
                                             input int unsigned tile_width);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width);
  endfunction

  // Macro areas in square micrometres from the platform LEF outlines
  localparam int unsigned SMALL_COST = tile_count(32, 46) * 102;
  localparam int unsigned MEDIUM_COST = tile_count(64, 64) * 234;
  localparam int unsigned LARGE_COST = tile_count(128, 64) * 281;

  localparam int unsigned TILE_DEPTH =
      (LARGE_COST <= MEDIUM_COST && LARGE_COST <= SMALL_COST) ? 128 :
      (MEDIUM_COST <= SMALL_COST) ? 64 : 32;
  localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;
  localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_W;

  // ADDRESS SPLIT
  logic [FULL_ADDR_W-1:0] rd_addr_full;
  logic [FULL_ADDR_W-1:0] wr_addr_full;
  logic [      ROW_W-1:0] rd_row;
  logic [      ROW_W-1:0] wr_row;
  logic [TILE_ADDR_W-1:0] rd_word;
  logic [TILE_ADDR_W-1:0] wr_word;

  assign rd_addr_full = FULL_ADDR_W'(rd_addr_i);
  assign wr_addr_full = FULL_ADDR_W'(wr_addr_i);
  assign rd_row = rd_addr_full[FULL_ADDR_W-1-:ROW_W];
  assign wr_row = wr_addr_full[FULL_ADDR_W-1-:ROW_W];
  assign rd_word = rd_addr_full[TILE_ADDR_W-1:0];
  assign wr_word = wr_addr_full[TILE_ADDR_W-1:0];

  // TILES
  logic [ROWS-1:0] tile_rd_en;
  logic [ROWS-1:0] tile_wr_en;
  logic [PADDED_W-1:0] wr_data_padded;
  logic [PADDED_W-1:0] row_data[ROWS];

  assign wr_data_padded = PADDED_W'(wr_data_i);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    assign tile_rd_en[r] = rd_en_i && (rd_row == ROW_W'(r));
    assign tile_wr_en[r] = wr_en_i && (wr_row == ROW_W'(r));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (TILE_DEPTH == 128) begin : g_large
        fakeregfile_128x64 u_tile (
            .rclk     (clk_i),
            .ren_in   (tile_rd_en[r]),
            .raddr_in (rd_word),
            .rdata_out(row_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (tile_wr_en[r]),
            .waddr_in (wr_word),
            .wdata_in (wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end else if (TILE_DEPTH == 64) begin : g_medium
        fakeregfile_64x64 u_tile (
            .rclk     (clk_i),
            .ren_in   (tile_rd_en[r]),
            .raddr_in (rd_word),
            .rdata_out(row_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (tile_wr_en[r]),
            .waddr_in (wr_word),
            .wdata_in (wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end else begin : g_small
        fakeregfile_32x46 u_tile (
            .rclk     (clk_i),
            .ren_in   (tile_rd_en[r]),
            .raddr_in (rd_word),
            .rdata_out(row_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (tile_wr_en[r]),
            .waddr_in (wr_word),
            .wdata_in (wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end
    end
  end

  // READ SELECT
  // The row register moves only with a read, so the output holds between
  // reads as the behavioural model does.
  logic [ROW_W-1:0] rd_row_q;

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_row_q <= rd_row;
    end
  end

  assign rd_data_o = row_data[rd_row_q][WIDTH-1:0];

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) $onehot0(tile_rd_en))
  else $error("wz_ram_macro_1r1w: more than one row read");
  assert property (@(posedge clk_i) $onehot0(tile_wr_en))
  else $error("wz_ram_macro_1r1w: more than one row written");
`endif

endmodule
