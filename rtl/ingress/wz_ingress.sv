// Stream front end: tag policing, descrambling and block-aligned beats for rate recovery.
module wz_ingress
  import wz_pkg::*;
  import wz_ingress_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type llr_req_t = wz_pkg::llr_req_t,
    parameter type llr_rsp_t = wz_pkg::llr_rsp_t,
    parameter int unsigned TAIL_LIMIT = TAIL_GUARD_BEATS
) (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  llr_req_t                    llr_req_i,
    output llr_rsp_t                    llr_rsp_o,
    input  wz_slot_state_t              slots_i,
    input  wz_slot_tags_t               tags_i,
    output logic           [SLOT_W-1:0] ctx_slot_o,
    input  wz_ing_ctx_t                 ctx_i,
    output logic           [SLOT_W-1:0] pack_ctx_slot_o,
    input  wz_ing_ctx_t                 pack_ctx_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only DTX_THRESH and TIMEOUT are read here.
    input  wz_regs_t                    regs_i,
    // verilator lint_on UNUSEDSIGNAL
    output wz_beat_t                    beat_o,
    output logic                        beat_valid_o,
    input  logic                        beat_ready_i,
    output wz_ing_flags_t               ing_flags_o,
    output logic                        ing_flags_valid_o,
    output wz_ing_stream_t              ing_stream_o,
    output logic                        ing_stream_valid_o,
    output logic                        stray_o
);

  localparam int unsigned CHUNK_DEPTH = 4;
  localparam int unsigned CHUNK_CNT_W = $clog2(CHUNK_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 8;

  typedef logic [LLR_W-1:0] llr_t;
  typedef llr_t [BEAT_LLRS-1:0] lanes_t;

  // POLICING
  wz_ing_stream_t progress;
  logic           progress_valid;
  llr_req_t       stream;  // head of the input slice
  logic           tready;
  logic           issue_ok;
  logic           issue;
  chunk_kind_e    issue_kind;
  logic           load;
  logic           step;
  logic           descr_off;

  wz_ingress_police #(
      .CFG       (CFG),
      .llr_req_t (llr_req_t),
      .TAIL_LIMIT(TAIL_LIMIT)
  ) u_police (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .stream_i          (stream),
      .tready_o          (tready),
      .slots_i           (slots_i),
      .tags_i            (tags_i),
      .ctx_slot_o        (ctx_slot_o),
      .ctx_i             (ctx_i),
      .timeout_i         (regs_i.timeout),
      .issue_ok_i        (issue_ok),
      .issue_o           (issue),
      .issue_kind_o      (issue_kind),
      .load_o            (load),
      .step_o            (step),
      .descr_off_o       (descr_off),
      .ing_flags_o       (ing_flags_o),
      .ing_flags_valid_o (ing_flags_valid_o),
      .ing_stream_o      (progress),
      .ing_stream_valid_o(progress_valid),
      .stray_o           (stray_o)
  );

  assign ing_stream_o       = progress;
  assign ing_stream_valid_o = progress_valid;

  // INPUT SLICE
  // Policing sees the beat at the head of the slice, and tready pops it. The
  // port's TREADY comes from the slice's own register.
  logic port_ready;

  wz_ingress_skid #(
      .llr_req_t(llr_req_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_i       (llr_req_i),
      .in_ready_o (port_ready),
      .out_o      (stream),
      .out_ready_i(tready)
  );

  // SCRAMBLING SEQUENCE
  logic [BEAT_LLRS-1:0] gold_bits;

  wz_ingress_gold u_gold (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (load),
      .c_init_i(ctx_i.c_init),
      .step_i  (step),
      .bits_o  (gold_bits)
  );

  // ISSUE REGISTER
  logic                        issue_valid_q;
  chunk_kind_e                 issue_kind_q;
  logic        [   SLOT_W-1:0] issue_slot_q;
  llr_t        [BEAT_LLRS-1:0] issue_data_q;
  logic        [BEAT_LLRS-1:0] issue_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_kind_q  <= CHUNK_DATA;
      issue_slot_q  <= '0;
    end else begin
      issue_valid_q <= issue;
      if (issue) begin
        issue_kind_q <= issue_kind;
        issue_slot_q <= ctx_slot_o;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      issue_data_q <= lanes_t'((issue_kind == CHUNK_DATA) ? stream.tdata : '0);
      issue_bits_q <= descr_off ? '0 : gold_bits;
    end
  end

  // CLAMP AND DESCRAMBLE
  wz_chunk_t                 chunk_in;
  llr_t      [BEAT_LLRS-1:0] clean;

  always_comb begin
    for (int unsigned i = 0; i < BEAT_LLRS; i++) begin
      clean[i] = (issue_data_q[i] == 8'h80) ? 8'h81 : issue_data_q[i];
      if (issue_bits_q[i] && (issue_kind_q == CHUNK_DATA)) begin
        clean[i] = -clean[i];
      end
    end
    chunk_in.kind = issue_kind_q;
    chunk_in.slot = issue_slot_q;
    chunk_in.data = (issue_kind_q == CHUNK_DATA) ? clean : '0;
  end

  // CHUNK QUEUE
  wz_chunk_t                   chunk;
  logic                        chunk_valid;
  logic                        chunk_ready;
  logic                        chunk_in_ready;
  logic      [CHUNK_CNT_W-1:0] chunk_count;

  assign issue_ok = (chunk_count + CHUNK_CNT_W'(issue_valid_q)) < CHUNK_CNT_W'(CHUNK_DEPTH);

  wz_fifo #(
      .data_t(wz_chunk_t),
      .DEPTH (CHUNK_DEPTH)
  ) u_chunk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (chunk_in),
      .in_valid_i (issue_valid_q),
      .in_ready_o (chunk_in_ready),
      .out_data_o (chunk),
      .out_valid_o(chunk_valid),
      .out_ready_i(chunk_ready),
      .count_o    (chunk_count)
  );

  // BLOCK ALIGNMENT AND STATISTICS
  wz_beat_t packed_beat;
  logic     packed_valid;
  logic     credit;

  wz_ingress_pack u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctx_slot_o   (pack_ctx_slot_o),
      .ctx_i        (pack_ctx_i),
      .chunk_i      (chunk),
      .chunk_valid_i(chunk_valid),
      .chunk_ready_o(chunk_ready),
      .credit_i     (credit),
      .beat_o       (packed_beat),
      .beat_valid_o (packed_valid)
  );

  wz_ingress_stats #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_stats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dtx_thresh_i(regs_i.dtx_thresh),
      .beat_i      (packed_beat),
      .beat_valid_i(packed_valid),
      .credit_o    (credit),
      .beat_o      (beat_o),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i)
  );

  always_comb begin
    llr_rsp_o        = '0;
    llr_rsp_o.tready = port_ready;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_q |-> chunk_in_ready)
  else $error("wz_ingress: chunk queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ))
  else $error("wz_ingress: output beat changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_o |-> beat_o.count <= 5'(BEAT_LLRS))
  else $error("wz_ingress: count above a beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o && (beat_o.count == '0) |-> beat_o.first && beat_o.last && beat_o.info.flags[BF_ABORTED])
  else $error("wz_ingress: empty beat that is not an abort marker");
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_valid |-> progress.first || progress.last)
  else $error("wz_ingress: stream progress pulse without progress");
`endif

endmodule
