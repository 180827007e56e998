// Shares the system AXI port among its requesters, with register slices on every master channel.
module wz_sys_arb
  import wz_pkg::*;
#(
    parameter type req_t = wz_pkg::axi_sys_req_t,
    parameter type rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter type ax_t = wz_pkg::sys_ax_t,
    parameter type w_t = wz_pkg::sys_w_t,
    parameter type r_t = wz_pkg::sys_r_t,
    parameter type b_t = wz_pkg::sys_b_t,
    parameter int unsigned REQUESTERS = SYS_REQUESTERS,
    parameter int unsigned ID_W = SYS_ID_W,
    parameter int unsigned W_ORDER_DEPTH = 8,  // granted writes whose W is not finished
    localparam int unsigned IDX_W = $clog2(REQUESTERS)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Requester index equals its AXI ID
    input  req_t [REQUESTERS-1:0] req_i,
    output rsp_t [REQUESTERS-1:0] rsp_o,

    output req_t m_req_o,
    input  rsp_t m_rsp_i
);

  localparam int unsigned SLICE_DEPTH = 2;

  localparam int unsigned SLICE_CNT_W = $clog2(SLICE_DEPTH + 1);
  localparam int unsigned ORDER_CNT_W = $clog2(W_ORDER_DEPTH + 1);
  // Signed, from -1 to the writes the order FIFO and the W slice can hold
  localparam int unsigned AW_AHEAD_W = $clog2(W_ORDER_DEPTH + SLICE_DEPTH + 1) + 1;

  typedef logic [IDX_W-1:0] idx_t;

  // Fill levels, read by the assertions only
  logic [SLICE_CNT_W-1:0] ar_count;
  logic [SLICE_CNT_W-1:0] aw_count;
  logic [SLICE_CNT_W-1:0] w_count;
  logic [SLICE_CNT_W-1:0] r_count;
  logic [SLICE_CNT_W-1:0] b_count;
  logic [ORDER_CNT_W-1:0] order_count;

  typedef struct packed {
    idx_t owner;
    w_t   w;
  } w_slice_t;

  // ROUND ROBIN
  // The requester after the last one granted has the highest priority.
  function automatic idx_t rr_pick(input logic [REQUESTERS-1:0] valid, input idx_t last);
    idx_t pick;
    pick = last;
    for (int unsigned k = REQUESTERS; k >= 1; k--) begin
      logic [IDX_W:0] cand;
      cand = {1'b0, last} + (IDX_W + 1)'(k);
      if (cand >= (IDX_W + 1)'(REQUESTERS)) cand = cand - (IDX_W + 1)'(REQUESTERS);
      if (valid[cand[IDX_W-1:0]]) pick = cand[IDX_W-1:0];
    end
    return pick;
  endfunction

  logic [REQUESTERS-1:0] ar_valid;
  logic [REQUESTERS-1:0] aw_valid;

  for (genvar k = 0; k < REQUESTERS; k++) begin : g_valid
    assign ar_valid[k] = req_i[k].ar_valid;
    assign aw_valid[k] = req_i[k].aw_valid;
  end

  // READ ADDRESS
  idx_t ar_last_q;
  idx_t ar_pick;
  ax_t  ar_in;
  logic ar_in_valid;
  logic ar_in_ready;
  ax_t  ar_out;
  logic ar_out_valid;
  logic ar_fire;

  assign ar_pick     = rr_pick(ar_valid, ar_last_q);
  assign ar_in_valid = |ar_valid;
  assign ar_fire     = ar_in_valid && ar_in_ready;

  always_comb begin
    ar_in               = req_i[ar_pick].ar;
    ar_in.id            = '0;
    ar_in.id[IDX_W-1:0] = ar_pick;
  end

  wz_fifo #(
      .data_t(ax_t),
      .DEPTH (SLICE_DEPTH)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (ar_in),
      .in_valid_i (ar_in_valid),
      .in_ready_o (ar_in_ready),
      .out_data_o (ar_out),
      .out_valid_o(ar_out_valid),
      .out_ready_i(m_rsp_i.ar_ready),
      .count_o    (ar_count)
  );

  // WRITE ADDRESS
  idx_t aw_last_q;
  idx_t aw_pick;
  ax_t  aw_in;
  logic aw_in_valid;
  logic aw_slice_ready;
  logic aw_in_ready;
  ax_t  aw_out;
  logic aw_out_valid;
  logic aw_fire;
  logic order_ready;

  assign aw_pick     = rr_pick(aw_valid, aw_last_q);
  assign aw_in_valid = |aw_valid;
  assign aw_in_ready = aw_slice_ready && order_ready;
  assign aw_fire     = aw_in_valid && aw_in_ready;

  always_comb begin
    aw_in               = req_i[aw_pick].aw;
    aw_in.id            = '0;
    aw_in.id[IDX_W-1:0] = aw_pick;
  end

  wz_fifo #(
      .data_t(ax_t),
      .DEPTH (SLICE_DEPTH)
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (aw_in),
      .in_valid_i (aw_fire),
      .in_ready_o (aw_slice_ready),
      .out_data_o (aw_out),
      .out_valid_o(aw_out_valid),
      .out_ready_i(m_rsp_i.aw_ready),
      .count_o    (aw_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_last_q <= idx_t'(REQUESTERS - 1);
      aw_last_q <= idx_t'(REQUESTERS - 1);
    end else begin
      if (ar_fire) ar_last_q <= ar_pick;
      if (aw_fire) aw_last_q <= aw_pick;
    end
  end

  // WRITE DATA
  // W is taken only from the requester at the head of the grant order, so the
  // beats reach the master in AW order.
  idx_t                         w_owner;
  logic                         w_owner_valid;
  w_slice_t                     w_in;
  logic                         w_in_valid;
  logic                         w_in_ready;
  logic                         w_fire;
  w_slice_t                     w_out;
  logic                         w_out_valid;
  logic signed [AW_AHEAD_W-1:0] aw_ahead_q;  // AWs taken at the port minus W bursts finished there
  logic                         w_hold;
  logic                         m_aw_fire;
  logic                         m_w_fire;
  logic                         m_w_last_fire;

  wz_fifo #(
      .data_t(idx_t),
      .DEPTH (W_ORDER_DEPTH)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (aw_pick),
      .in_valid_i (aw_fire),
      .in_ready_o (order_ready),
      .out_data_o (w_owner),
      .out_valid_o(w_owner_valid),
      .out_ready_i(w_fire && w_in.w.last),
      .count_o    (order_count)
  );

  assign w_in.owner = w_owner;
  assign w_in.w     = req_i[w_owner].w;
  assign w_in_valid = w_owner_valid && req_i[w_owner].w_valid;
  assign w_fire     = w_in_valid && w_in_ready;

  wz_fifo #(
      .data_t(w_slice_t),
      .DEPTH (SLICE_DEPTH)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (w_in),
      .in_valid_i (w_in_valid),
      .in_ready_o (w_in_ready),
      .out_data_o (w_out),
      .out_valid_o(w_out_valid),
      .out_ready_i(m_rsp_i.w_ready && !w_hold),
      .count_o    (w_count)
  );

  // W PORT HOLD
  // The W of a burst may pass its own AW at the port, but never an earlier
  // AW. Once a WLAST has gone out ahead of its AW, W waits for that AW.
  assign w_hold        = aw_ahead_q < 0;
  assign m_aw_fire     = m_req_o.aw_valid && m_rsp_i.aw_ready;
  assign m_w_fire      = m_req_o.w_valid && m_rsp_i.w_ready;
  assign m_w_last_fire = m_w_fire && m_req_o.w.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ahead_q <= '0;
    end else if (m_aw_fire != m_w_last_fire) begin
      aw_ahead_q <= m_aw_fire ? aw_ahead_q + AW_AHEAD_W'(1) : aw_ahead_q - AW_AHEAD_W'(1);
    end
  end

  // READ DATA AND WRITE RESPONSES
  r_t   r_out;
  logic r_out_valid;
  logic r_out_ready;
  b_t   b_out;
  logic b_out_valid;
  logic b_out_ready;
  logic r_in_ready;
  logic b_in_ready;

  // The response slices have room in reset, so their READY is held low until
  // the cycle after release.
  logic up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  wz_fifo #(
      .data_t(r_t),
      .DEPTH (SLICE_DEPTH)
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (m_rsp_i.r),
      .in_valid_i (m_rsp_i.r_valid && up_q),
      .in_ready_o (r_in_ready),
      .out_data_o (r_out),
      .out_valid_o(r_out_valid),
      .out_ready_i(r_out_ready),
      .count_o    (r_count)
  );

  wz_fifo #(
      .data_t(b_t),
      .DEPTH (SLICE_DEPTH)
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (m_rsp_i.b),
      .in_valid_i (m_rsp_i.b_valid && up_q),
      .in_ready_o (b_in_ready),
      .out_data_o (b_out),
      .out_valid_o(b_out_valid),
      .out_ready_i(b_out_ready),
      .count_o    (b_count)
  );

  // A response whose ID names no requester is dropped so the port cannot hang.
  always_comb begin
    r_out_ready = 1'b1;
    b_out_ready = 1'b1;
    for (int unsigned k = 0; k < REQUESTERS; k++) begin
      if (r_out.id == ID_W'(k)) r_out_ready = req_i[k].r_ready;
      if (b_out.id == ID_W'(k)) b_out_ready = req_i[k].b_ready;
    end
  end

  // PORTS
  always_comb begin
    for (int unsigned k = 0; k < REQUESTERS; k++) begin
      rsp_o[k]          = '0;
      rsp_o[k].ar_ready = ar_in_ready && (ar_pick == idx_t'(k));
      rsp_o[k].aw_ready = aw_in_ready && (aw_pick == idx_t'(k));
      rsp_o[k].w_ready  = w_in_ready && w_owner_valid && (w_owner == idx_t'(k));
      rsp_o[k].r        = r_out;
      rsp_o[k].r_valid  = r_out_valid && (r_out.id == ID_W'(k));
      rsp_o[k].b        = b_out;
      rsp_o[k].b_valid  = b_out_valid && (b_out.id == ID_W'(k));
    end
  end

  always_comb begin
    m_req_o          = '0;
    m_req_o.ar       = ar_out;
    m_req_o.ar_valid = ar_out_valid;
    m_req_o.aw       = aw_out;
    m_req_o.aw_valid = aw_out_valid;
    m_req_o.w        = w_out.w;
    m_req_o.w_valid  = w_out_valid && !w_hold;
    m_req_o.r_ready  = r_in_ready && up_q;
    m_req_o.b_ready  = b_in_ready && up_q;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Shadow of the grant order, the W owner of every beat at the master, and
  // per-requester counts of transfers held inside the arbiter.
  localparam int unsigned HELD_W = 3;

  idx_t order_shadow_q[W_ORDER_DEPTH + SLICE_DEPTH];
  logic [$clog2(W_ORDER_DEPTH + SLICE_DEPTH + 1)-1:0] shadow_count_q;
  logic [REQUESTERS-1:0][HELD_W-1:0] ar_held_q;
  logic [REQUESTERS-1:0][HELD_W-1:0] aw_held_q;
  logic [REQUESTERS-1:0][HELD_W-1:0] w_held_q;
  logic [REQUESTERS-1:0][HELD_W-1:0] r_held_q;
  logic [REQUESTERS-1:0][HELD_W-1:0] b_held_q;
  longint unsigned aw_taken_q;  // AW handshakes at the port
  longint unsigned w_bursts_q;  // W bursts finished at the port

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_taken_q <= '0;
      w_bursts_q <= '0;
    end else begin
      if (m_req_o.aw_valid && m_rsp_i.aw_ready) aw_taken_q <= aw_taken_q + 1;
      if (m_req_o.w_valid && m_rsp_i.w_ready && m_req_o.w.last) w_bursts_q <= w_bursts_q + 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_count_q <= '0;
      ar_held_q      <= '0;
      aw_held_q      <= '0;
      w_held_q       <= '0;
      r_held_q       <= '0;
      b_held_q       <= '0;
    end else begin
      automatic int unsigned count = 32'(shadow_count_q);
      if (m_w_fire && m_req_o.w.last) begin
        for (int unsigned i = 0; i + 1 < W_ORDER_DEPTH + SLICE_DEPTH; i++) begin
          order_shadow_q[i] <= order_shadow_q[i+1];
        end
        count--;
      end
      if (aw_fire) begin
        order_shadow_q[count] <= aw_pick;
        count++;
      end
      shadow_count_q <= ($bits(shadow_count_q))'(count);

      for (int unsigned k = 0; k < REQUESTERS; k++) begin
        ar_held_q[k] <= ar_held_q[k] + HELD_W'(ar_fire && ar_pick == idx_t'(k)) -
                        HELD_W'(m_req_o.ar_valid && m_rsp_i.ar_ready && m_req_o.ar.id == ID_W'(k));
        aw_held_q[k] <= aw_held_q[k] + HELD_W'(aw_fire && aw_pick == idx_t'(k)) -
                        HELD_W'(m_req_o.aw_valid && m_rsp_i.aw_ready && m_req_o.aw.id == ID_W'(k));
        w_held_q[k] <= w_held_q[k] + HELD_W'(w_fire && w_owner == idx_t'(k)) -
                       HELD_W'(m_w_fire && w_out.owner == idx_t'(k));
        r_held_q[k] <= r_held_q[k] + HELD_W'(m_rsp_i.r_valid && m_req_o.r_ready &&
                                             m_rsp_i.r.id == ID_W'(k)) -
                       HELD_W'(rsp_o[k].r_valid && req_i[k].r_ready);
        b_held_q[k] <= b_held_q[k] + HELD_W'(m_rsp_i.b_valid && m_req_o.b_ready &&
                                             m_rsp_i.b.id == ID_W'(k)) -
                       HELD_W'(rsp_o[k].b_valid && req_i[k].b_ready);
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) m_req_o.w_valid |->
                   shadow_count_q != '0 && w_out.owner == order_shadow_q[0])
  else $error("wz_sys_arb: W beat out of AW order");
  // A W beat belongs to burst w_bursts_q, so every earlier AW must be taken.
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_req_o.w_valid |->
                   w_bursts_q <= aw_taken_q)
  else $error("wz_sys_arb: W issued before the AW of an earlier burst was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   longint'(aw_ahead_q) == longint'(aw_taken_q - w_bursts_q))
  else $error("wz_sys_arb: W hold count out of step with the port handshakes");

  for (genvar k = 0; k < REQUESTERS; k++) begin : g_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_i[k].ar_valid |->
                     req_i[k].ar.id == ID_W'(k))
    else $error("wz_sys_arb: requester %0d reads with a foreign ID", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_i[k].aw_valid |->
                     req_i[k].aw.id == ID_W'(k))
    else $error("wz_sys_arb: requester %0d writes with a foreign ID", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ar_held_q[k] <= HELD_W'(SLICE_DEPTH) && aw_held_q[k] <= HELD_W'(SLICE_DEPTH) &&
                     w_held_q[k] <= HELD_W'(SLICE_DEPTH) && r_held_q[k] <= HELD_W'(SLICE_DEPTH) &&
                     b_held_q[k] <= HELD_W'(SLICE_DEPTH))
    else $error("wz_sys_arb: transfer of requester %0d duplicated or held too long", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (!rsp_o[k].r_valid || rsp_o[k].r.id == ID_W'(k)) &&
                     (!rsp_o[k].b_valid || rsp_o[k].b.id == ID_W'(k)))
    else $error("wz_sys_arb: response routed to requester %0d with another ID", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o[k].r_valid && !req_i[k].r_ready
                     |=> rsp_o[k].r_valid && $stable(
        rsp_o[k].r
    ))
    else $error("wz_sys_arb: read data to requester %0d changed while stalled", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o[k].b_valid && !req_i[k].b_ready
                     |=> rsp_o[k].b_valid && $stable(
        rsp_o[k].b
    ))
    else $error("wz_sys_arb: write response to requester %0d changed while stalled", k);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) m_req_o.ar_valid && !m_rsp_i.ar_ready |=>
                   m_req_o.ar_valid && $stable(
      m_req_o.ar
  ))
  else $error("wz_sys_arb: AR changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_req_o.aw_valid && !m_rsp_i.aw_ready |=>
                   m_req_o.aw_valid && $stable(
      m_req_o.aw
  ))
  else $error("wz_sys_arb: AW changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_req_o.w_valid && !m_rsp_i.w_ready |=>
                   m_req_o.w_valid && $stable(
      m_req_o.w
  ))
  else $error("wz_sys_arb: W changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!r_out_valid || r_out.id < ID_W'(REQUESTERS)) &&
                   (!b_out_valid || b_out.id < ID_W'(REQUESTERS)))
  else $error("wz_sys_arb: response with an ID of no requester");
  // Every transfer held inside the arbiter sits in exactly one slice entry.
  function automatic int unsigned held_sum(input logic [REQUESTERS-1:0][HELD_W-1:0] held);
    int unsigned sum;
    sum = 0;
    for (int unsigned k = 0; k < REQUESTERS; k++) sum += 32'(held[k]);
    return sum;
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni) held_sum(
      ar_held_q
  ) == 32'(ar_count) && held_sum(
      aw_held_q
  ) == 32'(aw_count) && held_sum(
      w_held_q
  ) == 32'(w_count))
  else $error("wz_sys_arb: request lost or duplicated");
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_sum(
      r_held_q
  ) == 32'(r_count) && held_sum(
      b_held_q
  ) == 32'(b_count))
  else $error("wz_sys_arb: response lost or duplicated");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(order_count) <= 32'(shadow_count_q))
  else $error("wz_sys_arb: grant order longer than its shadow");
`endif

endmodule
