// Keeps the best PATHS of 2 PATHS candidates in rank order, by rank counting over two stages.
module wz_pol_sel #(
    parameter  int unsigned PATHS    = 8,
    parameter  int unsigned METRIC_W = wz_uci_pkg::POL_PM_W,
    localparam int unsigned CANDS    = 2 * PATHS,
    localparam int unsigned CAND_W   = $clog2(CANDS),
    localparam int unsigned PAIRS    = CANDS * (CANDS - 1) / 2
) (
    input  logic                           clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                           in_valid_i,
    input  logic [CANDS-1:0]               in_active_i,
    input  logic [CANDS-1:0][METRIC_W-1:0] in_metric_i,
    output logic                           out_valid_o,
    output logic [PATHS-1:0]               out_keep_o,   // slot holds a survivor
    output logic [PATHS-1:0][  CAND_W-1:0] out_cand_o,
    output logic [PATHS-1:0][METRIC_W-1:0] out_metric_o
);

  // Index of the pair (i, j), i < j, in the beat vector
  function automatic int unsigned pair(int unsigned i, int unsigned j);
    return i * (2 * CANDS - i - 1) / 2 + (j - i - 1);
  endfunction

  // INPUT STAGE
  logic                           in_q;
  logic [CANDS-1:0]               active_q;
  logic [CANDS-1:0][METRIC_W-1:0] metric_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= 1'b0;
    end else begin
      in_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      active_q <= in_active_i;
      metric_q <= in_metric_i;
    end
  end

  // COMPARE
  // Bit (i, j) is set when candidate i ranks ahead of candidate j: it is
  // active and j is not, or both are and i's metric is not larger. The
  // smaller index wins a tie.
  logic [PAIRS-1:0]               beat;
  logic                           cmp_q;
  logic [PAIRS-1:0]               beat_q;
  logic [CANDS-1:0]               cmp_active_q;
  logic [CANDS-1:0][METRIC_W-1:0] cmp_metric_q;

  always_comb begin
    for (int unsigned i = 0; i < CANDS; i++) begin
      for (int unsigned j = i + 1; j < CANDS; j++) begin
        beat[pair(i, j)] = active_q[i] && (!active_q[j] || metric_q[i] <= metric_q[j]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_q <= 1'b0;
    end else begin
      cmp_q <= in_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_q) begin
      beat_q       <= beat;
      cmp_active_q <= active_q;
      cmp_metric_q <= metric_q;
    end
  end

  // RANK AND PLACE
  // A candidate's rank is the number of candidates ahead of it. Survivor
  // ranks are distinct and dense, so slot r takes the one of rank r.
  logic [CANDS-1:0][   CANDS-1:0] ahead;  // ahead[i][j]: j ranks ahead of i
  logic [CANDS-1:0][  CAND_W-1:0] rank;
  logic [PATHS-1:0][   CANDS-1:0] take;
  logic [PATHS-1:0]               keep;
  logic [PATHS-1:0][  CAND_W-1:0] cand;
  logic [PATHS-1:0][METRIC_W-1:0] metric;

  always_comb begin
    for (int unsigned i = 0; i < CANDS; i++) begin
      for (int unsigned j = 0; j < CANDS; j++) begin
        if (j < i) begin
          ahead[i][j] = beat_q[pair(j, i)];
        end else if (j > i) begin
          ahead[i][j] = !beat_q[pair(i, j)];
        end else begin
          ahead[i][j] = 1'b0;
        end
      end
      rank[i] = CAND_W'($countones(ahead[i]));
    end
    for (int unsigned r = 0; r < PATHS; r++) begin
      keep[r]   = 1'b0;
      cand[r]   = '0;
      metric[r] = '0;
      for (int unsigned i = 0; i < CANDS; i++) begin
        take[r][i] = cmp_active_q[i] && rank[i] == CAND_W'(r);
        keep[r]    = keep[r] | take[r][i];
        cand[r]    = cand[r] | (take[r][i] ? CAND_W'(i) : '0);
        metric[r]  = metric[r] | (take[r][i] ? cmp_metric_q[i] : '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= cmp_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_q) begin
      out_keep_o   <= keep;
      out_cand_o   <= cand;
      out_metric_o <= metric;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [PATHS-1:0][CANDS-1:0] take_q;

  always_ff @(posedge clk_i) begin
    if (cmp_q) begin
      take_q <= take;
    end
  end

  for (genvar r = 0; r < PATHS; r++) begin : g_slot_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $onehot0(take_q[r]))
    else $error("wz_pol_sel: two candidates share rank %0d", r);
    if (r > 0) begin : g_dense
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       out_valid_o && out_keep_o[r] |-> out_keep_o[r-1] &&
                       out_metric_o[r-1] <= out_metric_o[r])
      else $error("wz_pol_sel: slot %0d out of rank order", r);
    end
  end
`endif

endmodule
