// Tracked-token harness around wz_fifo.
module wz_formal_fifo #(
    parameter  int unsigned DEPTH  = 3,
    parameter  int unsigned DATA_W = 4,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input logic              clk_i,
    // verilator lint_off SYNCASYNCNET
    // The properties sample the reset in their disable condition.
    input logic              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [DATA_W-1:0] in_data_i,
    input logic              in_valid_i,
    input logic              out_ready_i,
    input logic              tag_i         // marks the push to follow
);

  typedef logic [DATA_W-1:0] data_t;

  // RESET
  logic rst_n;

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assign rst_n = rst_ni && init_q;
`else
  assign rst_n = rst_ni;
`endif

  // INPUT HOLD
  // An offer that was not taken is repeated unchanged, as wz_fifo requires.
  logic  in_valid;
  logic  in_ready;
  data_t in_data;
  logic  stall_q;
  data_t stall_data_q;

  assign in_valid = in_valid_i || stall_q;
  assign in_data  = stall_q ? stall_data_q : in_data_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stall_q      <= 1'b0;
      stall_data_q <= '0;
    end else begin
      stall_q      <= in_valid && !in_ready;
      stall_data_q <= in_data;
    end
  end

  // DUT
  data_t             out_data;
  logic              out_valid;
  logic  [CNT_W-1:0] count;

  wz_fifo #(
      .data_t(data_t),
      .DEPTH (DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_data_i  (in_data),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .out_data_o (out_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .count_o    (count)
  );

  // TOKEN TRACKING
  logic              push;
  logic              pop;
  logic              tag_push;
  logic              token_pop;
  logic              tracked_q;
  data_t             token_q;
  logic  [CNT_W-1:0] ahead_q;  // entries pushed before the token and still inside
  logic  [CNT_W-1:0] model_count_q;

  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready_i;
  assign tag_push  = push && tag_i && !tracked_q;
  assign token_pop = pop && tracked_q && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q     <= 1'b0;
      token_q       <= '0;
      ahead_q       <= '0;
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CNT_W'(push) - CNT_W'(pop);
      if (tag_push) begin
        tracked_q <= 1'b1;
        token_q   <= in_data;
        ahead_q   <= count - CNT_W'(pop);
      end else if (token_pop) begin
        tracked_q <= 1'b0;
      end else if (tracked_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // PROPERTIES
  assert property (@(posedge clk_i) disable iff (!rst_n) !token_pop || out_data == token_q);
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !(tracked_q && ahead_q == '0) || (out_valid && out_data == token_q));
  assert property (@(posedge clk_i) disable iff (!rst_n) !tracked_q || ahead_q < count);
  assert property (@(posedge clk_i) disable iff (!rst_n) count == model_count_q);
  // verilator lint_off CMPCONST
  // The bound is constant only when DEPTH + 1 is a power of two.
  assert property (@(posedge clk_i) disable iff (!rst_n) count <= CNT_W'(DEPTH));
  // verilator lint_on CMPCONST
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   in_ready == (count != CNT_W'(DEPTH)) && out_valid == (count != '0));

`ifndef FORMAL
  assert property (@(posedge clk_i) disable iff (!rst_n) token_pop |-> out_data == token_q)
  else $error("wz_formal_fifo: token came out changed or out of order");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   tracked_q && ahead_q == '0 |-> out_valid && out_data == token_q)
  else $error("wz_formal_fifo: token not at the head");
  assert property (@(posedge clk_i) disable iff (!rst_n) tracked_q |-> ahead_q < count)
  else $error("wz_formal_fifo: token lost");
  assert property (@(posedge clk_i) disable iff (!rst_n) push && !pop |=> count == $past(
      count
  ) + 1'b1)
  else $error("wz_formal_fifo: push not counted");
  assert property (@(posedge clk_i) disable iff (!rst_n) pop && !push |=> count == $past(
      count
  ) - 1'b1)
  else $error("wz_formal_fifo: pop not counted");
  assert property (@(posedge clk_i) disable iff (!rst_n) push == pop |=> count == $past(count))
  else $error("wz_formal_fifo: count moved without a net transfer");
  assert property (@(posedge clk_i) disable iff (!rst_n) count == CNT_W'(DEPTH) |-> !in_ready)
  else $error("wz_formal_fifo: ready while full");
  assert property (@(posedge clk_i) disable iff (!rst_n) count == '0 |-> !out_valid)
  else $error("wz_formal_fifo: valid while empty");
`endif

endmodule
