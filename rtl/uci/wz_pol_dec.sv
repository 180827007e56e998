// CRC-aided successive-cancellation list decoder of the polar UCI blocks.
module wz_pol_dec
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_pol_dec_pkg::*;
#(
    parameter  wz_cfg_t     CFG         = WZ_CFG_DEFAULT,
    parameter  type         blk_t       = wz_uci_pkg::wz_pol_blk_t,
    parameter  type         chrd_t      = wz_uci_pkg::wz_pol_chrd_t,
    parameter  type         chword_t    = wz_uci_pkg::wz_pol_chword_t,
    parameter  type         mask_rd_t   = wz_uci_pkg::wz_pol_mask_rd_t,
    parameter  type         mask_word_t = wz_uci_pkg::wz_pol_mask_word_t,
    parameter  type         dout_t      = wz_uci_pkg::wz_pol_dout_t,
    localparam int unsigned PATHS       = CFG.pol_list,
    localparam int unsigned PATH_W      = (PATHS > 1) ? $clog2(PATHS) : 1,
    localparam int unsigned CAND_W      = $clog2(2 * PATHS)
) (
    input  logic       clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  blk_t       blk_i,
    input  logic       blk_valid_i,
    output logic       blk_ready_o,
    // channel buffer, data POL_CHBUF_RD_LAT cycles after the request
    output chrd_t      chrd_o,
    output logic       chrd_valid_o,
    input  chword_t    chrd_data_i,
    output logic       release_valid_o,
    output logic       release_buf_o,
    // bit kinds, data POL_MASK_RD_LAT cycles after the request
    output mask_rd_t   mask_rd_o,
    output logic       mask_rd_valid_o,
    input  mask_word_t mask_rd_data_i,
    output dout_t      dout_o,
    output logic       dout_valid_o,
    input  logic       dout_ready_i
);

  if (PATHS < 2 || PATHS > 8 || (PATHS & (PATHS - 1)) != 0) begin : g_list_check
    $error("wz_pol_dec: pol_list must be 2, 4 or 8");
  end

  typedef enum logic [2:0] {
    D_IDLE,
    D_SKIP,    // block not decoded, one empty word
    D_LOAD,    // channel LLRs and bit kinds into the decoder
    D_DECODE,
    D_OUT      // ranking, traceback and output words
  } dec_state_e;

  dec_state_e                    state_q;
  blk_t                          blk_q;
  logic       [POL_WORD_IDX_W:0] ch_req_q;  // next channel word to request
  logic       [POL_WORD_IDX_W:0] ch_got_q;  // channel words received
  logic       [POL_MASK_IDX_W:0] mask_req_q;
  logic       [POL_MASK_IDX_W:0] mask_got_q;
  logic       [POL_WORD_IDX_W:0] ch_words;
  logic       [POL_MASK_IDX_W:0] mask_words;
  logic                          blk_take;
  logic                          skip;
  logic                          ch_back;
  logic                          mask_back;
  logic                          load_done;
  logic                          rel_q;
  logic                          start_q;
  logic                          final_q;

  assign blk_ready_o = (state_q == D_IDLE);
  assign blk_take = blk_valid_i && blk_ready_o;
  assign skip = blk_i.dtx || blk_i.llr_err || blk_i.aborted;
  assign ch_words = (POL_WORD_IDX_W + 1)'(1 << (blk_q.code.log_n - POL_LOG_N_W'(POL_CHUNK_LOG)));
  assign mask_words = (POL_MASK_IDX_W + 1)'(1 << (blk_q.code.log_n - POL_LOG_N_W'(POL_LOG_N_MIN)));

  // LOAD
  // Requests go out one per cycle; the pipes below mark the cycles their data
  // returns. The buffer is released once the last word has arrived.
  logic [POL_CHBUF_RD_LAT-1:0]                     ch_pipe_q;
  logic [POL_CHBUF_RD_LAT-1:0][POL_WORD_IDX_W-1:0] ch_word_pipe_q;
  logic [ POL_MASK_RD_LAT-1:0]                     mask_pipe_q;
  logic [ POL_MASK_RD_LAT-1:0][POL_MASK_IDX_W-1:0] mask_word_pipe_q;

  assign chrd_valid_o = (state_q == D_LOAD) && ch_req_q < ch_words;
  assign chrd_o.buf_idx = blk_q.buf_idx;
  assign chrd_o.word = POL_WORD_IDX_W'(ch_req_q);
  assign mask_rd_valid_o = (state_q == D_LOAD) && mask_req_q < mask_words;
  assign mask_rd_o.buf_idx = blk_q.buf_idx;
  assign mask_rd_o.word = POL_MASK_IDX_W'(mask_req_q);
  assign ch_back = ch_pipe_q[POL_CHBUF_RD_LAT-1];
  assign mask_back = mask_pipe_q[POL_MASK_RD_LAT-1];
  assign load_done = (state_q == D_LOAD) && ch_got_q == ch_words && mask_got_q == mask_words;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ch_pipe_q        <= '0;
      ch_word_pipe_q   <= '0;
      mask_pipe_q      <= '0;
      mask_word_pipe_q <= '0;
    end else begin
      ch_pipe_q        <= {ch_pipe_q[POL_CHBUF_RD_LAT-2:0], chrd_valid_o};
      ch_word_pipe_q   <= {ch_word_pipe_q[POL_CHBUF_RD_LAT-2:0], chrd_o.word};
      mask_pipe_q      <= {mask_pipe_q[POL_MASK_RD_LAT-2:0], mask_rd_valid_o};
      mask_word_pipe_q <= {mask_word_pipe_q[POL_MASK_RD_LAT-2:0], mask_rd_o.word};
    end
  end

  // SEQUENCER
  logic ctl_done;
  logic trace_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= D_IDLE;
      blk_q      <= '0;
      ch_req_q   <= '0;
      ch_got_q   <= '0;
      mask_req_q <= '0;
      mask_got_q <= '0;
      rel_q      <= 1'b0;
      start_q    <= 1'b0;
      final_q    <= 1'b0;
    end else begin
      rel_q   <= 1'b0;
      start_q <= 1'b0;
      final_q <= 1'b0;
      case (state_q)
        D_IDLE: begin
          if (blk_take) begin
            blk_q      <= blk_i;
            ch_req_q   <= '0;
            ch_got_q   <= '0;
            mask_req_q <= '0;
            mask_got_q <= '0;
            if (skip) begin
              state_q <= D_SKIP;
            end else begin
              state_q <= D_LOAD;
            end
          end
        end
        D_SKIP: begin
          if (dout_ready_i) begin
            state_q <= D_IDLE;
          end
        end
        D_LOAD: begin
          if (chrd_valid_o) begin
            ch_req_q <= ch_req_q + 1'b1;
          end
          if (mask_rd_valid_o) begin
            mask_req_q <= mask_req_q + 1'b1;
          end
          if (ch_back) begin
            ch_got_q <= ch_got_q + 1'b1;
          end
          if (mask_back) begin
            mask_got_q <= mask_got_q + 1'b1;
          end
          if (load_done) begin
            state_q <= D_DECODE;
            rel_q   <= 1'b1;
            start_q <= 1'b1;
          end
        end
        D_DECODE: begin
          if (ctl_done) begin
            state_q <= D_OUT;
            final_q <= 1'b1;
          end
        end
        D_OUT: begin
          if (trace_done) begin
            state_q <= D_IDLE;
          end
        end
        default: begin
          state_q <= D_IDLE;
        end
      endcase
    end
  end

  assign release_valid_o = rel_q;
  assign release_buf_o   = blk_q.buf_idx;

  // TREE WALK
  pol_ram_op_t                                                  ram_e0;
  pol_ram_op_t                                                  ram_e1;
  pol_ram_op_t                                                  ram_e2;
  pol_ram_op_t                                                  ram_e3;
  pol_flop_op_t                                                 flop_op;
  pol_leaf_op_t                                                 leaf_op;
  logic         [POL_IDX_W-1:0]                                 leaf_idx;
  pol_bit_e                                                     kind;
  logic         [    PATHS-1:0][POL_LLR_STAGES-1:0][PATH_W-1:0] llr_ptr;
  logic         [    PATHS-1:0][ POL_PS_STAGES-1:0][PATH_W-1:0] ps_ptr;
  logic                                                         info_valid;
  logic         [    PATHS-1:0][        PATH_W-1:0]             info_parent;
  logic         [    PATHS-1:0]                                 info_u;
  logic         [    PATHS-1:0]                                 active;
  logic                                                         sel_valid;
  logic         [    PATHS-1:0]                                 sel_keep;
  logic         [    PATHS-1:0][        CAND_W-1:0]             sel_cand;
  logic         [    PATHS-1:0][      POL_PM_W-1:0]             sel_metric;
  logic                                                         ctl_busy;

  wz_pol_mask u_mask (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (mask_back),
      .wr_word_i   (mask_word_pipe_q[POL_MASK_RD_LAT-1]),
      .wr_data_i   (mask_rd_data_i),
      .leaf_valid_i(leaf_op.valid),
      .leaf_idx_i  (leaf_idx),
      .kind_o      (kind)
  );

  wz_pol_ctl #(
      .PATHS(PATHS)
  ) u_ctl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_q),
      .log_n_i     (blk_q.code.log_n),
      .busy_o      (ctl_busy),
      .done_o      (ctl_done),
      .leaf_idx_o  (leaf_idx),
      .kind_i      (kind),
      .sel_valid_i (info_valid),
      .sel_keep_i  (sel_keep),
      .sel_parent_i(info_parent),
      .active_i    (active),
      .ram_e0_o    (ram_e0),
      .ram_e1_o    (ram_e1),
      .ram_e2_o    (ram_e2),
      .ram_e3_o    (ram_e3),
      .flop_o      (flop_op),
      .leaf_o      (leaf_op),
      .llr_ptr_o   (llr_ptr),
      .ps_ptr_o    (ps_ptr)
  );

  // LLRS AND PARTIAL SUMS
  logic [      PATHS-1:0][     POL_CHUNK-1:0] ps_chunk;
  logic [      PATHS-1:0][POL_SMALL_PS_W-1:0] small_ps;
  llr_t [      PATHS-1:0]                     leaf_llr;
  logic                                       upd_valid;
  logic [POL_STAGE_W-1:0]                     upd_ones;
  logic [      PATHS-1:0][        PATH_W-1:0] upd_src;
  logic [      PATHS-1:0]                     upd_u;

  wz_pol_llr #(
      .PATHS(PATHS)
  ) u_llr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .log_n_i   (blk_q.code.log_n),
      .ld_valid_i(ch_back),
      .ld_word_i (ch_word_pipe_q[POL_CHBUF_RD_LAT-1]),
      .ld_data_i (chrd_data_i),
      .ram_e0_i  (ram_e0),
      .ram_e1_i  (ram_e1),
      .ram_e2_i  (ram_e2),
      .ram_e3_i  (ram_e3),
      .flop_i    (flop_op),
      .leaf_i    (leaf_op),
      .ptr_i     (llr_ptr),
      .ps_chunk_i(ps_chunk),
      .small_ps_i(small_ps),
      .leaf_llr_o(leaf_llr)
  );

  wz_pol_psum #(
      .PATHS(PATHS)
  ) u_psum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .upd_valid_i(upd_valid),
      .upd_ones_i (upd_ones),
      .upd_src_i  (upd_src),
      .upd_u_i    (upd_u),
      .ram_e0_i   (ram_e0),
      .ram_e1_i   (ram_e1),
      .ram_e3_i   (ram_e3),
      .ptr_i      (ps_ptr),
      .small_ps_o (small_ps),
      .chunk_o    (ps_chunk)
  );

  // PATHS AND SELECTION
  logic                              cand_valid;
  logic [ 2*PATHS-1:0]               cand_active;
  logic [ 2*PATHS-1:0][POL_PM_W-1:0] cand_metric;
  logic                              rank_valid;
  logic [   PATHS-1:0][POL_PM_W-1:0] metric;
  logic [POL_PM_W-1:0]               offset;
  logic [   PATHS-1:0]               crc_ok;

  wz_pol_path #(
      .PATHS(PATHS)
  ) u_path (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (start_q),
      .crc11_i      (blk_q.code.crc11),
      .leaf_i       (leaf_op),
      .leaf_llr_i   (leaf_llr),
      .final_i      (final_q),
      .cand_valid_o (cand_valid),
      .cand_active_o(cand_active),
      .cand_metric_o(cand_metric),
      .sel_valid_i  (sel_valid),
      .sel_keep_i   (sel_keep),
      .sel_cand_i   (sel_cand),
      .sel_metric_i (sel_metric),
      .info_valid_o (info_valid),
      .info_parent_o(info_parent),
      .info_u_o     (info_u),
      .upd_valid_o  (upd_valid),
      .upd_ones_o   (upd_ones),
      .upd_src_o    (upd_src),
      .upd_u_o      (upd_u),
      .rank_valid_o (rank_valid),
      .active_o     (active),
      .metric_o     (metric),
      .offset_o     (offset),
      .crc_ok_o     (crc_ok)
  );

  wz_pol_sel #(
      .PATHS   (PATHS),
      .METRIC_W(POL_PM_W)
  ) u_sel (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (cand_valid),
      .in_active_i (cand_active),
      .in_metric_i (cand_metric),
      .out_valid_o (sel_valid),
      .out_keep_o  (sel_keep),
      .out_cand_o  (sel_cand),
      .out_metric_o(sel_metric)
  );

  // TRACEBACK AND OUTPUT
  logic                 word_valid;
  logic [POL_OUT_W-1:0] word_bits;
  logic [          5:0] word_count;
  logic                 word_last;
  logic                 blk_crc_ok;
  logic [ POL_PM_W-1:0] blk_metric;

  wz_pol_trace #(
      .PATHS(PATHS)
  ) u_trace (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (start_q),
      .k_i          (blk_q.code.k),
      .crc11_i      (blk_q.code.crc11),
      .info_valid_i (info_valid),
      .info_parent_i(info_parent),
      .info_u_i     (info_u),
      .decode_done_i(ctl_done),
      .rank_valid_i (rank_valid),
      .rank_keep_i  (sel_keep),
      .rank_cand_i  (sel_cand),
      .crc_ok_i     (crc_ok),
      .metric_i     (metric),
      .offset_i     (offset),
      .out_valid_o  (word_valid),
      .out_ready_i  (dout_ready_i && state_q == D_OUT),
      .out_bits_o   (word_bits),
      .out_count_o  (word_count),
      .out_last_o   (word_last),
      .crc_ok_o     (blk_crc_ok),
      .metric_o     (blk_metric),
      .done_o       (trace_done)
  );

  always_comb begin
    dout_o = '0;
    dout_o.blk = blk_q;
    dout_o.res.dtx = blk_q.dtx;
    dout_o.res.llr_err = blk_q.llr_err;
    dout_o.res.aborted = blk_q.aborted;
    dout_o.res.mag_sum = blk_q.mag_sum;
    if (state_q == D_SKIP) begin
      dout_o.last = 1'b1;
    end else begin
      dout_o.bits = word_bits;
      dout_o.count = word_count;
      dout_o.last = word_last;
      dout_o.res.decoded = 1'b1;
      dout_o.res.crc_ok = blk_crc_ok;
      dout_o.res.metric = blk_metric;
    end
  end

  assign dout_valid_o = (state_q == D_SKIP) || (state_q == D_OUT && word_valid);

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   blk_valid_i && !blk_ready_o |=> blk_valid_i && $stable(
      blk_i
  ))
  else $error("wz_pol_dec: block withdrawn or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dout_valid_o && !dout_ready_i |=> dout_valid_o && $stable(
      dout_o
  ))
  else $error("wz_pol_dec: output word withdrawn or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   blk_take && !skip |-> blk_i.code.log_n >= POL_LOG_N_W'(POL_LOG_N_MIN) &&
                   blk_i.code.log_n <= POL_LOG_N_W'(POL_LOG_N_MAX) &&
                   32'(blk_i.code.k) <= (1 << blk_i.code.log_n))
  else $error("wz_pol_dec: code length or K out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid_o |=> !release_valid_o)
  else $error("wz_pol_dec: release longer than a pulse");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ch_back |-> state_q == D_LOAD && ch_got_q < ch_words)
  else $error("wz_pol_dec: channel word outside the load");
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid |-> state_q == D_OUT)
  else $error("wz_pol_dec: output word outside the output phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_busy |-> state_q == D_DECODE)
  else $error("wz_pol_dec: tree walk outside the decode phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dout_valid_o && dout_o.last && dout_o.res.decoded |->
                   32'(dout_o.count) == 32'(blk_q.code.k) - (((32'(blk_q.code.k) - 1) >> 5) << 5))
  else $error("wz_pol_dec: last word count differs from K");
`endif

endmodule
