// Payload writer of the UCI path, from the decided bits of each segment to the job's done record.
module wz_pol_out
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_pol_out_pkg::*;
#(
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t
) (
    input  logic         clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  wz_pol_dout_t dout_i,
    input  logic         dout_valid_i,
    output logic         dout_ready_o,
    output axi_req_t     axi_req_o,
    input  axi_rsp_t     axi_rsp_i,
    output wz_uci_done_t done_o,
    output logic         done_valid_o,
    input  logic         done_ready_i
);

  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned JOB_DEPTH = UCI_SLOTS;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // INPUT BUFFER
  wz_pol_dout_t word;
  logic         word_valid;
  logic         word_pop;
  logic         in_room;

  assign dout_ready_o = run_q && in_room;

  wz_fifo #(
      .data_t(wz_pol_dout_t),
      .DEPTH (IN_DEPTH)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (dout_i),
      .in_valid_i (dout_valid_i && dout_ready_o),
      .in_ready_o (in_room),
      .out_data_o (word),
      .out_valid_o(word_valid),
      .out_ready_i(word_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // SEGMENT PAYLOAD
  // Segment 0 of two carries floor(A/2) payload bits after its filler bit and
  // segment 1 the other ceil(A/2). The CRC bits follow the payload.
  // verilator lint_off UNUSEDSIGNAL
  // The code, buffer index and magnitude of a block are not needed here.
  wz_pol_blk_t                   blk;
  // verilator lint_on UNUSEDSIGNAL
  logic                          stop;  // read error or abort, the job ends without this block
  logic                          ends_job;
  logic        [    UCI_A_W-1:0] half_a;
  logic        [    UCI_A_W-1:0] seg_bits;
  logic                          mid_q;  // left_q holds the rest of the current block
  logic        [    UCI_A_W-1:0] left_q;
  logic        [    UCI_A_W-1:0] left;
  logic                          skip_filler;
  logic        [CHUNK_CNT_W-1:0] avail;
  logic        [CHUNK_CNT_W-1:0] take;
  logic                          block_done;

  assign blk = word.blk;
  assign stop = blk.llr_err || blk.aborted;
  assign ends_job = blk.tag.last || stop;
  assign half_a = blk.a >> 1;
  assign seg_bits = !blk.two_seg ? blk.a : blk.tag.seg ? blk.a - half_a : half_a;
  assign left = mid_q ? left_q : seg_bits;
  assign skip_filler = !mid_q && blk.filler && !blk.tag.seg;
  assign avail = blk.dtx ? CHUNK_CNT_W'(POL_OUT_W) : word.count - CHUNK_CNT_W'(skip_filler);
  assign take = stop ? '0 : (left < UCI_A_W'(avail)) ? CHUNK_CNT_W'(left) : avail;
  assign block_done = stop || (blk.dtx ? (UCI_A_W'(take) == left) : word.last);

  // Blocks of the last ended job are dropped, so a source that still passes
  // on segment 1 of a job ended by segment 0 is served as well.
  logic                  ended_q;
  logic [UCI_SLOT_W-1:0] ended_slot_q;
  logic [RING_IDX_W-1:0] ended_idx_q;
  logic                  stale;

  assign stale = ended_q && blk.tag.slot == ended_slot_q && blk.tag.idx == ended_idx_q;

  // CHUNK
  pol_chunk_t                 chunk_in;
  pol_chunk_t                 chunk_q;
  logic                       chunk_valid_q;
  logic                       chunk_ready;
  logic                       chunk_room;
  logic                       job_open_q;  // a chunk of the current job has been sent
  logic                       done_room;
  logic                       emit;
  logic       [POL_OUT_W-1:0] shifted;

  assign shifted = word.bits >> skip_filler;

  always_comb begin
    chunk_in.count = take;
    chunk_in.first = !job_open_q;
    chunk_in.last  = ends_job && block_done;
    chunk_in.addr  = blk.payload_addr;
    for (int unsigned i = 0; i < POL_OUT_W; i++) begin
      chunk_in.data[i] = shifted[i] && !blk.dtx && (i < 32'(take));
    end
  end

  assign chunk_room = !chunk_valid_q || chunk_ready;
  assign emit = word_valid && !stale && chunk_room && (!chunk_in.last || done_room);
  assign word_pop = word_valid && (stale || (emit && (!blk.dtx || block_done)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
      chunk_q       <= '0;
    end else if (chunk_room) begin
      chunk_valid_q <= emit;
      if (emit) chunk_q <= chunk_in;
    end
  end

  // JOB RECORD
  wz_uci_done_t acc_q;
  wz_uci_done_t acc_next;
  logic         seg;

  assign seg = blk.tag.seg;

  always_comb begin
    acc_next              = acc_q;
    acc_next.slot         = blk.tag.slot;
    acc_next.bits_written = acc_q.bits_written + UCI_A_W'(take);
    acc_next.out_err      = 1'b0;
    if (block_done) begin
      acc_next.dtx[seg]      = word.res.dtx;
      acc_next.crc_fail[seg] = word.res.decoded && !word.res.crc_ok;
      acc_next.metric[seg]   = word.res.decoded ? word.res.metric : '0;
      acc_next.mag_sum[seg]  = stop ? '0 : word.res.mag_sum;
      acc_next.llr_err       = acc_q.llr_err || word.res.llr_err;
      acc_next.aborted       = acc_q.aborted || word.res.aborted;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q        <= 1'b0;
      left_q       <= '0;
      job_open_q   <= 1'b0;
      acc_q        <= '0;
      ended_q      <= 1'b0;
      ended_slot_q <= '0;
      ended_idx_q  <= '0;
    end else if (emit) begin
      mid_q      <= !block_done;
      left_q     <= left - UCI_A_W'(take);
      job_open_q <= !chunk_in.last;
      acc_q      <= chunk_in.last ? '0 : acc_next;
      if (chunk_in.last) begin
        ended_q      <= 1'b1;
        ended_slot_q <= blk.tag.slot;
        ended_idx_q  <= blk.tag.idx;
      end
    end
  end

  // PACKING AND WRITES
  logic       [SYS_DATA_W-1:0] beat;
  logic                        beat_valid;
  logic                        beat_ready;
  pol_burst_t                  burst;
  logic                        burst_valid;
  logic                        burst_ready;
  logic                        job_err;
  logic                        job_err_valid;
  logic                        job_err_ready;

  wz_pol_out_pack u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .chunk_i      (chunk_q),
      .chunk_valid_i(chunk_valid_q),
      .chunk_ready_o(chunk_ready),
      .beat_o       (beat),
      .beat_valid_o (beat_valid),
      .beat_ready_i (beat_ready),
      .burst_o      (burst),
      .burst_valid_o(burst_valid),
      .burst_ready_i(burst_ready)
  );

  wz_pol_out_wr #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .JOB_DEPTH(JOB_DEPTH)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_i         (beat),
      .beat_valid_i   (beat_valid),
      .beat_ready_o   (beat_ready),
      .burst_i        (burst),
      .burst_valid_i  (burst_valid),
      .burst_ready_o  (burst_ready),
      .axi_req_o      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i),
      .job_err_o      (job_err),
      .job_err_valid_o(job_err_valid),
      .job_err_ready_i(job_err_ready)
  );

  // DONE
  // A job that wrote no bits issued no burst and has no error entry.
  wz_uci_done_t                           done_head;
  logic                                   done_head_valid;
  logic                                   done_fire;
  logic                                   head_wrote;
  logic         [$clog2(JOB_DEPTH+1)-1:0] done_count;

  wz_fifo #(
      .data_t(wz_uci_done_t),
      .DEPTH (JOB_DEPTH)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (acc_next),
      .in_valid_i (emit && chunk_in.last),
      .in_ready_o (done_room),
      .out_data_o (done_head),
      .out_valid_o(done_head_valid),
      .out_ready_i(done_fire),
      .count_o    (done_count)
  );

  assign head_wrote = done_head.bits_written != '0;
  assign done_valid_o = done_head_valid && (!head_wrote || job_err_valid);
  assign done_fire = done_valid_o && done_ready_i;
  assign job_err_ready = done_fire && head_wrote;

  always_comb begin
    done_o         = done_head;
    done_o.out_err = head_wrote && job_err;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) !rst_ni |-> !dout_ready_o && !done_valid_o)
  else $error("wz_pol_out: ready or valid in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dout_valid_i && !dout_ready_o |=>
                   dout_valid_i && $stable(
      dout_i
  ))
  else $error("wz_pol_out: decoder word changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && !done_ready_i |=>
                   done_valid_o && $stable(
      done_o
  ))
  else $error("wz_pol_out: done record changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid |->
                   word.count <= 6'(POL_OUT_W) &&
                   ((blk.dtx || stop) ? (word.count == '0 && word.last) : word.count != '0))
  else $error("wz_pol_out: marker with bits or decoded word without bits");
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid && word.last |->
                   word.res.dtx == blk.dtx && word.res.llr_err == blk.llr_err &&
                   word.res.aborted == blk.aborted && word.res.decoded == !(blk.dtx || stop))
  else $error("wz_pol_out: block result disagrees with its block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid |->
                   32'(blk.a) >= UCI_A_MIN && 32'(blk.a) <= UCI_A_MAX &&
                   blk.filler == (blk.two_seg && blk.a[0]) && (blk.two_seg || !blk.tag.seg) &&
                   blk.payload_addr[$clog2(
      BEAT_BYTES
  )-1:0] == '0)
  else $error("wz_pol_out: block parameters out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && !chunk_in.first |->
                   blk.tag.slot == acc_q.slot)
  else $error("wz_pol_out: block of another job before the job ended");
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && mid_q |-> !stop)
  else $error("wz_pol_out: job ended inside a block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> acc_next.bits_written <= blk.a)
  else $error("wz_pol_out: more payload bits than A");
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && chunk_in.last && !stop |->
                   acc_next.bits_written == blk.a)
  else $error("wz_pol_out: job ended normally without A payload bits");
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && !blk.dtx && word.last && !stop
                   |-> UCI_A_W'(take) == left)
  else $error("wz_pol_out: decoded block shorter than its payload");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_err_valid |-> done_head_valid)
  else $error("wz_pol_out: write error entry without a job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(done_count) <= JOB_DEPTH)
  else $error("wz_pol_out: done queue above its depth");
`endif

endmodule
