// Read-add-write pipeline that merges LLR words into soft-buffer bank words.
module wz_rr_rmw
  import wz_pkg::*;
(
    input logic clk_i,
    // Assertions also use the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                                    in_valid_i,
    input wz_sb_addr_t                             in_addr_i,
    input logic        [BANK_LANES-1:0][LLR_W-1:0] in_llr_i,
    input logic        [BANK_LANES-1:0]            in_mask_i,

    output logic                     sb_rd_valid_o,
    output wz_sb_addr_t              sb_rd_addr_o,
    input  logic        [BANK_W-1:0] sb_rd_data_i,
    output logic                     sb_wr_valid_o,
    output wz_sb_addr_t              sb_wr_addr_o,
    output logic        [BANK_W-1:0] sb_wr_data_o,

    output logic busy_o
);

  typedef logic [BANK_LANES-1:0][LLR_W-1:0] word_t;

  localparam logic signed [LLR_W:0] SOFT_MAX = 127;
  localparam logic signed [LLR_W:0] SOFT_MIN = -127;

  // READ ISSUE AND WAIT
  // Stage 0 issues the read and stage SB_RD_LAT merges the returned word.
  logic        [SB_RD_LAT:0]                 stage_valid_q;
  wz_sb_addr_t [SB_RD_LAT:0]                 stage_addr_q;
  word_t       [SB_RD_LAT:0]                 stage_llr_q;
  logic        [SB_RD_LAT:0][BANK_LANES-1:0] stage_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[SB_RD_LAT-1:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_addr_q <= {stage_addr_q[SB_RD_LAT-1:0], in_addr_i};
    stage_llr_q  <= {stage_llr_q[SB_RD_LAT-1:0], in_llr_i};
    stage_mask_q <= {stage_mask_q[SB_RD_LAT-1:0], in_mask_i};
  end

  assign sb_rd_valid_o = stage_valid_q[0];
  assign sb_rd_addr_o  = stage_addr_q[0];

  // FORWARDING
  // A word is written SB_RD_LAT + 1 cycles after its read, so the write in
  // flight and the SB_RD_LAT writes before it can be newer than the RAM data.
  // The newest matching write wins.
  logic                         write_valid_q;
  wz_sb_addr_t                  write_addr_q;
  word_t                        write_data_q;
  logic        [ SB_RD_LAT-1:0] past_valid_q;
  wz_sb_addr_t [ SB_RD_LAT-1:0] past_addr_q;
  word_t       [ SB_RD_LAT-1:0] past_data_q;
  wz_sb_addr_t                  merge_addr;
  word_t                        merge_llr;
  logic        [BANK_LANES-1:0] merge_mask;
  word_t                        base;
  logic                         found;

  assign merge_addr = stage_addr_q[SB_RD_LAT];
  assign merge_llr  = stage_llr_q[SB_RD_LAT];
  assign merge_mask = stage_mask_q[SB_RD_LAT];

  always_comb begin
    base  = word_t'(sb_rd_data_i);
    found = write_valid_q && write_addr_q == merge_addr;
    if (found) begin
      base = write_data_q;
    end
    for (int unsigned age = 0; age < SB_RD_LAT; age++) begin
      if (!found && past_valid_q[age] && past_addr_q[age] == merge_addr) begin
        base  = past_data_q[age];
        found = 1'b1;
      end
    end
  end

  // SATURATING ADD
  word_t merged;

  always_comb begin
    for (int unsigned lane = 0; lane < BANK_LANES; lane++) begin
      logic signed [LLR_W:0] sum;
      sum = $signed({base[lane][LLR_W-1], base[lane]}) +
          $signed({merge_llr[lane][LLR_W-1], merge_llr[lane]});
      if (!merge_mask[lane]) begin
        merged[lane] = base[lane];
      end else if (sum > SOFT_MAX) begin
        merged[lane] = SOFT_MAX[LLR_W-1:0];
      end else if (sum < SOFT_MIN) begin
        merged[lane] = SOFT_MIN[LLR_W-1:0];
      end else begin
        merged[lane] = sum[LLR_W-1:0];
      end
    end
  end

  // WRITE AND HISTORY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      past_valid_q  <= '0;
    end else begin
      write_valid_q <= stage_valid_q[SB_RD_LAT];
      past_valid_q  <= {past_valid_q[SB_RD_LAT-2:0], write_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    write_addr_q <= merge_addr;
    write_data_q <= merged;
    past_addr_q  <= {past_addr_q[SB_RD_LAT-2:0], write_addr_q};
    past_data_q  <= {past_data_q[SB_RD_LAT-2:0], write_data_q};
  end

  assign sb_wr_valid_o = write_valid_q;
  assign sb_wr_addr_o  = write_addr_q;
  assign sb_wr_data_o  = write_data_q;
  assign busy_o        = (stage_valid_q != '0) || write_valid_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_mask_i != '0)
  else $error("wz_rr_rmw: empty word entered the pipeline");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i |-> in_addr_i.col < COL_W'(SB_COLS) &&
                   in_addr_i.bank < BANK_IDX_W'(MAX_BANKS))
  else $error("wz_rr_rmw: bank word outside the soft buffer");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sb_rd_valid_o |-> ##(SB_RD_LAT + 1)
                   sb_wr_valid_o && sb_wr_addr_o == $past(
      sb_rd_addr_o, SB_RD_LAT + 1
  ))
  else $error("wz_rr_rmw: read without its write");
`endif

endmodule
