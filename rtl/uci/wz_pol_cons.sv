// Polar code construction of one channel buffer's bit kinds from the reliability sequence.
module wz_pol_cons
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_pol_seq_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  wz_pol_cons_req_t                 req_i,
    input  logic                             req_valid_i,
    output logic                             req_ready_o,
    output logic              [POL_BUFS-1:0] done_o,
    input  logic                             mask_rd_valid_i,
    input  wz_pol_mask_rd_t                  mask_rd_i,
    output logic                             mask_valid_o,
    output wz_pol_mask_word_t                mask_o
);

  localparam int unsigned GROUP_W = $clog2(POL_SEQ_WORDS);
  localparam int unsigned LANE_W = $clog2(POL_MASK_WORD);
  localparam int unsigned CNT_W = POL_IDX_W + 1;
  localparam int unsigned WT_W = $clog2(POL_IDX_W + 1);
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned MASK_BITS = POL_MASK_WORD * 2;
  localparam int unsigned PC_SLOTS = POL_NPC;

  typedef enum logic [1:0] {
    C_IDLE,
    C_WALK,
    C_FILL
  } state_e;

  // FROZEN BY RATE MATCHING
  // The sub-block of an index is mapped back through the inverse pattern, so
  // J^-1(i) is compared with the punctured or shortened range of n.
  function automatic logic rm_frozen(
      input logic [POL_IDX_W-1:0] idx, input logic [SHIFT_W-1:0] shift, input pol_rm_e rm,
      input logic [POL_IDX_W-1:0] rm_lim, input logic [POL_IDX_W-1:0] low_lim);
    logic [          4:0] sub;
    logic [POL_IDX_W-1:0] offset_mask;
    logic [POL_IDX_W-1:0] jinv;
    sub = 5'(idx >> shift);
    offset_mask = (POL_IDX_W'(1) << shift) - 1'b1;
    jinv = (POL_IDX_W'(POL_SUBBLOCK_PINV[sub]) << shift) | (idx & offset_mask);
    case (rm)
      RM_PUNCTURE: rm_frozen = (jinv < rm_lim) || (idx < low_lim);
      RM_SHORTEN:  rm_frozen = (jinv >= rm_lim);
      default:     rm_frozen = 1'b0;
    endcase
  endfunction

  function automatic logic [WT_W-1:0] weight(input logic [POL_IDX_W-1:0] idx);
    weight = '0;
    for (int unsigned b = 0; b < POL_IDX_W; b++) begin
      weight = weight + WT_W'(idx[b]);
    end
  endfunction

  state_e                    state_q;
  logic    [   POL_BUFS-1:0] done_q;
  logic                      buf_q;
  logic    [    SHIFT_W-1:0] shift_q;  // log2(N / 32)
  logic    [POL_LOG_N_W-1:0] log_n_q;
  pol_rm_e                   rm_q;
  logic    [  POL_IDX_W-1:0] rm_lim_q;  // N - E punctured, E shortened
  logic    [  POL_IDX_W-1:0] low_lim_q;  // low indices frozen by puncturing
  logic    [      CNT_W-1:0] k_q;
  logic    [      CNT_W-1:0] target_q;  // K + n_PC
  logic                      pc_q;
  logic                      wm_q;

  // REQUEST
  logic                      req_take;
  logic    [  POL_IDX_W+3:0] n_ext;
  logic    [  POL_IDX_W+3:0] e_ext;
  logic    [  POL_IDX_W+3:0] low_num;
  logic    [  POL_IDX_W-1:0] low_lim;

  assign req_ready_o = (state_q == C_IDLE);
  assign req_take = req_valid_i && req_ready_o;

  // ceil(3N/4 - E/2) when E >= 3N/4, else ceil(9N/16 - E/4)
  assign n_ext = (POL_IDX_W + 4)'(1) << req_i.code.log_n;
  assign e_ext = (POL_IDX_W + 4)'(req_i.code.e);
  always_comb begin
    if ((e_ext << 2) >= (n_ext << 1) + n_ext) begin
      low_num = (n_ext << 1) + n_ext - (e_ext << 1) + (POL_IDX_W + 4)'(3);
      low_lim = POL_IDX_W'(low_num >> 2);
    end else begin
      low_num = (n_ext << 3) + n_ext - (e_ext << 2) + (POL_IDX_W + 4)'(15);
      low_lim = POL_IDX_W'(low_num >> 4);
    end
  end

  // WALK ISSUE
  logic                                    issue_q;
  logic [      GROUP_W-1:0]                group_q;
  logic                                    stop;

  // Stage 1: sequence word
  logic                                    s1_valid_q;
  logic [      GROUP_W-1:0]                s1_group_q;
  logic [             79:0]                s1_word_q;

  // Stage 2: eligible entries
  logic                                    s2_valid_q;
  logic [      GROUP_W-1:0]                s2_group_q;
  logic [POL_SEQ_GROUP-1:0][POL_IDX_W-1:0] s2_idx_q;
  logic [POL_SEQ_GROUP-1:0]                s2_elig_q;

  // Stage 3: weights of the K most reliable picks
  logic                                    s3_valid_q;
  logic [POL_SEQ_GROUP-1:0][POL_IDX_W-1:0] s3_idx_q;
  logic [POL_SEQ_GROUP-1:0]                s3_cand_q;
  logic [POL_SEQ_GROUP-1:0][     WT_W-1:0] s3_wt_q;

  // Walk results
  logic [        CNT_W-1:0]                count_q;
  logic [    POL_IDX_W-1:0]                jstar_q;  // sequence position of the last pick
  logic [     PC_SLOTS-1:0][POL_IDX_W-1:0] pc_idx_q;
  logic [     PC_SLOTS-1:0]                pc_valid_q;
  logic                                    best_valid_q;
  logic [         WT_W-1:0]                best_wt_q;
  logic [    POL_IDX_W-1:0]                best_idx_q;

  // STAGE 2 INPUT
  logic [POL_SEQ_GROUP-1:0][POL_IDX_W-1:0] s1_idx;
  logic [POL_SEQ_GROUP-1:0]                s1_elig;

  always_comb begin
    for (int unsigned e = 0; e < POL_SEQ_GROUP; e++) begin
      s1_idx[e] = s1_word_q[POL_IDX_W*e+:POL_IDX_W];
      s1_elig[e] = ((32'(s1_idx[e]) >> log_n_q) == 0) &&
          !rm_frozen(s1_idx[e], shift_q, rm_q, rm_lim_q, low_lim_q);
    end
  end

  // STAGE 3 INPUT
  // Pick c of the walk (c counted from the most reliable eligible index) is in
  // Q_I when c < K + n_PC, a parity-check bit when it is one of the n_PC -
  // n_PC^wm least reliable of Q_I, and a minimum-weight candidate when c < K.
  logic [POL_SEQ_GROUP-1:0][CNT_W-1:0] pick;
  logic [POL_SEQ_GROUP-1:0]            s2_cand;
  logic [POL_SEQ_GROUP-1:0][ WT_W-1:0] s2_wt;
  logic [        CNT_W-1:0]            count_next;

  always_comb begin
    count_next = count_q;
    for (int unsigned e = 0; e < POL_SEQ_GROUP; e++) begin
      pick[e] = count_next;
      s2_cand[e] = s2_elig_q[e] && (pick[e] < k_q);
      s2_wt[e] = weight(s2_idx_q[e]);
      count_next = count_next + CNT_W'(s2_elig_q[e]);
    end
  end

  assign stop = s2_valid_q && (count_next >= target_q);

  // STAGE 4 INPUT
  // Tree over the group, the earlier (more reliable) entry winning ties
  logic [POL_SEQ_GROUP-1:0]                tree_valid[4];
  logic [POL_SEQ_GROUP-1:0][     WT_W-1:0] tree_wt   [4];
  logic [POL_SEQ_GROUP-1:0][POL_IDX_W-1:0] tree_idx  [4];

  always_comb begin
    tree_valid[0] = s3_cand_q & {POL_SEQ_GROUP{s3_valid_q}};
    tree_wt[0] = s3_wt_q;
    tree_idx[0] = s3_idx_q;
    for (int unsigned level = 1; level < 4; level++) begin
      tree_valid[level] = '0;
      tree_wt[level] = '0;
      tree_idx[level] = '0;
      for (int unsigned e = 0; e < (POL_SEQ_GROUP >> level); e++) begin
        if (tree_valid[level-1][2*e] &&
            (!tree_valid[level-1][2*e+1] || tree_wt[level-1][2*e] <= tree_wt[level-1][2*e+1])) begin
          tree_valid[level][e] = 1'b1;
          tree_wt[level][e] = tree_wt[level-1][2*e];
          tree_idx[level][e] = tree_idx[level-1][2*e];
        end else begin
          tree_valid[level][e] = tree_valid[level-1][2*e+1];
          tree_wt[level][e] = tree_wt[level-1][2*e+1];
          tree_idx[level][e] = tree_idx[level-1][2*e+1];
        end
      end
    end
  end

  // FILL STAGE
  logic                                   fill_issue_q;
  logic              [POL_MASK_IDX_W-1:0] fill_word_q;
  logic              [POL_MASK_IDX_W-1:0] fill_last;
  logic                                   f1_valid_q;
  logic              [POL_MASK_IDX_W-1:0] f1_word_q;
  logic              [             319:0] f1_rank_q;
  logic              [ POL_MASK_WORD-1:0] pc_lanes;
  wz_pol_mask_word_t                      fill_kinds;

  assign fill_last = POL_MASK_IDX_W'((32'd1 << shift_q) - 1);

  always_comb begin
    pc_lanes = '0;
    for (int unsigned s = 0; s < PC_SLOTS; s++) begin
      if (pc_valid_q[s] && (pc_idx_q[s][POL_IDX_W-1:LANE_W] == f1_word_q)) begin
        pc_lanes[pc_idx_q[s][LANE_W-1:0]] = 1'b1;
      end
    end
    if (wm_q && best_valid_q && (best_idx_q[POL_IDX_W-1:LANE_W] == f1_word_q)) begin
      pc_lanes[best_idx_q[LANE_W-1:0]] = 1'b1;
    end
  end

  logic [POL_MASK_WORD-1:0][POL_IDX_W-1:0] fill_idx;
  logic [POL_MASK_WORD-1:0][POL_IDX_W-1:0] fill_rank;

  always_comb begin
    for (int unsigned l = 0; l < POL_MASK_WORD; l++) begin
      fill_idx[l]  = {f1_word_q, LANE_W'(l)};
      fill_rank[l] = f1_rank_q[POL_IDX_W*l+:POL_IDX_W];
      if (rm_frozen(
              fill_idx[l], shift_q, rm_q, rm_lim_q, low_lim_q
          ) || (fill_rank[l] < jstar_q)) begin
        fill_kinds[l] = BIT_FROZEN;
      end else if (pc_lanes[l]) begin
        fill_kinds[l] = BIT_PC;
      end else begin
        fill_kinds[l] = BIT_INFO;
      end
    end
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= C_IDLE;
      done_q       <= '0;
      buf_q        <= 1'b0;
      shift_q      <= '0;
      log_n_q      <= '0;
      rm_q         <= RM_REPEAT;
      rm_lim_q     <= '0;
      low_lim_q    <= '0;
      k_q          <= '0;
      target_q     <= '0;
      pc_q         <= 1'b0;
      wm_q         <= 1'b0;
      issue_q      <= 1'b0;
      group_q      <= '0;
      fill_issue_q <= 1'b0;
      fill_word_q  <= '0;
    end else begin
      case (state_q)
        C_IDLE: begin
          if (req_take) begin
            state_q <= C_WALK;
            done_q[req_i.buf_idx] <= 1'b0;
            buf_q <= req_i.buf_idx;
            shift_q <= SHIFT_W'(req_i.code.log_n - POL_LOG_N_MIN);
            log_n_q <= req_i.code.log_n;
            rm_q <= req_i.code.rm;
            rm_lim_q         <= (req_i.code.rm == RM_PUNCTURE) ?
                POL_IDX_W'(n_ext - e_ext) : POL_IDX_W'(req_i.code.e);
            low_lim_q <= (req_i.code.rm == RM_PUNCTURE) ? low_lim : '0;
            k_q <= CNT_W'(req_i.code.k);
            target_q <= CNT_W'(req_i.code.k) + (req_i.code.pc ? CNT_W'(POL_NPC) : '0);
            pc_q <= req_i.code.pc;
            wm_q <= req_i.code.pc && req_i.code.pc_wm;
            issue_q <= 1'b1;
            group_q <= GROUP_W'(POL_SEQ_WORDS - 1);
          end
        end
        C_WALK: begin
          if (stop || (issue_q && group_q == '0)) begin
            issue_q <= 1'b0;
          end else if (issue_q) begin
            group_q <= group_q - 1'b1;
          end
          if (!issue_q && !s1_valid_q && !s2_valid_q && !s3_valid_q) begin
            state_q      <= C_FILL;
            fill_issue_q <= 1'b1;
            fill_word_q  <= '0;
          end
        end
        C_FILL: begin
          if (fill_issue_q) begin
            fill_word_q <= fill_word_q + 1'b1;
            if (fill_word_q == fill_last) begin
              fill_issue_q <= 1'b0;
            end
          end
          if (f1_valid_q && f1_word_q == fill_last) begin
            state_q       <= C_IDLE;
            done_q[buf_q] <= 1'b1;
          end
        end
        default: state_q <= C_IDLE;
      endcase
    end
  end

  // WALK PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      s3_valid_q   <= 1'b0;
      count_q      <= '0;
      jstar_q      <= '0;
      pc_valid_q   <= '0;
      best_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= (state_q == C_WALK) && issue_q && !stop;
      s2_valid_q <= s1_valid_q && !stop;
      s3_valid_q <= s2_valid_q;

      if (req_take) begin
        count_q      <= '0;
        jstar_q      <= '0;
        pc_valid_q   <= '0;
        best_valid_q <= 1'b0;
      end else begin
        if (s2_valid_q) begin
          count_q <= count_next;
          for (int unsigned e = 0; e < POL_SEQ_GROUP; e++) begin
            if (s2_elig_q[e] && pick[e] == target_q - 1'b1) begin
              jstar_q <= {s2_group_q, 3'(POL_SEQ_GROUP - 1 - e)};
            end
            for (int unsigned s = 0; s < PC_SLOTS; s++) begin
              if (pc_q && s2_elig_q[e] && (pick[e] == k_q + CNT_W'(s)) && !(wm_q && s == 0)) begin
                pc_valid_q[s] <= 1'b1;
              end
            end
          end
        end
        if (tree_valid[3][0] && (!best_valid_q || tree_wt[3][0] < best_wt_q)) begin
          best_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s1_group_q <= group_q;
    s1_word_q  <= POL_SEQ_WORD[group_q];
    s2_group_q <= s1_group_q;
    s2_idx_q   <= s1_idx;
    s2_elig_q  <= s1_elig;
    s3_idx_q   <= s2_idx_q;
    s3_cand_q  <= s2_cand;
    s3_wt_q    <= s2_wt;
    if (s2_valid_q) begin
      for (int unsigned e = 0; e < POL_SEQ_GROUP; e++) begin
        for (int unsigned s = 0; s < PC_SLOTS; s++) begin
          if (s2_elig_q[e] && (pick[e] == k_q + CNT_W'(s))) begin
            pc_idx_q[s] <= s2_idx_q[e];
          end
        end
      end
    end
    if (tree_valid[3][0] && (!best_valid_q || tree_wt[3][0] < best_wt_q)) begin
      best_wt_q  <= tree_wt[3][0];
      best_idx_q <= tree_idx[3][0];
    end
  end

  // FILL PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= (state_q == C_FILL) && fill_issue_q;
    end
  end

  always_ff @(posedge clk_i) begin
    f1_word_q <= fill_word_q;
    f1_rank_q <= POL_RANK_WORD[fill_word_q];
  end

  // MASK STORAGE
  logic [MASK_BITS-1:0] ram_rd_data;
  logic                 rd_pending_q;

  wz_ram_1r1w #(
      .WIDTH(MASK_BITS),
      .DEPTH(POL_BUFS * POL_MASK_WORDS)
  ) u_masks (
      .clk_i    (clk_i),
      .rd_en_i  (mask_rd_valid_i),
      .rd_addr_i({mask_rd_i.buf_idx, mask_rd_i.word}),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (f1_valid_q),
      .wr_addr_i({buf_q, f1_word_q}),
      .wr_data_i(MASK_BITS'(fill_kinds))
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q <= 1'b0;
      mask_valid_o <= 1'b0;
    end else begin
      rd_pending_q <= mask_rd_valid_i;
      mask_valid_o <= rd_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_pending_q) begin
      mask_o <= wz_pol_mask_word_t'(ram_rd_data);
    end
  end

  assign done_o = done_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && !req_ready_o |=>
                   req_valid_i && $stable(
      req_i
  ))
  else $error("wz_pol_cons: request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |->
                   req_i.code.log_n >= POL_LOG_N_W'(POL_LOG_N_MIN) &&
                   req_i.code.log_n <= POL_LOG_N_W'(POL_LOG_N_MAX))
  else $error("wz_pol_cons: code length out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && req_i.code.rm != RM_REPEAT |->
                   32'(req_i.code.e) < (32'd1 << req_i.code.log_n))
  else $error("wz_pol_cons: puncturing or shortening with E not below N");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_rd_valid_i |-> done_q[mask_rd_i.buf_idx])
  else $error("wz_pol_cons: mask read of a buffer under construction");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == C_FILL |-> count_q >= target_q)
  else $error("wz_pol_cons: sequence exhausted before K + n_PC eligible indices");
  assert property (@(posedge clk_i) disable iff (!rst_ni) f1_valid_q |-> $countones(
      pc_lanes
  ) <= PC_SLOTS)
  else $error("wz_pol_cons: more parity-check bits than n_PC in one word");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == C_FILL && wm_q |-> best_valid_q)
  else $error("wz_pol_cons: no minimum-weight position for n_PC^wm");
`endif

endmodule
