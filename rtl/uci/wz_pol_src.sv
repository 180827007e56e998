// Polar UCI source: LLR reads, DTX test and rate recovery of each block into a free channel buffer.
module wz_pol_src
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_pol_src_pkg::*;
#(
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter int unsigned FIFO_BEATS = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input wz_uci_job_t job_i,
    input logic job_valid_i,
    output logic job_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // Only the abort bits concern the source.
    input wz_uci_slot_state_t slot_state_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [DTX_THR_W-1:0] dtx_thresh_i,
    output axi_req_t axi_req_o,
    input axi_rsp_t axi_rsp_i,
    output wz_pol_cons_req_t cons_req_o,
    output logic cons_req_valid_o,
    input logic cons_req_ready_i,
    input logic [POL_BUFS-1:0] cons_done_i,
    output logic alloc_valid_o,
    output logic alloc_buf_o,
    output logic alloc_shorten_o,
    output logic upd_buf_o,
    output logic [POL_UPD_LLRS-1:0] upd_valid_o,
    output logic [POL_UPD_LLRS-1:0][POL_IDX_W-1:0] upd_pos_o,
    output logic [POL_UPD_LLRS-1:0][POL_CH_W-1:0] upd_llr_o,
    input logic upd_ready_i,
    input logic upd_idle_i,
    output wz_pol_blk_t blk_o,
    output logic blk_valid_o,
    input logic blk_ready_i,
    input logic rel_valid_i,  // decoder done with a buffer
    input logic rel_buf_i,
    output logic idle_o
);

  localparam int unsigned THR_W = DTX_THR_W + UCI_E_W;

  typedef enum logic [1:0] {
    K_FILL,
    K_ABORT,  // the reader skipped the block for an abort
    K_DROP    // job already ended, beats discarded, no block
  } kind_e;

  typedef struct packed {
    wz_pol_blk_t blk;
    logic        has_buf;
  } out_t;

  // INTAKE
  // Both the reader and the block sequencer hold at most two jobs, so the
  // two-bit sequence value of a job is unique while any of its beats remain.
  logic           [POL_SEQ_W-1:0] seq_q;
  logic                           rd_job_ready;
  logic                           held_in_ready;
  // verilator lint_off UNUSEDSIGNAL
  // The LLR address is the reader's.
  wz_uci_job_t                    held;
  // verilator lint_on UNUSEDSIGNAL
  logic                           held_valid;
  logic                           held_pop;
  wz_pol_rd_job_t                 rd_job;
  logic                           job_take;

  assign job_ready_o = rd_job_ready && held_in_ready;
  assign job_take = job_valid_i && job_ready_o;
  assign rd_job = '{
          llr_addr: job_i.llr_addr,
          e: job_i.code.e,
          two_seg: job_i.two_seg,
          slot: job_i.slot,
          seq: seq_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (job_take) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  wz_fifo #(
      .data_t(wz_uci_job_t),
      .DEPTH (2)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (job_i),
      .in_valid_i (job_valid_i && rd_job_ready),
      .in_ready_o (held_in_ready),
      .out_data_o (held),
      .out_valid_o(held_valid),
      .out_ready_i(held_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // READER
  wz_pol_beat_t   beat;
  logic           beat_valid;
  logic           beat_ready;
  wz_pol_rd_rec_t rec;
  logic           rec_valid;
  logic           rec_pop;
  logic           rd_reading;
  logic           rd_idle;

  wz_pol_src_rd #(
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .FIFO_BEATS(FIFO_BEATS)
  ) u_rd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_i       (rd_job),
      .job_valid_i (job_valid_i && held_in_ready),
      .job_ready_o (rd_job_ready),
      .abort_i     (slot_state_i.abort),
      .axi_req_o   (axi_req_o),
      .axi_rsp_i   (axi_rsp_i),
      .beat_o      (beat),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .rec_o       (rec),
      .rec_valid_o (rec_valid),
      .rec_ready_i (rec_pop),
      .reading_o   (rd_reading),
      .idle_o      (rd_idle)
  );

  // BUFFERS
  // A buffer is free, filling (allocated here), waiting in the output queue,
  // or held by the decoder until it releases it.
  logic [POL_BUFS-1:0] free_q;
  logic [POL_BUFS-1:0] dec_q;
  logic                free_any;
  logic                free_buf;
  logic                fill_buf_q;

  assign free_any = |free_q;
  assign free_buf = !free_q[0];

  // BLOCK SEQUENCER
  logic                             run_q;  // a block is under way in the walker
  kind_e                            kind_q;
  logic                             seg_q;
  logic                             over_q;  // the job ended at an earlier block
  logic             [    THR_W-1:0] thr_e_q;  // DTX_THRESHOLD * E_r
  logic                             cons_req_valid_q;
  logic                             cons_req_taken_q;  // request taken in the last cycle
  wz_pol_cons_req_t                 cons_req_q;
  logic             [ POL_BUFS-1:0] cons_done_q;
  logic                             rd_decided;
  logic                             rd_aborted;
  logic                             start;
  logic                             fill_start;
  logic                             walk_done;
  logic                             walk_complete;
  logic                             walk_err;
  logic             [UCI_MAG_W-1:0] walk_mag;
  logic                             finish;
  logic                             out_push;
  logic                             out_ready;
  out_t                             out_in;
  logic                             ends_job;

  // An abort is taken only where the reader starts a block. A block fills once
  // the reader has started its reads and becomes an abort marker only when the
  // reader's record shows it skipped the block. Both signals are registers, so
  // the abort bits reach no output in the cycle they change.
  assign rd_decided = rec_valid || rd_reading;
  assign rd_aborted = rec_valid && rec.aborted;
  assign start = held_valid && !run_q &&
      (over_q || rd_aborted || (rd_decided && free_any && !cons_req_valid_q));
  assign fill_start = start && !over_q && !rd_aborted;

  // BLOCK RESULT
  // A block that is not decoded still passes as a marker, except one of a
  // job that has already ended.
  logic aborted;
  logic llr_err;

  always_comb begin
    aborted = (kind_q == K_ABORT);
    llr_err = !aborted && walk_err;
    out_in = '0;
    out_in.has_buf = (kind_q == K_FILL);
    out_in.blk.tag.slot = held.slot;
    out_in.blk.tag.idx = held.idx;
    out_in.blk.tag.seg = seg_q;
    out_in.blk.tag.last = aborted || llr_err || (seg_q == held.two_seg);
    out_in.blk.buf_idx = fill_buf_q;
    out_in.blk.code = held.code;
    out_in.blk.two_seg = held.two_seg;
    out_in.blk.filler = held.filler;
    out_in.blk.a = held.a;
    out_in.blk.payload_addr = held.payload_addr;
    out_in.blk.aborted = aborted;
    out_in.blk.llr_err = llr_err;
    if (!aborted && !llr_err) begin
      out_in.blk.mag_sum = walk_mag;
      out_in.blk.dtx = (walk_mag == '0) || (32'(walk_mag) < 32'(thr_e_q));
    end
  end

  assign ends_job = out_in.blk.aborted || out_in.blk.llr_err;
  assign finish   = run_q && walk_done && ((kind_q == K_DROP) || out_ready);
  assign out_push = finish && (kind_q != K_DROP);
  assign rec_pop  = finish;
  assign held_pop = finish && (seg_q == held.two_seg);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q            <= 1'b0;
      kind_q           <= K_FILL;
      seg_q            <= 1'b0;
      over_q           <= 1'b0;
      thr_e_q          <= '0;
      fill_buf_q       <= 1'b0;
      cons_req_valid_q <= 1'b0;
      cons_req_taken_q <= 1'b0;
      cons_req_q       <= '0;
      cons_done_q      <= '0;
    end else begin
      cons_done_q      <= cons_done_i;
      cons_req_taken_q <= cons_req_valid_q && cons_req_ready_i;
      if (start) begin
        run_q   <= 1'b1;
        kind_q  <= over_q ? K_DROP : (rd_aborted ? K_ABORT : K_FILL);
        thr_e_q <= THR_W'(dtx_thresh_i) * THR_W'(held.code.e);
      end else if (finish) begin
        run_q <= 1'b0;
        if (held_pop) begin
          seg_q  <= 1'b0;
          over_q <= 1'b0;
        end else begin
          seg_q  <= 1'b1;
          over_q <= over_q || (kind_q != K_DROP && ends_job);
        end
      end

      if (fill_start) begin
        fill_buf_q       <= free_buf;
        cons_req_valid_q <= 1'b1;
        cons_req_q       <= '{buf_idx: free_buf, code: held.code};
      end else if (cons_req_ready_i) begin
        cons_req_valid_q <= 1'b0;
      end
    end
  end

  assign cons_req_valid_o = cons_req_valid_q;
  assign cons_req_o = cons_req_q;
  assign alloc_valid_o = fill_start;
  assign alloc_buf_o = free_buf;
  assign alloc_shorten_o = (held.code.rm == RM_SHORTEN);

  // WALKER
  wz_pol_src_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .code_i      (held.code),
      .lane_i      (seg_q ? held.code.e[POL_LANE_W-1:0] : '0),
      .drain_i     (!fill_start),
      .end_i       (finish),
      .beat_i      (beat),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .rec_valid_i (rec_valid),
      .rec_beats_i (rec.beats),
      .upd_valid_o (upd_valid_o),
      .upd_pos_o   (upd_pos_o),
      .upd_llr_o   (upd_llr_o),
      .upd_ready_i (upd_ready_i),
      .upd_idle_i  (upd_idle_i),
      .done_o      (walk_done),
      .complete_o  (walk_complete),
      .err_o       (walk_err),
      .mag_sum_o   (walk_mag)
  );

  assign upd_buf_o = fill_buf_q;

  // OUTPUT QUEUE
  // A block with a buffer leaves once its masks are built, so a marker's
  // buffer is never reallocated under a construction still running.
  out_t out;
  logic out_valid;
  logic out_go;
  logic out_take;
  logic out_decoded;

  wz_fifo #(
      .data_t(out_t),
      .DEPTH (2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (out_in),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .out_data_o (out),
      .out_valid_o(out_valid),
      .out_ready_i(out_take),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The registered flag of a buffer still shows its last block's masks in the
  // cycle after the request is taken, so that cycle is excluded as well.
  assign out_go = !out.has_buf || (cons_done_q[out.blk.buf_idx] &&
      !((cons_req_valid_q || cons_req_taken_q) && cons_req_q.buf_idx == out.blk.buf_idx));
  assign blk_valid_o = out_valid && out_go;
  assign blk_o = out.blk;
  assign out_take = blk_valid_o && blk_ready_i;
  assign out_decoded = !out.blk.dtx && !out.blk.llr_err && !out.blk.aborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      dec_q  <= '0;
    end else begin
      if (fill_start) begin
        free_q[free_buf] <= 1'b0;
      end
      if (out_take && out.has_buf) begin
        if (out_decoded) begin
          dec_q[out.blk.buf_idx] <= 1'b1;
        end else begin
          free_q[out.blk.buf_idx] <= 1'b1;
        end
      end
      if (rel_valid_i) begin
        dec_q[rel_buf_i]  <= 1'b0;
        free_q[rel_buf_i] <= 1'b1;
      end
    end
  end

  assign idle_o = !held_valid && !run_q && !out_valid && rd_idle && !cons_req_valid_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_o != '0 |->
                   !dec_q[fill_buf_q] && !free_q[fill_buf_q])
  else $error("wz_pol_src: accumulation into a buffer the decoder holds or that is free");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_start |-> free_q[free_buf])
  else $error("wz_pol_src: allocation of a buffer that is not free");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_start |-> upd_idle_i)
  else $error("wz_pol_src: allocation with accumulations in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_valid_i |-> dec_q[rel_buf_i])
  else $error("wz_pol_src: release of a buffer the decoder does not hold");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_valid_i && out_take && out.has_buf |->
                   rel_buf_i != out.blk.buf_idx)
  else $error("wz_pol_src: release and hand-over of one buffer in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_q & dec_q) == '0)
  else $error("wz_pol_src: buffer both free and held");
  assert property (@(posedge clk_i) disable iff (!rst_ni) blk_valid_o && !blk_ready_i |=>
                   blk_valid_o && $stable(
      blk_o
  ))
  else $error("wz_pol_src: block changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cons_req_valid_o && !cons_req_ready_i |=>
                   cons_req_valid_o && $stable(
      cons_req_o
  ))
  else $error("wz_pol_src: construction request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_done && run_q |-> rec_valid)
  else $error("wz_pol_src: block ended without its read record");
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish && kind_q == K_FILL && !walk_complete |->
                   walk_err)
  else $error("wz_pol_src: block short of LLRs without an error");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push && rec.started |-> !out_in.blk.aborted)
  else $error("wz_pol_src: block marked aborted after the reader started its reads");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_start && rec_valid |-> rec.started)
  else $error("wz_pol_src: buffer allocated for a block the reader skipped");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start && rec_valid && !rec.started |->
                   over_q || rec.aborted)
  else $error("wz_pol_src: skipped block of a job that has not ended");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i |->
                   job_i.code.e != '0 && 32'(job_i.code.e) <= UCI_E_MAX)
  else $error("wz_pol_src: job with E_r out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i |-> job_i.llr_addr[3:0] == '0)
  else $error("wz_pol_src: LLR address not 16-byte aligned");
`endif

endmodule
