// One soft buffer: a RAM per 32-lane bank with a valid bit per bank word.
module wz_sb_buf
  import wz_pkg::*;
#(
    parameter int unsigned BANKS = MAX_BANKS
) (
    input logic clk_i,
    // Assertions also use the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic clear_i,

    input logic                     wr_valid_i,
    input wz_sb_addr_t              wr_addr_i,
    input logic        [BANK_W-1:0] wr_data_i,
    input logic                     wr_touch_i,  // write from rate recovery

    input  logic [BANKS-1:0]             rd_en_i,
    input  logic [COL_W-1:0]             rd_col_i,
    output logic [BANKS-1:0][BANK_W-1:0] rd_data_o, // one cycle after rd_en_i

    output logic [SB_COLS-1:0] touched_o,
    output logic [SB_COLS-1:0] has_data_o
);

  localparam int unsigned RAM_ADDR_W = $clog2(SB_COLS);

  // BANK RAMS
  logic [BANKS-1:0][BANK_W-1:0] ram_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_write;

    assign bank_write = wr_valid_i && (wr_addr_i.bank == BANK_IDX_W'(bank));

    wz_ram_1r1w #(
        .WIDTH(BANK_W),
        .DEPTH(SB_COLS)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i[bank]),
        .rd_addr_i(RAM_ADDR_W'(rd_col_i)),
        .rd_data_o(ram_data[bank]),
        .wr_en_i  (bank_write),
        .wr_addr_i(RAM_ADDR_W'(wr_addr_i.col)),
        .wr_data_i(wr_data_i)
    );
  end

  // VALID BITS
  // A read takes the valid bit of the cycle it is issued, as the RAM returns
  // the word of that cycle, so a word written in the same cycle reads as before.
  logic [SB_COLS-1:0][BANKS-1:0] valid_q;
  logic [SB_COLS-1:0] touched_q;
  logic [BANKS-1:0] rd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      touched_q <= '0;
    end else if (clear_i) begin
      valid_q   <= '0;
      touched_q <= '0;
    end else if (wr_valid_i) begin
      valid_q[wr_addr_i.col][wr_addr_i.bank] <= 1'b1;
      if (wr_touch_i) begin
        touched_q[wr_addr_i.col] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (rd_en_i[bank]) begin
          rd_valid_q[bank] <= valid_q[rd_col_i][bank];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      rd_data_o[bank] = rd_valid_q[bank] ? ram_data[bank] : '0;
    end
    for (int unsigned col = 0; col < SB_COLS; col++) begin
      has_data_o[col] = |valid_q[col];
    end
  end

  assign touched_o = touched_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !wr_valid_i)
  else $error("wz_sb_buf: write in the cycle the buffer is cleared");
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> valid_q == '0)
  else $error("wz_sb_buf: valid bits left after clear");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid_i |-> wr_addr_i.col < COL_W'(SB_COLS) &&
                   wr_addr_i.bank < BANK_IDX_W'(BANKS))
  else $error("wz_sb_buf: write outside the buffer");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_en_i != '0 |-> rd_col_i < COL_W'(SB_COLS))
  else $error("wz_sb_buf: read outside the buffer");
`endif

endmodule
