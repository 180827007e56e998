// Write engine of the UCI payload: burst addresses, write data and response tracking.
module wz_pol_out_wr
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_pol_out_pkg::*;
#(
    parameter  type         axi_req_t   = wz_pkg::axi_sys_req_t,
    parameter  type         axi_rsp_t   = wz_pkg::axi_sys_rsp_t,
    parameter  int unsigned TRACK_DEPTH = 8,
    parameter  int unsigned JOB_DEPTH   = UCI_SLOTS,
    localparam int unsigned TRACK_CNT_W = $clog2(TRACK_DEPTH + 1),
    localparam int unsigned JOB_CNT_W   = $clog2(JOB_DEPTH + 1)
) (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic       [SYS_DATA_W-1:0] beat_i,           // a_t of the beat in bit t mod 128
    input  logic                        beat_valid_i,
    output logic                        beat_ready_o,
    input  pol_burst_t                  burst_i,
    input  logic                        burst_valid_i,
    output logic                        burst_ready_o,
    output axi_req_t                    axi_req_o,
    // verilator lint_off UNUSEDSIGNAL
    // AR and R belong to other requesters, and only B's error bit matters.
    input  axi_rsp_t                    axi_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        job_err_o,        // a write of the job returned an error
    output logic                        job_err_valid_o,  // one per job that issued a burst
    input  logic                        job_err_ready_i
);

  localparam logic [SYS_STRB_W-1:0] FULL_STRB = '1;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // ADDRESS ISSUE
  // AW may run W_DEPTH bursts ahead of W, so a slave that raises WREADY only
  // after it holds an address never idles between bursts.
  localparam int unsigned W_DEPTH = 2;

  logic    aw_valid_q;
  sys_ax_t aw_q;
  logic    aw_fire;
  logic    w_job_ready;
  logic    track_ready;
  logic    issue;

  assign aw_fire = aw_valid_q && axi_rsp_i.aw_ready;
  assign burst_ready_o = run_q && (!aw_valid_q || aw_fire) && w_job_ready && track_ready;
  assign issue = burst_valid_i && burst_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
    end else begin
      if (aw_fire) aw_valid_q <= 1'b0;
      if (issue) begin
        aw_valid_q <= 1'b1;
        aw_q       <= '0;
        aw_q.id    <= SYS_ID_POL_OUT;
        aw_q.addr  <= burst_i.addr;
        aw_q.len   <= 8'(burst_i.beats - 1'b1);
        aw_q.size  <= 3'($clog2(BEAT_BYTES));
        aw_q.burst <= BURST_INCR;
      end
    end
  end

  // DATA ISSUE
  logic   [SYS_STRB_W-1:0] w_last_strb;
  logic                    w_job_valid;
  logic                    w_valid;
  logic                    w_last;
  logic   [SYS_DATA_W-1:0] w_data;  // payload bit t at bit 7 - t mod 8 of its byte
  sys_w_t                  w_beat;

  wz_w_issue #(
      .job_t  (logic [SYS_STRB_W-1:0]),
      .BEATS_W(BURST_W),
      .DEPTH  (W_DEPTH)
  ) u_w_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_i      (burst_i.last_strb),
      .burst_beats_i(burst_i.beats),
      .burst_valid_i(issue),
      .burst_ready_o(w_job_ready),
      .job_o        (w_last_strb),
      .job_valid_o  (w_job_valid),
      .payload_i    (beat_i),
      .beat_valid_i (beat_valid_i),
      .data_o       (w_data),
      .w_valid_o    (w_valid),
      .w_ready_i    (axi_rsp_i.w_ready),
      .w_fire_o     (beat_ready_o),
      .w_last_o     (w_last)
  );

  always_comb begin
    w_beat.data = w_data;
    w_beat.strb = w_last ? w_last_strb : FULL_STRB;
    w_beat.last = w_last;
  end

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw       = aw_q;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w        = w_beat;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = run_q;
  end

  // RESPONSE TRACKING
  // Every burst uses one ID, so responses return in issue order. The error
  // of a job is handed on with the response of its last burst.
  logic                   track_end;
  logic                   track_valid;
  logic                   b_fire;
  logic                   b_err;
  logic                   err_acc_q;
  logic                   err_push;
  logic                   err_room;
  logic [TRACK_CNT_W-1:0] track_count;
  logic [  JOB_CNT_W-1:0] err_count;

  assign b_fire = axi_rsp_i.b_valid && run_q;
  assign b_err = axi_rsp_i.b.resp[1];
  assign err_push = b_fire && track_end;

  wz_fifo #(
      .data_t(logic),
      .DEPTH (TRACK_DEPTH)
  ) u_track_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (burst_i.job_end),
      .in_valid_i (issue),
      .in_ready_o (track_ready),
      .out_data_o (track_end),
      .out_valid_o(track_valid),
      .out_ready_i(b_fire),
      .count_o    (track_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_acc_q <= 1'b0;
    end else if (b_fire) begin
      err_acc_q <= track_end ? 1'b0 : (err_acc_q || b_err);
    end
  end

  wz_fifo #(
      .data_t(logic),
      .DEPTH (JOB_DEPTH)
  ) u_err_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (err_acc_q || b_err),
      .in_valid_i (err_push),
      .in_ready_o (err_room),
      .out_data_o (job_err_o),
      .out_valid_o(job_err_valid_o),
      .out_ready_i(job_err_ready_i),
      .count_o    (err_count)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.aw_valid && !axi_req_o.w_valid &&
                   !axi_req_o.b_ready && !burst_ready_o && !job_err_valid_o)
  else $error("wz_pol_out_wr: valid or ready in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.aw_valid &&
                   !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ))
  else $error("wz_pol_out_wr: AW changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid && !axi_rsp_i.w_ready
                   |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ))
  else $error("wz_pol_out_wr: W changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.aw_valid |->
                   13'(axi_req_o.aw.addr[11:0]) + 13'((32'(axi_req_o.aw.len) + 1) * BEAT_BYTES) <=
                   13'd4096 && axi_req_o.aw.len < 8'(BURST_BEATS) &&
                   axi_req_o.aw.addr[$clog2(
      BEAT_BYTES
  )-1:0] == '0)
  else $error("wz_pol_out_wr: burst unaligned, too long or across a 4 KB boundary");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |->
                   burst_i.beats != '0 && burst_i.beats <= BURST_W'(BURST_BEATS))
  else $error("wz_pol_out_wr: burst length out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_job_valid |-> beat_valid_i)
  else $error("wz_pol_out_wr: burst issued before its beats were buffered");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.b_valid |->
                   track_valid && axi_rsp_i.b.id == SYS_ID_POL_OUT)
  else $error("wz_pol_out_wr: write response without a write or with a foreign ID");
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_push |-> err_room)
  else $error("wz_pol_out_wr: job error queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_err_valid_o && !job_err_ready_i |=>
                   job_err_valid_o && $stable(
      job_err_o
  ))
  else $error("wz_pol_out_wr: job error changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(track_count) <= TRACK_DEPTH && 32'(err_count) <= JOB_DEPTH)
  else $error("wz_pol_out_wr: issue state out of step");
`endif

endmodule
