// Validation and code parameters of one UCI job, computed over a few cycles without a divider.
module wz_ucq_code
  import wz_pkg::*;
  import wz_uci_pkg::*;
(
    input  logic                          clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                          req_valid_i,
    output logic                          req_ready_o,
    input  logic         [   UCI_A_W-1:0] a_i,
    input  logic         [UCI_EUCI_W-1:0] e_uci_i,
    input  logic                          misaligned_i,  // an address not 16-byte aligned
    output logic                          rsp_valid_o,   // one cycle, with the fields
    output logic         [           7:0] status_o,
    output logic                          two_seg_o,
    output logic                          filler_o,
    output wz_pol_code_t                  code_o
);

  localparam int unsigned K_EXT_W = UCI_A_W + 1;  // K before range checks, A up to 2047
  localparam int unsigned E9_W = UCI_E_W + 4;  // 9 E_r
  localparam int unsigned TRI_W = UCI_E_W + 1;  // 2 E_r and the parts of t (t + 1)
  localparam int unsigned TRI_BITS = 7;  // the search finds T - 1, at most 127
  localparam logic [UCI_A_W-1:0] A_CRC11 = UCI_A_W'(UCI_CRC11_A_MIN);
  localparam logic [UCI_EUCI_W-1:0] E_LIMIT = UCI_EUCI_W'(UCI_E_MAX);

  typedef enum logic [3:0] {
    P_IDLE,
    P_SEG,
    P_SIZE,
    P_K,
    P_CHECK,
    P_LOG,
    P_MODE,
    P_TRI,
    P_DONE
  } param_state_e;

  param_state_e                  state_q;
  logic         [   UCI_A_W-1:0] a_q;
  logic         [UCI_EUCI_W-1:0] e_uci_q;
  logic                          misaligned_q;

  // ceil(log2 x) for x >= 1, from the leading one of x - 1
  function automatic logic [POL_LOG_N_W-1:0] ceil_log2(input logic [UCI_E_W-1:0] x);
    logic [UCI_E_W-1:0] below;
    logic [POL_LOG_N_W-1:0] bits;
    below = x - 1'b1;
    bits  = '0;
    for (int unsigned i = 0; i < UCI_E_W; i++) begin
      if (below[i]) bits = POL_LOG_N_W'(i + 1);
    end
    return bits;
  endfunction

  // SEGMENTS AND CRC
  logic small_a_q;
  logic big_a_q;
  logic crc11_q;
  logic two_q;
  logic e_zero_q;

  // SIZES
  logic [UCI_EUCI_W-1:0] e_r_full;
  logic [UCI_E_W-1:0] e_r_q;
  logic [UCI_A_W-1:0] half_q;  // A' / C, the payload of a segment with its filler bit
  logic filler_q;
  logic bad_e_q;

  assign e_r_full = two_q ? (e_uci_q >> 1) : e_uci_q;

  // K
  logic [K_EXT_W-1:0] k_q;
  logic [K_EXT_W-1:0] k_pc_q;  // K + n_PC
  logic [K_EXT_W-1:0] k_wm_q;  // K + 189, n_PC^wm is 1 when E_r exceeds it

  // CHECKS AND LOGARITHMS
  logic k_gt_e_q;
  logic pc_wm_q;
  logic [POL_LOG_N_W-1:0] m_q;  // ceil(log2 E_r)
  logic [POL_LOG_N_W-1:0] log_k_q;  // ceil(log2 K)
  logic [E9_W-1:0] e9_q;  // 9 E_r
  logic [E9_W-1:0] e7_q;  // 7 E_r
  logic [E9_W-1:0] k16;

  assign k16 = E9_W'(k_q) << 4;

  // CODE LENGTH
  logic [POL_LOG_N_W-1:0] n1;
  logic [POL_LOG_N_W-1:0] n2;
  logic [POL_LOG_N_W-1:0] n_low;
  logic [POL_LOG_N_W-1:0] log_n;
  logic [POL_LOG_N_W-1:0] log_n_q;
  logic [E9_W-1:0] e8;
  logic [E9_W-1:0] half_n9;  // 9 * 2^(m - 1)

  assign e8 = E9_W'(e_r_q) << 3;
  assign half_n9 = (E9_W'(1) << (m_q + 4'd2)) | (E9_W'(1) << (m_q - 4'd1));
  assign n1 = ((e8 <= half_n9) && (k16 < e9_q)) ? m_q - 4'd1 : m_q;
  assign n2 = log_k_q + 4'd3;
  assign n_low = (n1 < n2) ? n1 : n2;

  always_comb begin
    log_n = n_low;
    if (log_n > 4'(POL_LOG_N_MAX)) log_n = 4'(POL_LOG_N_MAX);
    if (log_n < 4'(POL_LOG_N_MIN)) log_n = 4'(POL_LOG_N_MIN);
  end

  // RATE MATCHING MODE
  pol_rm_e rm_q;
  logic [UCI_E_W-1:0] n_value;

  assign n_value = UCI_E_W'(1) << log_n_q;

  // TRIANGLE
  // A binary search from bit 6 down finds the largest t with t (t + 1) < 2 E_r,
  // and T = t + 1. Setting bit b of t adds 2^b (2t + 2^b + 1) to t (t + 1).
  // The bits of t below b + 1 are still zero, so that term is the OR of
  // t << (b + 1), kept shifted in a register, and 2^(2b) + 2^b, which is 2
  // for b = 0. The search keeps 2 E_r - t (t + 1), so a step is one compare
  // and one subtract side by side.
  logic [TRI_BITS-1:0] tri_t_q;
  logic [TRI_W-1:0] tri_left_q;  // 2 E_r - t (t + 1)
  logic [TRI_W-1:0] tri_shift_q;  // t << (b + 1)
  logic [2:0] tri_bit_q;
  logic [TRI_W-1:0] tri_low;
  logic [TRI_W-1:0] tri_term;
  logic tri_take;

  assign tri_low = (tri_bit_q == '0) ? TRI_W'(2) :
      (TRI_W'(1) << {tri_bit_q, 1'b0}) | (TRI_W'(1) << tri_bit_q);
  assign tri_term = tri_shift_q | tri_low;
  assign tri_take = tri_term < tri_left_q;

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= P_IDLE;
      a_q <= '0;
      e_uci_q <= '0;
      misaligned_q <= 1'b0;
      small_a_q <= 1'b0;
      big_a_q <= 1'b0;
      crc11_q <= 1'b0;
      two_q <= 1'b0;
      e_zero_q <= 1'b0;
      e_r_q <= '0;
      half_q <= '0;
      filler_q <= 1'b0;
      bad_e_q <= 1'b0;
      k_q <= '0;
      k_pc_q <= '0;
      k_wm_q <= '0;
      k_gt_e_q <= 1'b0;
      pc_wm_q <= 1'b0;
      m_q <= '0;
      log_k_q <= '0;
      e9_q <= '0;
      e7_q <= '0;
      log_n_q <= '0;
      rm_q <= RM_REPEAT;
      tri_t_q <= '0;
      tri_left_q <= '0;
      tri_shift_q <= '0;
      tri_bit_q <= '0;
    end else begin
      unique case (state_q)
        P_IDLE: begin
          if (req_valid_i) begin
            a_q <= a_i;
            e_uci_q <= e_uci_i;
            misaligned_q <= misaligned_i;
            state_q <= P_SEG;
          end
        end
        P_SEG: begin
          small_a_q <= a_q < UCI_A_W'(UCI_A_MIN);
          big_a_q <= a_q > UCI_A_W'(UCI_A_MAX);
          crc11_q <= a_q >= A_CRC11;
          two_q <= (a_q >= UCI_A_W'(UCI_SEG_A_MIN)) ||
              ((a_q >= UCI_A_W'(UCI_SEG_A_MIN_E)) && (e_uci_q >= UCI_EUCI_W'(UCI_SEG_E_MIN)));
          e_zero_q <= e_uci_q == '0;
          state_q <= P_SIZE;
        end
        P_SIZE: begin
          e_r_q <= e_r_full[UCI_E_W-1:0];
          bad_e_q <= e_zero_q || (e_r_full > E_LIMIT);
          half_q <= two_q ? UCI_A_W'((K_EXT_W'(a_q) + 1'b1) >> 1) : a_q;
          filler_q <= two_q && a_q[0];
          state_q <= P_K;
        end
        P_K: begin
          k_q <= K_EXT_W'(half_q) + (crc11_q ? K_EXT_W'(CRC11_LEN) : K_EXT_W'(CRC6_LEN));
          k_pc_q <= K_EXT_W'(half_q) + (crc11_q ? K_EXT_W'(CRC11_LEN) : K_EXT_W'(CRC6_LEN + POL_NPC));
          k_wm_q <= K_EXT_W'(half_q) + K_EXT_W'(CRC6_LEN + POL_WM_LIMIT - POL_NPC);
          state_q <= P_CHECK;
        end
        P_CHECK: begin
          k_gt_e_q <= UCI_E_W'(k_pc_q) > e_r_q;
          pc_wm_q <= !crc11_q && (e_r_q > UCI_E_W'(k_wm_q));
          m_q <= ceil_log2(e_r_q);
          log_k_q <= ceil_log2(UCI_E_W'(k_q));
          e9_q <= (E9_W'(e_r_q) << 3) + E9_W'(e_r_q);
          e7_q <= (E9_W'(e_r_q) << 3) - E9_W'(e_r_q);
          state_q <= P_LOG;
        end
        P_LOG: begin
          log_n_q <= log_n;
          state_q <= P_MODE;
        end
        P_MODE: begin
          if (e_r_q >= n_value) rm_q <= RM_REPEAT;
          else if (k16 <= e7_q) rm_q <= RM_PUNCTURE;
          else rm_q <= RM_SHORTEN;
          tri_t_q <= '0;
          tri_left_q <= {e_r_q, 1'b0};
          tri_shift_q <= '0;
          tri_bit_q <= 3'(TRI_BITS - 1);
          state_q <= P_TRI;
        end
        P_TRI: begin
          if (tri_take) begin
            tri_t_q[tri_bit_q] <= 1'b1;
            tri_left_q <= tri_left_q - tri_term;
            tri_shift_q <= (tri_shift_q | (TRI_W'(1) << {tri_bit_q, 1'b1})) >> 1;
          end else begin
            tri_shift_q <= tri_shift_q >> 1;
          end
          tri_bit_q <= tri_bit_q - 1'b1;
          if (tri_bit_q == '0) begin
            state_q <= P_DONE;
          end
        end
        P_DONE: begin
          state_q <= P_IDLE;
        end
      endcase
    end
  end

  // STATUS, in the order of the rules
  always_comb begin
    status_o = ST_OK;
    if (small_a_q) status_o = ST_UCI_SMALL_A;
    else if (big_a_q) status_o = ST_UCI_BAD_A;
    else if (bad_e_q) status_o = ST_UCI_BAD_E;
    else if (k_gt_e_q) status_o = ST_UCI_K_GT_E;
    else if (misaligned_q) status_o = ST_BAD_ALIGN;
  end

  assign req_ready_o = (state_q == P_IDLE);
  assign rsp_valid_o = (state_q == P_DONE);
  assign two_seg_o = two_q;
  assign filler_o = filler_q;

  always_comb begin
    code_o = '0;
    code_o.log_n = log_n_q;
    code_o.k = POL_K_W'(k_q);
    code_o.crc11 = crc11_q;
    code_o.pc = !crc11_q;
    code_o.pc_wm = pc_wm_q;
    code_o.rm = rm_q;
    code_o.e = e_r_q;
    code_o.t = POL_T_W'(tri_t_q) + 1'b1;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |=> !rsp_valid_o)
  else $error("wz_ucq_code: response held for more than one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && req_ready_o |=> !req_ready_o)
  else $error("wz_ucq_code: second request taken while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o && status_o == ST_OK |->
                   code_o.log_n >= 4'(POL_LOG_N_MIN) && code_o.log_n <= 4'(POL_LOG_N_MAX) &&
                   32'(code_o.k) + 32'(code_o.pc ? POL_NPC : 0) <= 32'(code_o.e) &&
                   32'(code_o.e) <= UCI_E_MAX && 32'(code_o.k) <= 32'(1 << code_o.log_n))
  else $error("wz_ucq_code: accepted code out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o && status_o == ST_OK |->
                   32'(code_o.t) * (32'(code_o.t) + 1) >= 2 * 32'(code_o.e) &&
                   (32'(code_o.t) - 1) * 32'(code_o.t) < 2 * 32'(code_o.e))
  else $error("wz_ucq_code: triangle size is not the smallest that holds E_r");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o && status_o == ST_OK |->
                   (code_o.rm == RM_REPEAT) == (32'(code_o.e) >= 32'(1 << code_o.log_n)))
  else $error("wz_ucq_code: repetition chosen against E_r and N");
  assert property (@(posedge clk_i) !rst_ni |-> !rsp_valid_o)
  else $error("wz_ucq_code: response in reset");
`endif

endmodule
