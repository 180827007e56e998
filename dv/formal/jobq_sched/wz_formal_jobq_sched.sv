// Harness of the deadline scheduler over abstract staged heads, with two cells and four slots.
module wz_formal_jobq_sched
  import wz_pkg::*;
  import wz_jobq_pkg::*;
#(
    localparam int unsigned CELLS = 2,
    localparam int unsigned SLOTS = 4,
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
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The properties sample the reset in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Staging
    input logic [CELLS-1:0]                 push_i,        // a job of the cell is fetched
    input logic                             push_reject_i,
    input logic                             push_desc_err_i,
    input logic                             push_dl_valid_i,
    input logic [           3:0]            push_key_i,    // key minus TIME, signed
    input logic [CELLS-1:0][STAGE_PER_CELL-1:0] validate_i,
    input logic [CELLS-1:0][STAGE_PER_CELL-1:0] late_i,
    input logic [CELLS-1:0][STAGE_PER_CELL-1:0] staged_abort_i,
    input logic                             move_abort_i,

    // TIME
    input logic              time_write_i,
    input logic [TIME_W-1:0] time_data_i,
    input logic              tick_i,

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

  /* verilator lint_off PINCONNECTEMPTY */
  wz_jobq_sched #(
      .CFG  (CFG),
      .SLOTS(SLOTS)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .deadline_i        (1'b1),
      .time_i            (time_q),
      .inorder_fetch_i   (1'b0),
      .inorder_ring_idx_i('0),
      .seq_o             (seq),
      .head_i            (head),
      .move_abort_i      (move_abort),
      .move_o            (move),
      .move_cell_o       (move_cell),
      .load_abort_o      (load_abort),
      .busy_i            (busy_q),
      .abort_i           (abort_q),
      .closing_i         (closing_q),
      .sw_abort_i        (sw_abort),
      .tags_i            (slot_tags),
      .done_valid_i      (done),
      .done_slot_i       (SLOT_W'(oldest_q)),
      .late_abort_o      (late_abort),
      .requested_o       (requested),
      .cancelled_o       (cancelled),
      .dl_abort_o        (dl_abort),
      .cell_id_o         (slot_cell),
      .ring_idx_o        (slot_ring_idx),
      .stream_i          (stream),
      .stream_valid_i    (stream_valid),
      .llr_req_o         (llr_req),
      .llr_rsp_i         (llr_rsp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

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

  // STAGING
  // Each cell holds its staged jobs in ring order and shows the oldest as its head. Flags
  // only rise while a job is staged, and a job leaves only by a move of its cell.
  typedef struct packed {
    logic              ready;
    logic              late;
    logic              aborted;
    status_e           status;
    logic              deadline_valid;
    logic [TIME_W-1:0] key;
  } staged_t;

  staged_t [CELLS-1:0][STAGE_PER_CELL-1:0] staged_q;
  logic [CELLS-1:0][STAGE_PER_CELL:0] count_q;
  ring_idx_t [CELLS-1:0] head_idx_q;
  staged_t pushed;
  logic [CELLS-1:0] pop;

  assign move_abort = move_abort_i && staged_q[move_cell][0].ready;
  assign stage_count = count_q;

  always_comb begin
    pushed = '0;
    pushed.status = push_desc_err_i ? ST_DESC_ERR : push_reject_i ? ST_BAD_QM : ST_OK;
    pushed.deadline_valid = push_dl_valid_i && !push_desc_err_i;
    pushed.key = time_q + {{(TIME_W - 4) {push_key_i[3]}}, push_key_i};
    for (int unsigned k = 0; k < CELLS; k++) begin
      fetch[k] = push_i[k] && count_q[k] != (STAGE_PER_CELL + 1)'(STAGE_PER_CELL);
      pop[k] = move && move_cell == CELL_W'(k);
      head[k] = '0;
      head[k].busy = count_q[k] != '0;
      head[k].stored = count_q[k] != '0;
      head[k].desc_err = staged_q[k][0].status == ST_DESC_ERR;
      head[k].ready = count_q[k] != '0 && staged_q[k][0].ready;
      head[k].late = staged_q[k][0].late;
      head[k].aborted = staged_q[k][0].aborted;
      head[k].cell_id = CELL_W'(k);
      head[k].ring_idx = head_idx_q[k];
      head[k].status = staged_q[k][0].status;
      head[k].key = staged_q[k][0].key;
      head[k].desc.deadline_valid = staged_q[k][0].deadline_valid;
      head[k].desc.deadline = staged_q[k][0].key;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      staged_q   <= '0;
      count_q    <= '0;
      head_idx_q <= '{default: RING_START};
    end else begin
      for (int unsigned k = 0; k < CELLS; k++) begin
        for (int unsigned i = 0; i < STAGE_PER_CELL; i++) begin
          if (32'(count_q[k]) > i) begin
            if (validate_i[k][i]) staged_q[k][i].ready <= 1'b1;
            if (late_i[k][i] && staged_q[k][i].deadline_valid) staged_q[k][i].late <= 1'b1;
            if (staged_abort_i[k][i] && staged_q[k][i].status != ST_DESC_ERR) begin
              staged_q[k][i].aborted <= 1'b1;
            end
          end
        end
        if (pop[k]) begin
          for (int unsigned i = 0; i + 1 < STAGE_PER_CELL; i++) staged_q[k][i] <= staged_q[k][i+1];
          staged_q[k][STAGE_PER_CELL-1] <= '0;
          head_idx_q[k] <= head_idx_q[k] + 1'b1;
        end
        if (fetch[k]) begin
          staged_q[k][count_q[k]-(STAGE_PER_CELL+1)'(pop[k])] <= pushed;
        end
        count_q[k] <= count_q[k] + (STAGE_PER_CELL + 1)'(fetch[k]) -
            (STAGE_PER_CELL + 1)'(pop[k]);
      end
    end
  end

  `include "wz_formal_jobq_check.svh"

  // COVERS
  // The proof runs to depth 25 and means little unless a cell's ring index wraps between
  // two slot entries, both cells take slots, a request waits while a head that needs a
  // stream is ready, a head without a stream moves past a waiting request, and a second
  // request leaves once a stream has begun. Every cover is reached by step 13.
  logic head_wants_stream;

  always_comb begin
    head_wants_stream = 1'b0;
    for (int unsigned k = 0; k < CELLS; k++) begin
      if (head[k].ready && head[k].status == ST_OK && !head[k].late && !head[k].aborted) begin
        head_wants_stream = 1'b1;
      end
    end
  end

  cover property (@(posedge clk_i) disable iff (!rst_n)
                  move_q && entered_q[entry_cell] && entry_idx == '0);
  cover property (@(posedge clk_i) disable iff (!rst_n) move_q && entered_q == '1);
  cover property (@(posedge clk_i) disable iff (!rst_n) waiting_count == 3'd1 && head_wants_stream);
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  move_q && !requested[move_slot_q] && waiting_count == 3'd1);
  cover property (@(posedge clk_i) disable iff (!rst_n) request_fire && begun_q != '0);

endmodule
