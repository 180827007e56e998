// Per-job segmentation and rate-matching parameter engine.
module wz_seg
  import wz_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type req_t = wz_pkg::wz_seg_req_t,
    parameter type rsp_t = wz_pkg::wz_seg_rsp_t
) (
    input  logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  req_t req_i,
    input  logic req_valid_i,
    output logic req_ready_o,
    output rsp_t rsp_o,
    output logic rsp_valid_o,
    input  logic rsp_ready_i
);

  localparam int unsigned DIVIDEND_W = 24;
  localparam int unsigned DIVISOR_W = 16;
  localparam int unsigned QBITS_W = $clog2(DIVIDEND_W + 1);
  localparam int unsigned B_W = TBS_W + 5;
  localparam int unsigned C_W = CB_W + 2;
  localparam int unsigned POS_W = NCB_W;
  localparam int unsigned LQM_W = 7;
  localparam int unsigned NUM_ZC = 51;

  // LIFTING SIZES, TS 38.212 table 5.3.2-1 in increasing order
  // verilog_format: off
  localparam int unsigned ZC_VALUE[NUM_ZC] = '{
      2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 18, 20,
      22, 24, 26, 28, 30, 32, 36, 40, 44, 48, 52, 56, 60, 64, 72, 80,
      88, 96, 104, 112, 120, 128, 144, 160, 176, 192, 208, 224, 240, 256, 288, 320,
      352, 384
  };
  localparam int unsigned ZC_SET[NUM_ZC] = '{
      0, 1, 0, 2, 1, 3, 0, 4, 2, 5, 1, 6, 3, 7, 0, 4, 2,
      5, 1, 6, 3, 7, 0, 4, 2, 5, 1, 6, 3, 7, 0, 4, 2,
      5, 1, 6, 3, 7, 0, 4, 2, 5, 1, 6, 3, 7, 0, 4, 2,
      5, 1
  };
  // verilog_format: on

  typedef enum logic [4:0] {
    S_IDLE,
    S_C_DIV,
    S_KP_DIV,
    S_ZC_CMP,
    S_ZC_PICK,
    S_DIMS,
    S_FILL_DIV,
    S_GP_DIV,
    S_EP_DIV,
    S_E,
    S_ALIGN_DIV,
    S_K0_MUL,
    S_K0_DIV,
    S_K0_SCALE,
    S_ROW_SETUP,
    S_ROW_RANK,
    S_ROW_MOD_DIV,
    S_ROW_STEP,
    S_ROW_POS_DIV,
    S_RSP
  } state_e;

  state_e state_q;
  logic div_pending_q;
  logic active_q;  // low in reset so that ready stays low

  // verilator lint_off UNUSEDSIGNAL
  // Slot, CRC type and Qm are consumed when the request is accepted.
  wz_seg_req_t req_q;
  // verilator lint_on UNUSEDSIGNAL
  wz_seg_rsp_t rsp_q;

  logic [B_W-1:0] b_q;
  logic [K_W-1:0] kcb_q;
  logic big_q;  // B above K_cb, several code blocks
  logic [4:0] kb_q;
  logic [NUM_ZC-1:0] zc_fit_q;
  logic [LQM_W-1:0] lqm_q;
  logic [G_W-1:0] gp_q;  // G' per layer and symbol
  logic [G_W-1:0] ep_q;  // floor(G' / C)
  logic [G_W-1:0] ep_ceil_q;  // ceil(G' / C)
  logic [C_W-1:0] grem_q;  // G' mod C
  logic [20:0] k0_prod_q;
  logic [5:0] k0_mult_q;
  logic [POS_W-1:0] fill_start_q;
  logic [POS_W-1:0] fill_end_q;  // clipped to Ncb
  logic [POS_W-1:0] fill_in_q;  // filler positions inside the buffer
  logic [POS_W-1:0] cycle_q;  // non-filler positions per turn
  logic [POS_W-1:0] rank0_q;
  logic [G_W-1:0] step_q;  // E / Qm
  logic [POS_W-1:0] step_mod_q;
  logic [POS_W-1:0] rank_q;
  logic [POS_W-1:0] pos_q;
  logic esel_q;
  logic [2:0] row_q;

  // DIVIDER
  logic div_start;
  logic div_launch_q;
  logic [DIVIDEND_W-1:0] div_dividend_q;
  logic [DIVISOR_W-1:0] div_divisor_q;
  logic [QBITS_W-1:0] div_qbits_q;
  logic [DIVIDEND_W-1:0] div_dividend;
  logic [DIVISOR_W-1:0] div_divisor;
  logic [QBITS_W-1:0] div_qbits;
  logic div_busy;
  logic div_done;
  logic [DIVIDEND_W-1:0] div_quotient;
  logic [DIVISOR_W-1:0] div_remainder;

  wz_seg_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W)
  ) u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (div_launch_q),
      .dividend_i (div_dividend_q),
      .divisor_i  (div_divisor_q),
      .qbits_i    (div_qbits_q),
      .busy_o     (div_busy),
      .done_o     (div_done),
      .quotient_o (div_quotient),
      .remainder_o(div_remainder)
  );

  logic div_state;

  always_comb begin
    div_state = 1'b1;
    div_dividend = '0;
    div_divisor = '0;
    div_qbits = '0;
    unique case (state_q)
      S_C_DIV: begin
        div_dividend = DIVIDEND_W'(b_q) + DIVIDEND_W'(kcb_q) - DIVIDEND_W'('d25);
        div_divisor = DIVISOR_W'(kcb_q) - DIVISOR_W'('d24);
        div_qbits = QBITS_W'('d11);
      end
      S_KP_DIV: begin
        div_dividend = DIVIDEND_W'(b_q) + DIVIDEND_W'(rsp_q.c) - DIVIDEND_W'('d1);
        div_divisor = DIVISOR_W'(rsp_q.c);
        div_qbits = QBITS_W'(KP_W);
      end
      S_FILL_DIV: begin
        div_dividend = DIVIDEND_W'(rsp_q.kp);
        div_divisor = DIVISOR_W'(rsp_q.zc);
        div_qbits = QBITS_W'('d5);
      end
      S_GP_DIV: begin
        div_dividend = req_q.g;
        div_divisor = DIVISOR_W'(lqm_q);
        div_qbits = QBITS_W'(G_W);
      end
      S_EP_DIV: begin
        div_dividend = gp_q;
        div_divisor = DIVISOR_W'(rsp_q.c);
        div_qbits = QBITS_W'(G_W);
      end
      S_ALIGN_DIV: begin
        div_dividend = DIVIDEND_W'(req_q.tbs) + DIVIDEND_W'('d24);
        div_divisor = DIVISOR_W'({rsp_q.c, 3'b000});
        div_qbits = QBITS_W'('d18);
      end
      S_K0_DIV: begin
        div_dividend = DIVIDEND_W'(k0_prod_q);
        div_divisor = DIVISOR_W'(rsp_q.n);
        div_qbits = QBITS_W'('d6);
      end
      S_ROW_MOD_DIV: begin
        div_dividend = step_q;
        div_divisor = DIVISOR_W'(cycle_q);
        div_qbits = QBITS_W'(G_W);
      end
      S_ROW_POS_DIV: begin
        div_dividend = DIVIDEND_W'(pos_q);
        div_divisor = DIVISOR_W'(rsp_q.zc);
        div_qbits = QBITS_W'(COL_W);
      end
      S_IDLE, S_ZC_CMP, S_ZC_PICK, S_DIMS, S_E, S_K0_MUL, S_K0_SCALE, S_ROW_SETUP, S_ROW_RANK,
          S_ROW_STEP, S_RSP:
      div_state = 1'b0;
    endcase
  end

  assign div_start = div_state && !div_pending_q;

  // Operands are registered for a cycle before the divider starts, to keep the adds off its path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_launch_q <= 1'b0;
      div_dividend_q <= '0;
      div_divisor_q <= '0;
      div_qbits_q <= '0;
    end else begin
      div_launch_q <= div_start;
      if (div_start) begin
        div_dividend_q <= div_dividend;
        div_divisor_q <= div_divisor;
        div_qbits_q <= div_qbits;
      end
    end
  end

  // LIFTING SIZE COMPARE
  logic [NUM_ZC-1:0] zc_fit;

  always_comb begin
    for (int unsigned z = 0; z < NUM_ZC; z++) begin
      zc_fit[z] = (K_W'(kb_q) * K_W'(ZC_VALUE[z]) >= rsp_q.kp);
    end
  end

  // The fit vector is monotonic, so the lowest set bit is the smallest lifting size.
  logic [ZC_W-1:0] zc_pick;
  logic [2:0] ils_pick;

  always_comb begin
    zc_pick  = '0;
    ils_pick = '0;
    for (int z = NUM_ZC - 1; z >= 0; z--) begin
      if (zc_fit_q[z]) begin
        zc_pick  = ZC_W'(ZC_VALUE[z]);
        ils_pick = 3'(ZC_SET[z]);
      end
    end
  end

  // REQUEST DECODE
  logic [B_W-1:0] b_next;
  logic [K_W-1:0] kcb_next;

  always_comb begin
    if (req_i.crc_type == CRC_TYPE_16) begin
      b_next = B_W'(req_i.tbs) + B_W'('d16);
    end else if (req_i.crc_type == CRC_TYPE_NONE) begin
      b_next = B_W'(req_i.tbs);
    end else begin
      b_next = B_W'(req_i.tbs) + B_W'('d24);
    end
    kcb_next = req_i.bg2 ? K_W'(KCB_BG2) : K_W'(KCB_BG1);
  end

  // RATE-MATCHING HELPERS
  logic [POS_W-1:0] ncb_next;
  logic [POS_W:0] rank_sum;
  logic [POS_W-1:0] rank_wrap;
  logic [5:0] k0_mult;

  assign ncb_next  = (req_q.lbrm && (req_q.n_ref < 32'(rsp_q.n))) ? POS_W'(req_q.n_ref) : rsp_q.n;
  assign rank_sum  = {1'b0, rank_q} + {1'b0, step_mod_q};
  assign rank_wrap = rank_sum[POS_W-1:0] - cycle_q;

  always_comb begin
    case ({
      req_q.bg2, req_q.rv
    })
      3'b0_01: k0_mult = 6'd17;
      3'b0_10: k0_mult = 6'd33;
      3'b0_11: k0_mult = 6'd56;
      3'b1_01: k0_mult = 6'd13;
      3'b1_10: k0_mult = 6'd25;
      3'b1_11: k0_mult = 6'd43;
      default: k0_mult = 6'd0;
    endcase
  end

  // SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      div_pending_q <= 1'b0;
      active_q <= 1'b0;
      req_q <= '0;
      rsp_q <= '0;
      b_q <= '0;
      kcb_q <= '0;
      big_q <= 1'b0;
      kb_q <= 5'd22;
      zc_fit_q <= '0;
      lqm_q <= '0;
      gp_q <= '0;
      ep_q <= '0;
      ep_ceil_q <= '0;
      grem_q <= '0;
      k0_prod_q <= '0;
      k0_mult_q <= '0;
      fill_start_q <= '0;
      fill_end_q <= '0;
      fill_in_q <= '0;
      cycle_q <= '0;
      rank0_q <= '0;
      step_q <= '0;
      step_mod_q <= '0;
      rank_q <= '0;
      pos_q <= '0;
      esel_q <= 1'b0;
      row_q <= '0;
    end else begin
      active_q <= 1'b1;
      if (div_start) begin
        div_pending_q <= 1'b1;
      end
      if (div_done) begin
        div_pending_q <= 1'b0;
      end

      unique case (state_q)
        S_IDLE: begin
          if (req_valid_i && active_q) begin
            req_q <= req_i;
            rsp_q <= '0;
            rsp_q.slot <= req_i.slot;
            b_q <= b_next;
            kcb_q <= kcb_next;
            big_q <= (b_next > B_W'(kcb_next));
            lqm_q <= LQM_W'(req_i.layers) * LQM_W'(req_i.qm);
            if (!req_i.bg2) begin
              kb_q <= 5'd22;
            end else if (b_next > B_W'('d640)) begin
              kb_q <= 5'd10;
            end else if (b_next > B_W'('d560)) begin
              kb_q <= 5'd9;
            end else if (b_next > B_W'('d192)) begin
              kb_q <= 5'd8;
            end else begin
              kb_q <= 5'd6;
            end
            state_q <= S_C_DIV;
          end
        end

        // Code-block count and K'
        S_C_DIV: begin
          if (div_done) begin
            rsp_q.b_bits <= b_q;
            rsp_q.c <= big_q ? C_W'(div_quotient) : C_W'('d1);
            rsp_q.l_cb <= big_q ? 5'd24 : 5'd0;
            state_q <= S_KP_DIV;
          end
        end

        S_KP_DIV: begin
          if (div_done) begin
            rsp_q.kp <= KP_W'(div_quotient) + KP_W'(rsp_q.l_cb);
            state_q  <= S_ZC_CMP;
          end
        end

        // Lifting size
        S_ZC_CMP: begin
          zc_fit_q <= zc_fit;
          rsp_q.kb <= kb_q;
          state_q  <= S_ZC_PICK;
        end

        S_ZC_PICK: begin
          rsp_q.zc <= zc_pick;
          rsp_q.ils <= ils_pick;
          rsp_q.seg_ok <= |zc_fit_q;
          state_q <= S_DIMS;
        end

        S_DIMS: begin
          if (req_q.bg2) begin
            rsp_q.k <= K_W'(BG2_SYS_COLS) * K_W'(rsp_q.zc);
            rsp_q.n <= NCB_W'('d50) * NCB_W'(rsp_q.zc);
          end else begin
            rsp_q.k <= K_W'(BG1_SYS_COLS) * K_W'(rsp_q.zc);
            rsp_q.n <= NCB_W'('d66) * NCB_W'(rsp_q.zc);
          end
          fill_start_q <= POS_W'(rsp_q.kp) - POS_W'({rsp_q.zc, 1'b0});
          state_q <= S_FILL_DIV;
        end

        S_FILL_DIV: begin
          rsp_q.ncb <= ncb_next;
          rsp_q.f <= rsp_q.k - rsp_q.kp;
          fill_end_q <= POS_W'(rsp_q.k) - POS_W'({rsp_q.zc, 1'b0});
          if (div_done) begin
            rsp_q.fill_pos.col <= COL_W'(div_quotient);
            rsp_q.fill_pos.lane <= ZC_W'(div_remainder);
            state_q <= S_GP_DIV;
          end
        end

        // E split
        S_GP_DIV: begin
          if (div_done) begin
            gp_q <= div_quotient;
            state_q <= S_EP_DIV;
          end
        end

        S_EP_DIV: begin
          if (div_done) begin
            ep_q <= div_quotient;
            ep_ceil_q <= div_quotient + G_W'(div_remainder != '0);
            grem_q <= C_W'(div_remainder);
            state_q <= S_E;
          end
        end

        S_E: begin
          rsp_q.e0 <= E_W'(lqm_q) * ep_q;
          rsp_q.e1 <= E_W'(lqm_q) * ep_ceil_q;
          rsp_q.n_e0 <= CB_W'(rsp_q.c - grem_q);
          state_q <= S_ALIGN_DIV;
        end

        S_ALIGN_DIV: begin
          if (div_done) begin
            rsp_q.seg_align_ok <= (rsp_q.c == C_W'('d1)) || (div_remainder == '0);
            state_q <= S_K0_MUL;
          end
        end

        // Start position k0
        S_K0_MUL: begin
          k0_prod_q <= 21'(k0_mult) * 21'(rsp_q.ncb);
          if (fill_end_q > rsp_q.ncb) begin
            fill_end_q <= rsp_q.ncb;
          end
          state_q <= S_K0_DIV;
        end

        S_K0_DIV: begin
          if (div_done) begin
            k0_mult_q <= 6'(div_quotient);
            state_q   <= S_K0_SCALE;
          end
        end

        S_K0_SCALE: begin
          rsp_q.k0  <= NCB_W'(k0_mult_q) * NCB_W'(rsp_q.zc);
          fill_in_q <= (fill_end_q > fill_start_q) ? fill_end_q - fill_start_q : '0;
          state_q   <= S_ROW_SETUP;
        end

        // Row start points
        S_ROW_SETUP: begin
          cycle_q <= rsp_q.ncb - fill_in_q;
          if (rsp_q.k0 < fill_start_q) begin
            rank0_q <= rsp_q.k0;
          end else if (rsp_q.k0 < fill_end_q) begin
            rank0_q <= fill_start_q;
          end else begin
            rank0_q <= rsp_q.k0 - fill_in_q;
          end
          esel_q  <= 1'b0;
          state_q <= S_ROW_RANK;
        end

        // A start inside the filler that ends at Ncb wraps to rank 0.
        S_ROW_RANK: begin
          if (rank0_q >= cycle_q) begin
            rank0_q <= '0;
          end
          step_q  <= G_W'(req_q.layers) * (esel_q ? ep_ceil_q : ep_q);
          row_q   <= '0;
          state_q <= S_ROW_MOD_DIV;
        end

        S_ROW_MOD_DIV: begin
          if (div_done) begin
            step_mod_q <= POS_W'(div_remainder);
            rank_q <= rank0_q;
            pos_q <= (rank0_q < fill_start_q) ? rank0_q : rank0_q + fill_in_q;
            state_q <= S_ROW_POS_DIV;
          end
        end

        S_ROW_POS_DIV: begin
          if (div_done) begin
            rsp_q.row_start[esel_q][row_q].col <= COL_W'(div_quotient) + COL_W'('d2);
            rsp_q.row_start[esel_q][row_q].lane <= ZC_W'(div_remainder);
            row_q <= row_q + 1'b1;
            if (row_q != 3'(ROW_STREAMS - 1)) begin
              rank_q  <= (rank_sum < {1'b0, cycle_q}) ? rank_sum[POS_W-1:0] : rank_wrap;
              state_q <= S_ROW_STEP;
            end else if (!esel_q) begin
              esel_q  <= 1'b1;
              state_q <= S_ROW_RANK;
            end else begin
              state_q <= S_RSP;
            end
          end
        end

        S_ROW_STEP: begin
          pos_q   <= (rank_q < fill_start_q) ? rank_q : rank_q + fill_in_q;
          state_q <= S_ROW_POS_DIV;
        end

        S_RSP: begin
          if (rsp_ready_i) begin
            state_q <= S_IDLE;
          end
        end

      endcase
    end
  end

  assign req_ready_o = (state_q == S_IDLE) && active_q;
  assign rsp_valid_o = (state_q == S_RSP);
  assign rsp_o = rsp_t'(rsp_q);

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (CFG.max_cb < (1 << (CB_W + 2)) - 1)
    else $fatal(1, "wz_seg: the C field cannot show a count above max_cb");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("wz_seg: response dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("wz_seg: request dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && req_ready_o |=> !req_ready_o)
  else $error("wz_seg: second request accepted while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_launch_q |-> !div_busy)
  else $error("wz_seg: divider started while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_done |-> div_pending_q)
  else $error("wz_seg: divider result without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_ready_o && rsp_valid_o))
  else $error("wz_seg: request and response phases overlap");
`endif

endmodule
