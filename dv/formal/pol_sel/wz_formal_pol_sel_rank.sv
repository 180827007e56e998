// Rank proof of the 16-to-8 survivor selection at eight paths.
module wz_formal_pol_sel_rank
  `include "wz_formal_pol_sel_ports.svh"

  localparam int unsigned STAGES = 3;

  `include "wz_formal_pol_sel_dut.svh"

  // RANKS
  // Candidate j ranks ahead of c when it is active with a smaller metric, or
  // with the same metric and a smaller index. The selector counts, for each
  // candidate, its pairwise bits u_sel.ahead[c][j] and places the candidate
  // of count r in slot r. The proof goes in steps that each solver call can
  // take, one cycle apart so that induction assumes each step in the next:
  // the pairwise bits are the relation above (ahead_ok); a candidate ahead of
  // another has a strictly smaller set of candidates ahead of it (nested_ok);
  // so active candidates have distinct counts below CANDS (distinct_ok); so
  // slot r holds the active candidate with r candidates ahead of it, and is
  // empty when there is none (slot_ok). The eight best are those of ranks 0
  // to 7.
  cands_t                             active;
  metrics_t                           metric;
  logic                               ahead_ok;
  logic                               nested_ok;
  logic                               distinct_ok;
  logic                               slot_ok;
  cands_t                             rank_active_q;  // candidates of the counts below
  count_t   [CANDS-1:0]               rank_q;
  logic                               slot_q;  // outputs below valid
  cands_t                             slot_active_q;
  metrics_t                           slot_metric_q;
  count_t   [CANDS-1:0]               slot_rank_q;
  logic     [PATHS-1:0]               slot_keep_q;
  logic     [PATHS-1:0][  CAND_W-1:0] slot_cand_q;
  logic     [PATHS-1:0][METRIC_W-1:0] slot_out_metric_q;
  count_t                             count;

  assign active = active_q[STAGES-1];
  assign metric = metric_q[STAGES-1];

  always_comb begin
    ahead_ok  = 1'b1;
    nested_ok = 1'b1;
    for (int unsigned c = 0; c < CANDS; c++) begin
      if (active_q[1][c]) begin
        for (int unsigned j = 0; j < CANDS; j++) begin
          if (j != c) begin
            ahead_ok &= u_sel.ahead[c][j] == ranks_ahead(active_q[1], metric_q[1], j, c);
          end
          if (j != c && u_sel.cmp_active_q[j] && u_sel.ahead[c][j]) begin
            nested_ok &= (u_sel.ahead[j] & ~u_sel.ahead[c]) == '0 && !u_sel.ahead[j][c];
          end
        end
        nested_ok &= !u_sel.ahead[c][c];
      end
    end
    distinct_ok = 1'b1;
    for (int unsigned c = 0; c < CANDS; c++) begin
      if (rank_active_q[c]) begin
        distinct_ok &= rank_q[c] < count_t'(CANDS);
        for (int unsigned j = c + 1; j < CANDS; j++) begin
          if (rank_active_q[j]) begin
            distinct_ok &= rank_q[c] != rank_q[j];
          end
        end
      end
    end
    count = '0;
    for (int unsigned c = 0; c < CANDS; c++) begin
      count = count + count_t'(active[c]);
    end
  end

  // The counts are taken from the rank stage as it stands, and the outputs
  // with the candidates they came from one cycle later.
  always_ff @(posedge clk_i) begin
    rank_active_q <= u_sel.cmp_active_q;
    for (int unsigned c = 0; c < CANDS; c++) begin
      rank_q[c] <= count_t'($countones(u_sel.ahead[c]));
    end
    slot_active_q     <= active;
    slot_metric_q     <= metric;
    slot_rank_q       <= rank_q;
    slot_keep_q       <= out_keep;
    slot_cand_q       <= out_cand;
    slot_out_metric_q <= out_metric;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= 1'b0;
    end else begin
      slot_q <= out_valid;
    end
  end

  always_comb begin
    slot_ok = 1'b1;
    for (int unsigned r = 0; r < PATHS; r++) begin
      automatic logic found = 1'b0;
      for (int unsigned c = 0; c < CANDS; c++) begin
        found |= slot_active_q[c] && slot_rank_q[c] == count_t'(r);
      end
      slot_ok &= (slot_keep_q[r] == found);
      if (slot_keep_q[r]) begin
        slot_ok &= slot_active_q[slot_cand_q[r]] && slot_rank_q[slot_cand_q[r]] == count_t'(r) &&
            slot_out_metric_q[r] == slot_metric_q[slot_cand_q[r]];
      end
    end
  end

  // ORDER PROPERTY
  // The same outcome stated without ranks: min(PATHS, active candidates)
  // survivors, each active, each slot ahead of the next, and every active
  // candidate left out behind the last survivor.
  logic [CANDS-1:0] chosen;
  logic             keep_ok;
  logic             order_ok;
  logic             best_ok;

  always_comb begin
    keep_ok  = 1'b1;
    order_ok = 1'b1;
    chosen   = '0;
    for (int unsigned r = 0; r < PATHS; r++) begin
      keep_ok &= (out_keep[r] == (count_t'(r) < count));
      if (out_keep[r]) begin
        chosen[out_cand[r]] = 1'b1;
        order_ok &= active[out_cand[r]] && out_metric[r] == metric[out_cand[r]];
        if (r + 1 < PATHS && out_keep[r+1]) begin
          order_ok &= ranks_ahead(active, metric, 32'(out_cand[r]), 32'(out_cand[r+1]));
        end
      end
    end
    best_ok = 1'b1;
    for (int unsigned j = 0; j < CANDS; j++) begin
      if (active[j] && !chosen[j]) begin
        best_ok &= out_keep[PATHS-1] && ranks_ahead(active, metric, 32'(out_cand[PATHS-1]), j);
      end
    end
  end

  // PIPELINE LEMMAS
  // The selector's stage registers hold the candidates in flight and their
  // pairwise comparisons. Stated as properties they let induction start from
  // any state.
  function automatic int unsigned pair(int unsigned i, int unsigned j);
    return i * (2 * CANDS - i - 1) / 2 + (j - i - 1);
  endfunction

  logic stages_ok;

  always_comb begin
    stages_ok = (u_sel.in_q == valid_q[0]) && (u_sel.cmp_q == valid_q[1]);
    if (u_sel.in_q) begin
      stages_ok &= (u_sel.active_q == active_q[0]) && (u_sel.metric_q == metric_q[0]);
    end
    if (u_sel.cmp_q) begin
      stages_ok &= (u_sel.cmp_active_q == active_q[1]) && (u_sel.cmp_metric_q == metric_q[1]);
      for (int unsigned i = 0; i < CANDS; i++) begin
        for (int unsigned j = i + 1; j < CANDS; j++) begin
          stages_ok &= u_sel.beat_q[pair(i, j)] ==
              (active_q[1][i] && (!active_q[1][j] || metric_q[1][i] <= metric_q[1][j]));
        end
      end
    end
  end

  // PROPERTIES
  // The order property restates the outcome without ranks. Its proof needs a
  // counting argument that the solvers do not finish, so it is checked in
  // simulation only.
`ifdef FORMAL
  assert property (@(posedge clk_i) disable iff (!rst_n) stages_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) out_valid == valid_q[STAGES-1]);
  assert property (@(posedge clk_i) disable iff (!rst_n) !valid_q[1] || ahead_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) !u_sel.cmp_q || nested_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) !out_valid || distinct_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) !slot_q || slot_ok);
`else
  assert property (@(posedge clk_i) disable iff (!rst_n) stages_ok)
  else $error("wz_formal_pol_sel: selector stages differ from the candidates in flight");
  assert property (@(posedge clk_i) disable iff (!rst_n) out_valid == valid_q[STAGES-1])
  else $error("wz_formal_pol_sel: output valid out of step");
  assert property (@(posedge clk_i) disable iff (!rst_n) valid_q[1] |-> ahead_ok)
  else $error("wz_formal_pol_sel: pairwise rank bit differs from the tie rule");
  assert property (@(posedge clk_i) disable iff (!rst_n) u_sel.cmp_q |-> nested_ok)
  else $error("wz_formal_pol_sel: candidates ahead are not nested");
  assert property (@(posedge clk_i) disable iff (!rst_n) out_valid |-> distinct_ok)
  else $error("wz_formal_pol_sel: two active candidates share a rank");
  assert property (@(posedge clk_i) disable iff (!rst_n) slot_q |-> slot_ok)
  else $error("wz_formal_pol_sel: slot does not hold the candidate of its rank");
  assert property (@(posedge clk_i) disable iff (!rst_n) out_valid |-> keep_ok)
  else $error("wz_formal_pol_sel: survivor count differs from min(L, active candidates)");
  assert property (@(posedge clk_i) disable iff (!rst_n) out_valid |-> order_ok)
  else $error("wz_formal_pol_sel: survivors out of rank order");
  assert property (@(posedge clk_i) disable iff (!rst_n) out_valid |-> best_ok)
  else $error("wz_formal_pol_sel: a better candidate was dropped");
`endif

endmodule
