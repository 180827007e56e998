// Lane-parallel layered min-sum datapath of one decoder engine.
module wz_ldpc_dp
  import wz_pkg::*;
  import wz_ldpc_msg_pkg::*;
#(
    parameter  int unsigned LANES   = MAX_LANES,
    localparam int unsigned BOUND_W = ZC_W + 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,       // killed block, drop its rows
    input  logic [       ZC_W-1:0] zc_i,
    input  logic [       ZC_W-1:0] ld_zc_i,
    input  logic [   OFFSET_W-1:0] offset_i,
    // load
    input  logic                   ld_valid_i,
    input  logic [      COL_W-1:0] ld_col_i,
    input  logic                   ld_sb_i,
    input  logic [       KP_W-1:0] kp_i,
    input  logic [        K_W-1:0] k_i,
    input  logic [      NCB_W-1:0] ncb_i,
    input  logic                   ld_start_i,
    input  logic [LANES*LLR_W-1:0] ld_data_i,
    output logic                   ld_nonzero_o,
    // row read and readout
    input  logic                   rd_valid_i,
    input  logic                   rd_readout_i,
    input  logic [      COL_W-1:0] rd_col_i,
    input  logic [       ZC_W-1:0] rd_shift_i,
    input  logic [      ROW_W-1:0] rd_row_i,
    input  logic [     EDGE_W-1:0] rd_edge_i,
    input  logic                   rd_first_i,
    input  logic                   rd_last_i,
    input  logic                   rd_init_i,
    input  logic                   rd_check_i,
    input  logic [            1:0] rd_bank_i,
    output logic                   row_cnu_o,
    output logic                   row_done_o,
    output logic                   row_parity_o,
    output logic                   ro_valid_o,
    output logic [            4:0] ro_col_o,
    output logic                   ro_last_o,
    output logic [      LANES-1:0] ro_bits_o,
    // row write-back
    input  logic                   wr_valid_i,
    input  logic [      COL_W-1:0] wr_col_i,
    input  logic [     EDGE_W-1:0] wr_edge_i,
    input  logic                   wr_first_i,
    input  logic                   wr_last_i,
    input  logic [            1:0] wr_bank_i,
    input  logic                   wr_snap_i,
    output logic                   wr_done_o,
    output logic                   wr_changed_o,
    output logic                   wb_valid_o,
    output logic [      COL_W-1:0] wb_col_o,
    // hard-decision snapshot and its restore
    output logic                   snap_valid_o,
    output logic [        COL_W:0] snap_addr_o,
    output logic [      LANES-1:0] snap_bits_o,
    input  logic                   rs_valid_i,
    input  logic [      COL_W-1:0] rs_col_i,
    input  logic [      LANES-1:0] rs_bits_i
);

  localparam int unsigned POST_BITS = LANES * POST_W;
  localparam int unsigned QBUF_W = Q_W + 1;  // Q and the hard decision of P
  localparam int unsigned QBUF_DEPTH = ROW_BANKS * MAX_DEGREE;
  localparam int unsigned QBUF_ADDR_W = $clog2(QBUF_DEPTH);
  localparam int unsigned SIGN_DEPTH = MAX_ROWS * 32;
  localparam int unsigned SIGN_ADDR_W = $clog2(SIGN_DEPTH);
  localparam int unsigned GROUPS = (LANES + 31) / 32;
  localparam int unsigned SHIFT_W = $clog2(POST_BITS + 1);
  localparam int unsigned DIFF_W = 17;  // signed lane offsets up to 68 columns of 384

  typedef logic [LANES-1:0][POST_W-1:0] post_t;
  typedef logic [LANES-1:0][Q_W-1:0] q_t;
  typedef logic [LANES-1:0][REC_W-1:0] rec_vec_t;

  typedef struct packed {
    logic              valid;
    logic              readout;
    logic [COL_W-1:0]  col;
    logic [ZC_W-1:0]   shift;
    logic [ROW_W-1:0]  row;
    logic [EDGE_W-1:0] edge_idx;
    logic              first;
    logic              last;
    logic              init;
    logic              check;
    logic [1:0]        bank;
  } rd_ctl_t;

  typedef struct packed {
    logic              valid;
    logic [COL_W-1:0]  col;
    logic [EDGE_W-1:0] edge_idx;
    logic              first;
    logic              last;
    logic [1:0]        bank;
    logic              snap;
  } wr_ctl_t;

  // HELPERS
  function automatic logic [QBUF_ADDR_W-1:0] qbuf_addr(logic [1:0] bank,
                                                       logic [EDGE_W-1:0] edge_idx);
    return QBUF_ADDR_W'(bank) * QBUF_ADDR_W'(MAX_DEGREE) + QBUF_ADDR_W'(edge_idx);
  endfunction

  // verilator coverage_off
  // Coverage: every arm ends in return, which Verilator 5.052 never counts as hit
  function automatic logic [BOUND_W-1:0] clamp_lanes(logic signed [DIFF_W-1:0] diff);
    if (diff < 0) begin
      return '0;
    end else if (diff > DIFF_W'(LANES)) begin
      return BOUND_W'(LANES);
    end else begin
      return diff[BOUND_W-1:0];
    end
  endfunction
  // verilator coverage_on

  function automatic logic [LANES-1:0] lanes_below(logic [BOUND_W-1:0] bound);
    logic [LANES-1:0] mask;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      mask[lane] = (lane < 32'(bound));
    end
    return mask;
  endfunction

  // A flush keeps the readout of an earlier block, which may still be in the
  // pipeline while the killed block loads.
  function automatic rd_ctl_t rd_keep(rd_ctl_t ctl, logic flush);
    rd_ctl_t kept;
    kept = ctl;
    kept.valid = ctl.valid && (ctl.readout || !flush);
    return kept;
  endfunction

  function automatic wr_ctl_t wr_keep(wr_ctl_t ctl, logic flush);
    wr_ctl_t kept;
    kept = ctl;
    kept.valid = ctl.valid && !flush;
    return kept;
  endfunction

  function automatic logic [GROUPS-1:0] group_or(logic [LANES-1:0] bits);
    logic [GROUPS-1:0] groups;
    groups = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      groups[lane/32] |= bits[lane];
    end
    return groups;
  endfunction

  logic [LANES-1:0] zc_mask;

  assign zc_mask = lanes_below(BOUND_W'(zc_i));

  // POSTERIOR MEMORY
  logic              post_wr_en;
  logic  [COL_W-1:0] post_wr_addr;
  post_t             post_wr_data;
  post_t             post_rd_data;

  wz_ram_1r1w #(
      .WIDTH(POST_BITS),
      .DEPTH(CW_COLS)
  ) u_post_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_valid_i),
      .rd_addr_i(rd_col_i),
      .rd_data_o(post_rd_data),
      .wr_en_i  (post_wr_en),
      .wr_addr_i(post_wr_addr),
      .wr_data_i(post_wr_data)
  );

  // LOAD
  logic        [  LANES-1:0] ld_zc_mask;
  logic        [  LANES-1:0] fill_mask;
  logic        [  LANES-1:0] data_mask;
  post_t                     ld_post;
  logic        [  LANES-1:0] ld_nonzero;
  logic                      ld_valid_q;
  logic        [  COL_W-1:0] ld_col_q;
  post_t                     ld_post_q;
  logic        [ GROUPS-1:0] ld_group_q;
  logic                      ld_group_valid_q;

  // Lane bounds of the column being loaded: filler from K' to K, data below
  // Ncb. Each is kept as a running difference that drops by Zc per column and
  // is clamped to the lane range one cycle ahead of its use.
  logic signed [ DIFF_W-1:0] fill_lo_diff_q;
  logic signed [ DIFF_W-1:0] fill_hi_diff_q;
  logic signed [ DIFF_W-1:0] data_hi_diff_q;
  logic signed [ DIFF_W-1:0] fill_lo_next;
  logic signed [ DIFF_W-1:0] fill_hi_next;
  logic signed [ DIFF_W-1:0] data_hi_next;
  logic        [BOUND_W-1:0] fill_lo_q;
  logic        [BOUND_W-1:0] fill_hi_q;
  logic        [BOUND_W-1:0] data_hi_q;

  assign fill_lo_next = ld_start_i ? DIFF_W'(kp_i) : fill_lo_diff_q - DIFF_W'(ld_zc_i);
  assign fill_hi_next = ld_start_i ? DIFF_W'(k_i) : fill_hi_diff_q - DIFF_W'(ld_zc_i);
  assign data_hi_next = ld_start_i ? DIFF_W'(ncb_i) + DIFF_W'({ld_zc_i, 1'b0}) :
      data_hi_diff_q - DIFF_W'(ld_zc_i);

  always_ff @(posedge clk_i) begin
    if (ld_start_i || ld_valid_i) begin
      fill_lo_diff_q <= fill_lo_next;
      fill_hi_diff_q <= fill_hi_next;
      data_hi_diff_q <= data_hi_next;
      fill_lo_q      <= clamp_lanes(fill_lo_next);
      fill_hi_q      <= clamp_lanes(fill_hi_next);
      data_hi_q      <= clamp_lanes(data_hi_next);
    end
  end

  assign ld_zc_mask = lanes_below(BOUND_W'(ld_zc_i));
  assign fill_mask  = lanes_below(fill_hi_q) & ~lanes_below(fill_lo_q) & ld_zc_mask;
  assign data_mask  = lanes_below(data_hi_q) & ld_zc_mask & {LANES{ld_sb_i}};

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [LLR_W-1:0] llr;
      llr = data_mask[lane] ? ld_data_i[lane*LLR_W+:LLR_W] : '0;
      ld_nonzero[lane] = (llr != '0);
      if (fill_mask[lane]) begin
        ld_post[lane] = POST_W'(511);
      end else begin
        ld_post[lane] = POST_W'($signed(llr));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_valid_q       <= 1'b0;
      ld_group_valid_q <= 1'b0;
      ld_nonzero_o     <= 1'b0;
    end else begin
      ld_valid_q       <= ld_valid_i;
      ld_group_valid_q <= ld_valid_q;
      ld_nonzero_o     <= ld_group_valid_q && (ld_group_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    ld_col_q   <= ld_col_i;
    ld_post_q  <= ld_post;
    ld_group_q <= group_or(ld_nonzero & {LANES{ld_valid_q}});
  end

  // READ PIPELINE CONTROL
  rd_ctl_t rd_cmd;
  rd_ctl_t rd_s1_q;
  rd_ctl_t rd_s2_q;
  rd_ctl_t rd_s3_q;
  rd_ctl_t rd_s4_q;
  rd_ctl_t rd_s5_q;
  // verilator lint_off UNUSEDSIGNAL
  // The last stage only needs the row and the end-of-row flags.
  rd_ctl_t rd_s6_q;
  // verilator lint_on UNUSEDSIGNAL

  assign rd_cmd = '{
          valid: rd_valid_i,
          readout: rd_readout_i,
          col: rd_col_i,
          shift: rd_shift_i,
          row: rd_row_i,
          edge_idx: rd_edge_i,
          first: rd_first_i,
          last: rd_last_i,
          init: rd_init_i,
          check: rd_check_i,
          bank: rd_bank_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_s1_q <= '0;
      rd_s2_q <= '0;
      rd_s3_q <= '0;
      rd_s4_q <= '0;
      rd_s5_q <= '0;
      rd_s6_q <= '0;
    end else begin
      rd_s1_q <= rd_keep(rd_cmd, flush_i);
      rd_s2_q <= rd_keep(rd_s1_q, flush_i);
      rd_s3_q <= rd_keep(rd_s2_q, flush_i);
      rd_s4_q <= rd_keep(rd_s3_q, flush_i);
      rd_s5_q <= rd_keep(rd_s4_q, flush_i);
      rd_s6_q <= rd_keep(rd_s5_q, flush_i);
    end
  end

  // CHECK-MESSAGE RECORDS
  // The record of a row is read with every edge, so it travels down the
  // pipeline beside the edge and rows in flight never share a register.
  logic                 rec_we;
  rec_vec_t             rec_rd_data;
  rec_t     [LANES-1:0] acc;

  assign rec_we = rd_s6_q.valid && rd_s6_q.last && !rd_s6_q.check && !rd_s6_q.readout && !flush_i;

  wz_ram_1r1w #(
      .WIDTH(LANES * REC_W),
      .DEPTH(MAX_ROWS)
  ) u_rec_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_valid_i && !rd_readout_i),
      .rd_addr_i(rd_row_i),
      .rd_data_o(rec_rd_data),
      .wr_en_i  (rec_we),
      .wr_addr_i(rd_s6_q.row),
      .wr_data_i(acc)
  );

  // EDGE SIGNS
  logic                   sign_wr_en;
  logic [SIGN_ADDR_W-1:0] sign_wr_addr;
  logic [      LANES-1:0] sign_wr_data;
  logic [      LANES-1:0] sign_rd_data;
  logic [      LANES-1:0] sign_s2_q;

  wz_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(SIGN_DEPTH)
  ) u_sign_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_valid_i && !rd_readout_i),
      .rd_addr_i(SIGN_ADDR_W'({rd_row_i, rd_edge_i})),
      .rd_data_o(sign_rd_data),
      .wr_en_i  (sign_wr_en),
      .wr_addr_i(sign_wr_addr),
      .wr_data_i(sign_wr_data)
  );

  // SHIFTER
  // Stage one shifts the whole word both ways, stage two picks per lane which
  // copy is inside the first Zc lanes. Lanes at or above Zc come out zero.
  post_t             post_s2_q;
  post_t             shift_a_q;
  post_t             shift_b_q;
  logic  [ ZC_W-1:0] shift_split_q;
  post_t             post_s4_q;
  logic  [ ZC_W-1:0] split;
  logic  [LANES-1:0] lane_a;

  assign split  = zc_i - rd_s2_q.shift;
  assign lane_a = lanes_below(BOUND_W'(shift_split_q));

  // WRITE-BACK PIPELINE STAGES
  wr_ctl_t             wr_s1_q;
  wr_ctl_t             wr_s2_q;
  wr_ctl_t             wr_s3_q;
  wr_ctl_t             wr_s4_q;
  // verilator lint_off UNUSEDSIGNAL
  // The last stage only needs the end-of-row flag.
  wr_ctl_t             wr_s5_q;
  // verilator lint_on UNUSEDSIGNAL

  post_t               p_new_s3;

  // WRITE-BACK FORWARDING
  // A column may be read two cycles after its write-back enters the pipeline.
  // The read then finds the new value in the write stage or, one cycle later,
  // in the hold register, because the RAM still returns the old word.
  post_t               fwd_hold_q;
  logic    [COL_W-1:0] fwd_hold_col_q;
  logic                fwd_hold_valid_q;
  post_t               post_s1;

  always_comb begin
    if (wr_s3_q.valid && wr_s3_q.col == rd_s1_q.col) begin
      post_s1 = p_new_s3;
    end else if (fwd_hold_valid_q && fwd_hold_col_q == rd_s1_q.col) begin
      post_s1 = fwd_hold_q;
    end else begin
      post_s1 = post_rd_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_hold_valid_q <= 1'b0;
    end else begin
      fwd_hold_valid_q <= wr_s3_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    fwd_hold_q     <= p_new_s3;
    fwd_hold_col_q <= wr_s3_q.col;
  end

  always_ff @(posedge clk_i) begin
    post_s2_q     <= post_s1;
    shift_a_q     <= post_s2_q >> (SHIFT_W'(rd_s2_q.shift) * SHIFT_W'(POST_W));
    shift_b_q     <= post_s2_q << (SHIFT_W'(split) * SHIFT_W'(POST_W));
    shift_split_q <= split;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_a[lane]) begin
        post_s4_q[lane] <= shift_a_q[lane];
      end else if (zc_mask[lane]) begin
        post_s4_q[lane] <= shift_b_q[lane];
      end else begin
        post_s4_q[lane] <= '0;
      end
    end
  end

  // OLD CHECK MESSAGE
  rec_t [LANES-1:0]            rec_s2_q;
  logic [LANES-1:0][MSG_W-1:0] r_old_s3_q;
  logic [LANES-1:0][MSG_W-1:0] r_old_s4_q;

  always_ff @(posedge clk_i) begin
    sign_s2_q  <= sign_rd_data;
    rec_s2_q   <= rec_rd_data;
    r_old_s4_q <= r_old_s3_q;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (rd_s2_q.init) begin
        r_old_s3_q[lane] <= '0;
      end else begin
        r_old_s3_q[lane] <= check_msg(rec_s2_q[lane], rd_s2_q.edge_idx, sign_s2_q[lane], offset_i);
      end
    end
  end

  // Q, PARITY AND CHECK-NODE INPUT
  // Q goes into the Q buffer straight from the subtractor, one stage earlier
  // than a registered copy would allow, because that stage bounds how soon
  // the next row may read a shared column.
  logic [LANES-1:0]                hd_s4;
  q_t                              q_s4;
  logic [LANES-1:0]                q_sign_s4;
  logic [LANES-1:0]                parity_q;
  logic [LANES-1:0][MSG_MAG_W-1:0] mag_s5_q;
  logic [LANES-1:0]                sign_s5_q;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      hd_s4[lane]     = post_s4_q[lane][POST_W-1];
      q_s4[lane]      = Q_W'($signed(post_s4_q[lane])) - Q_W'($signed(r_old_s4_q[lane]));
      q_sign_s4[lane] = q_s4[lane][Q_W-1];
    end
  end

  always_ff @(posedge clk_i) begin
    sign_s5_q <= q_sign_s4;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [Q_W-1:0] mag;
      mag = q_sign_s4[lane] ? -q_s4[lane] : q_s4[lane];
      mag_s5_q[lane] <= (mag > Q_W'(MAG_MAX)) ? MAG_MAX : mag[MSG_MAG_W-1:0];
    end
    if (rd_s4_q.valid && !rd_s4_q.readout) begin
      parity_q <= rd_s4_q.first ? hd_s4 : parity_q ^ hd_s4;
    end
  end

  // READOUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ro_valid_o <= 1'b0;
    end else begin
      ro_valid_o <= rd_s4_q.valid && rd_s4_q.readout;
    end
  end

  always_ff @(posedge clk_i) begin
    ro_col_o  <= rd_s4_q.col[4:0];
    ro_last_o <= rd_s4_q.last;
    ro_bits_o <= hd_s4;
  end

  // Q BUFFER
  logic [LANES-1:0][QBUF_W-1:0] qbuf_wr_data;
  logic [LANES-1:0][QBUF_W-1:0] qbuf_rd_data;
  logic                         qbuf_wr_en;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      qbuf_wr_data[lane] = {hd_s4[lane], q_s4[lane]};
    end
  end

  assign qbuf_wr_en   = rd_s4_q.valid && !rd_s4_q.readout && !rd_s4_q.check;
  assign sign_wr_en   = qbuf_wr_en;
  assign sign_wr_addr = SIGN_ADDR_W'({rd_s4_q.row, rd_s4_q.edge_idx});
  assign sign_wr_data = q_sign_s4;

  wz_ram_1r1w #(
      .WIDTH(LANES * QBUF_W),
      .DEPTH(QBUF_DEPTH)
  ) u_qbuf_ram (
      .clk_i    (clk_i),
      .rd_en_i  (wr_valid_i),
      .rd_addr_i(qbuf_addr(wr_bank_i, wr_edge_i)),
      .rd_data_o(qbuf_rd_data),
      .wr_en_i  (qbuf_wr_en),
      .wr_addr_i(qbuf_addr(rd_s4_q.bank, rd_s4_q.edge_idx)),
      .wr_data_i(qbuf_wr_data)
  );

  // CHECK-NODE UNIT
  logic             cnu_valid;
  logic [LANES-1:0] hd_old_s3;

  assign cnu_valid = rd_s5_q.valid && !rd_s5_q.readout && !rd_s5_q.check;

  wz_ldpc_cnu #(
      .LANES(LANES)
  ) u_cnu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .offset_i   (offset_i),
      .in_valid_i (cnu_valid),
      .in_first_i (rd_s5_q.first),
      .in_edge_i  (rd_s5_q.edge_idx),
      .in_sign_i  (sign_s5_q),
      .in_mag_i   (mag_s5_q),
      .acc_o      (acc),
      .fin_valid_i(rec_we),
      .fin_bank_i (rd_s6_q.bank),
      .wb_q_i     (qbuf_rd_data),
      .wb_bank_i  (wr_s2_q.bank),
      .wb_edge_i  (wr_s2_q.edge_idx),
      .p_new_o    (p_new_s3),
      .hd_old_o   (hd_old_s3)
  );

  // The write-back of a row may start as soon as its last Q is in the buffer,
  // because the finished record is only needed two stages into it.
  assign row_cnu_o = rd_s4_q.valid && rd_s4_q.last && !rd_s4_q.readout && !rd_s4_q.check;

  // ROW PARITY
  logic [GROUPS-1:0] parity_group_q;
  logic              parity_group_valid_q;

  always_ff @(posedge clk_i) begin
    parity_group_q <= group_or(parity_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_group_valid_q <= 1'b0;
      row_done_o           <= 1'b0;
      row_parity_o         <= 1'b0;
    end else begin
      parity_group_valid_q <= rd_s5_q.valid && rd_s5_q.last && !rd_s5_q.readout;
      row_done_o           <= rd_s6_q.valid && rd_s6_q.last && !rd_s6_q.readout;
      if (parity_group_valid_q) begin
        row_parity_o <= (parity_group_q != '0);
      end
    end
  end

  // WRITE-BACK PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_s1_q <= '0;
      wr_s2_q <= '0;
      wr_s3_q <= '0;
      wr_s4_q <= '0;
      wr_s5_q <= '0;
    end else begin
      wr_s1_q <= '{
          valid: wr_valid_i && !flush_i,
          col: wr_col_i,
          edge_idx: wr_edge_i,
          first: wr_first_i,
          last: wr_last_i,
          bank: wr_bank_i,
          snap: wr_snap_i
      };
      wr_s2_q <= wr_keep(wr_s1_q, flush_i);
      wr_s3_q <= wr_keep(wr_s2_q, flush_i);
      wr_s4_q <= wr_keep(wr_s3_q, flush_i);
      wr_s5_q <= wr_keep(wr_s4_q, flush_i);
    end
  end

  logic [ LANES-1:0] changed_s3;
  logic [GROUPS-1:0] changed_group_q;
  logic              changed_q;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      changed_s3[lane] = (p_new_s3[lane][POST_W-1] != hd_old_s3[lane]) && zc_mask[lane];
    end
  end

  always_ff @(posedge clk_i) begin
    changed_group_q <= group_or(changed_s3);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changed_q    <= 1'b0;
      wr_done_o    <= 1'b0;
      wr_changed_o <= 1'b0;
    end else begin
      if (wr_s4_q.valid) begin
        changed_q <= (wr_s4_q.first ? 1'b0 : changed_q) || (changed_group_q != '0);
      end
      wr_done_o <= wr_s5_q.valid && wr_s5_q.last;
      if (wr_s5_q.valid && wr_s5_q.last) begin
        wr_changed_o <= changed_q;
      end
    end
  end

  // POSTERIOR WRITE PORT
  // A restored lane holds -1 or 0, which keeps only its hard decision.
  post_t rs_post;
  logic  wb_post;  // write-back reaches the posterior

  assign wb_post = wr_s3_q.valid && !flush_i;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rs_post[lane] = {POST_W{rs_bits_i[lane]}};
    end
  end

  assign post_wr_en = ld_valid_q || wb_post || rs_valid_i;

  always_comb begin
    if (ld_valid_q) begin
      post_wr_addr = ld_col_q;
      post_wr_data = ld_post_q;
    end else if (wb_post) begin
      post_wr_addr = wr_s3_q.col;
      post_wr_data = p_new_s3;
    end else begin
      post_wr_addr = rs_col_i;
      post_wr_data = rs_post;
    end
  end

  // SNAPSHOT WRITE
  assign snap_valid_o = wb_post;
  assign snap_addr_o  = {wr_s3_q.snap, wr_s3_q.col};

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      snap_bits_o[lane] = p_new_s3[lane][POST_W-1];
    end
  end
  // The scoreboard is released as the write-back enters the pipeline, so the
  // earliest read of the column meets it in the forwarding path.
  assign wb_valid_o = wr_valid_i;
  assign wb_col_o   = wr_col_i;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ld_valid_q && wr_s3_q.valid))
  else $error("wz_ldpc_dp: load and write-back collide on the posterior write port");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_valid_i |->
                   !ld_valid_q && !wr_s3_q.valid && !rd_valid_i)
  else $error("wz_ldpc_dp: restore collides with a load, a write-back or a read");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(rec_we && rd_valid_i && !rd_readout_i && rd_row_i == rd_s6_q.row))
  else $error("wz_ldpc_dp: record of a row read while it is written");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i && !rd_readout_i |->
                   !(wr_valid_i && wr_col_i == rd_col_i) && !(wr_s1_q.valid && wr_s1_q.col == rd_col_i))
  else $error("wz_ldpc_dp: column read before its write-back can be forwarded");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_valid_i && !rd_readout_i && ld_valid_i))
  else $error("wz_ldpc_dp: row read during load");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i && !rd_readout_i |->
                   rd_edge_i < EDGE_W'(MAX_DEGREE) && rd_row_i < ROW_W'(MAX_ROWS))
  else $error("wz_ldpc_dp: edge or row out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |->
                   rd_shift_i < zc_i && rd_col_i < COL_W'(CW_COLS))
  else $error("wz_ldpc_dp: shift or column out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |->
                   wr_edge_i < EDGE_W'(MAX_DEGREE) && wr_col_i < COL_W'(CW_COLS))
  else $error("wz_ldpc_dp: write-back edge or column out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |->
                   zc_i != '0 && 32'(zc_i) <= LANES)
  else $error("wz_ldpc_dp: lifting size above the lane count");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_valid_i |->
                   ld_zc_i != '0 && 32'(ld_zc_i) <= LANES)
  else $error("wz_ldpc_dp: lifting size of the load above the lane count");
  // Commands stop one cycle into a flush, and the flush holds nothing of the
  // killed block past its first cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i && $past(
      flush_i
  ) |-> !wr_valid_i && !(rd_valid_i && !rd_readout_i) && !wr_s1_q.valid &&
      !(rd_s1_q.valid && !rd_s1_q.readout))
  else $error("wz_ldpc_dp: row read or write-back of a killed block");
`endif

endmodule
