// Stream front end: tag policing, descrambling and block-aligned beats for rate recovery.
module wz_ingress
  import wz_pkg::*;
  import wz_ingress_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type llr_req_t = wz_pkg::llr_req_t,
    parameter type llr_rsp_t = wz_pkg::llr_rsp_t
) (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  llr_req_t                    llr_req_i,
    output llr_rsp_t                    llr_rsp_o,
    // verilator lint_off UNUSEDSIGNAL
    // The HARQ wait and the packer's fields of the context are not needed here.
    input  wz_slot_state_t              slots_i,
    input  wz_slot_tags_t               tags_i,
    output logic           [SLOT_W-1:0] ctx_slot_o,
    input  wz_ing_ctx_t                 ctx_i,
    // verilator lint_on UNUSEDSIGNAL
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
    output logic                        stray_o
);

  localparam int unsigned HISTORY = 8;
  localparam int unsigned CHUNK_DEPTH = 4;
  localparam int unsigned CHUNK_CNT_W = $clog2(CHUNK_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 8;

  typedef logic [RING_IDX_W-1:0] seq_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [LLR_W-1:0] llr_t;
  typedef llr_t [BEAT_LLRS-1:0] lanes_t;
  typedef tag_t [HISTORY-1:0] history_t;

  // The job sequence maps to slots as seq mod 8.
  if (CFG.job_slots != NUM_SLOTS) begin : g_slot_check
    $error("wz_ingress: job_slots must equal NUM_SLOTS");
  end

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_LOAD,
    JOB_STREAM,
    JOB_REJECT,
    JOB_FILL,
    JOB_ABORT
  } state_e;

  // JOB TABLE SNAPSHOT
  // Registered relative to seq_q, so it is one cycle stale after seq_q moves
  // and JOB_IDLE waits for snap_stale_q to clear. A slot holds job seq + k
  // when its lap bit equals bit SLOT_W of seq + k.
  seq_t                 seq_q;
  logic                 snap_stale_q;
  logic                 ready_q;  // job seq is in the table and validated
  logic [NUM_SLOTS-1:0] later_q;  // job seq + k may claim a beat from the current job
  tag_t [NUM_SLOTS-1:0] tag_q;  // tag of job seq + k
  logic                 unvalidated_q;
  logic                 vanished_q;  // job seq was fetched
  logic                 present_q;  // the slot of seq holds job seq
  tag_t [NUM_SLOTS-1:0] held_tag_q;  // per slot, last tag seen while it held job seq + k
  logic [NUM_SLOTS-1:0] held_tagged_q;  // the same job takes beats, so its tag is entered

  logic [NUM_SLOTS-1:0] ready_d;  // job seq + k is in the table and validated
  logic [NUM_SLOTS-1:0] later_d;
  tag_t [NUM_SLOTS-1:0] tag_d;
  logic                 unvalidated_d;
  logic                 vanished_d;
  logic [NUM_SLOTS-1:0] held_d;  // slot holds job seq + k

  always_comb begin
    logic [SLOT_W-1:0] slot;
    seq_t              target;
    seq_t              ahead;
    logic              chain;
    chain         = 1'b1;
    unvalidated_d = 1'b0;
    vanished_d    = 1'b0;
    ahead         = slots_i.head - seq_q;
    for (int unsigned k = 0; k < NUM_SLOTS; k++) begin
      target = seq_q + seq_t'(k);
      slot = target[SLOT_W-1:0];
      ready_d[k] = slots_i.busy[slot] && slots_i.ready[slot] &&
          (slots_i.lap[slot] == target[SLOT_W]);
      tag_d[k] = tags_i[slot];
      if (k != 0) begin
        chain = chain && ready_d[k];
      end
      later_d[k] = (k != 0) && chain && slots_i.takes_beats[slot];
    end
    // A rejected job can complete before its stream closes. Job seq has left
    // the table when it was fetched (the fetch index is past it) and its slot
    // no longer holds it, and it is then skipped. A run of departed jobs can
    // be longer than the eight slots, so the full index is compared.
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      logic [SLOT_W-1:0] offset;
      if (slots_i.busy[s] && !slots_i.ready[s]) begin
        unvalidated_d = 1'b1;
      end
      // Slot s holds job seq + offset as its newest job while the fetch index lies past that
      // job by at most eight.
      offset = SLOT_W'(s) - seq_q[SLOT_W-1:0];
      held_d[s] = slots_i.busy[s] && (ahead > seq_t'(offset)) &&
          (ahead <= seq_t'(offset) + seq_t'(NUM_SLOTS));
    end
    vanished_d = (ahead != '0) && !ahead[RING_IDX_W-1];
  end

  // CURRENT JOB FIELDS
  // The context port answers one cycle after the slot is driven. The slot
  // is seq_q, which holds still from JOB_IDLE into JOB_LOAD, so G, c_init
  // and the descrambling flag are valid when the job is loaded.
  logic [SLOT_W-1:0] cur_slot;
  logic              cur_present;
  logic              cur_accepted;
  tag_t              cur_tag;
  logic [   G_W-1:0] cur_g;
  logic [      30:0] cur_c_init;
  logic              cur_descr_off;
  logic              cur_takes_beats;
  logic              cur_abort;

  assign cur_slot        = seq_q[SLOT_W-1:0];
  assign ctx_slot_o      = cur_slot;
  assign cur_present     = slots_i.busy[cur_slot] && (slots_i.lap[cur_slot] == seq_q[SLOT_W]);
  assign cur_accepted    = slots_i.accepted[cur_slot];
  assign cur_tag         = tags_i[cur_slot];
  assign cur_g           = ctx_i.g;
  assign cur_c_init      = ctx_i.c_init;
  assign cur_descr_off   = ctx_i.descr_off;
  assign cur_takes_beats = slots_i.takes_beats[cur_slot];
  assign cur_abort       = slots_i.abort[cur_slot] && !slots_i.closing[cur_slot];

  // CONTROL STATE
  state_e                   state_q;
  state_e                   state_d;
  tag_t                     cur_tag_q;
  logic     [      G_W-1:0] rem_q;  // LLRs the job still expects
  logic                     rem_short_q;  // rem_q <= 16
  logic                     descr_off_q;  // LLRs arrive descrambled
  logic                     abort_q;
  logic     [TIMEOUT_W-1:0] idle_cnt_q;
  logic     [TIMEOUT_W-1:0] idle_limit_q;
  logic                     idle_en_q;
  tag_t     [  HISTORY-1:0] hist_tag_q;
  logic     [  HISTORY-1:0] hist_valid_q;

  // OVERRUN DISCARD
  // A job that has taken its G LLRs without TLAST closes at once, and its later beats are
  // discarded here while the next job is current.
  logic                     disc_q;
  tag_t                     disc_tag_q;
  logic     [   SLOT_W-1:0] disc_slot_q;
  seq_t                     disc_idx_q;
  logic                     disc_flagged_q;  // OVERRUN sent for the discarding job

  // STREAM SIDE
  llr_req_t                 stream;  // head of the input slice
  logic                     tvalid;
  logic                     tlast;
  tag_t                     tuser;
  logic                     issue_ok;
  logic                     match_cur;
  logic                     match_later;
  logic                     match_next;
  logic                     match_hist;
  logic                     disc_hit;  // head beat carries the discarding job's tag
  logic                     tready;
  assign tvalid = stream.tvalid;
  assign tlast  = stream.tlast;
  assign tuser  = stream.tuser;

  always_comb begin
    match_later = 1'b0;
    match_hist  = 1'b0;
    for (int unsigned k = 1; k < NUM_SLOTS; k++) begin
      if (later_q[k] && (tuser == tag_q[k])) begin
        match_later = 1'b1;
      end
    end
    for (int unsigned h = 0; h < HISTORY; h++) begin
      if (hist_valid_q[h] && (tuser == hist_tag_q[h])) begin
        match_hist = 1'b1;
      end
    end
  end

  assign match_cur  = tuser == cur_tag_q;
  assign disc_hit   = disc_q && tvalid && (tuser == disc_tag_q);
  assign match_next = ready_q && (tuser == tag_q[0]);

  // POLICING
  logic          consume;  // beat taken by the current job
  logic          drop;
  logic          stray;
  logic          close;
  logic          skip;  // job left the table before it closed here
  logic          idle_count;
  logic          disc_wait;  // head beat left to the discard, counted as dropped
  logic          disc_open;
  logic          disc_take;
  logic          idle_fire;
  logic          issue;
  chunk_kind_e   issue_kind;
  logic          flag_valid;
  wz_ing_flags_t flag;
  logic          load;
  logic          rem_step;

  always_comb begin
    state_d    = state_q;
    tready     = 1'b0;
    consume    = 1'b0;
    drop       = 1'b0;
    stray      = 1'b0;
    close      = 1'b0;
    skip       = 1'b0;
    idle_count = 1'b0;
    disc_wait  = 1'b0;
    disc_open  = 1'b0;
    disc_take  = 1'b0;
    issue      = 1'b0;
    issue_kind = CHUNK_DATA;
    flag_valid = 1'b0;
    flag       = '{slot: cur_slot, idx: seq_q, default: 1'b0};
    load       = 1'b0;
    rem_step   = 1'b0;

    case (state_q)
      JOB_IDLE: begin
        // Rule 3 waits for a fresh snapshot of a job seq that is in the table or not yet
        // fetched. Seen from a departed job seq, the table reaches past the seven later jobs
        // compared, and a beat of the last one that reuses a recent tag would be dropped.
        // Rule 3 also waits while a fetched job is not yet validated, since that job may
        // reuse the recent tag and claim the beat by rule 1 or 2 (in every state below).
        if (tvalid && !disc_hit && match_hist && !match_later && !match_next && !snap_stale_q &&
            !unvalidated_q && (present_q || !vanished_q)) begin
          tready = 1'b1;
          drop   = 1'b1;
        end
        if (!snap_stale_q) begin
          if (ready_q) begin
            state_d = JOB_LOAD;
          end else if (!present_q && vanished_q) begin
            skip = 1'b1;
          end
        end
      end

      JOB_LOAD: begin
        load = 1'b1;
        // A rejected job may complete and leave its slot between the snapshot and this cycle.
        // It is then skipped, and its tag and takes-beats bit come from the slot's copy.
        if (!cur_present) begin
          skip = 1'b1;
        end else if (!cur_takes_beats) begin
          close = 1'b1;
        end else if (cur_abort) begin
          if (cur_accepted) begin
            flag_valid     = 1'b1;
            flag.truncated = 1'b1;
            state_d        = JOB_ABORT;
          end else begin
            close = 1'b1;
          end
        end else begin
          state_d = cur_accepted ? JOB_STREAM : JOB_REJECT;
        end
      end

      JOB_STREAM: begin
        if (abort_q) begin
          flag_valid     = 1'b1;
          flag.truncated = 1'b1;
          state_d        = JOB_ABORT;
        end else if (!tvalid) begin
          tready = issue_ok;
        end else if (disc_hit) begin
          disc_wait = 1'b1;
        end else if (match_cur) begin
          if (issue_ok) begin
            tready     = 1'b1;
            consume    = 1'b1;
            issue      = 1'b1;
            issue_kind = CHUNK_DATA;
            rem_step   = 1'b1;
            if (rem_short_q) begin
              close     = 1'b1;
              disc_open = !tlast;
            end else if (tlast) begin
              flag_valid     = 1'b1;
              flag.truncated = 1'b1;
              state_d        = JOB_FILL;
            end
          end
        end else if (match_later) begin
          flag_valid     = 1'b1;
          flag.truncated = 1'b1;
          state_d        = JOB_FILL;
        end else if (!unvalidated_q && match_hist) begin
          tready = 1'b1;
          drop   = 1'b1;
        end else if (!unvalidated_q) begin
          tready = 1'b1;
          drop   = 1'b1;
          stray  = 1'b1;
        end
        idle_count = (tready && !consume) || disc_wait;
        if (idle_count && idle_fire && state_d == JOB_STREAM) begin
          flag_valid     = 1'b1;
          flag.truncated = 1'b1;
          flag.timeout   = 1'b1;
          state_d        = JOB_FILL;
        end
      end

      JOB_REJECT: begin
        if (abort_q || !present_q) begin
          close = 1'b1;
        end else if (!tvalid) begin
          tready = 1'b1;
        end else if (disc_hit) begin
          disc_wait = 1'b1;
        end else if (match_cur) begin
          tready  = 1'b1;
          consume = 1'b1;
          close   = tlast;
        end else if (match_later) begin
          close = 1'b1;
        end else if (!unvalidated_q && match_hist) begin
          tready = 1'b1;
          drop   = 1'b1;
        end else if (!unvalidated_q) begin
          tready = 1'b1;
          drop   = 1'b1;
          stray  = 1'b1;
        end
        idle_count = (tready && !consume) || disc_wait;
        if (idle_count && idle_fire) begin
          close = 1'b1;
        end
      end

      JOB_FILL: begin
        if (tvalid && !disc_hit && match_hist && !match_later && !match_next && !unvalidated_q) begin
          tready = 1'b1;
          drop   = 1'b1;
        end
        // The job has already closed at the stream, so an abort no longer changes its blocks.
        if (issue_ok) begin
          issue      = 1'b1;
          issue_kind = CHUNK_FILL;
          rem_step   = 1'b1;
          close      = rem_short_q;
        end
      end

      JOB_ABORT: begin
        if (tvalid && !disc_hit && match_hist && !match_later && !match_next && !unvalidated_q) begin
          tready = 1'b1;
          drop   = 1'b1;
        end
        if (issue_ok) begin
          issue      = 1'b1;
          issue_kind = CHUNK_ABORT;
          close      = 1'b1;
        end
      end

      default: state_d = JOB_IDLE;
    endcase

    if (close || skip) begin
      state_d = JOB_IDLE;
    end

    // The discard takes its beat in any state. A flag of the current job in the same cycle goes
    // first and the beat waits a cycle, so that the first one still carries OVERRUN. No abort
    // ends the discard: the slot's abort bit may already be that of the job that refilled it.
    if (disc_hit && !(flag_valid && !disc_flagged_q)) begin
      disc_take = 1'b1;
      tready    = 1'b1;
      if (!disc_flagged_q) begin
        flag_valid = 1'b1;
        flag       = '{slot: disc_slot_q, idx: disc_idx_q, overrun: 1'b1, default: 1'b0};
      end
    end
  end

  assign idle_fire = idle_en_q && (idle_cnt_q >= idle_limit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= JOB_IDLE;
      seq_q          <= '0;
      snap_stale_q   <= 1'b1;
      ready_q        <= '0;
      later_q        <= '0;
      tag_q          <= '0;
      unvalidated_q  <= 1'b0;
      vanished_q     <= 1'b0;
      present_q      <= 1'b0;
      held_tag_q     <= '0;
      held_tagged_q  <= '0;
      cur_tag_q      <= '0;
      rem_q          <= '0;
      rem_short_q    <= 1'b0;
      descr_off_q    <= 1'b0;
      abort_q        <= 1'b0;
      idle_cnt_q     <= '0;
      idle_limit_q   <= '0;
      idle_en_q      <= 1'b0;
      hist_tag_q     <= '0;
      hist_valid_q   <= '0;
      disc_q         <= 1'b0;
      disc_tag_q     <= '0;
      disc_slot_q    <= '0;
      disc_idx_q     <= '0;
      disc_flagged_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      snap_stale_q  <= close || skip;
      ready_q       <= ready_d[0];
      later_q       <= later_d;
      tag_q         <= tag_d;
      unvalidated_q <= unvalidated_d;
      vanished_q    <= vanished_d;
      present_q     <= cur_present;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (held_d[s]) begin
          held_tag_q[s]    <= tags_i[s];
          held_tagged_q[s] <= slots_i.takes_beats[s];
        end
      end
      abort_q      <= cur_abort && !load;
      idle_limit_q <= regs_i.timeout - 1'b1;
      idle_en_q    <= regs_i.timeout != '0;

      // JOB SEQUENCE AND HISTORY
      // A skipped job closes here too. Its slot may already hold the job eight later, so its
      // tag comes from the copy taken while the slot held it. A job that takes no beats
      // (DESC_ERR, whose tag reads as 0, and DUP_TAG) takes its place in the history but enters
      // no tag. A job closed in any state after JOB_LOAD takes beats.
      if (close || skip) begin
        seq_q <= seq_q + 1'b1;
        hist_tag_q <= history_t'({
          hist_tag_q[HISTORY-2:0], skip ? held_tag_q[cur_slot] : (load ? cur_tag : cur_tag_q)
        });
        hist_valid_q <= {
          hist_valid_q[HISTORY-2:0], skip ? held_tagged_q[cur_slot] : (!load || cur_takes_beats)
        };
      end

      // POSITION IN THE JOB
      if (load) begin
        cur_tag_q   <= cur_tag;
        rem_q       <= cur_g;
        rem_short_q <= cur_g <= G_W'(BEAT_LLRS);
        descr_off_q <= cur_descr_off;
      end else if (rem_step) begin
        rem_q       <= rem_q - G_W'(BEAT_LLRS);
        rem_short_q <= rem_q <= G_W'(2 * BEAT_LLRS);
      end

      // OVERRUN DISCARD
      // A head beat with another tag ends the discard and is judged as usual.
      if (disc_open) begin
        disc_q         <= 1'b1;
        disc_tag_q     <= cur_tag_q;
        disc_slot_q    <= cur_slot;
        disc_idx_q     <= seq_q;
        disc_flagged_q <= 1'b0;
      end else if (tvalid && (!disc_hit || (disc_take && tlast))) begin
        disc_q <= 1'b0;
      end
      if (disc_take) begin
        disc_flagged_q <= 1'b1;
      end

      // INACTIVITY TIMEOUT
      if (load || consume) begin
        idle_cnt_q <= '0;
      end else if (idle_count && idle_en_q && !idle_fire) begin
        idle_cnt_q <= idle_cnt_q + 1'b1;
      end
    end
  end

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
      .c_init_i(cur_c_init),
      .step_i  (consume && (state_q == JOB_STREAM)),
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
        issue_slot_q <= cur_slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      issue_data_q <= lanes_t'((issue_kind == CHUNK_DATA) ? stream.tdata : '0);
      issue_bits_q <= descr_off_q ? '0 : gold_bits;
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

  // EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ing_flags_o       <= '0;
      ing_flags_valid_o <= 1'b0;
      stray_o           <= 1'b0;
    end else begin
      ing_flags_valid_o <= flag_valid;
      stray_o           <= stray;
      if (flag_valid) begin
        ing_flags_o <= flag;
      end
    end
  end

  always_comb begin
    llr_rsp_o        = '0;
    llr_rsp_o.tready = port_ready;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  logic handshake;
  assign handshake = tvalid && tready;

  assert property (@(posedge clk_i) disable iff (!rst_ni) consume |-> handshake)
  else $error("wz_ingress: beat consumed while TREADY low");
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |-> handshake)
  else $error("wz_ingress: beat dropped while TREADY low");
  assert property (@(posedge clk_i) disable iff (!rst_ni) handshake |-> consume || drop || disc_take)
  else $error("wz_ingress: beat accepted without a decision");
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_flags_valid_o |-> |{ing_flags_o.truncated, ing_flags_o.overrun, ing_flags_o.timeout})
  else $error("wz_ingress: flag pulse without a flag");
  // A job that takes no beats is never accepted, so the history entry it leaves without a tag
  // is never that of a job whose late beats are expected.
  assert property (@(posedge clk_i) disable iff (!rst_ni) load && !cur_takes_beats |-> !cur_accepted)
  else $error("wz_ingress: accepted job that takes no beats");
`endif

endmodule
