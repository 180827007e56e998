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
  // compares them in stage 1 and presents its slots in stage 2. The harness
  // must declare STAGES before including this file.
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

  // TIE RULE
  // Candidate j ranks ahead of candidate c when it is active with a smaller
  // metric, or with the same metric and a smaller index.
  function automatic logic ranks_ahead(cands_t active, metrics_t metric, int unsigned j,
                                       int unsigned c);
    return active[j] && (metric[j] < metric[c] || (metric[j] == metric[c] && j < c));
  endfunction
