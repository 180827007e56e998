// Harness around wz_sys_arb with a chosen requester count and narrow channels.
module wz_formal_sys_arb #(
    parameter  int unsigned N        = 3,
    parameter  int unsigned ORDER    = 2,                   // W_ORDER_DEPTH of the arbiter
    localparam int unsigned ID_W     = $clog2(N + 1),       // one ID or more names no requester
    localparam int unsigned HELD_W   = 3,
    localparam int unsigned SHADOW   = ORDER + 2,
    localparam int unsigned SHADOW_W = $clog2(SHADOW + 1),
    localparam int unsigned AHEAD_W  = SHADOW_W + 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The properties sample the reset in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Free requester stimulus
    input logic [N-1:0]      ar_valid_i,
    input logic [N-1:0][1:0] ar_tag_i,
    input logic [N-1:0]      aw_valid_i,
    input logic [N-1:0][1:0] aw_tag_i,
    input logic [N-1:0]      w_valid_i,
    input logic [N-1:0]      w_last_i,
    input logic [N-1:0]      r_ready_i,
    input logic [N-1:0]      b_ready_i,

    // Free slave stimulus
    input logic            ar_ready_i,
    input logic            aw_ready_i,
    input logic            w_ready_i,
    input logic            r_valid_i,
    input logic [ID_W-1:0] r_id_i,
    input logic [     1:0] r_data_i,
    input logic            r_last_i,
    input logic            b_valid_i,
    input logic [ID_W-1:0] b_id_i,
    input logic [     1:0] b_resp_i
);

  typedef logic [ID_W-1:0] id_t;

  typedef struct packed {
    id_t        id;
    logic [1:0] tag;
  } f_ax_t;

  typedef struct packed {
    id_t  data;  // the sending requester
    logic last;
  } f_w_t;

  typedef struct packed {
    id_t        id;
    logic [1:0] data;
    logic       last;
  } f_r_t;

  typedef struct packed {
    id_t        id;
    logic [1:0] resp;
  } f_b_t;

  typedef struct packed {
    f_ax_t aw;
    logic  aw_valid;
    f_w_t  w;
    logic  w_valid;
    logic  b_ready;
    f_ax_t ar;
    logic  ar_valid;
    logic  r_ready;
  } f_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    f_b_t b;
    logic b_valid;
    logic ar_ready;
    f_r_t r;
    logic r_valid;
  } f_rsp_t;

  // RESET
  logic rst_n;

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assign rst_n = rst_ni && init_q;
`else
  assign rst_n = rst_ni;
`endif

  // REQUESTERS
  // Every request is a register that changes only after it is taken, so the
  // channels are stable by construction. W carries the requester index.
  f_req_t [N-1:0] req;
  f_rsp_t [N-1:0] rsp;
  f_req_t         m_req;
  f_rsp_t         m_rsp;

  for (genvar k = 0; k < N; k++) begin : g_requester
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        req[k].ar_valid <= 1'b0;
        req[k].ar       <= '0;
        req[k].aw_valid <= 1'b0;
        req[k].aw       <= '0;
        req[k].w_valid  <= 1'b0;
        req[k].w        <= '0;
      end else begin
        if (!req[k].ar_valid || rsp[k].ar_ready) begin
          req[k].ar_valid <= ar_valid_i[k];
          req[k].ar       <= '{id: id_t'(k), tag: ar_tag_i[k]};
        end
        if (!req[k].aw_valid || rsp[k].aw_ready) begin
          req[k].aw_valid <= aw_valid_i[k];
          req[k].aw       <= '{id: id_t'(k), tag: aw_tag_i[k]};
        end
        if (!req[k].w_valid || rsp[k].w_ready) begin
          req[k].w_valid <= w_valid_i[k];
          req[k].w       <= '{data: id_t'(k), last: w_last_i[k]};
        end
      end
    end

    assign req[k].r_ready = r_ready_i[k];
    assign req[k].b_ready = b_ready_i[k];
  end

  // SLAVE
  // IDs that name no requester are folded onto requester 0.
  f_r_t r_q;
  logic r_valid_q;
  f_b_t b_q;
  logic b_valid_q;
  id_t  r_id;
  id_t  b_id;

  assign r_id = (r_id_i >= id_t'(N)) ? '0 : r_id_i;
  assign b_id = (b_id_i >= id_t'(N)) ? '0 : b_id_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_q       <= '0;
      b_valid_q <= 1'b0;
      b_q       <= '0;
    end else begin
      if (!r_valid_q || m_req.r_ready) begin
        r_valid_q <= r_valid_i;
        r_q       <= '{id: r_id, data: r_data_i, last: r_last_i};
      end
      if (!b_valid_q || m_req.b_ready) begin
        b_valid_q <= b_valid_i;
        b_q       <= '{id: b_id, resp: b_resp_i};
      end
    end
  end

  always_comb begin
    m_rsp          = '0;
    m_rsp.ar_ready = ar_ready_i;
    m_rsp.aw_ready = aw_ready_i;
    m_rsp.w_ready  = w_ready_i;
    m_rsp.r        = r_q;
    m_rsp.r_valid  = r_valid_q;
    m_rsp.b        = b_q;
    m_rsp.b_valid  = b_valid_q;
  end

  // DUT
  wz_sys_arb #(
      .req_t        (f_req_t),
      .rsp_t        (f_rsp_t),
      .ax_t         (f_ax_t),
      .w_t          (f_w_t),
      .r_t          (f_r_t),
      .b_t          (f_b_t),
      .REQUESTERS   (N),
      .ID_W         (ID_W),
      .W_ORDER_DEPTH(ORDER)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .req_i  (req),
      .rsp_o  (rsp),
      .m_req_o(m_req),
      .m_rsp_i(m_rsp)
  );

  // GRANT ORDER AND HELD TRANSFERS
  id_t  [  SHADOW-1:0]             shadow_q;
  logic [SHADOW_W-1:0]             shadow_count_q;
  logic [       N-1:0][HELD_W-1:0] ar_held_q;
  logic [       N-1:0][HELD_W-1:0] aw_held_q;
  logic [       N-1:0][HELD_W-1:0] w_held_q;
  logic [       N-1:0][HELD_W-1:0] r_held_q;
  logic [       N-1:0][HELD_W-1:0] b_held_q;
  logic                            m_w_fire;
  logic                            m_w_pop;
  logic                            aw_grant;
  id_t                             aw_grant_id;
  logic                            r_out;
  logic                            b_out;

  assign m_w_fire = m_req.w_valid && m_rsp.w_ready;
  assign m_w_pop  = m_w_fire && m_req.w.last && shadow_count_q != '0;

  always_comb begin
    aw_grant    = 1'b0;
    aw_grant_id = '0;
    r_out       = 1'b0;
    b_out       = 1'b0;
    for (int unsigned k = 0; k < N; k++) begin
      if (req[k].aw_valid && rsp[k].aw_ready) begin
        aw_grant    = 1'b1;
        aw_grant_id = id_t'(k);
      end
      r_out = r_out || rsp[k].r_valid;
      b_out = b_out || rsp[k].b_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q       <= '0;
      shadow_count_q <= '0;
      ar_held_q      <= '0;
      aw_held_q      <= '0;
      w_held_q       <= '0;
      r_held_q       <= '0;
      b_held_q       <= '0;
    end else begin
      if (m_w_pop && aw_grant) begin
        for (int unsigned i = 0; i + 1 < SHADOW; i++) shadow_q[i] <= shadow_q[i+1];
        shadow_q[shadow_count_q-1'b1] <= aw_grant_id;
      end else if (m_w_pop) begin
        for (int unsigned i = 0; i + 1 < SHADOW; i++) shadow_q[i] <= shadow_q[i+1];
        shadow_count_q <= shadow_count_q - 1'b1;
      end else if (aw_grant && shadow_count_q != SHADOW_W'(SHADOW)) begin
        shadow_q[shadow_count_q] <= aw_grant_id;
        shadow_count_q <= shadow_count_q + 1'b1;
      end

      for (int unsigned k = 0; k < N; k++) begin
        ar_held_q[k] <= ar_held_q[k] + HELD_W'(req[k].ar_valid && rsp[k].ar_ready) -
                        HELD_W'(m_req.ar_valid && m_rsp.ar_ready && m_req.ar.id == id_t'(k));
        aw_held_q[k] <= aw_held_q[k] + HELD_W'(req[k].aw_valid && rsp[k].aw_ready) -
                        HELD_W'(m_req.aw_valid && m_rsp.aw_ready && m_req.aw.id == id_t'(k));
        w_held_q[k] <= w_held_q[k] + HELD_W'(req[k].w_valid && rsp[k].w_ready) -
                       HELD_W'(m_w_fire && m_req.w.data == id_t'(k));
        r_held_q[k] <= r_held_q[k] + HELD_W'(m_rsp.r_valid && m_req.r_ready && m_rsp.r.id == id_t'(k)) -
                       HELD_W'(rsp[k].r_valid && req[k].r_ready);
        b_held_q[k] <= b_held_q[k] + HELD_W'(m_rsp.b_valid && m_req.b_ready && m_rsp.b.id == id_t'(k)) -
                       HELD_W'(rsp[k].b_valid && req[k].b_ready);
      end
    end
  end

  // W AGAINST AW AT THE MASTER
  // AWs taken at the master minus W bursts finished there. It is -1 while a
  // whole W burst has passed its AW, and the next W must then wait.
  logic signed [AHEAD_W-1:0] aw_ahead_q;
  logic                      m_aw_fire;
  logic                      m_w_last;

  assign m_aw_fire = m_req.aw_valid && m_rsp.aw_ready;
  assign m_w_last  = m_w_fire && m_req.w.last;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead_q <= '0;
    end else if (m_aw_fire && !m_w_last) begin
      aw_ahead_q <= aw_ahead_q + AHEAD_W'(1);
    end else if (m_w_last && !m_aw_fire) begin
      aw_ahead_q <= aw_ahead_q - AHEAD_W'(1);
    end
  end

  // STABILITY
  logic ar_stall_q;
  logic aw_stall_q;
  logic w_stall_q;
  f_ax_t ar_past_q;
  f_ax_t aw_past_q;
  f_w_t w_past_q;
  logic [N-1:0] r_stall_q;
  logic [N-1:0] b_stall_q;
  f_r_t [N-1:0] r_past_q;
  f_b_t [N-1:0] b_past_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ar_stall_q <= 1'b0;
      aw_stall_q <= 1'b0;
      w_stall_q  <= 1'b0;
      ar_past_q  <= '0;
      aw_past_q  <= '0;
      w_past_q   <= '0;
      r_stall_q  <= '0;
      b_stall_q  <= '0;
      r_past_q   <= '0;
      b_past_q   <= '0;
    end else begin
      ar_stall_q <= m_req.ar_valid && !m_rsp.ar_ready;
      aw_stall_q <= m_req.aw_valid && !m_rsp.aw_ready;
      w_stall_q  <= m_req.w_valid && !m_rsp.w_ready;
      ar_past_q  <= m_req.ar;
      aw_past_q  <= m_req.aw;
      w_past_q   <= m_req.w;
      for (int unsigned k = 0; k < N; k++) begin
        r_stall_q[k] <= rsp[k].r_valid && !req[k].r_ready;
        b_stall_q[k] <= rsp[k].b_valid && !req[k].b_ready;
        r_past_q[k]  <= rsp[k].r;
        b_past_q[k]  <= rsp[k].b;
      end
    end
  end

  // PROPERTIES
  // W in AW order, W never ahead of an earlier AW, the shadow never overflows
  logic w_in_order;
  logic w_after_aw;
  logic shadow_fits;
  logic signed [AHEAD_W-1:0] shadow_level;

  assign w_in_order = !m_req.w_valid || (shadow_count_q != '0 && m_req.w.data == shadow_q[0]);
  assign shadow_level = {1'b0, shadow_count_q};
  assign w_after_aw = (!m_req.w_valid || aw_ahead_q >= 0) && aw_ahead_q >= -1 &&
                      aw_ahead_q <= shadow_level;
  assign shadow_fits = !(aw_grant && !m_w_pop && shadow_count_q == SHADOW_W'(SHADOW));

`ifdef FORMAL
  assert property (@(posedge clk_i) disable iff (!rst_n) w_in_order);
  assert property (@(posedge clk_i) disable iff (!rst_n) w_after_aw);
  assert property (@(posedge clk_i) disable iff (!rst_n) shadow_fits);
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !(ar_stall_q || aw_stall_q || w_stall_q) ||
                   ((!ar_stall_q || (m_req.ar_valid && m_req.ar == ar_past_q)) &&
                    (!aw_stall_q || (m_req.aw_valid && m_req.aw == aw_past_q)) &&
                    (!w_stall_q || (m_req.w_valid && m_req.w == w_past_q))));
`else
  assert property (@(posedge clk_i) disable iff (!rst_n) m_req.w_valid |->
                   shadow_count_q != '0 && m_req.w.data == shadow_q[0])
  else $error("wz_formal_sys_arb: W beat out of AW order");
  assert property (@(posedge clk_i) disable iff (!rst_n) w_after_aw)
  else $error("wz_formal_sys_arb: W issued before the AW of an earlier burst was taken");
  assert property (@(posedge clk_i) disable iff (!rst_n) aw_grant && !m_w_pop |->
                   shadow_count_q != SHADOW_W'(SHADOW))
  else $error("wz_formal_sys_arb: more granted writes than the arbiter can hold");
  assert property (@(posedge clk_i) disable iff (!rst_n) m_req.ar_valid && !m_rsp.ar_ready |=>
                   m_req.ar_valid && $stable(
      m_req.ar
  ))
  else $error("wz_formal_sys_arb: AR changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_n) m_req.aw_valid && !m_rsp.aw_ready |=>
                   m_req.aw_valid && $stable(
      m_req.aw
  ))
  else $error("wz_formal_sys_arb: AW changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_n) m_req.w_valid && !m_rsp.w_ready |=>
                   m_req.w_valid && $stable(
      m_req.w
  ))
  else $error("wz_formal_sys_arb: W changed while stalled");
`endif

  for (genvar k = 0; k < N; k++) begin : g_props
    // Held transfers stay within the two-entry slices, and an empty slice
    // holds none. W can also be held while it waits for an earlier AW.
    logic requests_held;
    logic responses_held;
    logic routed;
    logic responses_stable;

    assign requests_held = ar_held_q[k] <= HELD_W'(2) && aw_held_q[k] <= HELD_W'(2) &&
                           w_held_q[k] <= HELD_W'(2) && (m_req.ar_valid || ar_held_q[k] == '0) &&
                           (m_req.aw_valid || aw_held_q[k] == '0) &&
                           (m_req.w_valid || aw_ahead_q < 0 || w_held_q[k] == '0);
    assign responses_held = r_held_q[k] <= HELD_W'(2) && b_held_q[k] <= HELD_W'(2) &&
                            (r_out || r_held_q[k] == '0) && (b_out || b_held_q[k] == '0);
    assign routed = (!rsp[k].r_valid || rsp[k].r.id == id_t'(k)) &&
                    (!rsp[k].b_valid || rsp[k].b.id == id_t'(k));
    assign responses_stable = (!r_stall_q[k] || (rsp[k].r_valid && rsp[k].r == r_past_q[k])) &&
                              (!b_stall_q[k] || (rsp[k].b_valid && rsp[k].b == b_past_q[k]));

`ifdef FORMAL
    assert property (@(posedge clk_i) disable iff (!rst_n) requests_held);
    assert property (@(posedge clk_i) disable iff (!rst_n) responses_held);
    assert property (@(posedge clk_i) disable iff (!rst_n) routed);
    assert property (@(posedge clk_i) disable iff (!rst_n) responses_stable);
`else
    assert property (@(posedge clk_i) disable iff (!rst_n) requests_held)
    else $error("wz_formal_sys_arb: request of requester %0d lost or duplicated", k);
    assert property (@(posedge clk_i) disable iff (!rst_n) responses_held)
    else $error("wz_formal_sys_arb: response for requester %0d lost or duplicated", k);
    assert property (@(posedge clk_i) disable iff (!rst_n) rsp[k].r_valid |-> rsp[k].r.id == id_t'(k))
    else $error("wz_formal_sys_arb: read data to requester %0d carries another ID", k);
    assert property (@(posedge clk_i) disable iff (!rst_n) rsp[k].b_valid |-> rsp[k].b.id == id_t'(k))
    else $error("wz_formal_sys_arb: write response to requester %0d carries another ID", k);
    assert property (@(posedge clk_i) disable iff (!rst_n) rsp[k].r_valid && !req[k].r_ready |=>
                     rsp[k].r_valid && $stable(
        rsp[k].r
    ))
    else $error("wz_formal_sys_arb: read data to requester %0d changed while stalled", k);
    assert property (@(posedge clk_i) disable iff (!rst_n) rsp[k].b_valid && !req[k].b_ready |=>
                     rsp[k].b_valid && $stable(
        rsp[k].b
    ))
    else $error("wz_formal_sys_arb: write response to requester %0d changed while stalled", k);
`endif
  end

endmodule
