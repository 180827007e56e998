// Job sequencing and tag policing of the LLR stream.
module wz_ingress_police
  import wz_pkg::*;
  import wz_ingress_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type llr_req_t = wz_pkg::llr_req_t,
    parameter int unsigned TAIL_LIMIT = TAIL_GUARD_BEATS
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // The beat data belongs to the issue register.
    input llr_req_t stream_i,  // head of the input slice
    // verilator lint_on UNUSEDSIGNAL
    output logic tready_o,
    // verilator lint_off UNUSEDSIGNAL
    // The HARQ wait, the deadline cause and the cell are not needed here.
    input wz_slot_state_t slots_i,
    // verilator lint_on UNUSEDSIGNAL
    input wz_slot_tags_t tags_i,
    output logic [SLOT_W-1:0] ctx_slot_o,
    // verilator lint_off UNUSEDSIGNAL
    // The packer's fields of the context are not needed here.
    input wz_ing_ctx_t ctx_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [TIMEOUT_W-1:0] timeout_i,
    input logic issue_ok_i,
    output logic issue_o,
    output chunk_kind_e issue_kind_o,
    output logic load_o,
    output logic step_o,  // a data beat of the current job was taken
    output logic descr_off_o,
    output wz_ing_flags_t ing_flags_o,
    output logic ing_flags_valid_o,
    output wz_ing_stream_t ing_stream_o,
    output logic ing_stream_valid_o,
    output logic stray_o
);

  localparam int unsigned HISTORY = 8;
  localparam int unsigned CANCEL_DEPTH = 2;
  localparam int unsigned TAIL_W = $clog2(TAIL_LIMIT + 1);

  typedef logic [RING_IDX_W-1:0] seq_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef tag_t [HISTORY-1:0] history_t;

  // The job sequence maps to slots as seq mod 8.
  if (CFG.job_slots != NUM_SLOTS) begin : g_slot_check
    $error("wz_ingress: job_slots must equal NUM_SLOTS");
  end
  if (TAIL_LIMIT < 2) begin : g_tail_check
    $error("wz_ingress: TAIL_LIMIT must be 2 or more");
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
  // and JOB_IDLE waits for snap_stale_q to clear.
  seq_t                 seq_q;
  logic                 snap_stale_q;
  logic                 ready_q;
  logic [NUM_SLOTS-1:0] later_q;
  tag_t [NUM_SLOTS-1:0] tag_q;
  logic                 unvalidated_q;
  logic                 vanished_q;
  logic                 present_q;
  tag_t [NUM_SLOTS-1:0] held_tag_q;  // per slot, last tag seen while it held job seq + k
  logic [NUM_SLOTS-1:0] held_tagged_q;  // the same job takes beats, so its tag is entered
  logic                 close;
  logic                 skip;  // job left the table before it closed here
  logic                 cur_present;

  wz_ingress_snap u_snap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slots_i      (slots_i),
      .tags_i       (tags_i),
      .seq_i        (seq_q),
      .advance_i    (close || skip),
      .stale_o      (snap_stale_q),
      .ready_o      (ready_q),
      .later_o      (later_q),
      .tag_o        (tag_q),
      .unvalidated_o(unvalidated_q),
      .vanished_o   (vanished_q),
      .present_o    (present_q),
      .cur_present_o(cur_present),
      .held_tag_o   (held_tag_q),
      .held_tagged_o(held_tagged_q)
  );

  // CURRENT JOB FIELDS
  // The context port answers one cycle after the slot is driven. The slot
  // is seq_q, which holds still from JOB_IDLE into JOB_LOAD, so G, c_init
  // and the descrambling flag are valid when the job is loaded.
  logic [SLOT_W-1:0] cur_slot;
  logic              cur_accepted;
  tag_t              cur_tag;
  logic [   G_W-1:0] cur_g;
  logic              cur_descr_off;
  logic              cur_takes_beats;
  logic              cur_abort;
  logic              deadline;  // MODE.DEADLINE
  logic              cur_requested;
  logic              cur_cancel;
  logic              cur_streams;  // takes beats in this mode

  assign cur_slot        = seq_q[SLOT_W-1:0];
  assign ctx_slot_o      = cur_slot;
  assign cur_accepted    = slots_i.accepted[cur_slot];
  assign cur_tag         = tags_i[cur_slot];
  assign cur_g           = ctx_i.g;
  assign cur_descr_off   = ctx_i.descr_off;
  assign cur_takes_beats = slots_i.takes_beats[cur_slot];
  assign cur_abort       = slots_i.abort[cur_slot] && !slots_i.closing[cur_slot];
  assign deadline        = slots_i.deadline_mode;
  assign cur_requested   = deadline && slots_i.requested[cur_slot];
  assign cur_cancel      = deadline && slots_i.cancelled[cur_slot] && !slots_i.closing[cur_slot];
  assign cur_streams     = cur_takes_beats && (!deadline || cur_requested);

  // CONTROL STATE
  state_e                 state_q;
  state_e                 state_d;
  tag_t                   cur_tag_q;
  logic   [      G_W-1:0] rem_q;  // LLRs the job still expects
  logic                   rem_short_q;  // rem_q <= 16
  logic                   descr_off_q;  // LLRs arrive descrambled
  logic                   abort_q;
  logic                   requested_q;  // the current job's stream was requested
  logic                   streams_q;  // the current job enters its tag in the history
  logic                   begun_q;  // a beat of the current job was taken
  logic   [TIMEOUT_W-1:0] idle_cnt_q;
  logic   [TIMEOUT_W-1:0] idle_limit_q;
  logic                   idle_en_q;
  logic   [   TAIL_W-1:0] tail_cnt_q;  // beats dropped or discarded while the job is current
  tag_t   [  HISTORY-1:0] hist_tag_q;
  logic   [  HISTORY-1:0] hist_valid_q;

  // OVERRUN DISCARD
  // A job that has taken its G LLRs without TLAST closes at once, and its later beats are
  // discarded here while the next job is current.
  logic                   disc_q;
  tag_t                   disc_tag_q;
  logic   [   SLOT_W-1:0] disc_slot_q;
  seq_t                   disc_idx_q;
  logic                   disc_flagged_q;  // OVERRUN sent for the discarding job
  logic                   disc_requested_q;

  // STREAM SIDE
  logic                   tvalid;
  logic                   tlast;
  tag_t                   tuser;
  logic                   match_cur;
  logic                   match_later;
  logic                   match_next;
  logic                   match_hist;
  logic                   overrun_hit;  // head beat carries the overrun job's tag
  logic                   cancel_hit;  // head beat belongs to a cancelled stream
  logic                   disc_hit;  // head beat goes to either discard
  logic                   tready;
  assign tvalid = stream_i.tvalid;
  assign tlast  = stream_i.tlast;
  assign tuser  = stream_i.tuser;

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

  assign match_cur   = tuser == cur_tag_q;
  assign overrun_hit = disc_q && tvalid && (tuser == disc_tag_q);
  assign disc_hit    = overrun_hit || cancel_hit;
  assign match_next  = ready_q && (tuser == tag_q[0]);

  // POLICING
  logic          consume;  // beat taken by the current job
  logic          drop;
  logic          stray;
  logic          idle_step;  // buffer empty and room at the output
  logic          tail_step;  // head beat dropped or left to a discard
  logic          disc_wait;  // head beat left to the discard, counted as dropped
  logic          disc_open;
  logic          disc_take;
  logic          to_cancel;
  logic          idle_fire;
  logic          tail_full;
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
    idle_step  = 1'b0;
    tail_step  = 1'b0;
    disc_wait  = 1'b0;
    disc_open  = 1'b0;
    disc_take  = 1'b0;
    to_cancel  = 1'b0;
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
        // In deadline mode a job without a request never streams, so an accepted one leaves
        // at once as empty aborted blocks and a rejected one closes.
        if (!cur_present) begin
          skip = 1'b1;
        end else if (!cur_takes_beats) begin
          close = 1'b1;
        end else if (cur_abort || cur_cancel || !cur_streams) begin
          if (cur_accepted) begin
            flag_valid     = 1'b1;
            flag.truncated = 1'b1;
            state_d        = JOB_ABORT;
            to_cancel      = cur_requested;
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
          to_cancel      = requested_q;
        end else if (tail_full) begin
          flag_valid     = 1'b1;
          flag.truncated = 1'b1;
          flag.timeout   = 1'b1;
          state_d        = JOB_FILL;
        end else if (!tvalid) begin
          tready = issue_ok_i;
        end else if (disc_hit) begin
          disc_wait = 1'b1;
        end else if (match_cur) begin
          if (issue_ok_i) begin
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
        idle_step = !tvalid && tready;
        tail_step = drop || disc_wait;
        if (idle_step && idle_fire && state_d == JOB_STREAM) begin
          flag_valid     = 1'b1;
          flag.truncated = 1'b1;
          flag.timeout   = 1'b1;
          state_d        = JOB_FILL;
        end
      end

      JOB_REJECT: begin
        if (abort_q || !present_q || tail_full) begin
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
        idle_step = !tvalid && tready;
        tail_step = drop || disc_wait;
        if (idle_step && idle_fire) begin
          close = 1'b1;
        end
      end

      JOB_FILL: begin
        if (tvalid && !disc_hit && match_hist && !match_later && !match_next && !unvalidated_q) begin
          tready = 1'b1;
          drop   = 1'b1;
        end
        // The job has already closed at the stream, so an abort no longer changes its blocks.
        if (issue_ok_i) begin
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
        if (issue_ok_i) begin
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
    if (overrun_hit && !(flag_valid && !disc_flagged_q)) begin
      disc_take = 1'b1;
      tready    = 1'b1;
      if (!disc_flagged_q) begin
        flag_valid = 1'b1;
        flag       = '{slot: disc_slot_q, idx: disc_idx_q, overrun: 1'b1, default: 1'b0};
      end
    end
    if (cancel_hit) begin
      tready = 1'b1;
    end
  end

  // The tail guard closes the job in the cycle after its count is reached, from registers
  // alone, so its compare sits beside the tag compares rather than behind them.
  assign idle_fire = idle_en_q && (idle_cnt_q >= idle_limit_q);
  assign tail_full = idle_en_q && (tail_cnt_q == TAIL_W'(TAIL_LIMIT));

  // CANCELLED STREAMS
  // A beat taken by a later stream means that every cancelled stream before it has ended.
  logic [    SLOT_W-1:0] cancel_slot;
  logic [RING_IDX_W-1:0] cancel_idx;
  logic                  cancel_first;

  wz_ingress_cancel #(
      .DEPTH(CANCEL_DEPTH)
  ) u_cancel (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .open_i      (to_cancel),
      .open_tag_i  (load ? cur_tag : cur_tag_q),
      .open_slot_i (cur_slot),
      .open_idx_i  (seq_q),
      .open_begun_i(!load && begun_q),
      .tvalid_i    (tvalid),
      .tuser_i     (tuser),
      .tlast_i     (tlast),
      .blocked_i   (overrun_hit),
      .flush_i     (consume && requested_q),
      .hit_o       (cancel_hit),
      .hit_slot_o  (cancel_slot),
      .hit_idx_o   (cancel_idx),
      .hit_first_o (cancel_first)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= JOB_IDLE;
      seq_q            <= '0;
      cur_tag_q        <= '0;
      rem_q            <= '0;
      rem_short_q      <= 1'b0;
      descr_off_q      <= 1'b0;
      abort_q          <= 1'b0;
      requested_q      <= 1'b0;
      streams_q        <= 1'b0;
      begun_q          <= 1'b0;
      idle_cnt_q       <= '0;
      idle_limit_q     <= '0;
      idle_en_q        <= 1'b0;
      tail_cnt_q       <= '0;
      hist_tag_q       <= '0;
      hist_valid_q     <= '0;
      disc_q           <= 1'b0;
      disc_tag_q       <= '0;
      disc_slot_q      <= '0;
      disc_idx_q       <= '0;
      disc_flagged_q   <= 1'b0;
      disc_requested_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      abort_q      <= (cur_abort || cur_cancel) && !load;
      idle_limit_q <= timeout_i - 1'b1;
      idle_en_q    <= timeout_i != '0;

      // JOB SEQUENCE AND HISTORY
      // A skipped job closes here too. Its slot may already hold the job eight later, so its
      // tag comes from the copy taken while the slot held it. A job that takes no beats
      // (DESC_ERR, whose tag reads as 0, and DUP_TAG, or in deadline mode any job without a
      // request) takes its place in the history but enters no tag.
      if (close || skip) begin
        seq_q <= seq_q + 1'b1;
        hist_tag_q <= history_t'({
          hist_tag_q[HISTORY-2:0], skip ? held_tag_q[cur_slot] : (load ? cur_tag : cur_tag_q)
        });
        hist_valid_q <= {
          hist_valid_q[HISTORY-2:0],
          skip ? held_tagged_q[cur_slot] : (load ? cur_streams : streams_q)
        };
      end

      // POSITION IN THE JOB
      if (load) begin
        cur_tag_q   <= cur_tag;
        rem_q       <= cur_g;
        rem_short_q <= cur_g <= G_W'(BEAT_LLRS);
        descr_off_q <= cur_descr_off;
        requested_q <= cur_requested;
        streams_q   <= cur_streams;
        begun_q     <= 1'b0;
      end else if (rem_step) begin
        rem_q       <= rem_q - G_W'(BEAT_LLRS);
        rem_short_q <= rem_q <= G_W'(2 * BEAT_LLRS);
      end
      if (consume) begin
        begun_q <= 1'b1;
      end

      // OVERRUN DISCARD
      // A head beat with another tag ends the discard and is judged as usual.
      if (disc_open) begin
        disc_q           <= 1'b1;
        disc_tag_q       <= cur_tag_q;
        disc_slot_q      <= cur_slot;
        disc_idx_q       <= seq_q;
        disc_flagged_q   <= 1'b0;
        disc_requested_q <= requested_q;
      end else if (tvalid && (!overrun_hit || (disc_take && tlast))) begin
        disc_q <= 1'b0;
      end
      if (disc_take) begin
        disc_flagged_q <= 1'b1;
      end

      // INACTIVITY TIMEOUT AND TAIL GUARD
      // A dropped or discarded beat advances only the tail guard, so a finite tail of a closed
      // job cannot time out the next one, and an endless one still closes it.
      if (load || consume) begin
        idle_cnt_q <= '0;
        tail_cnt_q <= '0;
      end else begin
        if (idle_step && idle_en_q && !idle_fire) begin
          idle_cnt_q <= idle_cnt_q + 1'b1;
        end
        if (tail_step && idle_en_q && !tail_full) begin
          tail_cnt_q <= tail_cnt_q + 1'b1;
        end
      end
    end
  end

  assign tready_o     = tready;
  assign issue_o      = issue;
  assign issue_kind_o = issue_kind;
  assign load_o       = load;
  assign step_o       = consume && (state_q == JOB_STREAM);
  assign descr_off_o  = descr_off_q;

  // STREAM PROGRESS
  // Reports go only to a job that still holds its slot, because a cancelled
  // job can complete before the TLAST of its stream arrives.
  wz_ing_stream_t progress;
  logic           progress_valid;
  logic           overrun_held;
  logic           cancel_held;

  function automatic logic holds(logic [SLOT_W-1:0] slot, seq_t idx);
    seq_t ahead;
    ahead = slots_i.head - idx;
    return slots_i.busy[slot] && (ahead != '0) && (ahead <= seq_t'(NUM_SLOTS));
  endfunction

  assign overrun_held = holds(disc_slot_q, disc_idx_q);
  assign cancel_held  = holds(cancel_slot, cancel_idx);

  always_comb begin
    progress       = '{slot: cur_slot, default: 1'b0};
    progress_valid = 1'b0;
    if (consume && requested_q) begin
      progress.first = !begun_q;
      progress.last  = tlast;
      progress_valid = !begun_q || tlast;
    end else if (disc_take && tlast && disc_requested_q && overrun_held) begin
      progress       = '{slot: disc_slot_q, last: 1'b1, default: 1'b0};
      progress_valid = 1'b1;
    end else if (cancel_hit && cancel_held) begin
      progress       = '{slot: cancel_slot, first: cancel_first, last: tlast};
      progress_valid = cancel_first || tlast;
    end
  end

  // EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ing_flags_o        <= '0;
      ing_flags_valid_o  <= 1'b0;
      ing_stream_o       <= '0;
      ing_stream_valid_o <= 1'b0;
      stray_o            <= 1'b0;
    end else begin
      ing_flags_valid_o  <= flag_valid;
      ing_stream_valid_o <= progress_valid;
      stray_o            <= stray;
      if (flag_valid) begin
        ing_flags_o <= flag;
      end
      if (progress_valid) begin
        ing_stream_o <= progress;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  logic handshake;
  assign handshake = tvalid && tready;

  assert property (@(posedge clk_i) disable iff (!rst_ni) consume |-> handshake)
  else $error("wz_ingress: beat consumed while TREADY low");
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |-> handshake)
  else $error("wz_ingress: beat dropped while TREADY low");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake |-> consume || drop || disc_take || cancel_hit)
  else $error("wz_ingress: beat accepted without a decision");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_flags_valid_o |-> |{ing_flags_o.truncated, ing_flags_o.overrun, ing_flags_o.timeout})
  else $error("wz_ingress: flag pulse without a flag");
  // A job that takes no beats is never accepted, so the history entry it leaves without a tag
  // is never that of a job whose late beats are expected.
  assert property (@(posedge clk_i) disable iff (!rst_ni) load && !cur_takes_beats |-> !cur_accepted)
  else $error("wz_ingress: accepted job that takes no beats");

  // Inactivity timeout and tail guard
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(idle_step && tail_step))
  else $error("wz_ingress: cycle counted as idle and as tail");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_step |-> handshake && !consume)
  else $error("wz_ingress: tail guard counted a beat that was held back or consumed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) load || consume |=> idle_cnt_q == '0 && tail_cnt_q == '0)
  else $error("wz_ingress: counters not restarted by a job load or a consumed beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load && !consume && !tail_step |=> $stable(
      tail_cnt_q
  ))
  else $error("wz_ingress: tail guard moved without a dropped or discarded beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_step && !load && !consume |=> $stable(
      idle_cnt_q
  ))
  else $error("wz_ingress: dropped or discarded beat advanced the inactivity timeout");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_cnt_q <= TAIL_W'(TAIL_LIMIT))
  else $error("wz_ingress: tail guard past its limit");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_full && (state_q == JOB_STREAM || state_q == JOB_REJECT) |-> state_d != state_q)
  else $error("wz_ingress: job held open past the tail guard");

  // Deadline mode
  assert property (@(posedge clk_i) disable iff (!rst_ni) !deadline |-> !to_cancel && !cancel_hit)
  else $error("wz_ingress: cancelled stream in in-order mode");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !deadline |-> !progress_valid)
  else $error("wz_ingress: stream progress in in-order mode");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && deadline && !cur_requested |-> state_d != JOB_STREAM && state_d != JOB_REJECT)
  else $error("wz_ingress: job without a request takes beats");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      consume && deadline |-> requested_q && state_q == JOB_STREAM)
  else $error("wz_ingress: beat taken by a job without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_hit |-> !consume && !drop && !stray)
  else $error("wz_ingress: beat of a cancelled stream judged twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_valid && progress.first |=>
      !(progress_valid && progress.first && progress.slot == $past(
      progress.slot
  )))
  else $error("wz_ingress: first beat reported twice in a row");
  // The decision to close a job without a request rests on its requested bit, so the bit must be
  // final by the time the job is validated in its slot.
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_requested
    assert property (@(posedge clk_i) disable iff (!rst_ni) deadline && $rose(
        slots_i.requested[s]
    ) |-> !$past(
        slots_i.busy[s] && slots_i.ready[s]
    ) || $changed(
        slots_i.lap[s]
    ))
    else $error("wz_ingress: requested bit set after the job was in its slot");
  end
`endif

endmodule
