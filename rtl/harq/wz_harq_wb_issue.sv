// HARQ write-back AW issuer and write-response tracker.
module wz_harq_wb_issue
  import wz_pkg::*;
  import wz_harq_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  hdr_addr_t                  hdr_addr_i,
    input  logic                       hdr_addr_valid_i,
    output logic      [ HDR_CNT_W-1:0] hdr_addr_count_o,
    input  logic                       line_valid_i,
    input  logic      [     CTX_W-1:0] line_ctx_i,
    input  logic      [    ADDR_W-1:0] line_addr_i,
    input  logic      [BEAT_CNT_W-1:0] line_beats_i,
    input  logic                       lineq_ready_i,
    input  logic                       wcmd_ready_i,
    output logic                       take_line_o,
    output logic                       wcmd_valid_o,
    output wcmd_t                      wcmd_o,
    output harq_ax_t                   aw_o,
    output logic                       aw_valid_o,
    input  logic                       aw_ready_i,
    output logic      [     CTX_W-1:0] aw_ctx_o,
    input  harq_b_t                    b_i,
    input  logic                       b_valid_i,
    output logic                       b_ready_o,
    output logic                       resp_valid_o,
    output write_t                     resp_o,
    output logic                       resp_err_o
);

  localparam int unsigned MAX_WRITES = 32;
  localparam int unsigned WRITES_W = $clog2(MAX_WRITES + 1);

  logic                     hdr_addr_ready;
  logic                     hdr_addr_valid;
  hdr_addr_t                hdr_addr_head;

  harq_ax_t                 aw_q;
  logic                     aw_valid_q;
  logic      [   CTX_W-1:0] aw_ctx_q;
  logic                     aw_free;
  logic                     take_header;
  logic                     take_line;
  write_t                   write_in;
  write_t                   write_head;
  logic                     write_ready;
  logic                     write_valid;
  logic      [WRITES_W-1:0] write_count;

  logic                     b_ready_q;
  logic                     b_fire;

  // HEADER ADDRESSES
  wz_fifo #(
      .data_t(hdr_addr_t),
      .DEPTH (HDR_DEPTH)
  ) u_hdr_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (hdr_addr_i),
      .in_valid_i (hdr_addr_valid_i),
      .in_ready_o (hdr_addr_ready),
      .out_data_o (hdr_addr_head),
      .out_valid_o(hdr_addr_valid),
      .out_ready_i(take_header),
      .count_o    (hdr_addr_count_o)
  );

  // AW CHANNEL
  // Headers take AW ahead of lines.
  assign aw_free = !aw_valid_q || aw_ready_i;
  assign take_header = aw_free && hdr_addr_valid && write_ready && wcmd_ready_i;
  assign take_line = aw_free && !hdr_addr_valid && line_valid_i && write_ready && wcmd_ready_i &&
      lineq_ready_i;
  assign take_line_o = take_line;

  always_comb begin
    write_in.ctx  = take_header ? hdr_addr_head.ctx : line_ctx_i;
    write_in.kind = take_header ? hdr_addr_head.kind : WK_LINE;
    wcmd_o.header = take_header;
    wcmd_o.beats  = take_header ? '0 : line_beats_i;
  end
  assign wcmd_valid_o = take_header || take_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
      aw_ctx_q   <= '0;
    end else begin
      if (take_header || take_line) begin
        aw_valid_q <= 1'b1;
        aw_ctx_q   <= write_in.ctx;
        aw_q.id    <= HARQ_ID_W'(1);
        aw_q.size  <= 3'($clog2(HARQ_DATA_W / 8));
        aw_q.burst <= BURST_INCR;
        if (take_header) begin
          aw_q.addr <= {hdr_addr_head.page, 12'h000};
          aw_q.len  <= '0;
        end else begin
          aw_q.addr <= line_addr_i;
          aw_q.len  <= 8'(line_beats_i);
        end
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign aw_o       = aw_q;
  assign aw_valid_o = aw_valid_q;
  assign aw_ctx_o   = aw_ctx_q;

  // RESPONSE TRACKING
  // Write responses return in AW order on ID 1.
  wz_fifo #(
      .data_t(write_t),
      .DEPTH (MAX_WRITES)
  ) u_writes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (write_in),
      .in_valid_i (take_header || take_line),
      .in_ready_o (write_ready),
      .out_data_o (write_head),
      .out_valid_o(write_valid),
      .out_ready_i(b_fire),
      .count_o    (write_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  assign b_ready_o    = b_ready_q;
  assign b_fire       = b_valid_i && b_ready_q;
  assign resp_valid_o = b_fire;
  assign resp_o       = write_head;
  assign resp_err_o   = b_i.resp[1];

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o && !aw_ready_i |=>
                   aw_valid_o && $stable(
      aw_o
  ))
  else $error("wz_harq_wb_issue: AW changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> write_valid &&
                   b_i.id == HARQ_ID_W'(1'b1))
  else $error("wz_harq_wb_issue: write response without an outstanding write");
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_count <= WRITES_W'(MAX_WRITES))
  else $error("wz_harq_wb_issue: write tracking overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_addr_valid_i |-> hdr_addr_ready)
  else $error("wz_harq_wb_issue: header address FIFO overflow");
`endif

endmodule
