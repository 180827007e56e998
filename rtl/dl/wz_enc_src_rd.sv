// Payload reads of the downlink source into a beat FIFO reserved by credit.
module wz_enc_src_rd
  import wz_pkg::*;
  import wz_enc_pkg::*;
#(
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter int unsigned FIFO_BEATS = 128,
    parameter int unsigned BURST_BEATS = 16
) (
    input  logic                          clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                          start_i,
    input  addr_t                         addr_i,
    input  logic         [BEAT_IDX_W-1:0] beats_i,
    input  logic                          stop_i,        // no further bursts, discard the beats
    output logic                          idle_o,
    output logic                          dry_o,         // no further beat will arrive
    output axi_req_t                      axi_req_o,
    // verilator lint_off UNUSEDSIGNAL
    // The write channels and the last flag of R are not used by a reader.
    input  axi_rsp_t                      axi_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          rx_valid_o,
    output logic         [SYS_DATA_W-1:0] rx_data_o,
    output wz_enc_beat_t                  beat_o,
    output logic                          beat_valid_o,
    input  logic                          beat_ready_i
);

  localparam int unsigned CREDIT_W = $clog2(FIFO_BEATS + 1);
  localparam int unsigned LEN_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned BEAT_BYTES = SYS_DATA_W / 8;

  logic  [BEAT_IDX_W-1:0] left_q;  // beats not yet requested
  addr_t                  addr_q;
  logic                   stop_q;
  logic                   err_q;  // an error beat returned, no further bursts
  logic                   ar_valid_q;
  addr_t                  ar_addr_q;
  logic  [           7:0] ar_len_q;
  logic  [  CREDIT_W-1:0] held_q;  // requested and not yet popped
  logic  [  CREDIT_W-1:0] pending_q;  // requested and not yet returned

  // NEXT BURST
  logic  [           8:0] to_page;  // beats left in the 4 KB page
  logic  [     LEN_W-1:0] next_len;
  logic                   issue;
  logic                   ar_done;
  logic                   r_take;
  logic                   pop;

  assign to_page = 9'd256 - 9'(addr_q[11:4]);

  always_comb begin
    next_len = LEN_W'(BURST_BEATS);
    if (32'(left_q) < 32'(next_len)) begin
      next_len = LEN_W'(left_q);
    end
    if (32'(to_page) < 32'(next_len)) begin
      next_len = LEN_W'(to_page);
    end
  end

  assign issue = !ar_valid_q && !stop_q && !stop_i && !err_q && (left_q != '0) &&
      (32'(held_q) + 32'(next_len) <= FIFO_BEATS);
  assign ar_done = ar_valid_q && axi_rsp_i.ar_ready;
  assign r_take = axi_rsp_i.r_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q     <= '0;
      addr_q     <= '0;
      stop_q     <= 1'b0;
      err_q      <= 1'b0;
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
      held_q     <= '0;
      pending_q  <= '0;
    end else begin
      if (start_i) begin
        left_q <= beats_i;
        addr_q <= addr_i;
        stop_q <= 1'b0;
        err_q  <= 1'b0;
      end else begin
        if (r_take && axi_rsp_i.r.resp[1]) begin
          err_q <= 1'b1;
        end
        if (stop_i) begin
          stop_q <= 1'b1;
        end
        if (issue) begin
          left_q <= left_q - BEAT_IDX_W'(next_len);
          addr_q <= addr_q + ADDR_W'(32'(next_len) * BEAT_BYTES);
        end
      end

      if (issue) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= addr_q;
        ar_len_q   <= 8'(next_len - 1'b1);
      end else if (ar_done) begin
        ar_valid_q <= 1'b0;
      end

      held_q    <= held_q + (issue ? CREDIT_W'(next_len) : '0) - CREDIT_W'(pop);
      pending_q <= pending_q + (issue ? CREDIT_W'(next_len) : '0) - CREDIT_W'(r_take);
    end
  end

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar.id    = SYS_ID_ENC_SRC;
    axi_req_o.ar.addr  = ar_addr_q;
    axi_req_o.ar.len   = ar_len_q;
    axi_req_o.ar.size  = 3'($clog2(BEAT_BYTES));
    axi_req_o.ar.burst = BURST_INCR;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.r_ready  = 1'b1;
  end

  // BEAT FIFO
  // Every burst has its room reserved at issue, so R is never held off and
  // the shared read channel never waits on this requester.
  wz_enc_beat_t rx_beat;
  wz_enc_beat_t fifo_out;
  logic         fifo_in_ready;
  logic         fifo_out_valid;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < BEAT_BYTES; byte_idx++) begin
      for (int unsigned bit_idx = 0; bit_idx < 8; bit_idx++) begin
        rx_beat.data[8*byte_idx+bit_idx] = axi_rsp_i.r.data[8*byte_idx+7-bit_idx];
      end
    end
    rx_beat.err = axi_rsp_i.r.resp[1];
  end

  assign rx_valid_o = r_take;
  assign rx_data_o  = rx_beat.data;

  wz_fifo_ram #(
      .data_t(wz_enc_beat_t),
      .DEPTH (FIFO_BEATS)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (rx_beat),
      .in_valid_i (r_take),
      .in_ready_o (fifo_in_ready),
      .out_data_o (fifo_out),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(beat_ready_i || stop_q),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pop = fifo_out_valid && (beat_ready_i || stop_q);
  assign beat_o = fifo_out;
  assign beat_valid_o = fifo_out_valid && !stop_q;
  assign dry_o = err_q && (pending_q == '0);
  assign idle_o = !ar_valid_q && (pending_q == '0) && (held_q == '0) && (stop_q || left_q == '0);

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_take |-> fifo_in_ready)
  else $error("wz_enc_src_rd: read data without reserved room");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_take |-> pending_q != '0)
  else $error("wz_enc_src_rd: read data with no burst outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_take |-> axi_rsp_i.r.id == SYS_ID_ENC_SRC)
  else $error("wz_enc_src_rd: read data of another ID");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_q && !axi_rsp_i.ar_ready |=>
                   ar_valid_q && $stable(
      {ar_addr_q, ar_len_q}
  ))
  else $error("wz_enc_src_rd: AR changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_q |->
                   (32'(ar_addr_q[11:0]) + (32'(ar_len_q) + 1) * BEAT_BYTES) <= 4096)
  else $error("wz_enc_src_rd: burst crosses a 4 KB boundary");
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= CREDIT_W'(FIFO_BEATS))
  else $error("wz_enc_src_rd: credit count above the FIFO depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o)
  else $error("wz_enc_src_rd: job started while reads are outstanding");
`endif

endmodule
