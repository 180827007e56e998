// Write engine for hard-bit bursts, block reports and completion records on the system port.
module wz_out_wr
  import wz_pkg::*;
  import wz_out_pkg::*;
#(
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter int unsigned BEAT_DEPTH = 32,
    parameter int unsigned TRACK_DEPTH = 16,
    localparam int unsigned BEAT_CNT_W = $clog2(BEAT_DEPTH + 1)
) (
    input  logic                           clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic        [  SYS_DATA_W-1:0] beat_i,         // bit 0 first in time
    input  logic                           beat_valid_i,
    output logic                           beat_ready_o,
    input  out_tb_t                        tb_i,
    input  logic                           tb_valid_i,
    output logic                           tb_ready_o,
    input  out_rpt_t                       rpt_i,
    input  logic                           rpt_valid_i,
    output logic                           rpt_ready_o,
    input  logic        [      SLOT_W-1:0] cmpl_slot_i,
    input  addr_t                          cmpl_addr_i,
    input  logic        [2*SYS_DATA_W-1:0] cmpl_data_i,
    input  logic                           cmpl_valid_i,
    output logic                           cmpl_taken_o,   // data must hold until the response
    input  logic                           cmpl_hold_i,    // completion W beats must wait
    output axi_req_t                       axi_req_o,
    // verilator lint_off UNUSEDSIGNAL
    // AR and R belong to the descriptor fetch.
    input  axi_rsp_t                       axi_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           issue_valid_o,
    output out_wr_tag_t                    issue_tag_o,
    output logic                           issue_end_o,    // last data burst of a TB or last report
    output logic                           resp_valid_o,
    output out_wr_tag_t                    resp_tag_o,
    output logic                           resp_err_o
);

  localparam int unsigned BURST_W = $clog2(BURST_BEATS + 1);
  localparam logic [SYS_STRB_W-1:0] FULL_STRB = '1;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // BEAT BUFFER
  logic [SYS_DATA_W-1:0] head_beat;
  logic                  head_valid;
  logic                  head_pop;
  logic [BEAT_CNT_W-1:0] beat_count;

  wz_fifo #(
      .data_t(logic [SYS_DATA_W-1:0]),
      .DEPTH (BEAT_DEPTH)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (beat_i),
      .in_valid_i (beat_valid_i),
      .in_ready_o (beat_ready_o),
      .out_data_o (head_beat),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .count_o    (beat_count)
  );

  // TRANSPORT BLOCK STATE
  logic                   tb_active_q;
  logic  [    SLOT_W-1:0] tb_slot_q;
  addr_t                  tb_addr_q;
  logic  [TB_BEATS_W-1:0] tb_beats_q;  // beats not yet given a burst
  logic  [SYS_STRB_W-1:0] tb_strb_q;  // strobes of the final beat
  logic  [   BURST_W-1:0] to_boundary;
  logic  [   BURST_W-1:0] burst_len;
  logic                   burst_ends_tb;
  logic  [           3:0] tail_bytes;  // bytes in the final beat, 0 for a full one

  assign to_boundary = BURST_W'(BURST_BEATS) - BURST_W'(tb_addr_q[7:4]);
  assign burst_len = (tb_beats_q < TB_BEATS_W'(to_boundary)) ? BURST_W'(tb_beats_q) : to_boundary;
  assign burst_ends_tb = (tb_beats_q == TB_BEATS_W'(burst_len));
  assign tail_bytes = tb_i.b_bits[6:3] + 4'(|tb_i.b_bits[2:0]);
  assign tb_ready_o = run_q && !tb_active_q;

  // ADDRESS ISSUE
  // AW may run up to W_DEPTH transactions ahead of W, so a slave that raises
  // WREADY only after it holds an address never idles between bursts.
  localparam int unsigned W_DEPTH = 2;

  typedef struct packed {
    wr_kind_e              kind;
    logic [SYS_STRB_W-1:0] last_strb;
  } w_job_t;

  logic                     aw_valid_q;
  sys_ax_t                  aw_q;
  logic                     aw_fire;
  logic                     free;
  logic    [BEAT_CNT_W-1:0] reserved_q;  // beats claimed by data bursts already issued
  logic                     rpt_issued_q;  // head report has an address but no data yet
  logic                     pick_cmpl;
  logic                     pick_rpt;
  logic                     pick_data;
  logic                     pick;
  logic                     track_ready;
  w_job_t                   w_job_in;
  logic    [   BURST_W-1:0] w_job_beats;
  logic                     w_job_ready;

  assign aw_fire = aw_valid_q && axi_rsp_i.aw_ready;
  assign free = run_q && (!aw_valid_q || aw_fire) && w_job_ready && track_ready;

  // Completions first, because a halted ring waits on them, then reports.
  always_comb begin
    pick_cmpl = 1'b0;
    pick_rpt  = 1'b0;
    pick_data = 1'b0;
    if (free) begin
      if (cmpl_valid_i) begin
        pick_cmpl = 1'b1;
      end else if (rpt_valid_i && !rpt_issued_q) begin
        pick_rpt = 1'b1;
      end else if (tb_active_q && beat_count - reserved_q >= BEAT_CNT_W'(burst_len)) begin
        pick_data = 1'b1;
      end
    end
  end

  assign pick = pick_cmpl || pick_rpt || pick_data;
  assign cmpl_taken_o = pick_cmpl;

  always_comb begin
    w_job_in.kind      = pick_cmpl ? WR_CMPL : pick_rpt ? WR_REPORT : WR_DATA;
    w_job_beats        = pick_cmpl ? BURST_W'(2) : pick_rpt ? BURST_W'(1'b1) : burst_len;
    w_job_in.last_strb = (pick_data && burst_ends_tb) ? tb_strb_q : FULL_STRB;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q   <= 1'b0;
      aw_q         <= '0;
      reserved_q   <= '0;
      rpt_issued_q <= 1'b0;
      tb_active_q  <= 1'b0;
      tb_slot_q    <= '0;
      tb_addr_q    <= '0;
      tb_beats_q   <= '0;
      tb_strb_q    <= '0;
    end else begin
      if (aw_fire) aw_valid_q <= 1'b0;
      reserved_q <= reserved_q + (pick_data ? BEAT_CNT_W'(burst_len) : '0) - BEAT_CNT_W'(head_pop);
      if (pick_rpt) rpt_issued_q <= 1'b1;
      else if (rpt_ready_o) rpt_issued_q <= 1'b0;

      if (tb_valid_i && tb_ready_o) begin
        tb_active_q <= 1'b1;
        tb_slot_q   <= tb_i.slot;
        tb_addr_q   <= tb_i.addr;
        tb_beats_q  <= TB_BEATS_W'((tb_i.b_bits + B_BITS_W'(SYS_DATA_W - 1)) >> 7);
        tb_strb_q   <= (tail_bytes == '0) ? '1 : ~(FULL_STRB << tail_bytes);
      end

      if (pick) begin
        aw_valid_q <= 1'b1;
        aw_q       <= '0;
        aw_q.id    <= SYS_ID_W'(1'b1);
        aw_q.size  <= 3'($clog2(BEAT_BYTES));
        aw_q.burst <= BURST_INCR;
      end
      if (pick_cmpl) begin
        aw_q.addr <= cmpl_addr_i;
        aw_q.len  <= 8'd1;
      end else if (pick_rpt) begin
        aw_q.addr <= rpt_i.addr;
        aw_q.len  <= 8'd0;
      end else if (pick_data) begin
        aw_q.addr  <= tb_addr_q;
        aw_q.len   <= 8'(burst_len - 1'b1);
        tb_addr_q  <= tb_addr_q + addr_t'(burst_len) * addr_t'(BEAT_BYTES);
        tb_beats_q <= tb_beats_q - TB_BEATS_W'(burst_len);
        if (burst_ends_tb) tb_active_q <= 1'b0;
      end
    end
  end

  // DATA ISSUE
  w_job_t w_job;
  logic   w_job_valid;
  logic   w_valid;
  logic   w_fire;
  logic   w_last;
  logic   w_beat_valid;

  // Completion W beats are held in the first cycle of the record's AWVALID,
  // because the late flag is decided in that cycle. W never leads AW here,
  // since both follow from the same pick.
  assign w_beat_valid = (w_job.kind == WR_DATA) ? head_valid :
      !(w_job.kind == WR_CMPL && cmpl_hold_i);

  assign head_pop = w_fire && w_job.kind == WR_DATA;
  assign rpt_ready_o = w_fire && w_job.kind == WR_REPORT;

  // Bit t of the TB goes to bit 7 - t mod 8 of its byte.
  logic   [SYS_DATA_W-1:0] data_beat;
  sys_w_t                  w_out;

  wz_w_issue #(
      .job_t  (w_job_t),
      .BEATS_W(BURST_W),
      .DEPTH  (W_DEPTH)
  ) u_w_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_i      (w_job_in),
      .burst_beats_i(w_job_beats),
      .burst_valid_i(pick),
      .burst_ready_o(w_job_ready),
      .job_o        (w_job),
      .job_valid_o  (w_job_valid),
      .payload_i    (head_beat),
      .beat_valid_i (w_beat_valid),
      .data_o       (data_beat),
      .w_valid_o    (w_valid),
      .w_ready_i    (axi_rsp_i.w_ready),
      .w_fire_o     (w_fire),
      .w_last_o     (w_last)
  );

  // WRITE DATA
  always_comb begin
    w_out.last = w_last;
    w_out.strb = w_last ? w_job.last_strb : FULL_STRB;
    case (w_job.kind)
      WR_REPORT: w_out.data = rpt_i.data;
      WR_CMPL: begin
        // A completion has two beats, so the upper half goes with the last.
        w_out.data = w_last ? cmpl_data_i[SYS_DATA_W+:SYS_DATA_W] : cmpl_data_i[0+:SYS_DATA_W];
      end
      WR_DATA:   w_out.data = data_beat;
      default:   w_out.data = data_beat;
    endcase
  end

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw       = aw_q;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w        = w_out;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = run_q;
  end

  // RESPONSE TRACKING
  // Every write uses one ID, so responses return in issue order.
  out_wr_tag_t                             issue_tag;
  out_wr_tag_t                             head_tag;
  logic                                    head_tag_valid;
  logic                                    b_fire;
  logic        [$clog2(TRACK_DEPTH+1)-1:0] track_count;

  always_comb begin
    issue_tag.slot = pick_cmpl ? cmpl_slot_i : pick_rpt ? rpt_i.slot : tb_slot_q;
    issue_tag.kind = pick_cmpl ? WR_CMPL : pick_rpt ? WR_REPORT : WR_DATA;
  end

  assign b_fire = axi_rsp_i.b_valid && run_q;

  wz_fifo #(
      .data_t(out_wr_tag_t),
      .DEPTH (TRACK_DEPTH)
  ) u_track_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (issue_tag),
      .in_valid_i (pick),
      .in_ready_o (track_ready),
      .out_data_o (head_tag),
      .out_valid_o(head_tag_valid),
      .out_ready_i(b_fire),
      .count_o    (track_count)
  );

  assign issue_valid_o = pick;
  assign issue_tag_o   = issue_tag;
  assign issue_end_o   = (pick_rpt && rpt_i.last) || (pick_data && burst_ends_tb);
  assign resp_valid_o  = b_fire;
  assign resp_tag_o    = head_tag;
  assign resp_err_o    = axi_rsp_i.b.resp[1];

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.aw_valid && !axi_req_o.w_valid &&
                   !axi_req_o.b_ready && !tb_ready_o)
  else $error("wz_out_wr: valid or ready in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.aw_valid &&
                   !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ))
  else $error("wz_out_wr: AW changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid && !axi_rsp_i.w_ready
                   |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ))
  else $error("wz_out_wr: W changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.aw_valid |->
                   13'(axi_req_o.aw.addr[11:0]) + 13'((32'(axi_req_o.aw.len) + 1) * BEAT_BYTES) <=
                   13'd4096)
  else $error("wz_out_wr: burst crosses a 4 KB boundary");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.b_valid |-> head_tag_valid &&
                   axi_rsp_i.b.id == SYS_ID_W'(1'b1))
  else $error("wz_out_wr: write response without a write");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_job_valid && w_job.kind == WR_DATA |->
                   head_valid && reserved_q <= beat_count)
  else $error("wz_out_wr: data burst issued without its beats");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_job_valid && w_job.kind == WR_REPORT |->
                   rpt_valid_i && rpt_issued_q)
  else $error("wz_out_wr: report data missing");
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_count == '0 |-> !axi_rsp_i.b_valid)
  else $error("wz_out_wr: response with nothing outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_hold_i |-> $past(
      pick_cmpl
  ) && aw_valid_q && aw_q.len == 8'd1)
  else $error("wz_out_wr: completion hold outside the first cycle of its address");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid && w_job.kind == WR_CMPL |->
                   !cmpl_hold_i)
  else $error("wz_out_wr: completion data sent while held");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_valid_i && tb_ready_o |->
                   tb_i.b_bits != '0 && tb_i.addr[3:0] == '0)
  else $error("wz_out_wr: empty or unaligned transport block");
`endif

endmodule
