// Downlink LDPC encoder with two codeword buffers shared with rate matching.
module wz_enc
  import wz_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    localparam int unsigned LANES = CFG.lanes
) (
    input  logic                           clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  wz_dl_sys_t                     sys_i,
    input  logic                           sys_valid_i,
    output logic                           sys_ready_o,
    output logic           [DL_SLOT_W-1:0] ctx_slot_o,
    input  wz_dl_enc_ctx_t                 ctx_i,
    output wz_dl_cw_t                      cw_o,
    output logic                           cw_valid_o,
    input  logic                           cw_ready_i,
    input  logic                           cw_rd_valid_i,
    input  logic                           cw_rd_buf_i,
    input  logic           [    COL_W-1:0] cw_rd_col_i,
    output logic           [MAX_LANES-1:0] cw_rd_data_o,
    input  logic                           cw_free_valid_i,
    input  logic                           cw_free_buf_i
);

  localparam int unsigned BUF_ADDR_W = $clog2(CW_COLS);

  typedef enum logic [2:0] {
    E_PICK,
    E_FILL,
    E_SETUP,
    E_ENC,
    E_OUT
  } enc_state_e;

  enc_state_e                     state_q;
  logic                           cur_q;  // buffer being filled and encoded
  logic           [  CW_BUFS-1:0] rm_owned_q;
  logic           [DL_SLOT_W-1:0] slot_q;
  wz_dl_blk_tag_t                 tag_q;
  wz_dl_cw_t                      cw_q;
  logic                           cw_valid_q;
  logic                           sys_take;
  logic                           cw_take;
  logic                           par_start;
  logic                           par_done;

  assign sys_ready_o = (state_q == E_FILL) && !cw_valid_q;
  assign sys_take    = sys_valid_i && sys_ready_o;
  assign cw_take     = cw_valid_q && cw_ready_i;
  assign ctx_slot_o  = slot_q;
  assign par_start   = (state_q == E_SETUP);

  // BUFFER OWNERSHIP AND BLOCK FLOW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= E_PICK;
      cur_q      <= 1'b0;
      rm_owned_q <= '0;
      slot_q     <= '0;
      tag_q      <= '0;
      cw_q       <= '0;
      cw_valid_q <= 1'b0;
    end else begin
      if (cw_free_valid_i) begin
        rm_owned_q[cw_free_buf_i] <= 1'b0;
      end
      if (cw_take) begin
        cw_valid_q <= 1'b0;
        if (!cw_q.end_marker) begin
          rm_owned_q[cw_q.buf_idx] <= 1'b1;
        end
      end

      case (state_q)
        E_PICK: begin
          if (!rm_owned_q[!cur_q]) begin
            cur_q   <= !cur_q;
            state_q <= E_FILL;
          end else if (!rm_owned_q[cur_q]) begin
            state_q <= E_FILL;
          end
        end
        E_FILL: begin
          if (sys_take) begin
            if (sys_i.end_marker) begin
              cw_q       <= '{tag: sys_i.tag, end_marker: 1'b1, cause: sys_i.cause, buf_idx: cur_q};
              cw_valid_q <= 1'b1;
              state_q    <= E_OUT;
            end else begin
              if (sys_i.col == '0) begin
                slot_q <= sys_i.tag.slot;
              end
              if (sys_i.last_col && sys_i.ok) begin
                tag_q   <= sys_i.tag;
                state_q <= E_SETUP;
              end
            end
          end
        end
        E_SETUP: state_q <= E_ENC;
        E_ENC: begin
          if (par_done) begin
            cw_q       <= '{tag: tag_q, end_marker: 1'b0, cause: DL_END_NONE, buf_idx: cur_q};
            cw_valid_q <= 1'b1;
            state_q    <= E_OUT;
          end
        end
        E_OUT: begin
          if (cw_take) begin
            state_q <= cw_q.end_marker ? E_FILL : E_PICK;
          end
        end
        default: state_q <= E_PICK;
      endcase
    end
  end

  assign cw_o       = cw_q;
  assign cw_valid_o = cw_valid_q;

  // PARITY
  logic             par_rd_en;
  logic [COL_W-1:0] par_rd_col;
  logic [LANES-1:0] par_rd_data;
  logic             par_wr_en;
  logic [COL_W-1:0] par_wr_col;
  logic [LANES-1:0] par_wr_data;
  logic [  E_W-1:0] blk_e;

  assign blk_e = (tag_q.blk >= ctx_i.n_e0) ? ctx_i.e1 : ctx_i.e0;

  wz_enc_par #(
      .LANES(LANES)
  ) u_par (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (par_start),
      .bg2_i    (ctx_i.bg2),
      .zc_i     (ctx_i.zc),
      .ils_i    (ctx_i.ils),
      .kp_i     (ctx_i.kp),
      .k_i      (ctx_i.k),
      .ncb_i    (ctx_i.ncb),
      .k0_i     (ctx_i.k0),
      .e_i      (blk_e),
      /* verilator lint_off PINCONNECTEMPTY */
      .busy_o   (),
      .done_o   (par_done),
      .rows_o   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .rd_en_o  (par_rd_en),
      .rd_col_o (par_rd_col),
      .rd_data_i(par_rd_data),
      .wr_en_o  (par_wr_en),
      .wr_col_o (par_wr_col),
      .wr_data_o(par_wr_data)
  );

  // CODEWORD BUFFERS
  // The read port of a buffer belongs to wz_rm while it owns the buffer and
  // to the parity sequencer otherwise.
  logic [   CW_BUFS-1:0]                 buf_rd_en;
  logic [   CW_BUFS-1:0][BUF_ADDR_W-1:0] buf_rd_addr;
  logic [   CW_BUFS-1:0][     LANES-1:0] buf_rd_data;
  logic [   CW_BUFS-1:0]                 buf_wr_en;
  logic [BUF_ADDR_W-1:0]                 wr_addr;
  logic [     LANES-1:0]                 wr_data;
  logic                                  fill_wr;

  assign fill_wr = sys_take && !sys_i.end_marker;
  assign wr_addr = fill_wr ? BUF_ADDR_W'(sys_i.col) : BUF_ADDR_W'(par_wr_col);
  assign wr_data = fill_wr ? sys_i.bits[LANES-1:0] : par_wr_data;

  for (genvar b = 0; b < CW_BUFS; b++) begin : g_buf
    always_comb begin
      if (rm_owned_q[b]) begin
        buf_rd_en[b]   = cw_rd_valid_i && (cw_rd_buf_i == 1'(b));
        buf_rd_addr[b] = BUF_ADDR_W'(cw_rd_col_i);
      end else begin
        buf_rd_en[b]   = par_rd_en && (cur_q == 1'(b));
        buf_rd_addr[b] = BUF_ADDR_W'(par_rd_col);
      end
    end

    assign buf_wr_en[b] = (fill_wr || par_wr_en) && (cur_q == 1'(b));

    wz_ram_1r1w #(
        .WIDTH(LANES),
        .DEPTH(CW_COLS)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (buf_rd_en[b]),
        .rd_addr_i(buf_rd_addr[b]),
        .rd_data_o(buf_rd_data[b]),
        .wr_en_i  (buf_wr_en[b]),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data)
    );
  end

  assign par_rd_data = buf_rd_data[cur_q];

  // RATE-MATCHING READ PORT
  logic rm_buf_q;

  always_ff @(posedge clk_i) begin
    rm_buf_q     <= cw_rd_buf_i;
    cw_rd_data_o <= MAX_LANES'(buf_rd_data[rm_buf_q]);
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar b = 0; b < CW_BUFS; b++) begin : g_buf_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) buf_wr_en[b] |-> !rm_owned_q[b])
    else $error("wz_enc: write to a codeword buffer owned by rate matching");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) cw_rd_valid_i |-> rm_owned_q[cw_rd_buf_i])
  else $error("wz_enc: rate matching reads a buffer it does not own");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cw_rd_valid_i |->
                   cw_rd_col_i < COL_W'(CW_COLS))
  else $error("wz_enc: codeword read column out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cw_free_valid_i |-> rm_owned_q[cw_free_buf_i])
  else $error("wz_enc: free of a buffer rate matching does not own");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fill_wr && par_wr_en))
  else $error("wz_enc: systematic and parity writes together");
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_valid_i && !sys_ready_o |=>
                   sys_valid_i && $stable(
      sys_i
  ))
  else $error("wz_enc: systematic column changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cw_valid_o && !cw_ready_i |=>
                   cw_valid_o && $stable(
      cw_o
  ))
  else $error("wz_enc: codeword changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_wr |-> sys_i.col < 5'(BG1_SYS_COLS))
  else $error("wz_enc: systematic column out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == E_SETUP |->
                   ctx_i.zc != '0 && 32'(ctx_i.zc) <= LANES)
  else $error("wz_enc: lifting size out of range");
`endif

endmodule
