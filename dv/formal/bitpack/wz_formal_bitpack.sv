// Tracked-bit harness around wz_bitpack.
module wz_formal_bitpack #(
    parameter  int unsigned IN_W       = 4,
    parameter  int unsigned OUT_W      = 2,
    parameter  int unsigned MSG_W      = 5,                  // bit count of one message
    localparam int unsigned IN_CNT_W   = $clog2(IN_W + 1),
    localparam int unsigned OUT_CNT_W  = $clog2(OUT_W + 1),
    localparam int unsigned OFFSET_W   = $clog2(IN_W),
    localparam int unsigned WORD_BIT_W = $clog2(OUT_W)
) (
    input logic                clk_i,
    // verilator lint_off SYNCASYNCNET
    // The properties sample the reset in their disable condition.
    input logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic                in_valid_i,
    input logic [    IN_W-1:0] in_data_i,
    input logic [IN_CNT_W-1:0] in_count_i,
    input logic                in_last_i,
    input logic                out_ready_i,
    input logic                tag_i,        // tracks one bit of this chunk
    input logic [OFFSET_W-1:0] tag_offset_i
);

  localparam int unsigned BUF_W = 2 * OUT_W + IN_W - 1;
  localparam int unsigned POS_W = MSG_W + 1;
  localparam int unsigned MSG_LIMIT = 2 ** MSG_W - 1;

  typedef logic [POS_W-1:0] pos_t;

  // RESET
  logic rst_n;

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assign rst_n = rst_ni && init_q;
`else
  assign rst_n = rst_ni;
`endif

  // LEGAL CHUNKS
  // Chunk sizes are folded into 1 to IN_W, and a message is closed before its
  // bit count can pass MSG_LIMIT so that the position counters never wrap. A
  // chunk that was not taken is offered again unchanged.
  logic                in_ready;
  logic                in_valid;
  logic [    IN_W-1:0] in_data;
  logic [IN_CNT_W-1:0] in_count;
  logic                in_last;
  logic [IN_CNT_W-1:0] offer_count;
  logic                offer_last;
  logic                stall_q;
  logic [    IN_W-1:0] stall_data_q;
  logic [IN_CNT_W-1:0] stall_count_q;
  logic                stall_last_q;
  pos_t                in_bits_q;
  pos_t                out_bits_q;

  assign offer_count = (in_count_i == '0 || in_count_i > IN_CNT_W'(IN_W)) ? IN_CNT_W'(1) : in_count_i;
  assign offer_last = in_last_i || (in_bits_q + pos_t'(offer_count) > pos_t'(MSG_LIMIT - IN_W));
  assign in_valid = in_valid_i || stall_q;
  assign in_data = stall_q ? stall_data_q : in_data_i;
  assign in_count = stall_q ? stall_count_q : offer_count;
  assign in_last = stall_q ? stall_last_q : offer_last;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stall_q       <= 1'b0;
      stall_data_q  <= '0;
      stall_count_q <= '0;
      stall_last_q  <= 1'b0;
    end else begin
      stall_q       <= in_valid && !in_ready;
      stall_data_q  <= in_data;
      stall_count_q <= in_count;
      stall_last_q  <= in_last;
    end
  end

  // DUT
  logic                 out_valid;
  logic [    OUT_W-1:0] out_data;
  logic [OUT_CNT_W-1:0] out_count;
  logic                 out_last;

  wz_bitpack #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_bitpack (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .in_count_i (in_count),
      .in_last_i  (in_last),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .out_count_o(out_count),
      .out_last_o (out_last)
  );

  // BIT COUNTS AND TRACKED BIT
  logic push;
  logic pop;
  logic tag_push;
  logic tracked_q;
  logic tracked_bit_q;
  pos_t tracked_pos_q;
  pos_t out_end;
  logic tracked_out;
  logic tracked_match;
  logic closed_q;  // last chunk taken, last word not yet out
  logic word_held;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready_i;
  assign tag_push = push && tag_i && !tracked_q && IN_CNT_W'(tag_offset_i) < in_count;
  assign out_end = out_bits_q + pos_t'(out_count);
  assign tracked_out = pop && tracked_q && tracked_pos_q < out_end;
  assign word_held = in_bits_q - out_bits_q >= pos_t'(OUT_W);
  assign tracked_match = out_data[WORD_BIT_W'(tracked_pos_q-out_bits_q)] == tracked_bit_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_bits_q     <= '0;
      out_bits_q    <= '0;
      tracked_q     <= 1'b0;
      tracked_bit_q <= 1'b0;
      tracked_pos_q <= '0;
      closed_q      <= 1'b0;
    end else begin
      if (push && in_last) begin
        closed_q <= 1'b1;
      end else if (pop && out_last) begin
        closed_q <= 1'b0;
      end
      if (pop && out_last) begin
        in_bits_q  <= '0;
        out_bits_q <= '0;
      end else begin
        if (push) in_bits_q <= in_bits_q + pos_t'(in_count);
        if (pop) out_bits_q <= out_end;
      end
      if (tag_push) begin
        tracked_q     <= 1'b1;
        tracked_bit_q <= in_data[tag_offset_i];
        tracked_pos_q <= in_bits_q + pos_t'(tag_offset_i);
      end else if (tracked_out) begin
        tracked_q <= 1'b0;
      end
    end
  end

  // PROPERTIES
  assert property (@(posedge clk_i) disable iff (!rst_n) !tracked_out || tracked_match);
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !tracked_q || (tracked_pos_q >= out_bits_q && tracked_pos_q < in_bits_q));
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   out_bits_q <= in_bits_q && in_bits_q - out_bits_q <= pos_t'(BUF_W));
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !(pop && out_last) || (out_end == in_bits_q && !(tracked_q && !tracked_out)));
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !out_valid || (out_count != '0 && (out_last || out_count == OUT_CNT_W'(OUT_W))));
  assert property (@(posedge clk_i) disable iff (!rst_n) !(pop && out_end > in_bits_q));
  assert property (@(posedge clk_i) disable iff (!rst_n) !(closed_q || word_held) || out_valid);

`ifndef FORMAL
  assert property (@(posedge clk_i) disable iff (!rst_n) tracked_out |-> tracked_match)
  else $error("wz_formal_bitpack: tracked bit changed or out of place");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   tracked_q |-> tracked_pos_q >= out_bits_q && tracked_pos_q < in_bits_q)
  else $error("wz_formal_bitpack: tracked bit skipped");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   push |-> in_bits_q - out_bits_q <= pos_t'(BUF_W))
  else $error("wz_formal_bitpack: more bits held than the buffer");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   pop && out_last |-> out_end == in_bits_q && !(tracked_q && !tracked_out))
  else $error("wz_formal_bitpack: bit count differs at the end of a message");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   out_valid && !out_last |-> out_count == OUT_CNT_W'(OUT_W))
  else $error("wz_formal_bitpack: partial word before the last");
  assert property (@(posedge clk_i) disable iff (!rst_n) pop |-> out_end <= in_bits_q)
  else $error("wz_formal_bitpack: more bits out than in");
  assert property (@(posedge clk_i) disable iff (!rst_n) closed_q || word_held |-> out_valid)
  else $error("wz_formal_bitpack: bits held with no word offered");
`endif

endmodule
