// Downlink source: reads the transport block, attaches its CRCs and cuts it into systematic columns.
module wz_enc_src
  import wz_pkg::*;
  import wz_enc_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter int unsigned FIFO_BEATS = 128,
    localparam int unsigned LANES = CFG.lanes
) (
    input  logic                              clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // The ring index, K, L_CB and all slot state but the abort bits are not needed here.
    input  wz_dl_job_tag_t                    job_i,
    input  wz_dl_slot_state_t                 slots_i,
    input  wz_dl_src_ctx_t                    ctx_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              job_valid_i,
    output logic                              job_ready_o,
    output logic              [DL_SLOT_W-1:0] ctx_slot_o,
    output axi_req_t                          axi_req_o,
    input  axi_rsp_t                          axi_rsp_i,
    output wz_dl_sys_t                        sys_o,
    output logic                              sys_valid_o,
    input  logic                              sys_ready_i
);

  localparam int unsigned WORD_W = SYS_DATA_W;
  localparam int unsigned WORDS_W = 7;  // words of a block, 67 at most

  // JOB
  typedef enum logic [2:0] {
    J_IDLE,
    J_CTX,
    J_SETUP,
    J_RUN,
    J_DRAIN
  } job_state_e;

  job_state_e                  job_state_q;
  logic       [ DL_SLOT_W-1:0] slot_q;
  addr_t                       payload_addr_q;
  logic       [     TBS_W-1:0] tbs_q;
  crc_type_e                   crc_type_q;
  logic                        bg2_q;
  logic       [      ZC_W-1:0] zc_q;
  logic       [      CB_W-1:0] last_blk_q;  // C - 1
  logic                        multi_q;  // C above 1
  logic       [      KP_W-1:0] kp_q;
  logic       [BEAT_IDX_W-1:0] beats_q;
  logic       [     TBS_W-1:0] msg_len_q;  // bits covered by the block CRC
  logic       [           6:0] pad_q;
  logic       [           6:0] tb_pad_q;
  logic       [   WORDS_W-1:0] words_q;  // message words per block
  logic                        has_tail_q;
  logic       [           4:0] sys_cols_q;
  logic                        job_start;
  logic                        abort_seen;
  logic                        former_done;
  logic                        rd_idle;

  assign job_ready_o = (job_state_q == J_IDLE);
  assign ctx_slot_o  = (job_state_q == J_IDLE) ? job_i.slot : slot_q;
  assign job_start   = (job_state_q == J_SETUP);
  assign abort_seen  = slots_i.abort[slot_q];

  logic [TBS_W-1:0] msg_len;

  assign msg_len = multi_q ? TBS_W'(kp_q) - TBS_W'(24) : tbs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q <= J_IDLE;
      slot_q      <= '0;
    end else begin
      case (job_state_q)
        J_IDLE: begin
          if (job_valid_i) begin
            slot_q      <= job_i.slot;
            job_state_q <= J_CTX;
          end
        end
        J_CTX:   job_state_q <= J_SETUP;
        J_SETUP: job_state_q <= J_RUN;
        J_RUN: begin
          if (former_done) begin
            job_state_q <= J_DRAIN;
          end
        end
        J_DRAIN: begin
          if (rd_idle) begin
            job_state_q <= J_IDLE;
          end
        end
        default: job_state_q <= J_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_state_q == J_CTX) begin
      payload_addr_q <= ctx_i.payload_addr;
      tbs_q          <= ctx_i.tbs;
      crc_type_q     <= ctx_i.crc_type;
      bg2_q          <= ctx_i.bg2;
      zc_q           <= ctx_i.zc;
      kp_q           <= ctx_i.kp;
      last_blk_q     <= CB_W'(ctx_i.c - 1'b1);
      multi_q        <= (ctx_i.c > (CB_W + 2)'(1));
    end
    if (job_state_q == J_SETUP) begin
      beats_q    <= BEAT_IDX_W'((32'(tbs_q) + WORD_W - 1) >> 7);
      msg_len_q  <= msg_len;
      pad_q      <= 7'(-msg_len);
      tb_pad_q   <= 7'(-tbs_q);
      words_q    <= WORDS_W'((32'(msg_len) + 32'(7'(-msg_len))) >> 7);
      has_tail_q <= multi_q || (crc_type_q != CRC_TYPE_NONE);
      sys_cols_q <= bg2_q ? 5'(BG2_SYS_COLS) : 5'(BG1_SYS_COLS);
    end
  end

  // PAYLOAD READS
  wz_enc_beat_t                  beat;
  logic                          beat_valid;
  logic                          beat_pop;
  logic                          rx_valid;
  logic         [    WORD_W-1:0] rx_data;
  logic         [BEAT_IDX_W-1:0] read_beats;
  logic                          rd_dry;

  // A job already aborted when it starts gets no payload read. The abort bit
  // comes from a register of the job queue, so AR stays clear of the APB path.
  assign read_beats = abort_seen ? '0 : BEAT_IDX_W'((32'(tbs_q) + WORD_W - 1) >> 7);

  wz_enc_src_rd #(
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .FIFO_BEATS(FIFO_BEATS)
  ) u_rd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (job_start),
      .addr_i      (payload_addr_q),
      .beats_i     (read_beats),
      .stop_i      (job_state_q == J_DRAIN),
      .idle_o      (rd_idle),
      .dry_o       (rd_dry),
      .axi_req_o   (axi_req_o),
      .axi_rsp_i   (axi_rsp_i),
      .rx_valid_o  (rx_valid),
      .rx_data_o   (rx_data),
      .beat_o      (beat),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_pop)
  );

  // TRANSPORT BLOCK CRC
  // With C above 1 the TB CRC is taken from the beats as they arrive, on
  // words shifted so that the payload ends on a word boundary.
  logic [    WORD_W-1:0] rx_prev_q;
  logic [BEAT_IDX_W-1:0] rx_count_q;
  logic                  tb_fed_q;
  logic                  tb_ready_q;
  logic                  tb_feed;
  // verilator lint_off UNUSEDSIGNAL
  // Only the low word of the aligned beat pair is kept.
  logic [  2*WORD_W-1:0] tb_pair;
  // verilator lint_on UNUSEDSIGNAL
  logic [    WORD_W-1:0] tb_word;
  logic [          23:0] tb_rem;

  assign tb_feed = rx_valid && multi_q && (job_state_q == J_RUN || job_state_q == J_DRAIN) &&
      (rx_count_q < beats_q);
  assign tb_pair = {rx_data, rx_prev_q} >> (9'd128 - 9'(tb_pad_q));
  assign tb_word = tb_pair[WORD_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_prev_q  <= '0;
      rx_count_q <= '0;
      tb_fed_q   <= 1'b0;
      tb_ready_q <= 1'b0;
    end else if (job_start) begin
      rx_prev_q  <= '0;
      rx_count_q <= '0;
      tb_fed_q   <= 1'b0;
      tb_ready_q <= 1'b0;
    end else begin
      if (rx_valid) begin
        rx_prev_q  <= rx_data;
        rx_count_q <= rx_count_q + 1'b1;
      end
      tb_fed_q <= tb_feed && (rx_count_q == beats_q - 1'b1);
      if (tb_fed_q) begin
        tb_ready_q <= 1'b1;
      end
    end
  end

  wz_crc #(
      .DATA_W(WORD_W)
  ) u_tb_crc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sel_i     (CRC_SEL_24A),
      .clear_i   (rx_count_q == '0),
      .valid_i   (tb_feed),
      .data_i    (tb_word),
      .rem_o     (tb_rem),
      /* verilator lint_off PINCONNECTEMPTY */
      .rem_zero_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // FORMER STATE
  // Block words are cut from the payload on a grid that ends the message of
  // the block CRC on a word boundary. The window holds two beats, beat index
  // plus one, so index 0 stands for the zeros ahead of the payload.
  typedef enum logic [2:0] {
    F_IDLE,
    F_BLK,
    F_MSG,
    F_WAIT,
    F_TAIL,
    F_NEXT,
    F_DONE
  } former_state_e;

  former_state_e                  f_state_q;
  logic          [      CB_W-1:0] blk_q;
  logic          [WORD_POS_W-1:0] blk_pos_q;  // first word of the block, bit position plus 128
  logic          [   WORDS_W-1:0] word_q;
  logic                           blk_err_q;
  logic          [           1:0] crc_wait_q;
  logic          [BEAT_IDX_W-1:0] win_q;  // beat index of slot 0, plus one
  wz_enc_beat_t                   slot0_q;
  wz_enc_beat_t                   slot1_q;
  logic                           slot1_valid_q;

  // WINDOW
  logic          [BEAT_IDX_W-1:0] word_beat;
  logic          [           3:0] word_shift;  // bytes
  logic                           advance;
  logic                           real1;
  logic                           real2;
  wz_enc_beat_t                   slot1_eff;
  wz_enc_beat_t                   head_eff;
  wz_enc_beat_t                   lo_beat;
  wz_enc_beat_t                   hi_beat;
  logic                           lo_miss;
  logic                           hi_miss;
  logic                           lo_ok;
  logic                           hi_ok;

  function automatic logic is_real(logic [BEAT_IDX_W-1:0] index, logic [BEAT_IDX_W-1:0] beats);
    return (index != '0) && (index <= beats);
  endfunction

  assign word_beat  = BEAT_IDX_W'(blk_pos_q >> 7) + BEAT_IDX_W'(word_q);
  assign word_shift = blk_pos_q[6:3];
  assign advance    = (word_beat == win_q + 1'b1);
  assign real1      = is_real(win_q + 1'b1, beats_q);
  assign real2      = is_real(win_q + BEAT_IDX_W'(2), beats_q);
  assign slot1_eff  = real1 ? slot1_q : '0;
  assign head_eff   = real2 ? beat : '0;
  assign lo_beat    = advance ? slot1_eff : slot0_q;
  assign hi_beat    = advance ? head_eff : slot1_eff;
  assign lo_miss    = advance && real1 && !slot1_valid_q;
  assign hi_miss    = advance ? (real2 && !beat_valid) : (real1 && !slot1_valid_q);

  // The reader stops its bursts at an error response, so the failed block can
  // lack its last beats. Once no beat is left to arrive, a missing beat counts
  // as failed and the block runs to its end without it.
  assign lo_ok      = !lo_miss || rd_dry;
  assign hi_ok      = !hi_miss || rd_dry;

  // WORD
  // verilator lint_off UNUSEDSIGNAL
  // Only the low word of the aligned beat pair is kept.
  logic [2*WORD_W-1:0] pair_aligned;
  // verilator lint_on UNUSEDSIGNAL
  logic [  WORD_W-1:0] word_raw;
  logic [  WORD_W-1:0] word_data;
  logic [         7:0] lo_bound;
  logic [         7:0] hi_bound;
  logic [         7:0] split;  // first word bit taken from the high beat
  logic                tb_slot;  // last message word of the last block, C above 1
  logic                word_err;
  logic                word_last;

  assign pair_aligned = {hi_beat.data, lo_beat.data} >> {word_shift, 3'b000};
  assign word_raw = pair_aligned[WORD_W-1:0];
  assign tb_slot  = multi_q && (blk_q == last_blk_q) && (word_q == words_q - 1'b1);
  assign lo_bound = (word_q == '0) ? 8'(pad_q) : 8'd0;
  assign hi_bound = tb_slot ? 8'd104 : 8'd128;
  assign split    = 8'd128 - {word_shift, 3'b000};

  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < WORD_W; bit_idx++) begin
      word_data[bit_idx] = word_raw[bit_idx] && (8'(bit_idx) >= lo_bound) &&
          (8'(bit_idx) < hi_bound);
    end
    if (tb_slot) begin
      for (int unsigned bit_idx = 0; bit_idx < 24; bit_idx++) begin
        word_data[104+bit_idx] = tb_rem[23-bit_idx];
      end
    end
  end

  assign word_err = (lo_bound < split && lo_beat.err) ||
      (word_shift != '0 && hi_bound > split && hi_beat.err) || lo_miss || hi_miss;
  assign word_last = (word_q == words_q - 1'b1) && !has_tail_q;

  // BLOCK CRC
  logic [23:0] blk_rem;
  logic [WORD_W-1:0] tail_data;
  crc_sel_e blk_crc_sel;

  assign blk_crc_sel = multi_q ? CRC_SEL_24B : (crc_type_q == CRC_TYPE_16) ? CRC_SEL_16 : CRC_SEL_24A;

  always_comb begin
    tail_data = '0;
    if (blk_crc_sel == CRC_SEL_16) begin
      for (int unsigned bit_idx = 0; bit_idx < 16; bit_idx++) begin
        tail_data[bit_idx] = blk_rem[15-bit_idx];
      end
    end else begin
      for (int unsigned bit_idx = 0; bit_idx < 24; bit_idx++) begin
        tail_data[bit_idx] = blk_rem[23-bit_idx];
      end
    end
  end

  // OUTPUT WORD
  wz_enc_word_t item_q;
  logic         item_valid_q;
  logic         item_ready;
  logic         out_free;
  logic         word_fire;
  logic         tail_fire;
  logic         marker_fire;

  assign out_free = !item_valid_q || item_ready;
  assign word_fire = (f_state_q == F_MSG) && out_free && lo_ok && hi_ok &&
      (!tb_slot || tb_ready_q || rd_dry);
  assign tail_fire = (f_state_q == F_TAIL) && out_free;
  assign marker_fire = out_free && ((f_state_q == F_BLK && abort_seen) ||
                                    (f_state_q == F_NEXT && blk_err_q));
  assign beat_pop    = (word_fire && advance && real2 && beat_valid) ||
      (!(word_fire && advance) && !slot1_valid_q && real1 && beat_valid &&
       (f_state_q != F_IDLE) && (f_state_q != F_DONE));
  assign former_done = (f_state_q == F_DONE);

  wz_crc #(
      .DATA_W(WORD_W)
  ) u_blk_crc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sel_i     (blk_crc_sel),
      .clear_i   (word_q == '0),
      .valid_i   (word_fire),
      .data_i    (word_data),
      .rem_o     (blk_rem),
      /* verilator lint_off PINCONNECTEMPTY */
      .rem_zero_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // FORMER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_state_q     <= F_IDLE;
      blk_q         <= '0;
      blk_pos_q     <= '0;
      word_q        <= '0;
      blk_err_q     <= 1'b0;
      crc_wait_q    <= '0;
      win_q         <= '0;
      slot0_q       <= '0;
      slot1_q       <= '0;
      slot1_valid_q <= 1'b0;
    end else begin
      case (f_state_q)
        F_IDLE: begin
          if (job_start) begin
            f_state_q     <= F_BLK;
            blk_q         <= '0;
            blk_pos_q     <= WORD_POS_W'(WORD_W) - WORD_POS_W'(7'(-msg_len));
            win_q         <= '0;
            slot0_q       <= '0;
            slot1_valid_q <= 1'b0;
          end
        end
        F_BLK: begin
          word_q    <= '0;
          blk_err_q <= 1'b0;
          if (abort_seen) begin
            if (out_free) begin
              f_state_q <= F_DONE;
            end
          end else begin
            f_state_q <= F_MSG;
          end
        end
        F_MSG: begin
          if (word_fire) begin
            word_q    <= word_q + 1'b1;
            blk_err_q <= blk_err_q || word_err;
            if (word_q == words_q - 1'b1) begin
              crc_wait_q <= 2'(CRC_LAT - 2);
              f_state_q  <= has_tail_q ? F_WAIT : F_NEXT;
            end
          end
        end
        F_WAIT: begin
          crc_wait_q <= crc_wait_q - 1'b1;
          if (crc_wait_q == '0) begin
            f_state_q <= F_TAIL;
          end
        end
        F_TAIL: begin
          if (tail_fire) begin
            f_state_q <= F_NEXT;
          end
        end
        F_NEXT: begin
          if (blk_err_q || blk_q == last_blk_q) begin
            if (out_free || !blk_err_q) begin
              f_state_q <= F_DONE;
            end
          end else begin
            blk_q     <= blk_q + 1'b1;
            blk_pos_q <= blk_pos_q + WORD_POS_W'(msg_len_q);
            f_state_q <= F_BLK;
          end
        end
        F_DONE:  f_state_q <= F_IDLE;
        default: f_state_q <= F_IDLE;
      endcase

      // window moves with the words and refills slot 1
      if (word_fire && advance) begin
        win_q         <= win_q + 1'b1;
        slot0_q       <= slot1_eff;
        slot1_q       <= beat;
        slot1_valid_q <= real2;
      end else if (beat_pop) begin
        slot1_q       <= beat;
        slot1_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_q       <= '0;
      item_valid_q <= 1'b0;
    end else if (out_free) begin
      item_valid_q    <= word_fire || tail_fire || marker_fire;
      item_q.tag      <= '{slot: slot_q, blk: blk_q, last: (blk_q == last_blk_q) || marker_fire};
      item_q.pad      <= pad_q;
      item_q.zc       <= zc_q;
      item_q.sys_cols <= sys_cols_q;
      item_q.marker   <= marker_fire;
      item_q.cause    <= (f_state_q == F_BLK) ? DL_END_ABORT : DL_END_PAYLOAD;
      item_q.first    <= word_fire && (word_q == '0);
      item_q.last     <= tail_fire || (word_fire && word_last);
      item_q.err      <= word_fire && word_err;
      item_q.data     <= tail_fire ? tail_data : word_data;
    end
  end

  // COLUMNS
  wz_enc_src_col #(
      .LANES(LANES)
  ) u_col (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_i      (item_q),
      .word_valid_i(item_valid_q),
      .word_ready_o(item_ready),
      .sys_o       (sys_o),
      .sys_valid_o (sys_valid_o),
      .sys_ready_i (sys_ready_i)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i && !job_ready_o |=>
                   job_valid_i && $stable(
      job_i
  ))
  else $error("wz_enc_src: job changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_state_q == J_SETUP |->
                   tbs_q != '0 && tbs_q[2:0] == '0 && zc_q != '0 && 32'(zc_q) <= LANES)
  else $error("wz_enc_src: job context out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) f_state_q == F_MSG |->
                   word_beat == win_q || word_beat == win_q + 1'b1)
  else $error("wz_enc_src: block word outside the beat window");
  assert property (@(posedge clk_i) disable iff (!rst_ni) f_state_q != F_IDLE |->
                   job_state_q == J_RUN)
  else $error("wz_enc_src: former running outside a job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_pop |-> beat_valid)
  else $error("wz_enc_src: beat taken from an empty FIFO");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_state_q inside {J_SETUP, J_RUN} && abort_seen |=> abort_seen)
  else $error("wz_enc_src: abort bit cleared while the job runs");
`endif

endmodule
