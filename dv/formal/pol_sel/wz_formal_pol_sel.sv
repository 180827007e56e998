// Harness of the 16-to-8 survivor selection at a reduced metric width.
module wz_formal_pol_sel
  `include "wz_formal_pol_sel_ports.svh"

  // Stages 3 and 4 only carry the selection property below.
  localparam int unsigned STAGES = 5;

  `include "wz_formal_pol_sel_dut.svh"

  // CHECKED SELECTIONS
  // The proof checks only the selection taken in the first cycle after the
  // initial reset, with every later input and reset free. The selector has
  // no feedback and loads each stage only from the stage before, so a
  // selection's slots depend on its own candidates alone and any other
  // selection is the same case shifted in time. Checking every selection
  // would prove each stage again at every later step.
  logic [STAGES-1:0] check;

`ifdef FORMAL
  logic              first_q = 1'b1;
  logic [STAGES-1:0] watch_q = '0;

  always_ff @(posedge clk_i) begin
    first_q <= !init_q;
    watch_q <= {watch_q[STAGES-2:0], first_q && init_q};
  end

  assign check = valid_q & watch_q;
`else
  assign check = valid_q;
`endif

  // SELECTION PROPERTY
  // Checked on the slots of stage 2 two cycles later, beside the candidates
  // they came from: min(PATHS, active) survivors in slots 0 up, each active
  // with its own metric, each slot ahead of the next, and every active
  // candidate left out behind the last survivor.
  logic   [PATHS-1:0]               final_keep_q;
  cand_t  [PATHS-1:0]               final_cand_q;
  logic   [PATHS-1:0][METRIC_W-1:0] final_metric_q;
  logic   [PATHS-1:0]               slot_keep_q;
  cand_t  [PATHS-1:0]               slot_cand_q;
  logic   [PATHS-1:0][METRIC_W-1:0] slot_metric_q;
  cands_t                           final_active;
  metrics_t                         final_metric;
  count_t                           final_count;
  cands_t                           chosen;
  logic                             keep_ok;
  logic                             order_ok;
  logic                             best_ok;

  always_ff @(posedge clk_i) begin
    slot_keep_q    <= out_keep;
    slot_cand_q    <= out_cand;
    slot_metric_q  <= out_metric;
    final_keep_q   <= slot_keep_q;
    final_cand_q   <= slot_cand_q;
    final_metric_q <= slot_metric_q;
  end

  assign final_active = active_q[4];
  assign final_metric = metric_q[4];

  always_comb begin
    final_count = count_t'($countones(final_active));
    keep_ok     = 1'b1;
    order_ok    = 1'b1;
    chosen      = '0;
    for (int unsigned r = 0; r < PATHS; r++) begin
      keep_ok &= final_keep_q[r] == (count_t'(r) < final_count);
      if (final_keep_q[r]) begin
        chosen[final_cand_q[r]] = 1'b1;
        order_ok &= final_active[final_cand_q[r]];
        order_ok &= final_metric_q[r] == final_metric[final_cand_q[r]];
        if (r + 1 < PATHS && final_keep_q[r+1]) begin
          order_ok &= ranks_ahead(final_active, final_metric, 32'(final_cand_q[r]),
                                  32'(final_cand_q[r+1]));
        end
      end
    end
    best_ok = 1'b1;
    for (int unsigned j = 0; j < CANDS; j++) begin
      if (final_active[j] && !chosen[j]) begin
        best_ok &= final_keep_q[PATHS-1] &&
            ranks_ahead(final_active, final_metric, 32'(final_cand_q[PATHS-1]), j);
      end
    end
  end

  // LEMMAS
  // The solvers do not finish the counting argument behind the property in
  // one step, so it is cut into two. The lemmas on the counts of stage 2 are
  // proved first and assumed two cycles later, when the property is checked
  // on the registered slots. On the counts u_sel.rank of active candidates:
  // a candidate ahead of another has the smaller count, every count is below
  // the number of active candidates, no two counts are equal, and every
  // count below that number is taken.
  cands_t                          active;
  count_t                          count;
  cand_t  [CANDS-1:0]              rank_q;
  logic   [CANDS-1:0][CANDS-1:0]   ahead_q;
  count_t                          count_q;
  logic   [CANDS-1:0]              taken;
  logic                            less_ok;
  logic                            below_ok;
  logic                            distinct_ok;
  logic                            dense_ok;

  assign active = active_q[1];
  assign count  = count_t'($countones(active));

  // Counting facts on the candidate sets of stage 1. They hold for any sets
  // (the pol_count proof shows this on free inputs), so assuming them
  // excludes no behaviour. The solvers do not find them unaided at 16
  // candidates in acceptable time.
  logic [CANDS-1:0][CANDS-1:0] pair_fits;
  logic [CANDS-1:0][CANDS-1:0] pair_less;
  logic [CANDS-1:0][CANDS-1:0] pair_step;
  logic [CANDS-1:0]            all_fits;
  logic [CANDS-1:0]            all_less;
  logic [CANDS-1:0]            all_step;
  logic                        facts_ok;

  for (genvar c = 0; c < CANDS; c++) begin : g_outer
    for (genvar j = 0; j < CANDS; j++) begin : g_inner
      wz_formal_pol_count #(
          .CANDS(CANDS)
      ) u_pair (
          .inner_i(u_sel.ahead[j]),
          .outer_i(u_sel.ahead[c]),
          .index_i(cand_t'(j)),
          .fits_o (pair_fits[c][j]),
          .less_o (pair_less[c][j]),
          .step_o (pair_step[c][j])
      );
    end

    wz_formal_pol_count #(
        .CANDS(CANDS)
    ) u_all (
        .inner_i(u_sel.ahead[c]),
        .outer_i(active),
        .index_i(cand_t'(c)),
        .fits_o (all_fits[c]),
        .less_o (all_less[c]),
        .step_o (all_step[c])
    );
  end

  assign facts_ok = &{pair_fits, pair_less, pair_step, all_fits, all_less, all_step};

  always_ff @(posedge clk_i) begin
    rank_q  <= u_sel.rank;
    ahead_q <= u_sel.ahead;
    count_q <= count;
  end

  always_comb begin
    less_ok  = 1'b1;
    below_ok = 1'b1;
    for (int unsigned c = 0; c < CANDS; c++) begin
      if (active_q[2][c]) begin
        for (int unsigned j = 0; j < CANDS; j++) begin
          if (ahead_q[c][j]) begin
            less_ok &= rank_q[j] < rank_q[c];
          end
        end
        below_ok &= count_t'(rank_q[c]) < count_q;
      end
    end
    for (int unsigned r = 0; r < CANDS; r++) begin
      taken[r] = 1'b0;
      for (int unsigned c = 0; c < CANDS; c++) begin
        taken[r] |= active_q[2][c] && rank_q[c] == cand_t'(r);
      end
    end
    dense_ok = 1'b1;
    for (int unsigned r = 0; r < CANDS; r++) begin
      if (r > 0 && taken[r]) begin
        dense_ok &= taken[r-1];
      end
      if (count_t'(r) + 1'b1 == count_q) begin
        dense_ok &= taken[r];
      end
    end
  end

  always_comb begin
    distinct_ok = 1'b1;
    for (int unsigned c = 0; c < CANDS; c++) begin
      if (active_q[2][c]) begin
        for (int unsigned j = c + 1; j < CANDS; j++) begin
          if (active_q[2][j]) begin
            distinct_ok &= rank_q[c] != rank_q[j];
          end
        end
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  assume property (@(posedge clk_i) !check[1] || facts_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) out_valid == valid_q[2]);
  assert property (@(posedge clk_i) disable iff (!rst_n) !check[2] || less_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) !check[2] || below_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) !check[2] || distinct_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) !check[2] || dense_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) !check[4] || keep_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) !check[4] || order_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) !check[4] || best_ok);
`else
  assert property (@(posedge clk_i) facts_ok)
  else $error("wz_formal_pol_sel: counting fact does not hold");
  assert property (@(posedge clk_i) disable iff (!rst_n) out_valid == valid_q[2])
  else $error("wz_formal_pol_sel: output valid out of step");
  assert property (@(posedge clk_i) disable iff (!rst_n) check[2] |-> less_ok)
  else $error("wz_formal_pol_sel: candidate ahead has no smaller count");
  assert property (@(posedge clk_i) disable iff (!rst_n) check[2] |-> below_ok)
  else $error("wz_formal_pol_sel: count not below the active candidates");
  assert property (@(posedge clk_i) disable iff (!rst_n) check[2] |-> distinct_ok)
  else $error("wz_formal_pol_sel: two active candidates share a count");
  assert property (@(posedge clk_i) disable iff (!rst_n) check[2] |-> dense_ok)
  else $error("wz_formal_pol_sel: a count below the active candidates is not taken");
  assert property (@(posedge clk_i) disable iff (!rst_n) check[4] |-> keep_ok)
  else $error("wz_formal_pol_sel: survivor count differs from min(PATHS, active)");
  assert property (@(posedge clk_i) disable iff (!rst_n) check[4] |-> order_ok)
  else $error("wz_formal_pol_sel: survivors out of rank order");
  assert property (@(posedge clk_i) disable iff (!rst_n) check[4] |-> best_ok)
  else $error("wz_formal_pol_sel: a better candidate was dropped");
`endif

endmodule
