// LLR reads of the polar rate recovery into a beat FIFO reserved by credit.
module wz_pol_src_rd
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_pol_src_pkg::*;
#(
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter int unsigned FIFO_BEATS = 32,
    parameter int unsigned BURST_BEATS = 16
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  wz_pol_rd_job_t                 job_i,
    input  logic                           job_valid_i,
    output logic                           job_ready_o,
    input  logic           [UCI_SLOTS-1:0] abort_i,
    output axi_req_t                       axi_req_o,
    // verilator lint_off UNUSEDSIGNAL
    // The write channels are not used by a reader.
    input  axi_rsp_t                       axi_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output wz_pol_beat_t                   beat_o,
    output logic                           beat_valid_o,
    input  logic                           beat_ready_i,
    output wz_pol_rd_rec_t                 rec_o,
    output logic                           rec_valid_o,
    input  logic                           rec_ready_i,
    output logic                           reading_o,
    output logic                           idle_o
);

  localparam int unsigned CREDIT_W = $clog2(FIFO_BEATS + 1);
  localparam int unsigned LEN_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned BEAT_BYTES = SYS_DATA_W / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned JOBS = 1 << POL_SEQ_W;
  localparam int unsigned REC_DEPTH = 4;

  // JOB QUEUE
  wz_pol_rd_job_t job;
  logic           job_valid;
  logic           job_pop;

  wz_fifo #(
      .data_t(wz_pol_rd_job_t),
      .DEPTH (2)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (job_i),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .out_data_o (job),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // BLOCK GEOMETRY
  // Segment 1 starts at byte E_r, so its first beat is shared with segment 0
  // when E_r is not a multiple of 16. That beat is read once for each segment.
  logic                    seg_q;
  logic  [ POL_LANE_W-1:0] first_lane;
  logic  [POL_BEATS_W-1:0] blk_beats;
  addr_t                   blk_addr;

  assign first_lane = seg_q ? job.e[POL_LANE_W-1:0] : '0;
  assign blk_beats = POL_BEATS_W'((32'(first_lane) + 32'(job.e) + BEAT_BYTES - 1) >> BEAT_SHIFT);
  assign blk_addr = job.llr_addr + (seg_q ? ADDR_W'({job.e[UCI_E_W-1:POL_LANE_W], POL_LANE_W'(0)}) : '0);

  // ISSUE
  logic                             active_q;  // requests of a block under way
  logic           [POL_BEATS_W-1:0] left_q;
  logic           [POL_BEATS_W-1:0] issued_q;
  addr_t                            addr_q;
  logic                             ar_valid_q;
  addr_t                            ar_addr_q;
  logic           [            7:0] ar_len_q;
  logic           [   CREDIT_W-1:0] held_q;  // requested and not yet popped
  logic           [   CREDIT_W-1:0] pending_q;  // requested and not yet returned
  logic           [       JOBS-1:0] failed_q;  // an error beat returned for this job

  logic           [            8:0] to_page;
  logic           [      LEN_W-1:0] next_len;
  logic                             skip;
  logic                             start;
  logic                             issue;
  logic                             finish;
  logic                             ar_done;
  logic                             r_take;
  logic                             pop;
  logic                             rec_push;
  logic                             rec_room;
  wz_pol_rd_rec_t                   rec_in;

  assign to_page = 9'd256 - 9'(addr_q[11:BEAT_SHIFT]);

  always_comb begin
    next_len = LEN_W'(BURST_BEATS);
    if (32'(left_q) < 32'(next_len)) begin
      next_len = LEN_W'(left_q);
    end
    if (32'(to_page) < 32'(next_len)) begin
      next_len = LEN_W'(to_page);
    end
  end

  // A block of an aborted or failed job is not read, and a failed job's block
  // under way stops at the burst in flight.
  assign skip = abort_i[job.slot] || failed_q[job.seq];
  assign start = job_valid && !active_q && rec_room;
  assign issue = active_q && !ar_valid_q && !failed_q[job.seq] && (left_q != '0) &&
      (32'(held_q) + 32'(next_len) <= FIFO_BEATS);
  assign finish = active_q && !ar_valid_q && ((left_q == '0) || failed_q[job.seq]) && rec_room;
  assign ar_done = ar_valid_q && axi_rsp_i.ar_ready;
  assign r_take = axi_rsp_i.r_valid;

  assign rec_push = (start && skip) || finish;
  assign rec_in = '{
          beats: start ? '0 : issued_q,
          started: !start,
          aborted: start && abort_i[job.slot]
      };
  assign job_pop = rec_push && (seg_q == job.two_seg);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q      <= 1'b0;
      active_q   <= 1'b0;
      left_q     <= '0;
      issued_q   <= '0;
      addr_q     <= '0;
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
      held_q     <= '0;
      pending_q  <= '0;
    end else begin
      if (start && !skip) begin
        active_q <= 1'b1;
        left_q   <= blk_beats;
        issued_q <= '0;
        addr_q   <= blk_addr;
      end else if (issue) begin
        left_q   <= left_q - POL_BEATS_W'(next_len);
        issued_q <= issued_q + POL_BEATS_W'(next_len);
        addr_q   <= addr_q + ADDR_W'(32'(next_len) * BEAT_BYTES);
      end else if (finish) begin
        active_q <= 1'b0;
      end

      if (rec_push) begin
        seg_q <= job_pop ? 1'b0 : 1'b1;
      end

      if (issue) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= addr_q;
        ar_len_q   <= 8'(next_len - 1'b1);
      end else if (ar_done) begin
        ar_valid_q <= 1'b0;
      end

      held_q    <= held_q + (issue ? CREDIT_W'(next_len) : '0) - CREDIT_W'(pop);
      pending_q <= pending_q + (issue ? CREDIT_W'(next_len) : '0) - CREDIT_W'(r_take);
    end
  end

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar.id    = SYS_ID_POL_SRC;
    axi_req_o.ar.addr  = ar_addr_q;
    axi_req_o.ar.len   = ar_len_q;
    axi_req_o.ar.size  = 3'(BEAT_SHIFT);
    axi_req_o.ar.burst = BURST_INCR;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.r_ready  = 1'b1;
  end

  // BURST JOBS
  // Read data returns in request order, so the job of each beat is the head
  // of this queue. An error marks the job failed until its sequence value is
  // given to a new job, by which time the old job has left the unit.
  logic [POL_SEQ_W-1:0] r_seq;
  logic                 r_seq_valid;
  logic                 r_last;

  assign r_last = r_take && axi_rsp_i.r.last;

  wz_fifo #(
      .data_t(logic [POL_SEQ_W-1:0]),
      .DEPTH (FIFO_BEATS)
  ) u_burst_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (job.seq),
      .in_valid_i (issue),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_data_o (r_seq),
      .out_valid_o(r_seq_valid),
      .out_ready_i(r_last),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= '0;
    end else begin
      if (job_valid_i && job_ready_o) begin
        failed_q[job_i.seq] <= 1'b0;
      end
      if (r_take && axi_rsp_i.r.resp[1]) begin
        failed_q[r_seq] <= 1'b1;
      end
    end
  end

  // BLOCK RECORDS
  logic [$clog2(REC_DEPTH+1)-1:0] rec_count;

  wz_fifo #(
      .data_t(wz_pol_rd_rec_t),
      .DEPTH (REC_DEPTH)
  ) u_records (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (rec_in),
      .in_valid_i (rec_push),
      .in_ready_o (rec_room),
      .out_data_o (rec_o),
      .out_valid_o(rec_valid_o),
      .out_ready_i(rec_ready_i),
      .count_o    (rec_count)
  );

  // BEAT FIFO
  // Every burst has its room reserved at issue, so R is never held off and
  // the shared read channel never waits on this requester.
  wz_pol_beat_t rx_beat;
  logic         fifo_in_ready;

  assign rx_beat = '{err: axi_rsp_i.r.resp[1], data: axi_rsp_i.r.data};

  wz_fifo_ram #(
      .data_t(wz_pol_beat_t),
      .DEPTH (FIFO_BEATS)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (rx_beat),
      .in_valid_i (r_take),
      .in_ready_o (fifo_in_ready),
      .out_data_o (beat_o),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pop = beat_valid_o && beat_ready_i;
  assign reading_o = active_q;
  assign idle_o = !job_valid && !active_q && (held_q == '0) && (rec_count == '0);

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_take |-> fifo_in_ready)
  else $error("wz_pol_src_rd: read data without reserved room");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_take |-> pending_q != '0 && r_seq_valid)
  else $error("wz_pol_src_rd: read data with no burst outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_take |-> axi_rsp_i.r.id == SYS_ID_POL_SRC)
  else $error("wz_pol_src_rd: read data of another ID");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_q && !axi_rsp_i.ar_ready |=>
                   ar_valid_q && $stable(
      {ar_addr_q, ar_len_q}
  ))
  else $error("wz_pol_src_rd: AR changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_q |->
                   (32'(ar_addr_q[11:0]) + (32'(ar_len_q) + 1) * BEAT_BYTES) <= 4096)
  else $error("wz_pol_src_rd: burst crosses a 4 KB boundary");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_q |-> ar_addr_q[BEAT_SHIFT-1:0] == '0)
  else $error("wz_pol_src_rd: burst address not beat aligned");
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= CREDIT_W'(FIFO_BEATS))
  else $error("wz_pol_src_rd: requested beats above the FIFO room");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= held_q)
  else $error("wz_pol_src_rd: more beats outstanding than reserved");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i && !job_ready_o |=>
                   job_valid_i && $stable(
      job_i
  ))
  else $error("wz_pol_src_rd: job changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_push |-> rec_room)
  else $error("wz_pol_src_rd: block record FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_push && rec_in.started |-> !rec_in.aborted)
  else $error("wz_pol_src_rd: record of a block both read and aborted");
`endif

endmodule
