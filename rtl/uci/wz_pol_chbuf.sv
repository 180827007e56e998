// Ping-pong polar channel buffers with full-width accumulation and a saturating read port.
module wz_pol_chbuf
  import wz_pkg::*;
  import wz_uci_pkg::*;
#(
    parameter int unsigned UPD_LLRS = 2  // accumulations offered per cycle, one lane bank each
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_valid_i,
    input logic alloc_buf_i,
    input logic alloc_shorten_i,  // unwritten positions read +127
    input logic upd_buf_i,
    input logic [UPD_LLRS-1:0] upd_valid_i,
    input logic [UPD_LLRS-1:0][POL_IDX_W-1:0] upd_pos_i,
    input logic [UPD_LLRS-1:0][POL_CH_W-1:0] upd_llr_i,
    output logic upd_ready_o,
    output logic upd_idle_o,
    input logic rd_valid_i,
    input wz_pol_chrd_t rd_i,
    output logic rd_valid_o,
    output wz_pol_chword_t rd_data_o
);

  localparam int unsigned BANKS = UPD_LLRS;
  localparam int unsigned BANK_SEL_W = $clog2(BANKS);
  localparam int unsigned LANES = POL_WORD_LLRS / BANKS;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned SUBWORD_W = $clog2(POL_WORD_LLRS);

  // BANK ROUTING
  // Position p sits in word p / 16, bank p mod BANKS, bank lane (p mod 16) / BANKS
  logic [   BANKS-1:0]                                    bank_room;
  logic [   BANKS-1:0]                                    bank_idle;
  logic [   BANKS-1:0][      UPD_LLRS-1:0]                bank_valid;
  logic [UPD_LLRS-1:0][POL_WORD_IDX_W-1:0]                upd_word;
  logic [UPD_LLRS-1:0][        LANE_W-1:0]                upd_lane;
  logic [   BANKS-1:0][         LANES-1:0][POL_ACC_W-1:0] bank_acc;
  logic [   BANKS-1:0][         LANES-1:0]                bank_written;
  logic                                                   upd_take;

  assign upd_ready_o = &bank_room;
  assign upd_take = upd_ready_o && (upd_valid_i != '0);
  assign upd_idle_o = &bank_idle;

  always_comb begin
    for (int unsigned e = 0; e < UPD_LLRS; e++) begin
      upd_word[e] = upd_pos_i[e][POL_IDX_W-1:SUBWORD_W];
      upd_lane[e] = upd_pos_i[e][SUBWORD_W-1:BANK_SEL_W];
      for (int unsigned b = 0; b < BANKS; b++) begin
        bank_valid[b][e] = upd_take && upd_valid_i[e] && (upd_pos_i[e][BANK_SEL_W-1:0] == BANK_SEL_W'(b));
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    wz_pol_chbuf_bank #(
        .IN_LLRS(UPD_LLRS),
        .LANES  (LANES)
    ) u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .alloc_valid_i(alloc_valid_i),
        .alloc_buf_i  (alloc_buf_i),
        .fill_buf_i   (upd_buf_i),
        .in_valid_i   (bank_valid[b]),
        .in_word_i    (upd_word),
        .in_lane_i    (upd_lane),
        .in_llr_i     (upd_llr_i),
        .room_o       (bank_room[b]),
        .idle_o       (bank_idle[b]),
        .rd_valid_i   (rd_valid_i),
        .rd_buf_i     (rd_i.buf_idx),
        .rd_word_i    (rd_i.word),
        .rd_acc_o     (bank_acc[b]),
        .rd_written_o (bank_written[b])
    );
  end

  // SHORTENING DEFAULT
  logic [POL_BUFS-1:0] shorten_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shorten_q <= '0;
    end else if (alloc_valid_i) begin
      shorten_q[alloc_buf_i] <= alloc_shorten_i;
    end
  end

  // READ PORT
  // The sum is saturated once here, so the result does not depend on the
  // order in which the repetitions arrived.
  logic           rd_pending_q;
  logic           rd_buf_q;
  wz_pol_chword_t rd_word;

  function automatic logic [POL_LLR_W-1:0] saturate(input logic [POL_ACC_W-1:0] acc);
    if ($signed(acc) > $signed(POL_ACC_W'(POL_LLR_MAX))) begin
      return POL_LLR_W'(POL_LLR_MAX);
    end else if ($signed(acc) < -$signed(POL_ACC_W'(POL_LLR_MAX))) begin
      return POL_LLR_W'(-POL_LLR_MAX);
    end
    return POL_LLR_W'(acc);
  endfunction

  always_comb begin
    for (int unsigned p = 0; p < POL_WORD_LLRS; p++) begin
      if (bank_written[p%BANKS][p/BANKS]) begin
        rd_word[p] = saturate(bank_acc[p%BANKS][p/BANKS]);
      end else if (shorten_q[rd_buf_q]) begin
        rd_word[p] = POL_LLR_W'(POL_LLR_MAX);
      end else begin
        rd_word[p] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q <= 1'b0;
      rd_valid_o   <= 1'b0;
    end else begin
      rd_pending_q <= rd_valid_i;
      rd_valid_o   <= rd_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rd_buf_q <= rd_i.buf_idx;
    end
    if (rd_pending_q) begin
      rd_data_o <= rd_word;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_i != '0 && !upd_ready_o |=>
                   upd_valid_i == $past(
      upd_valid_i
  ) && upd_pos_i == $past(
      upd_pos_i
  ) && upd_llr_i == $past(
      upd_llr_i
  ))
  else $error("wz_pol_chbuf: update changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_i != '0 |-> !alloc_valid_i)
  else $error("wz_pol_chbuf: update in the cycle of an allocation");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (upd_valid_i != '0 || !upd_idle_o) |->
                   !(rd_valid_i && rd_i.buf_idx == upd_buf_i))
  else $error("wz_pol_chbuf: decoder read of the buffer being filled");
`endif

endmodule
