// Synchronous FIFO with its storage in a one-read one-write RAM and a small flop output queue.
module wz_fifo_ram #(
    parameter type data_t = logic [31:0],
    parameter int unsigned DEPTH = 16,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  data_t             in_data_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    output data_t             out_data_o,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic  [CNT_W-1:0] count_o
);

  localparam int unsigned WIDTH = $bits(data_t);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  logic [      PTR_W-1:0] wr_ptr_q;
  logic [      PTR_W-1:0] rd_ptr_q;
  logic [      CNT_W-1:0] ram_count_q;  // words still in the RAM
  logic [      CNT_W-1:0] count_q;  // every word held, in flight included
  logic                   rd_inflight_q;
  logic                   push;
  logic                   pop;
  logic                   ram_read;
  logic [      WIDTH-1:0] ram_rd_data;
  logic                   queue_ready;
  logic [QUEUE_CNT_W-1:0] queue_count;

  assign in_ready_o = (count_q != CNT_W'(DEPTH));
  assign push       = in_valid_i && in_ready_o;
  assign pop        = out_valid_o && out_ready_i;
  assign count_o    = count_q;

  // The queue has room for every read in flight, so a read never waits on a
  // pop in the same cycle and the RAM enable stays off the output handshake.
  assign ram_read   = (ram_count_q != '0) && (32'(queue_count) + 32'(rd_inflight_q) < QUEUE_DEPTH);

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      ram_count_q   <= '0;
      count_q       <= '0;
      rd_inflight_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      ram_count_q   <= ram_count_q + CNT_W'(push) - CNT_W'(ram_read);
      count_q       <= count_q + CNT_W'(push) - CNT_W'(pop);
      rd_inflight_q <= ram_read;
    end
  end

  // STORAGE
  wz_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(in_data_i)
  );

  // OUTPUT QUEUE
  wz_fifo #(
      .data_t(data_t),
      .DEPTH (QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (data_t'(ram_rd_data)),
      .in_valid_i (rd_inflight_q),
      .in_ready_o (queue_ready),
      .out_data_o (out_data_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .count_o    (queue_count)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CNT_W'(DEPTH))
  else $error("wz_fifo_ram: count above depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_inflight_q |-> queue_ready)
  else $error("wz_fifo_ram: read data arrived at a full output queue");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(count_q) == 32'(ram_count_q) + 32'(rd_inflight_q) + 32'(queue_count))
  else $error("wz_fifo_ram: word count lost");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_ready_o |=> in_valid_i)
  else $error("wz_fifo_ram: input valid dropped while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i |=>
                   out_valid_o && $stable(
      out_data_o
  ))
  else $error("wz_fifo_ram: output changed while stalled");
`endif

endmodule
