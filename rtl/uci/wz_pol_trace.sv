// Survivor history, choice of the output path and the traceback of its bits into output words.
module wz_pol_trace
  import wz_uci_pkg::*;
  import wz_pol_dec_pkg::*;
#(
    parameter  int unsigned PATHS  = 8,
    localparam int unsigned PATH_W = (PATHS > 1) ? $clog2(PATHS) : 1,
    localparam int unsigned CANDS  = 2 * PATHS,
    localparam int unsigned CAND_W = $clog2(CANDS)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               init_i,         // start of a block
    input  logic [  POL_K_W-1:0]               k_i,
    input  logic                               crc11_i,
    // survivors of each information bit
    input  logic                               info_valid_i,
    input  logic [    PATHS-1:0][  PATH_W-1:0] info_parent_i,
    input  logic [    PATHS-1:0]               info_u_i,
    input  logic                               decode_done_i,  // last leaf decided
    // final ranking, slot r holding candidate 2p of the path of rank r
    input  logic                               rank_valid_i,
    input  logic [    PATHS-1:0]               rank_keep_i,
    input  logic [    PATHS-1:0][  CAND_W-1:0] rank_cand_i,
    input  logic [    PATHS-1:0]               crc_ok_i,
    input  logic [    PATHS-1:0][POL_PM_W-1:0] metric_i,
    input  logic [ POL_PM_W-1:0]               offset_i,
    // decided bits of the chosen path, c_(32w) in bit 0 of word w
    output logic                               out_valid_o,
    input  logic                               out_ready_i,
    output logic [POL_OUT_W-1:0]               out_bits_o,
    output logic [          5:0]               out_count_o,
    output logic                               out_last_o,
    output logic                               crc_ok_o,
    output logic [ POL_PM_W-1:0]               metric_o,
    output logic                               done_o          // last word taken
);

  localparam int unsigned LANES = 4;  // information bits per history row
  localparam int unsigned ENTRY_W = PATH_W + 1;
  localparam int unsigned ROW_W = LANES * PATHS * ENTRY_W;
  localparam int unsigned ROWS = POL_N_MAX / LANES;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS);
  localparam int unsigned WORDS = POL_N_MAX / POL_OUT_W;
  localparam int unsigned WORD_IDX_W = $clog2(WORDS);
  localparam int unsigned WORD_SHIFT = $clog2(POL_OUT_W / LANES);  // history rows per word
  localparam int unsigned INFO_W = POL_K_W + 1;

  typedef struct packed {
    logic              u;
    logic [PATH_W-1:0] parent;
  } entry_t;

  typedef entry_t [PATHS-1:0] step_t;
  typedef step_t [LANES-1:0] row_t;

  typedef struct packed {
    logic [POL_OUT_W-1:0] bits;
    logic [5:0]           count;
    logic                 last;
  } word_t;

  typedef enum logic [1:0] {
    T_IDLE,
    T_READ,  // history rows from the last back to the first
    T_WAIT,
    T_OUT    // output words from the first
  } trace_state_e;

  // HISTORY
  // Each information bit records every slot's parent and bit; four bits make
  // a row, and the last partial row is written one cycle after the last leaf.
  logic  [   INFO_W-1:0] info_q;
  step_t [    LANES-2:0] acc_q;
  step_t                 step;
  logic                  hist_wr;
  logic  [ROW_IDX_W-1:0] hist_wr_addr;
  row_t                  hist_wr_data;
  logic                  flush_q;

  always_comb begin
    for (int unsigned p = 0; p < PATHS; p++) begin
      step[p].u      = info_u_i[p];
      step[p].parent = info_parent_i[p];
    end
    hist_wr = 1'b0;
    hist_wr_addr = ROW_IDX_W'(info_q >> 2);
    hist_wr_data = {step, acc_q};
    if (info_valid_i && info_q[1:0] == 2'd3) begin
      hist_wr = 1'b1;
    end else if (flush_q && info_q[1:0] != 2'd0) begin
      hist_wr = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q  <= '0;
      flush_q <= 1'b0;
    end else begin
      flush_q <= decode_done_i;
      if (init_i) begin
        info_q <= '0;
      end else if (info_valid_i) begin
        info_q <= info_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (info_valid_i && info_q[1:0] != 2'd3) begin
      acc_q[info_q[1:0]] <= step;
    end
  end

  // CHOICE
  // With CRC11 the first path in rank order whose CRC holds, else rank 0;
  // with CRC6 rank 0 alone.
  logic [PATH_W-1:0] chosen;
  logic [PATH_W-1:0] best;

  always_comb begin
    best   = rank_cand_i[0][CAND_W-1:1];
    chosen = best;
    if (crc11_i) begin
      for (int r = PATHS - 1; r >= 0; r--) begin
        if (rank_keep_i[r] && crc_ok_i[rank_cand_i[r][CAND_W-1:1]]) begin
          chosen = rank_cand_i[r][CAND_W-1:1];
        end
      end
    end
  end

  // TRACEBACK
  trace_state_e                 state_q;
  logic         [ROW_IDX_W-1:0] rd_row_q;
  logic         [ROW_IDX_W-1:0] last_row;
  logic                         hist_rd;
  row_t                         hist_rd_data;
  logic                         proc_q;  // history row arriving
  logic         [ROW_IDX_W-1:0] proc_row_q;
  logic         [   PATH_W-1:0] slot_q;
  logic         [POL_OUT_W-1:0] word_q;
  logic         [   PATH_W-1:0] slot_next;
  logic         [    LANES-1:0] row_bits;
  logic         [POL_OUT_W-1:0] word_next;
  logic                         word_wr;

  assign last_row = ROW_IDX_W'((k_i - 1'b1) >> 2);
  assign hist_rd  = (state_q == T_READ);

  wz_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_history (
      .clk_i    (clk_i),
      .rd_en_i  (hist_rd),
      .rd_addr_i(rd_row_q),
      .rd_data_o(hist_rd_data),
      .wr_en_i  (hist_wr),
      .wr_addr_i(hist_wr_addr),
      .wr_data_i(hist_wr_data)
  );

  // Lanes past the last information bit are skipped and read as zero.
  always_comb begin
    slot_next = slot_q;
    row_bits  = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if ((32'(proc_row_q) * LANES + 32'(lane)) < 32'(k_i)) begin
        row_bits[lane] = hist_rd_data[lane][slot_next].u;
        slot_next      = hist_rd_data[lane][slot_next].parent;
      end
    end
    word_next = word_q;
    word_next[proc_row_q[WORD_SHIFT-1:0]*LANES+:LANES] = row_bits;
    word_wr = proc_q && proc_row_q[WORD_SHIFT-1:0] == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proc_q     <= 1'b0;
      proc_row_q <= '0;
      slot_q     <= '0;
      word_q     <= '0;
    end else begin
      proc_q     <= hist_rd;
      proc_row_q <= rd_row_q;
      if (rank_valid_i) begin
        slot_q <= chosen;
        word_q <= '0;
      end else if (proc_q) begin
        slot_q <= slot_next;
        word_q <= word_wr ? '0 : word_next;
      end
    end
  end

  // OUTPUT WORDS
  // Words leave from the first, through a two-entry queue that the word
  // buffer reads only when an entry is sure to be free.
  logic  [WORD_IDX_W-1:0] out_rd_q;
  logic  [WORD_IDX_W-1:0] last_word;
  logic                   out_rd;
  logic                   out_rd_q1;
  logic  [WORD_IDX_W-1:0] out_rd_word_q1;
  logic  [ POL_OUT_W-1:0] out_rd_data;
  word_t                  fifo_in;
  word_t                  fifo_out;
  logic                   fifo_ready;
  logic  [           1:0] fifo_count;
  logic                   out_pop;

  assign last_word = WORD_IDX_W'((k_i - 1'b1) >> 5);
  assign out_rd = (state_q == T_OUT) && (32'(fifo_count) + 32'(out_rd_q1) < 2);

  wz_ram_1r1w #(
      .WIDTH(POL_OUT_W),
      .DEPTH(WORDS)
  ) u_words (
      .clk_i    (clk_i),
      .rd_en_i  (out_rd),
      .rd_addr_i(out_rd_q),
      .rd_data_o(out_rd_data),
      .wr_en_i  (word_wr),
      .wr_addr_i(WORD_IDX_W'(proc_row_q >> WORD_SHIFT)),
      .wr_data_i(word_next)
  );

  always_comb begin
    fifo_in.bits  = out_rd_data;
    fifo_in.last  = (out_rd_word_q1 == last_word);
    fifo_in.count = fifo_in.last ? 6'(32'(k_i) - 32'(last_word) * POL_OUT_W) : 6'(POL_OUT_W);
  end

  wz_fifo #(
      .data_t(word_t),
      .DEPTH (2)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (fifo_in),
      .in_valid_i (out_rd_q1),
      .in_ready_o (fifo_ready),
      .out_data_o (fifo_out),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .count_o    (fifo_count)
  );

  assign out_bits_o = fifo_out.bits;
  assign out_count_o = fifo_out.count;
  assign out_last_o = fifo_out.last;
  assign out_pop = out_valid_o && out_ready_i;
  assign done_o = out_pop && fifo_out.last;

  // SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= T_IDLE;
      rd_row_q       <= '0;
      out_rd_q       <= '0;
      out_rd_q1      <= 1'b0;
      out_rd_word_q1 <= '0;
      crc_ok_o       <= 1'b0;
      metric_o       <= '0;
    end else begin
      out_rd_q1      <= out_rd;
      out_rd_word_q1 <= out_rd_q;
      case (state_q)
        T_IDLE: begin
          if (rank_valid_i) begin
            state_q  <= T_READ;
            rd_row_q <= last_row;
            crc_ok_o <= crc_ok_i[chosen];
            metric_o <= pol_metric_sum(offset_i, metric_i[best]);
          end
        end
        T_READ: begin
          if (rd_row_q == '0) begin
            state_q <= T_WAIT;
          end else begin
            rd_row_q <= rd_row_q - 1'b1;
          end
        end
        T_WAIT: begin
          if (word_wr) begin
            state_q  <= T_OUT;
            out_rd_q <= '0;
          end
        end
        T_OUT: begin
          if (out_rd) begin
            out_rd_q <= out_rd_q + 1'b1;
            if (out_rd_q == last_word) begin
              state_q <= T_IDLE;
            end
          end
        end
        default: begin
          state_q <= T_IDLE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_rd_q1 |-> fifo_ready)
  else $error("wz_pol_trace: output queue overrun");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      fifo_out
  ))
  else $error("wz_pol_trace: output word dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rank_valid_i |-> state_q == T_IDLE &&
                   rank_keep_i[0] && !out_valid_o)
  else $error("wz_pol_trace: ranking while the last block is still out");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rank_valid_i |-> 32'(info_q) == 32'(k_i))
  else $error("wz_pol_trace: information bits decided differ from K");
  assert property (@(posedge clk_i) disable iff (!rst_ni) info_valid_i |-> 32'(info_q) < 32'(k_i))
  else $error("wz_pol_trace: more information bits than K");
  assert property (@(posedge clk_i) disable iff (!rst_ni) hist_wr && flush_q |-> !info_valid_i)
  else $error("wz_pol_trace: history flush beside an information bit");
`endif

endmodule
