// Decoder engine with its layer control, datapath and code-block CRC.
module wz_engine
  import wz_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    localparam int unsigned LANES = CFG.lanes
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  wz_slot_state_t                   slots_i,
    output logic           [     SLOT_W-1:0] ctx_slot_o,
    input  wz_eng_ctx_t                      ctx_i,
    input  wz_blk_ready_t                    start_i,
    input  logic                             start_valid_i,
    output logic                             start_ready_o,
    output logic                             rd_valid_o,
    output logic           [      COL_W-1:0] rd_col_o,
    input  logic           [LANES*LLR_W-1:0] rd_data_i,
    output logic                             load_done_o,
    output wz_hd_word_t                      hd_o,
    output logic                             hd_valid_o,
    input  logic                             hd_ready_i,
    output wz_eng_result_t                   res_o,
    output logic                             res_valid_o,
    input  logic                             res_ready_i,
    output logic                             blk_done_o
);

  localparam int unsigned RO_DEPTH = 24;
  localparam int unsigned CRC_W = 128;
  localparam int unsigned CNT_IN_W = $clog2(LANES + 1);
  localparam int unsigned CNT_OUT_W = $clog2(CRC_W + 1);

  typedef struct packed {
    logic [4:0]       col;
    logic             last;
    logic [LANES-1:0] bits;
  } ro_word_t;

  // CONTROL TO DATAPATH
  logic     [    ZC_W-1:0] zc;
  logic     [    ZC_W-1:0] ld_zc;
  logic     [OFFSET_W-1:0] offset;
  logic                    ld_valid;
  logic     [   COL_W-1:0] ld_col;
  logic                    ld_sb;
  logic     [    KP_W-1:0] kp;
  logic     [     K_W-1:0] k;
  logic     [   NCB_W-1:0] ncb;
  logic                    ld_start;
  logic                    ld_nonzero;
  logic                    dp_rd_valid;
  logic                    dp_rd_readout;
  logic     [   COL_W-1:0] dp_rd_col;
  logic     [    ZC_W-1:0] dp_rd_shift;
  logic     [   ROW_W-1:0] dp_rd_row;
  logic     [  EDGE_W-1:0] dp_rd_edge;
  logic                    dp_rd_first;
  logic                    dp_rd_last;
  logic                    dp_rd_init;
  logic                    dp_rd_check;
  logic     [         1:0] dp_rd_bank;
  logic                    row_cnu;
  logic                    row_done;
  logic                    row_parity;
  logic                    dp_wr_valid;
  logic     [   COL_W-1:0] dp_wr_col;
  logic     [  EDGE_W-1:0] dp_wr_edge;
  logic                    dp_wr_first;
  logic                    dp_wr_last;
  logic     [         1:0] dp_wr_bank;
  logic                    dp_wr_snap;
  logic                    dp_flush;
  logic                    wb_valid;
  logic     [   COL_W-1:0] wb_col;
  logic                    wr_done;
  logic                    wr_changed;
  logic                    ro_valid;
  logic     [         4:0] ro_col;
  logic                    ro_last;
  logic     [   LANES-1:0] ro_bits;

  // SNAPSHOT SIGNALS
  logic                    snap_wr_valid;
  logic     [     COL_W:0] snap_wr_addr;
  logic     [   LANES-1:0] snap_wr_bits;
  logic                    snap_rd_valid;
  logic     [     COL_W:0] snap_rd_addr;
  logic     [    ZC_W-1:0] snap_rd_shift;
  logic                    snap_rd_last;
  logic                    snap_rs_valid;
  logic     [     COL_W:0] snap_rs_addr;
  logic                    rs_valid;
  logic     [   COL_W-1:0] rs_col;
  logic     [   LANES-1:0] rs_bits;
  logic                    snap_ro_valid;
  logic     [         4:0] snap_ro_col;
  logic                    snap_ro_last;
  logic     [   LANES-1:0] snap_ro_bits;
  logic                    fifo_push;

  // READOUT SINK STATE
  logic                    ro_start;
  logic                    ro_emit;
  logic                    ro_crc;
  crc_sel_e                crc_sel;
  logic     [    ZC_W-1:0] ro_count;
  logic     [    KP_W-1:0] ro_kp;
  logic     [      ZC_W:0] ro_fill_lo;
  logic     [   ROB_W-1:0] rob;
  logic                    ro_pop;
  logic                    ro_done_q;
  logic                    ro_all_zero_q;
  logic                    crc_zero_q;

  wz_ldpc_ctl #(
      .RO_DEPTH(RO_DEPTH)
  ) u_ctl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slots_i        (slots_i),
      .ctx_slot_o     (ctx_slot_o),
      .ctx_i          (ctx_i),
      .start_i        (start_i),
      .start_valid_i  (start_valid_i),
      .start_ready_o  (start_ready_o),
      .rd_valid_o     (rd_valid_o),
      .rd_col_o       (rd_col_o),
      .load_done_o    (load_done_o),
      .zc_o           (zc),
      .ld_zc_o        (ld_zc),
      .offset_o       (offset),
      .ld_valid_o     (ld_valid),
      .ld_col_o       (ld_col),
      .ld_sb_o        (ld_sb),
      .kp_o           (kp),
      .k_o            (k),
      .ncb_o          (ncb),
      .ld_start_o     (ld_start),
      .ld_nonzero_i   (ld_nonzero),
      .dp_rd_valid_o  (dp_rd_valid),
      .dp_rd_readout_o(dp_rd_readout),
      .dp_rd_col_o    (dp_rd_col),
      .dp_rd_shift_o  (dp_rd_shift),
      .dp_rd_row_o    (dp_rd_row),
      .dp_rd_edge_o   (dp_rd_edge),
      .dp_rd_first_o  (dp_rd_first),
      .dp_rd_last_o   (dp_rd_last),
      .dp_rd_init_o   (dp_rd_init),
      .dp_rd_check_o  (dp_rd_check),
      .dp_rd_bank_o   (dp_rd_bank),
      .row_cnu_i      (row_cnu),
      .row_done_i     (row_done),
      .row_parity_i   (row_parity),
      .dp_wr_valid_o  (dp_wr_valid),
      .dp_wr_col_o    (dp_wr_col),
      .dp_wr_edge_o   (dp_wr_edge),
      .dp_wr_first_o  (dp_wr_first),
      .dp_wr_last_o   (dp_wr_last),
      .dp_wr_bank_o   (dp_wr_bank),
      .dp_wr_snap_o   (dp_wr_snap),
      .dp_flush_o     (dp_flush),
      .wr_done_i      (wr_done),
      .wr_changed_i   (wr_changed),
      .wb_valid_i     (wb_valid),
      .wb_col_i       (wb_col),
      .snap_rd_valid_o(snap_rd_valid),
      .snap_rd_addr_o (snap_rd_addr),
      .snap_rd_shift_o(snap_rd_shift),
      .snap_rd_last_o (snap_rd_last),
      .snap_rs_valid_o(snap_rs_valid),
      .snap_rs_addr_o (snap_rs_addr),
      .ro_start_o     (ro_start),
      .ro_emit_o      (ro_emit),
      .ro_crc_o       (ro_crc),
      .crc_sel_o      (crc_sel),
      .ro_count_o     (ro_count),
      .ro_kp_o        (ro_kp),
      .ro_fill_lo_o   (ro_fill_lo),
      .rob_o          (rob),
      .ro_pop_i       (ro_pop),
      .ro_push_i      (fifo_push),
      .ro_done_i      (ro_done_q),
      .ro_crc_zero_i  (crc_zero_q),
      .ro_all_zero_i  (ro_all_zero_q),
      .res_o          (res_o),
      .res_valid_o    (res_valid_o),
      .res_ready_i    (res_ready_i),
      .blk_done_o     (blk_done_o)
  );

  wz_ldpc_dp #(
      .LANES(LANES)
  ) u_dp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (dp_flush),
      .zc_i        (zc),
      .ld_zc_i     (ld_zc),
      .offset_i    (offset),
      .ld_valid_i  (ld_valid),
      .ld_col_i    (ld_col),
      .ld_sb_i     (ld_sb),
      .kp_i        (kp),
      .k_i         (k),
      .ncb_i       (ncb),
      .ld_start_i  (ld_start),
      .ld_data_i   (rd_data_i),
      .ld_nonzero_o(ld_nonzero),
      .rd_valid_i  (dp_rd_valid),
      .rd_readout_i(dp_rd_readout),
      .rd_col_i    (dp_rd_col),
      .rd_shift_i  (dp_rd_shift),
      .rd_row_i    (dp_rd_row),
      .rd_edge_i   (dp_rd_edge),
      .rd_first_i  (dp_rd_first),
      .rd_last_i   (dp_rd_last),
      .rd_init_i   (dp_rd_init),
      .rd_check_i  (dp_rd_check),
      .rd_bank_i   (dp_rd_bank),
      .row_cnu_o   (row_cnu),
      .row_done_o  (row_done),
      .row_parity_o(row_parity),
      .ro_valid_o  (ro_valid),
      .ro_col_o    (ro_col),
      .ro_last_o   (ro_last),
      .ro_bits_o   (ro_bits),
      .wr_valid_i  (dp_wr_valid),
      .wr_col_i    (dp_wr_col),
      .wr_edge_i   (dp_wr_edge),
      .wr_first_i  (dp_wr_first),
      .wr_last_i   (dp_wr_last),
      .wr_bank_i   (dp_wr_bank),
      .wr_snap_i   (dp_wr_snap),
      .wr_done_o   (wr_done),
      .wr_changed_o(wr_changed),
      .wb_valid_o  (wb_valid),
      .wb_col_o    (wb_col),
      .snap_valid_o(snap_wr_valid),
      .snap_addr_o (snap_wr_addr),
      .snap_bits_o (snap_wr_bits),
      .rs_valid_i  (rs_valid),
      .rs_col_i    (rs_col),
      .rs_bits_i   (rs_bits)
  );

  wz_ldpc_snap #(
      .LANES(LANES)
  ) u_snap (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .zc_i      (zc),
      .wr_valid_i(snap_wr_valid),
      .wr_addr_i (snap_wr_addr),
      .wr_bits_i (snap_wr_bits),
      .rd_valid_i(snap_rd_valid),
      .rd_addr_i (snap_rd_addr),
      .rd_shift_i(snap_rd_shift),
      .rd_last_i (snap_rd_last),
      .ro_valid_o(snap_ro_valid),
      .ro_col_o  (snap_ro_col),
      .ro_last_o (snap_ro_last),
      .ro_bits_o (snap_ro_bits),
      .rs_valid_i(snap_rs_valid),
      .rs_addr_i (snap_rs_addr),
      .rs_valid_o(rs_valid),
      .rs_col_o  (rs_col),
      .rs_bits_o (rs_bits)
  );

  // READOUT FIFO
  // The control issues a column only while the FIFO has room for every column
  // in flight, so the push side never sees back-pressure.
  ro_word_t                          ro_head;
  logic                              ro_head_valid;
  logic                              ro_in_ready;
  logic     [$clog2(RO_DEPTH+1)-1:0] ro_fill;

  ro_word_t                          fifo_in;
  logic     [             LANES-1:0] data_lanes;

  // The output readout comes from the posterior and a CRC check from the
  // snapshot, never both at once. Filler posteriors can fall below zero
  // through the saturation of P, so their lanes are cleared here, ahead of
  // both hd_o and the CRC.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      data_lanes[lane] = (lane < 32'(ro_fill_lo));
    end
  end

  assign fifo_push = ro_valid || snap_ro_valid;
  assign fifo_in = snap_ro_valid ?
      '{col: snap_ro_col, last: snap_ro_last, bits: snap_ro_bits & data_lanes} :
      '{col: ro_col, last: ro_last, bits: ro_bits & data_lanes};

  wz_fifo_ram #(
      .data_t(ro_word_t),
      .DEPTH (RO_DEPTH)
  ) u_ro_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (fifo_in),
      .in_valid_i (fifo_push),
      .in_ready_o (ro_in_ready),
      .out_data_o (ro_head),
      .out_valid_o(ro_head_valid),
      .out_ready_i(ro_pop),
      .count_o    (ro_fill)
  );

  // Each head word goes to hd_o and to the packer, and leaves once both took it.
  logic hd_sent_q;
  logic pack_sent_q;
  logic hd_done;
  logic pack_done;
  logic pack_valid;
  logic pack_ready;

  assign hd_valid_o = ro_head_valid && ro_emit && !hd_sent_q;
  assign pack_valid = ro_head_valid && ro_crc && !pack_sent_q;
  assign hd_done = !ro_emit || hd_sent_q || hd_ready_i;
  assign pack_done = !ro_crc || pack_sent_q || pack_ready;
  assign ro_pop = ro_head_valid && hd_done && pack_done;

  always_comb begin
    hd_o      = '0;
    hd_o.rob  = rob;
    hd_o.col  = ro_head.col;
    hd_o.bits = MAX_LANES'(ro_head.bits);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hd_sent_q   <= 1'b0;
      pack_sent_q <= 1'b0;
    end else if (ro_pop) begin
      hd_sent_q   <= 1'b0;
      pack_sent_q <= 1'b0;
    end else begin
      hd_sent_q   <= hd_sent_q || (hd_valid_o && hd_ready_i);
      pack_sent_q <= pack_sent_q || (pack_valid && pack_ready);
    end
  end

  // CODE-BLOCK CRC
  logic                 crc_valid;
  logic [    CRC_W-1:0] crc_data;
  logic [CNT_OUT_W-1:0] crc_count;
  logic                 crc_last;
  logic                 crc_first_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the zero flag of the remainder is needed.
  logic [         23:0] crc_rem;
  // verilator lint_on UNUSEDSIGNAL
  logic                 crc_rem_zero;
  logic [    CRC_LAT:0] crc_wait_q;

  wz_bitpack #(
      .IN_W (LANES),
      .OUT_W(CRC_W)
  ) u_bitpack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pack_valid),
      .in_ready_o (pack_ready),
      .in_data_i  (ro_head.bits),
      .in_count_i (CNT_IN_W'(ro_count)),
      .in_last_i  (ro_head.last),
      .out_valid_o(crc_valid),
      .out_ready_i(1'b1),
      .out_data_o (crc_data),
      .out_count_o(crc_count),
      .out_last_o (crc_last)
  );

  wz_crc #(
      .DATA_W(CRC_W)
  ) u_crc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sel_i     (crc_sel),
      .clear_i   (crc_first_q),
      .valid_i   (crc_valid),
      .data_i    (crc_data),
      .rem_o     (crc_rem),
      .rem_zero_o(crc_rem_zero)
  );

  // PASS COMPLETION
  // The packer can take the last word while hd_o is stalled, and the CRC then
  // settles first. A pass is done only once its last word has also left the
  // FIFO, so the result never overtakes a hard-bit word.
  logic crc_end_q;
  logic tail_out_q;
  logic crc_end;
  logic tail_out;
  logic ro_done;

  assign crc_end  = crc_end_q || crc_wait_q[CRC_LAT];
  assign tail_out = tail_out_q || (ro_pop && ro_head.last);
  assign ro_done  = tail_out && (crc_end || !ro_crc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_first_q   <= 1'b0;
      crc_wait_q    <= '0;
      crc_end_q     <= 1'b0;
      tail_out_q    <= 1'b0;
      ro_done_q     <= 1'b0;
      ro_all_zero_q <= 1'b1;
      crc_zero_q    <= 1'b0;
    end else begin
      if (ro_start) begin
        crc_first_q <= 1'b1;
      end else if (crc_valid) begin
        crc_first_q <= 1'b0;
      end
      crc_wait_q <= {crc_wait_q[CRC_LAT-1:0], crc_valid && crc_last};
      if (crc_wait_q[CRC_LAT]) begin
        crc_zero_q <= crc_rem_zero;
      end
      if (ro_start) begin
        ro_all_zero_q <= 1'b1;
      end else if (ro_pop && ro_head.bits != '0) begin
        ro_all_zero_q <= 1'b0;
      end
      crc_end_q  <= crc_end && !ro_done;
      tail_out_q <= tail_out && !ro_done;
      ro_done_q  <= ro_done;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The engine alone also runs at 16 lanes, the size its datapath is laid out at
  initial begin
    assert (LANES == 16 || (LANES % 32 == 0 && LANES <= MAX_LANES && LANES >= 32))
    else $fatal(1, "wz_engine: lane count must be 16 or a multiple of 32 up to 384");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push |-> ro_in_ready)
  else $error("wz_engine: readout FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ro_valid && snap_ro_valid))
  else $error("wz_engine: output readout and CRC check collide");
  assert property (@(posedge clk_i) disable iff (!rst_ni) hd_valid_o && !hd_ready_i |=>
                   hd_valid_o && $stable(
      hd_o
  ))
  else $error("wz_engine: hard-bit word changed while stalled");
  assert property (@(posedge clk_i) !rst_ni |-> !hd_valid_o && !res_valid_o && !start_ready_o &&
                   !rd_valid_o && !load_done_o && !blk_done_o)
  else $error("wz_engine: output active in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i && !start_ready_o |=>
                   start_valid_i)
  else $error("wz_engine: start valid dropped while stalled");
  // The check of a killed block may still drain behind its result.
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o && ro_emit |->
                   !ro_head_valid && ro_fill == '0)
  else $error("wz_engine: result issued before the last hard-bit word");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ro_done_q |=> !ro_done_q)
  else $error("wz_engine: readout done held for more than one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ro_head_valid |=> $stable(ro_count))
  else $error("wz_engine: packer word size changed while the readout FIFO drains");
  assert property (@(posedge clk_i) disable iff (!rst_ni) crc_valid |-> crc_count != '0)
  else $error("wz_engine: empty CRC word");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ro_fill) <= RO_DEPTH)
  else $error("wz_engine: readout FIFO count out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dp_flush |-> !snap_wr_valid)
  else $error("wz_engine: write-back of a killed block reached the posterior");

  // Filler lanes of the FIFO head from its column, not from the running bound
  function automatic logic [LANES-1:0] filler_lanes(logic [4:0] col, logic [ZC_W-1:0] lifting,
                                                    logic [KP_W-1:0] filler_start);
    logic [LANES-1:0] lanes;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lanes[lane] = (lane < 32'(lifting)) && (32'(col) * 32'(lifting) + lane >= 32'(filler_start));
    end
    return lanes;
  endfunction

  logic [LANES-1:0] head_filler_ones;

  assign head_filler_ones = ro_head.bits & filler_lanes(ro_head.col, ro_count, ro_kp);

  assert property (@(posedge clk_i) disable iff (!rst_ni) hd_valid_o |-> head_filler_ones == '0)
  else $error("wz_engine: filler position read out as 1");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pack_valid |-> head_filler_ones == '0)
  else $error("wz_engine: filler position sent to the CRC as 1");
`endif

endmodule
