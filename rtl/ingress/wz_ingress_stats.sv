// Per-block saturation count, magnitude sum and DTX decision ahead of the output queue.
module wz_ingress_stats
  import wz_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 8
) (
    input  logic                     clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic     [DTX_THR_W-1:0] dtx_thresh_i,
    input  wz_beat_t                 beat_i,
    input  logic                     beat_valid_i,
    output logic                     credit_o,
    output wz_beat_t                 beat_o,
    output logic                     beat_valid_o,
    input  logic                     beat_ready_i
);

  localparam int unsigned MAG_W = LLR_W - 1;
  localparam int unsigned PAIRS = BEAT_LLRS / 2;
  localparam int unsigned PAIR_W = MAG_W + 1;
  localparam int unsigned LANE_BITS = $clog2(BEAT_LLRS);
  localparam int unsigned BEAT_SUM_W = MAG_W + LANE_BITS;
  localparam int unsigned SAT_W = LANE_BITS + 1;
  localparam int unsigned THR_W = DTX_THR_W + E_W;
  localparam int unsigned OCC_W = $clog2(OUT_DEPTH + 1);

  typedef logic [LLR_W-1:0] llr_t;
  typedef llr_t [BEAT_LLRS-1:0] lanes_t;

  // STAGE A: LANE MAGNITUDES AND PAIR SUMS
  llr_t     [BEAT_LLRS-1:0]             lane;
  logic     [BEAT_LLRS-1:0][ MAG_W-1:0] mag;
  logic     [BEAT_LLRS-1:0]             sat;
  wz_beat_t                             beat_a_q;
  logic                                 valid_a_q;
  logic     [    PAIRS-1:0][PAIR_W-1:0] pair_a_q;
  logic     [BEAT_LLRS-1:0]             sat_a_q;
  logic     [    THR_W-1:0]             thr_a_q;

  always_comb begin
    lane = lanes_t'(beat_i.data);
    for (int unsigned i = 0; i < BEAT_LLRS; i++) begin
      mag[i] = lane[i][LLR_W-1] ? MAG_W'(-lane[i]) : MAG_W'(lane[i]);
      sat[i] = mag[i] == '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= 1'b0;
    end else begin
      valid_a_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      beat_a_q <= beat_i;
      sat_a_q  <= sat;
      thr_a_q  <= THR_W'(dtx_thresh_i) * THR_W'(beat_i.info.e);
      for (int unsigned p = 0; p < PAIRS; p++) begin
        pair_a_q[p] <= PAIR_W'(mag[2*p]) + PAIR_W'(mag[2*p+1]);
      end
    end
  end

  // STAGE B: BEAT SUMS
  logic     [BEAT_SUM_W-1:0] beat_sum;
  logic     [     SAT_W-1:0] beat_sat;
  wz_beat_t                  beat_b_q;
  logic                      valid_b_q;
  logic     [BEAT_SUM_W-1:0] sum_b_q;
  logic     [     SAT_W-1:0] sat_b_q;
  logic     [     THR_W-1:0] thr_b_q;

  always_comb begin
    beat_sum = '0;
    beat_sat = '0;
    for (int unsigned p = 0; p < PAIRS; p++) begin
      beat_sum += BEAT_SUM_W'(pair_a_q[p]);
    end
    for (int unsigned i = 0; i < BEAT_LLRS; i++) begin
      beat_sat += SAT_W'(sat_a_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_b_q <= 1'b0;
    end else begin
      valid_b_q <= valid_a_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_a_q) begin
      beat_b_q <= beat_a_q;
      sum_b_q  <= beat_sum;
      sat_b_q  <= beat_sat;
      thr_b_q  <= thr_a_q;
    end
  end

  // STAGE C: BLOCK ACCUMULATION
  logic     [MAG_SUM_W-1:0] mag_acc_q;
  logic     [SAT_CNT_W-1:0] sat_acc_q;
  logic     [MAG_SUM_W-1:0] mag_acc;
  logic     [SAT_CNT_W-1:0] sat_acc;
  wz_beat_t                 beat_c_q;
  logic                     valid_c_q;
  logic     [    THR_W-1:0] thr_c_q;

  assign mag_acc = (beat_b_q.first ? '0 : mag_acc_q) + MAG_SUM_W'(sum_b_q);
  assign sat_acc = (beat_b_q.first ? '0 : sat_acc_q) + SAT_CNT_W'(sat_b_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c_q <= 1'b0;
      mag_acc_q <= '0;
      sat_acc_q <= '0;
    end else begin
      valid_c_q <= valid_b_q;
      if (valid_b_q) begin
        mag_acc_q <= mag_acc;
        sat_acc_q <= sat_acc;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_b_q) begin
      beat_c_q              <= beat_b_q;
      beat_c_q.info.mag_sum <= mag_acc;
      beat_c_q.info.sat_cnt <= sat_acc;
      thr_c_q               <= thr_b_q;
    end
  end

  // STAGE D: DTX DECISION
  wz_beat_t beat_d_q;
  logic     valid_d_q;
  logic     dtx;

  // A marker carries no LLRs and is never DTX, the abort already covers it.
  assign dtx = beat_c_q.last && !beat_c_q.info.flags[BF_ABORTED] &&
      (MAG_SUM_W'(thr_c_q) > beat_c_q.info.mag_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_d_q <= 1'b0;
    end else begin
      valid_d_q <= valid_c_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_c_q) begin
      beat_d_q                    <= beat_c_q;
      beat_d_q.info.flags[BF_DTX] <= dtx;
    end
  end

  // OUTPUT QUEUE
  // Every stage above always advances, so the queue gives credit for the
  // whole pipeline and beat_ready_i never reaches back into it.
  logic [OCC_W-1:0] occupancy_q;
  logic             fifo_in_ready;
  logic [OCC_W-1:0] fifo_count;
  logic             pop;

  assign pop = beat_valid_o && beat_ready_i;
  assign credit_o = (occupancy_q + OCC_W'(beat_valid_i)) < OCC_W'(OUT_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OCC_W'(beat_valid_i) - OCC_W'(pop);
    end
  end

  wz_fifo #(
      .data_t(wz_beat_t),
      .DEPTH (OUT_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (beat_d_q),
      .in_valid_i (valid_d_q),
      .in_ready_o (fifo_in_ready),
      .out_data_o (beat_o),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .count_o    (fifo_count)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator coverage_off
  // Coverage: block length tracking that only feeds the assertions below
  logic [E_W-1:0] blk_llrs_q;
  logic [E_W-1:0] blk_llrs;

  assign blk_llrs = (beat_i.first ? '0 : blk_llrs_q) + E_W'(beat_i.count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_llrs_q <= '0;
    end else if (beat_valid_i) begin
      blk_llrs_q <= blk_llrs;
    end
  end
  // verilator coverage_on

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && beat_i.last && !beat_i.info.flags[BF_ABORTED] |-> blk_llrs == beat_i.info.e)
  else $error("wz_ingress_stats: block length differs from E_r");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && !beat_i.last |-> beat_i.count == 5'(BEAT_LLRS))
  else $error("wz_ingress_stats: short beat inside a block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_d_q |-> fifo_in_ready)
  else $error("wz_ingress_stats: output queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy_q <= OCC_W'(OUT_DEPTH))
  else $error("wz_ingress_stats: occupancy above the queue depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count <= occupancy_q)
  else $error("wz_ingress_stats: queue holds an uncounted beat");
`endif

endmodule
