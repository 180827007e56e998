// Harness of the 16-to-8 survivor selection at a reduced metric width.
module wz_formal_pol_sel #(
    parameter  int unsigned PATHS    = 8,
    parameter  int unsigned METRIC_W = 4,
    localparam int unsigned CANDS    = 2 * PATHS,
    localparam int unsigned CAND_W   = $clog2(CANDS),
    localparam int unsigned STAGES   = 5
) (
    input logic                           clk_i,
    // verilator lint_off SYNCASYNCNET
    // The properties sample the reset in their disable condition.
    input logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic                           in_valid_i,
    input logic [CANDS-1:0]               in_active_i,
    input logic [CANDS-1:0][METRIC_W-1:0] in_metric_i
);

  // RESET
  logic rst_n;

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assign rst_n = rst_ni && init_q;
`else
  assign rst_n = rst_ni;
`endif

  // DUT
  logic                           out_valid;
  logic [PATHS-1:0]               out_keep;
  logic [PATHS-1:0][  CAND_W-1:0] out_cand;
  logic [PATHS-1:0][METRIC_W-1:0] out_metric;

  wz_pol_sel #(
      .PATHS   (PATHS),
      .METRIC_W(METRIC_W)
  ) u_sel (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .in_valid_i  (in_valid_i),
      .in_active_i (in_active_i),
      .in_metric_i (in_metric_i),
      .out_valid_o (out_valid),
      .out_keep_o  (out_keep),
      .out_cand_o  (out_cand),
      .out_metric_o(out_metric)
  );

  // CANDIDATES IN FLIGHT
  // Stage k holds the candidates taken k + 1 cycles ago. The selector
  // compares them in stage 1 and presents its slots in stage 2. Stages 3 and
  // 4 only carry the checks below.
  typedef logic [CANDS-1:0] cands_t;
  typedef logic [CANDS-1:0][METRIC_W-1:0] metrics_t;
  typedef logic [CAND_W-1:0] cand_t;
  typedef logic [CAND_W:0] count_t;

  logic     [STAGES-1:0] valid_q;
  cands_t   [STAGES-1:0] active_q;
  metrics_t [STAGES-1:0] metric_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    active_q <= {active_q[STAGES-2:0], in_active_i};
    metric_q <= {metric_q[STAGES-2:0], in_metric_i};
  end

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

  // TIE RULE
  // Candidate j ranks ahead of candidate c when it is active with a smaller
  // metric, or with the same metric and a smaller index.
  function automatic logic ranks_ahead(cands_t active, metrics_t metric, int unsigned j,
                                       int unsigned c);
    return active[j] && (metric[j] < metric[c] || (metric[j] == metric[c] && j < c));
  endfunction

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
