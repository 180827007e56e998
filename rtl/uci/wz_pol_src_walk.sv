// Polar rate recovery of one block: triangle walk, bit de-selection and sub-block de-interleaving.
module wz_pol_src_walk
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_pol_src_pkg::*;
  import wz_pol_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    // verilator lint_off UNUSEDSIGNAL
    // The information length and parity-check fields concern construction only.
    input wz_pol_code_t code_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [POL_LANE_W-1:0] lane_i,  // lane of the block's first LLR
    input logic drain_i,  // discard the block's beats
    input logic end_i,  // block result taken
    input wz_pol_beat_t beat_i,
    input logic beat_valid_i,
    output logic beat_ready_o,
    input logic rec_valid_i,
    input logic [POL_BEATS_W-1:0] rec_beats_i,
    output logic [POL_UPD_LLRS-1:0] upd_valid_o,
    output logic [POL_UPD_LLRS-1:0][POL_IDX_W-1:0] upd_pos_o,
    output logic [POL_UPD_LLRS-1:0][POL_CH_W-1:0] upd_llr_o,
    input logic upd_ready_i,
    input logic upd_idle_i,
    output logic done_o,  // every beat taken, updates written
    output logic complete_o,  // every LLR recovered, no error
    output logic err_o,
    output logic [UCI_MAG_W-1:0] mag_sum_o
);

  localparam int unsigned LANES = SYS_DATA_W / POL_CH_W;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned STEP_W = UCI_E_W + 1;
  localparam int unsigned MAG_W = POL_CH_W - 1;
  localparam logic [POL_T_W:0] RL_TWO = 2;
  localparam logic [POL_T_W-1:0] H_TWO = 2;
  localparam logic [UCI_E_W:0] K_TWO = 2;

  // BLOCK STATE
  logic                      active_q;
  logic                      drain_q;
  logic                      err_q;
  logic    [    UCI_E_W-1:0] left_q;  // LLRs not yet taken
  logic    [ POL_LANE_W-1:0] lane_q;
  logic    [POL_BEATS_W-1:0] popped_q;
  logic    [  UCI_MAG_W-1:0] mag_q;
  logic    [    UCI_E_W-1:0] e_q;
  logic    [    POL_T_W-1:0] t_q;
  pol_rm_e                   rm_q;
  logic    [POL_LOG_N_W-1:0] log_n_q;
  logic    [    SHIFT_W-1:0] shift_q;  // log2(N / 32)
  logic    [  POL_IDX_W-1:0] punct_q;  // N - E_r

  // TRIANGLE POSITION
  // The current entry sits in row i and column j. The walker keeps k (its
  // index in e), T - i, the rows below it in its column (T - 1 - j - i),
  // j + 1 and T - 1 - j, so both the next entry down and the top of the next
  // column are one add away and two entries are found per cycle.
  logic    [     STEP_W-1:0] k_q;
  logic    [      POL_T_W:0] rl_q;  // T - i
  logic    [    POL_T_W-1:0] h_q;  // T - 1 - j - i
  logic    [     STEP_W-1:0] j1_q;  // j + 1
  logic    [    POL_T_W-1:0] hj_q;  // T - 1 - j

  typedef struct packed {
    logic [STEP_W-1:0]  k;
    logic [POL_T_W:0]   rl;
    logic [POL_T_W-1:0] h;
    logic [STEP_W-1:0]  j1;
    logic [POL_T_W-1:0] hj;
  } walk_t;

  walk_t step1;
  walk_t step2;
  logic down1;
  logic down2;

  logic [STEP_W-1:0] k_down;
  logic [STEP_W-1:0] k_down2;
  logic [STEP_W-1:0] k_top_down;

  assign k_down = k_q + STEP_W'(rl_q);
  assign k_down2 = k_down + STEP_W'(rl_q) - 1'b1;
  assign k_top_down = j1_q + STEP_W'(t_q);

  always_comb begin
    down1 = (h_q != '0) && (k_down < STEP_W'(e_q));
    if (down1) begin
      step1 = '{k: k_down, rl: rl_q - 1'b1, h: h_q - 1'b1, j1: j1_q, hj: hj_q};
      down2 = (h_q != POL_T_W'(1)) && (k_down2 < STEP_W'(e_q));
      if (down2) begin
        step2 = '{k: k_down2, rl: rl_q - RL_TWO, h: h_q - H_TWO, j1: j1_q, hj: hj_q};
      end else begin
        step2 = '{
            k: j1_q,
            rl: (POL_T_W + 1)'(t_q),
            h: hj_q - 1'b1,
            j1: j1_q + 1'b1,
            hj: hj_q - 1'b1
        };
      end
    end else begin
      step1 = '{
          k: j1_q,
          rl: (POL_T_W + 1)'(t_q),
          h: hj_q - 1'b1,
          j1: j1_q + 1'b1,
          hj: hj_q - 1'b1
      };
      down2 = (hj_q != POL_T_W'(1)) && (k_top_down < STEP_W'(e_q));
      if (down2) begin
        step2 = '{
            k: k_top_down,
            rl: POL_T_W'(t_q) - 1'b1,
            h: hj_q - H_TWO,
            j1: j1_q + 1'b1,
            hj: hj_q - 1'b1
        };
      end else begin
        step2 = '{
            k: j1_q + 1'b1,
            rl: (POL_T_W + 1)'(t_q),
            h: hj_q - H_TWO,
            j1: j1_q + K_TWO,
            hj: hj_q - H_TWO
        };
      end
    end
  end

  // EXTRACTION
  logic                                  a_valid_q;
  logic [POL_UPD_LLRS-1:0]               a_entry_q;
  logic [POL_UPD_LLRS-1:0][  STEP_W-1:0] a_k_q;
  logic [POL_UPD_LLRS-1:0][POL_CH_W-1:0] a_llr_q;
  logic                                  b_valid_q;
  logic                                  b_free;
  logic                                  a_free;
  logic                                  beat_mine;
  logic                                  take;
  logic                                  take_two;
  logic                                  pop_llrs;
  logic                                  pop_drain;
  logic [POL_UPD_LLRS-1:0][POL_CH_W-1:0] llr;
  logic [POL_UPD_LLRS-1:0][   MAG_W-1:0] mag;
  logic [  POL_LANE_W-1:0]               take_count;
  logic [  POL_LANE_W-1:0]               lane_next;

  // A beat in the FIFO belongs to this block until the reader's record says
  // how many it requested and that many are taken.
  assign beat_mine = active_q && beat_valid_i && (!rec_valid_i || popped_q != rec_beats_i);
  assign b_free = !b_valid_q || upd_ready_i;
  assign a_free = !a_valid_q || b_free;
  assign take = beat_mine && !drain_q && !beat_i.err && (left_q != '0) && a_free;
  assign take_two = (lane_q != POL_LANE_W'(LANES - 1)) && (left_q != UCI_E_W'(1));
  assign take_count = take_two ? POL_LANE_W'(2) : POL_LANE_W'(1);
  assign lane_next = lane_q + take_count;
  assign pop_llrs = take && ((lane_next == '0) || (left_q == UCI_E_W'(take_count)));
  assign pop_drain = beat_mine && (drain_q || beat_i.err);
  assign beat_ready_o = pop_llrs || pop_drain;

  // Clamp of -128 on input
  always_comb begin
    for (int unsigned e = 0; e < POL_UPD_LLRS; e++) begin
      llr[e] = beat_i.data[POL_CH_W*32'(POL_LANE_W'(32'(lane_q)+e))+:POL_CH_W];
      if (llr[e] == {1'b1, {(POL_CH_W - 1) {1'b0}}}) begin
        llr[e] = {1'b1, {(POL_CH_W - 2) {1'b0}}, 1'b1};
      end
      mag[e] = llr[e][POL_CH_W-1] ? MAG_W'(-llr[e]) : MAG_W'(llr[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      drain_q   <= 1'b0;
      err_q     <= 1'b0;
      left_q    <= '0;
      lane_q    <= '0;
      popped_q  <= '0;
      mag_q     <= '0;
      e_q       <= '0;
      t_q       <= '0;
      rm_q      <= RM_REPEAT;
      log_n_q   <= '0;
      shift_q   <= '0;
      punct_q   <= '0;
      k_q       <= '0;
      rl_q      <= '0;
      h_q       <= '0;
      j1_q      <= '0;
      hj_q      <= '0;
      a_valid_q <= 1'b0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        drain_q  <= drain_i;
        err_q    <= 1'b0;
        left_q   <= code_i.e;
        lane_q   <= lane_i;
        popped_q <= '0;
        mag_q    <= '0;
        e_q      <= code_i.e;
        t_q      <= code_i.t;
        rm_q     <= code_i.rm;
        log_n_q  <= code_i.log_n;
        shift_q  <= SHIFT_W'(code_i.log_n - POL_LOG_N_MIN);
        punct_q  <= POL_IDX_W'((32'd1 << code_i.log_n) - 32'(code_i.e));
        k_q      <= '0;
        rl_q     <= (POL_T_W + 1)'(code_i.t);
        h_q      <= code_i.t - 1'b1;
        j1_q     <= STEP_W'(1);
        hj_q     <= code_i.t - 1'b1;
      end else begin
        if (end_i) begin
          active_q <= 1'b0;
        end
        if (beat_ready_o) begin
          popped_q <= popped_q + 1'b1;
        end
        if (pop_drain && beat_i.err) begin
          err_q   <= 1'b1;
          drain_q <= 1'b1;
        end
        if (take) begin
          lane_q <= lane_next;
          left_q <= left_q - UCI_E_W'(take_count);
          mag_q <= mag_q + UCI_MAG_W'(mag[0]) + (take_two ? UCI_MAG_W'(mag[1]) : '0);
          {k_q, rl_q, h_q, j1_q, hj_q} <= take_two ? step2 : step1;
        end
      end

      if (take) begin
        a_valid_q <= 1'b1;
      end else if (b_free) begin
        a_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      a_entry_q <= {take_two, 1'b1};
      a_k_q     <= {step1.k, k_q};
      a_llr_q   <= llr;
    end
  end

  // POSITION
  // y index by bit de-selection, then d index J(n) through the pattern
  logic [POL_UPD_LLRS-1:0][POL_IDX_W-1:0] pos;
  logic [POL_UPD_LLRS-1:0][POL_IDX_W-1:0] y_idx;
  logic [POL_UPD_LLRS-1:0][          4:0] sub;
  logic [   POL_IDX_W-1:0]                offset_mask;
  logic [   POL_IDX_W-1:0]                n_mask;

  assign offset_mask = (POL_IDX_W'(1) << shift_q) - 1'b1;
  assign n_mask = POL_IDX_W'((32'd1 << log_n_q) - 1);

  always_comb begin
    for (int unsigned e = 0; e < POL_UPD_LLRS; e++) begin
      case (rm_q)
        RM_PUNCTURE: y_idx[e] = POL_IDX_W'(a_k_q[e]) + punct_q;
        RM_SHORTEN:  y_idx[e] = POL_IDX_W'(a_k_q[e]);
        default:     y_idx[e] = POL_IDX_W'(a_k_q[e]) & n_mask;
      endcase
      sub[e] = 5'(y_idx[e] >> shift_q);
      pos[e] = (POL_IDX_W'(POL_SUBBLOCK_P[sub[e]]) << shift_q) | (y_idx[e] & offset_mask);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (b_free) begin
      b_valid_q <= a_valid_q;
    end
  end

  logic [POL_UPD_LLRS-1:0] b_entry_q;

  always_ff @(posedge clk_i) begin
    if (b_free && a_valid_q) begin
      b_entry_q <= a_entry_q;
      upd_pos_o <= pos;
      upd_llr_o <= a_llr_q;
    end
  end

  assign upd_valid_o = b_valid_q ? b_entry_q : '0;

  // BLOCK END
  assign done_o = active_q && rec_valid_i && (popped_q == rec_beats_i) && !a_valid_q && !b_valid_q &&
      upd_idle_i;
  assign complete_o = (left_q == '0) && !err_q;
  assign err_o = err_q;
  assign mag_sum_o = mag_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q || done_o)
  else $error("wz_pol_src_walk: block started before the last one ended");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && !drain_i |->
                   32'(code_i.t) * (32'(code_i.t) + 1) >= 2 * 32'(code_i.e) &&
                   32'(code_i.t) * (32'(code_i.t) - 1) < 2 * 32'(code_i.e))
  else $error("wz_pol_src_walk: T is not the smallest triangle for E_r");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> k_q < STEP_W'(e_q))
  else $error("wz_pol_src_walk: triangle entry beyond E_r");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && take_two |-> step1.k < STEP_W'(e_q))
  else $error("wz_pol_src_walk: second triangle entry beyond E_r");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i && active_q |-> popped_q <= rec_beats_i)
  else $error("wz_pol_src_walk: more beats taken than the reader requested");
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_o != '0 && !upd_ready_i |=>
                   upd_valid_o == $past(
      upd_valid_o
  ) && upd_pos_o == $past(
      upd_pos_o
  ))
  else $error("wz_pol_src_walk: update changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_o[0] |->
                   32'(upd_pos_o[0]) < (32'd1 << log_n_q))
  else $error("wz_pol_src_walk: position beyond N");
`endif

endmodule
