// Packs the coded bits of each job into beats and writes them to the job's output buffer.
module wz_rm_wr
  import wz_pkg::*;
  import wz_rm_pkg::*;
#(
    parameter  type         axi_req_t  = wz_pkg::axi_sys_req_t,
    parameter  type         axi_rsp_t  = wz_pkg::axi_sys_rsp_t,
    parameter  int unsigned BEAT_DEPTH = 32,
    parameter  int unsigned DONE_DEPTH = 4,
    localparam int unsigned BEAT_CNT_W = $clog2(BEAT_DEPTH + 1)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  rm_item_t item_i,
    input  logic     item_valid_i,
    output logic     item_ready_o,

    output axi_req_t axi_req_o,
    // verilator lint_off UNUSEDSIGNAL
    // AR and R are not used, and only B's error bit matters.
    input  axi_rsp_t axi_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    output wz_dl_done_t done_o,
    output logic        done_valid_o,
    input  logic        done_ready_i
);

  localparam int unsigned FILL_W = $clog2(SYS_DATA_W);
  localparam int unsigned BURST_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned WIDE_W = SYS_DATA_W + OUT_BITS;

  typedef struct packed {
    logic [SYS_DATA_W-1:0] data;  // bit 0 first in time
    logic [SYS_STRB_W-1:0] strb;
  } beat_t;

  typedef struct packed {
    logic [DL_SLOT_W-1:0] slot;
    logic [CB_W-1:0]      blocks;
    dl_end_e              cause;
    logic [BURSTS_W-1:0]  bursts;
  } job_end_t;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // BIT PACKER
  logic  [SYS_DATA_W-1:0] acc_q;  // bits above fill_q are zero
  logic  [    FILL_W-1:0] fill_q;
  logic                   flush_q;  // partial last beat still to push
  logic                   job_active_q;  // the writer holds an open job
  logic                   beat_ready;
  logic                   done_ready;
  logic                   b_ready;
  logic                   item_fire;
  logic                   empty_job;
  logic  [    WIDE_W-1:0] wide;
  logic  [      FILL_W:0] fill_sum;
  logic                   full_beat;
  logic  [    FILL_W-1:0] fill_next;
  logic                   beat_push;
  beat_t                  beat_in;
  logic  [           4:0] tail_bytes;

  // A new job waits until every burst of the previous one has an address, so
  // the unissued beats always belong to a single job.
  assign item_ready_o = run_q && !flush_q && beat_ready && (!empty_job || done_ready) &&
                        !(item_i.first && job_active_q);
  assign item_fire = item_valid_i && item_ready_o;
  assign empty_job = item_i.first && item_i.last && item_i.count == '0;

  logic [OUT_BITS-1:0] item_bits;

  always_comb begin
    for (int unsigned i = 0; i < OUT_BITS; i++) begin
      item_bits[i] = item_i.data[i] && (i < item_i.count);
    end
  end

  assign wide = WIDE_W'(acc_q) | (WIDE_W'(item_bits) << fill_q);
  assign fill_sum = {1'b0, fill_q} + (FILL_W + 1)'(item_i.count);
  assign full_beat = fill_sum[FILL_W];
  assign fill_next = fill_sum[FILL_W-1:0];
  assign tail_bytes = 5'(({1'b0, fill_q} + (FILL_W + 1)'(7)) >> 3);

  always_comb begin
    beat_push = 1'b0;
    beat_in   = '0;
    if (flush_q) begin
      beat_push    = beat_ready;
      beat_in.data = acc_q;
      beat_in.strb = SYS_STRB_W'((17'd1 << tail_bytes) - 1'b1);
    end else if (item_fire && full_beat) begin
      beat_push    = 1'b1;
      beat_in.data = wide[SYS_DATA_W-1:0];
      beat_in.strb = '1;
    end
  end

  logic end_now;  // the job's last beat is pushed or was already

  assign end_now = (item_fire && item_i.last && !empty_job && fill_next == '0) ||
                   (flush_q && beat_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q   <= '0;
      fill_q  <= '0;
      flush_q <= 1'b0;
    end else begin
      if (flush_q && beat_ready) begin
        acc_q   <= '0;
        fill_q  <= '0;
        flush_q <= 1'b0;
      end else if (item_fire) begin
        acc_q  <= full_beat ? SYS_DATA_W'(wide[WIDE_W-1:SYS_DATA_W]) : wide[SYS_DATA_W-1:0];
        fill_q <= fill_next;
        if (item_i.last && fill_next != '0) flush_q <= 1'b1;
      end
    end
  end

  // BEAT BUFFER
  beat_t                  head_beat;
  logic                   head_valid;
  logic                   head_pop;
  logic  [BEAT_CNT_W-1:0] beat_count;

  wz_fifo #(
      .data_t(beat_t),
      .DEPTH (BEAT_DEPTH)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (beat_in),
      .in_valid_i (beat_push),
      .in_ready_o (beat_ready),
      .out_data_o (head_beat),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .count_o    (beat_count)
  );

  // ADDRESS ISSUE
  addr_t                     addr_q;
  logic     [BEAT_CNT_W-1:0] unissued_q;  // buffered beats without an address
  logic                      end_seen_q;  // the job's last beat is buffered
  logic     [  BURSTS_W-1:0] bursts_q;
  job_end_t                  job_q;
  logic     [   BURST_W-1:0] to_boundary;
  logic     [   BURST_W-1:0] burst_len;
  logic                      final_burst;
  logic                      aw_valid_q;
  sys_ax_t                   aw_q;
  logic                      aw_fire;
  logic                      w_job_ready;
  logic                      issue;
  logic                      close_empty;  // the job ended with every burst already issued
  logic                      done_push;
  job_end_t                  done_in;

  // 4 KB boundary
  assign to_boundary = (addr_q[11:8] == 4'hF) ? BURST_W'(BURST_BEATS) - BURST_W'(addr_q[7:4]) :
      BURST_W'(BURST_BEATS);
  assign burst_len = (end_seen_q && unissued_q < BEAT_CNT_W'(to_boundary)) ? BURST_W'(unissued_q) :
      to_boundary;
  assign final_burst = end_seen_q && (unissued_q == BEAT_CNT_W'(burst_len));
  assign aw_fire = aw_valid_q && axi_rsp_i.aw_ready;
  assign issue = job_active_q && (!aw_valid_q || aw_fire) && w_job_ready &&
                 (!final_burst || done_ready) && unissued_q != '0 &&
                 unissued_q >= BEAT_CNT_W'(burst_len);
  // An end marker (count 0) taken when the written bits end on a burst boundary leaves no
  // burst to mark as the last, so the job closes with the bursts already issued.
  assign close_empty = job_active_q && end_seen_q && unissued_q == '0 && done_ready;

  always_comb begin
    done_push = 1'b0;
    done_in   = job_q;
    if (issue && final_burst) begin
      done_push      = 1'b1;
      done_in.bursts = bursts_q + 1'b1;
    end else if (close_empty) begin
      done_push      = 1'b1;
      done_in.bursts = bursts_q;
    end else if (item_fire && empty_job) begin
      done_push      = 1'b1;
      done_in.slot   = item_i.slot;
      done_in.blocks = item_i.blocks;
      done_in.cause  = item_i.cause;
      done_in.bursts = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q       <= '0;
      unissued_q   <= '0;
      end_seen_q   <= 1'b0;
      bursts_q     <= '0;
      job_q        <= '0;
      job_active_q <= 1'b0;
      aw_valid_q   <= 1'b0;
      aw_q         <= '0;
    end else begin
      if (aw_fire) aw_valid_q <= 1'b0;
      unissued_q <= unissued_q + BEAT_CNT_W'(beat_push) - (issue ? BEAT_CNT_W'(burst_len) : '0);
      if (end_now) end_seen_q <= 1'b1;

      if (item_fire && item_i.first && !empty_job) begin
        job_active_q <= 1'b1;
        addr_q       <= item_i.addr;
        bursts_q     <= '0;
      end
      if (item_fire && item_i.last) begin
        job_q.slot   <= item_i.slot;
        job_q.blocks <= item_i.blocks;
        job_q.cause  <= item_i.cause;
      end

      if (issue) begin
        aw_valid_q <= 1'b1;
        aw_q       <= '0;
        aw_q.id    <= SYS_ID_RM;
        aw_q.addr  <= addr_q;
        aw_q.len   <= 8'(burst_len - 1'b1);
        aw_q.size  <= 3'($clog2(BEAT_BYTES));
        aw_q.burst <= BURST_INCR;
        addr_q     <= addr_q + addr_t'(burst_len) * addr_t'(BEAT_BYTES);
        bursts_q   <= bursts_q + 1'b1;
        if (final_burst) begin
          job_active_q <= 1'b0;
          end_seen_q   <= 1'b0;
        end
      end
      if (close_empty) begin
        job_active_q <= 1'b0;
        end_seen_q   <= 1'b0;
      end
    end
  end

  // DATA ISSUE
  // W is offered with its AW, and AW may run two bursts ahead of W.
  localparam int unsigned W_DEPTH = 2;

  logic                  w_job_valid;
  logic                  w_valid;
  logic                  w_last;
  logic [SYS_DATA_W-1:0] w_data;  // bit t of the job at bit 7 - t mod 8 of its byte

  wz_w_issue #(
      .BEATS_W(BURST_W),
      .DEPTH  (W_DEPTH)
  ) u_w_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_i      (1'b0),
      .burst_beats_i(burst_len),
      .burst_valid_i(issue),
      .burst_ready_o(w_job_ready),
      // verilator lint_off PINCONNECTEMPTY
      // The beat buffer holds the strobes, so a burst carries nothing but its length.
      .job_o        (),
      // verilator lint_on PINCONNECTEMPTY
      .job_valid_o  (w_job_valid),
      .payload_i    (head_beat.data),
      .beat_valid_i (head_valid),
      .data_o       (w_data),
      .w_valid_o    (w_valid),
      .w_ready_i    (axi_rsp_i.w_ready),
      .w_fire_o     (head_pop),
      .w_last_o     (w_last)
  );

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw       = aw_q;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w.data   = w_data;
    axi_req_o.w.strb   = head_beat.strb;
    axi_req_o.w.last   = w_last;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready;
  end

  // RESPONSES AND DONE
  // B responses count for the oldest job not yet reported. Once that job has
  // all of its responses, B is held off until its report is taken.
  job_end_t                            done_head;
  logic                                done_head_valid;
  logic     [            BURSTS_W-1:0] b_seen_q;
  logic                                err_q;
  logic                                b_fire;
  logic                                head_complete;
  logic                                done_fire;
  logic     [$clog2(DONE_DEPTH+1)-1:0] done_count;

  wz_fifo #(
      .data_t(job_end_t),
      .DEPTH (DONE_DEPTH)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (done_in),
      .in_valid_i (done_push),
      .in_ready_o (done_ready),
      .out_data_o (done_head),
      .out_valid_o(done_head_valid),
      .out_ready_i(done_fire),
      .count_o    (done_count)
  );

  assign head_complete = done_head_valid && (b_seen_q == done_head.bursts);
  assign b_ready       = run_q && !head_complete;
  assign b_fire        = axi_rsp_i.b_valid && b_ready;
  assign done_valid_o  = head_complete;
  assign done_fire     = done_valid_o && done_ready_i;

  always_comb begin
    done_o         = '0;
    done_o.slot    = done_head.slot;
    done_o.blocks  = done_head.blocks;
    done_o.cause   = done_head.cause;
    done_o.out_err = err_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_seen_q <= '0;
      err_q    <= 1'b0;
    end else if (done_fire) begin
      b_seen_q <= '0;
      err_q    <= 1'b0;
    end else if (b_fire) begin
      b_seen_q <= b_seen_q + 1'b1;
      if (axi_rsp_i.b.resp[1]) err_q <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.aw_valid && !axi_req_o.w_valid &&
                   !axi_req_o.b_ready && !item_ready_o)
  else $error("wz_rm_wr: valid or ready in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.aw_valid &&
                   !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ))
  else $error("wz_rm_wr: AW changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid && !axi_rsp_i.w_ready
                   |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ))
  else $error("wz_rm_wr: W changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.aw_valid |->
                   13'(axi_req_o.aw.addr[11:0]) + 13'((32'(axi_req_o.aw.len) + 1) * BEAT_BYTES) <=
                   13'd4096 && axi_req_o.aw.len < 8'(BURST_BEATS))
  else $error("wz_rm_wr: burst crosses a 4 KB boundary or is too long");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_job_valid |-> head_valid)
  else $error("wz_rm_wr: burst address issued before its beats were buffered");
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_fire && item_i.first && !empty_job
                   |-> item_i.addr[3:0] == '0)
  else $error("wz_rm_wr: output buffer not 16-byte aligned");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.b_valid |->
                   axi_rsp_i.b.id == SYS_ID_RM)
  else $error("wz_rm_wr: write response with a foreign ID");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_push |-> beat_ready)
  else $error("wz_rm_wr: beat buffer overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_push |-> done_ready)
  else $error("wz_rm_wr: done queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_fire |->
                   item_i.count <= OUT_CNT_W'(OUT_BITS) && (item_i.count != '0 || item_i.last))
  else $error("wz_rm_wr: item size out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) unissued_q <= beat_count)
  else $error("wz_rm_wr: more beats waiting for an address than buffered");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_count <= ($clog2(
      DONE_DEPTH + 1
  ))'(DONE_DEPTH))
  else $error("wz_rm_wr: done queue out of step");
  // A job's end is seen only while it is open.
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_seen_q |-> job_active_q)
  else $error("wz_rm_wr: job end seen with no open job");
`endif

endmodule
