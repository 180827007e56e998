// Harness of the deadline staging and scheduler together, with two cells, four slots and rings of four.
module wz_formal_jobq_flow
  import wz_pkg::*;
  import wz_jobq_pkg::*;
#(
    localparam int unsigned CELLS = 2,
    localparam int unsigned SLOTS = 4,
    localparam int unsigned RING_LOG2 = 2,
    localparam logic [RING_IDX_W-1:0] RING_START = 16'hfffe,  // ring indices after reset, near the wrap
    localparam wz_cfg_t CFG = '{
        lanes: MAX_LANES,
        engines: 2,
        job_slots: SLOTS,
        max_cb: MAX_CB,
        tag_w: TAG_W,
        sys_id_w: SYS_ID_W,
        harq_id_w: HARQ_ID_W,
        harq_stride: HARQ_STRIDE,
        uci_slots: 4,
        pol_list: 8,
        cells: CELLS
    },
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS),
    localparam int unsigned RING_SIZE = 2 ** RING_LOG2
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The properties sample the reset in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Software
    input logic [CELLS-1:0]                 running_i,
    input logic [CELLS-1:0]                 post_i,        // DESC_TAIL advances
    input logic [CELLS-1:0]                 consume_i,     // CMPL_TAIL advances
    input logic                             time_write_i,
    input logic [    TIME_W-1:0]            time_data_i,
    input logic                             tick_i,
    input logic [CELLS-1:0][3:0]            slack_i,       // low bits of SLACK
    input logic                             abort_valid_i,
    input logic [    CELL_W-1:0]            abort_cell_i,
    input logic [           1:0]            abort_low_i,

    // Descriptor reads and segmentation
    input logic                ar_ready_i,
    input logic                r_valid_i,
    input logic                r_err_i,
    input logic [  CELL_W-1:0] tag_cell_i,
    input logic [         1:0] tag_low_i,
    input logic                bad_qm_i,
    input logic                deadline_valid_i,
    input logic [  TIME_W-1:0] deadline_i,
    input logic                seg_req_ready_i,
    input logic                seg_rsp_valid_i,

    // Job table
    input logic [SLOTS-1:0] sw_abort_i,
    input logic             close_i,     // completion write of the oldest job starts
    input logic             done_i,      // and ends with OKAY

    // LLR source and ingress
    input logic llr_ready_i,
    input logic stream_first_i,
    input logic stream_last_i
);

  typedef logic [RING_IDX_W-1:0] ring_idx_t;
  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;

  // RESET
  logic rst_n;

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assign rst_n = rst_ni && init_q;
`else
  assign rst_n = rst_ni;
`endif

  // DUT
  wz_stage_t [CELLS-1:0] head;
  logic [CELLS-1:0] fetch;
  logic [CELLS-1:0][STAGE_PER_CELL:0] stage_count;
  logic move;
  logic [CELL_W-1:0] move_cell;
  logic move_abort;
  logic load_abort;
  ring_idx_t seq;
  logic [NUM_SLOTS-1:0] late_abort;
  logic [NUM_SLOTS-1:0] requested;
  logic [NUM_SLOTS-1:0] cancelled;
  logic [NUM_SLOTS-1:0] dl_abort;
  logic [NUM_SLOTS-1:0][CELL_W-1:0] slot_cell;
  logic [NUM_SLOTS-1:0][RING_IDX_W-1:0] slot_ring_idx;
  axi_sys_req_t axi_req;
  axi_sys_rsp_t axi_rsp;
  wz_seg_req_t seg_req;
  logic seg_req_valid;
  wz_seg_rsp_t seg_rsp;
  logic seg_rsp_valid;
  logic seg_rsp_ready;
  llr_cmd_req_t llr_req;
  llr_cmd_rsp_t llr_rsp;
  wz_ing_stream_t stream;
  logic stream_valid;
  logic [NUM_SLOTS-1:0] busy_q;
  logic [NUM_SLOTS-1:0] abort_q;
  logic [NUM_SLOTS-1:0] closing_q;
  logic [NUM_SLOTS-1:0] sw_abort;
  wz_slot_tags_t table_tags_q;
  wz_slot_tags_t slot_tags;
  logic done;
  slot_idx_t oldest_q;
  logic [TIME_W-1:0] time_q;
  ring_idx_t [CELLS-1:0] desc_head_q;
  ring_idx_t [CELLS-1:0] desc_tail_q;
  ring_idx_t [CELLS-1:0] cmpl_head_q;
  ring_idx_t [CELLS-1:0] cmpl_tail_q;
  ring_idx_t [CELLS-1:0] ring_mask;
  addr_t [CELLS-1:0] desc_base;
  logic stage_abort_found;
  logic stage_reject;
  logic stage_desc_err;

  logic [CELLS-1:0][SLACK_W-1:0] slack;
  logic [TAG_W-1:0] abort_tag;

  always_comb begin
    for (int unsigned k = 0; k < CELLS; k++) begin
      ring_mask[k] = ring_idx_t'(RING_SIZE - 1);
      desc_base[k] = addr_t'(k) << 12;
      slack[k] = SLACK_W'(slack_i[k]);
    end
  end

  assign abort_tag = {abort_cell_i, (TAG_W - CELL_W - 2)'(0), abort_low_i};

  /* verilator lint_off PINCONNECTEMPTY */
  wz_jobq_stage #(
      .CFG(CFG)
  ) u_stage (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .deadline_i       (1'b1),
      .running_i        (running_i),
      .desc_base_i      (desc_base),
      .ring_mask_i      (ring_mask),
      .desc_head_i      (desc_head_q),
      .desc_tail_i      (desc_tail_q),
      .cmpl_tail_i      (cmpl_tail_q),
      .fetch_o          (fetch),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp),
      .seg_req_o        (seg_req),
      .seg_req_valid_o  (seg_req_valid),
      .seg_req_ready_i  (seg_req_ready_i),
      .seg_rsp_i        (seg_rsp),
      .seg_rsp_valid_i  (seg_rsp_valid),
      .seg_rsp_ready_o  (seg_rsp_ready),
      .time_i           (time_q),
      .slack_i          (slack),
      .table_tag_valid_i(busy_q),
      .table_tags_i     (table_tags_q),
      .abort_valid_i    (abort_valid_i),
      .abort_tag_i      (abort_tag),
      .abort_found_o    (stage_abort_found),
      .head_o           (head),
      .move_i           (move),
      .move_cell_i      (move_cell),
      .count_o          (stage_count),
      .move_abort_o     (move_abort),
      .reject_o         (stage_reject),
      .desc_err_o       (stage_desc_err)
  );

  wz_jobq_sched #(
      .CFG  (CFG),
      .SLOTS(SLOTS)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .deadline_i     (1'b1),
      .time_i         (time_q),
      .inorder_fetch_i(1'b0),
      .inorder_ring_idx_i('0),
      .seq_o          (seq),
      .head_i         (head),
      .move_abort_i   (move_abort),
      .move_o         (move),
      .move_cell_o    (move_cell),
      .load_abort_o   (load_abort),
      .busy_i         (busy_q),
      .abort_i        (abort_q),
      .closing_i      (closing_q),
      .sw_abort_i     (sw_abort),
      .tags_i         (slot_tags),
      .done_valid_i   (done),
      .done_slot_i    (SLOT_W'(oldest_q)),
      .late_abort_o   (late_abort),
      .requested_o    (requested),
      .cancelled_o    (cancelled),
      .dl_abort_o     (dl_abort),
      .cell_id_o      (slot_cell),
      .ring_idx_o     (slot_ring_idx),
      .stream_i       (stream),
      .stream_valid_i (stream_valid),
      .llr_req_o      (llr_req),
      .llr_rsp_i      (llr_rsp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RINGS
  // Software posts at most a ring of descriptors ahead of DESC_HEAD and frees completion
  // entries only after they are written.
  logic [CELLS-1:0] cell_done;

  always_comb begin
    for (int unsigned k = 0; k < CELLS; k++) begin
      cell_done[k] = done && slot_cell[oldest_q] == CELL_W'(k);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      desc_head_q <= '{default: RING_START};
      desc_tail_q <= '{default: RING_START};
      cmpl_head_q <= '{default: RING_START};
      cmpl_tail_q <= '{default: RING_START};
    end else begin
      for (int unsigned k = 0; k < CELLS; k++) begin
        if (fetch[k]) desc_head_q[k] <= desc_head_q[k] + 1'b1;
        if (post_i[k] && (desc_tail_q[k] - desc_head_q[k]) < ring_idx_t'(RING_SIZE)) begin
          desc_tail_q[k] <= desc_tail_q[k] + 1'b1;
        end
        if (cell_done[k]) cmpl_head_q[k] <= cmpl_head_q[k] + 1'b1;
        if (consume_i[k] && cmpl_tail_q[k] != cmpl_head_q[k]) begin
          cmpl_tail_q[k] <= cmpl_tail_q[k] + 1'b1;
        end
      end
    end
  end

  // TIME
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      time_q <= '0;
    end else if (time_write_i) begin
      time_q <= time_data_i;
    end else begin
      time_q <= time_q + TIME_W'(tick_i);
    end
  end

  // DESCRIPTOR READS
  // Every descriptor is one valid single-block job except for its tag, its deadline and an
  // optional bad QM. The segmentation answer is fixed to match it, which keeps the
  // validation datapath constant. Rejects still come from QM, BAD_CELL, DUP_TAG and
  // BAD_DEADLINE, descriptor errors from the read response.
  localparam logic [31:0] JOB_TBS = 32'd4096;
  localparam logic [31:0] JOB_G = 32'd8000;
  localparam logic [ZC_W-1:0] JOB_ZC = ZC_W'(208);

  logic r_open_q;
  logic [1:0] r_beat_q;
  logic [SYS_DATA_W-1:0] r_data;

  always_comb begin
    r_data = '0;
    unique case (r_beat_q)
      2'd0: begin
        r_data[15:0] = {tag_cell_i, (TAG_W - CELL_W - 2)'(0), tag_low_i};
        r_data[27:24] = bad_qm_i ? 4'd3 : 4'd2;
        r_data[30:28] = 3'd1;
        r_data[32+:ZC_W] = JOB_ZC;
        r_data[48+:ITER_W] = ITER_W'(8);
        r_data[95:64] = JOB_TBS;
        r_data[127:96] = JOB_G;
      end
      2'd1: begin
        r_data[95] = deadline_valid_i;
        r_data[127:96] = deadline_i;
      end
      default: ;
    endcase
  end

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready_i;
    axi_rsp.r_valid  = r_open_q && r_valid_i;
    axi_rsp.r.id     = SYS_ID_JOBQ;
    axi_rsp.r.data   = r_data;
    axi_rsp.r.resp   = r_err_i ? RESP_SLVERR : RESP_OKAY;
    axi_rsp.r.last   = r_beat_q == 2'd3;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      r_open_q <= 1'b0;
      r_beat_q <= '0;
    end else if (axi_req.ar_valid && ar_ready_i) begin
      r_open_q <= 1'b1;
      r_beat_q <= '0;
    end else if (axi_rsp.r_valid && axi_req.r_ready) begin
      r_beat_q <= r_beat_q + 1'b1;
      if (axi_rsp.r.last) r_open_q <= 1'b0;
    end
  end

  // SEGMENTATION
  logic seg_open_q;

  always_comb begin
    seg_rsp = '0;
    seg_rsp.slot = seg_req.slot;
    seg_rsp.seg_ok = 1'b1;
    seg_rsp.c = (CB_W + 2)'(1);
    seg_rsp.zc = JOB_ZC;
    seg_rsp.e0 = E_W'(JOB_G);
    seg_rsp.e1 = E_W'(JOB_G);
    seg_rsp.n_e0 = CB_W'(1);
    seg_rsp.seg_align_ok = 1'b1;
  end

  assign seg_rsp_valid = seg_open_q && seg_rsp_valid_i;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      seg_open_q <= 1'b0;
    end else if (seg_req_valid && seg_req_ready_i) begin
      seg_open_q <= 1'b1;
    end else if (seg_rsp_valid && seg_rsp_ready) begin
      seg_open_q <= 1'b0;
    end
  end

  `include "wz_formal_jobq_check.svh"

  // COVERS
  // The proof runs to depth 26 and means little unless a cell fills a second slot while a
  // later job of it is staged. Both covers are reached by step 21.
  cover property (@(posedge clk_i) disable iff (!rst_n) move_q && stage_count[entry_cell] != '0);
  cover property (@(posedge clk_i) disable iff (!rst_n) move_q && entered_q[entry_cell]);

endmodule
