// HARQ write-back W path, from buffer reads to W beats with their line CRC.
module wz_harq_wb_beats
  import wz_pkg::*;
  import wz_harq_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  line_t                          line_i,
    input  logic                           line_valid_i,
    output logic                           lineq_ready_o,
    input  wcmd_t                          wcmd_i,
    input  logic                           wcmd_valid_i,
    output logic                           wcmd_ready_o,
    input  logic         [HARQ_DATA_W-1:0] hdr_beat_i,
    input  logic                           hdr_beat_valid_i,
    output logic         [  HDR_CNT_W-1:0] hdr_beat_count_o,
    output logic                           wb_rd_valid_o,
    output wz_sb_gaddr_t                   wb_rd_addr_o,
    input  logic                           wb_rd_ready_i,
    input  logic         [     BANK_W-1:0] wb_rd_data_i,
    input  logic                           wb_rd_data_valid_i,
    output logic                           release_valid_o,
    output logic         [  BUF_IDX_W-1:0] release_buf_o,
    output harq_w_t                        w_o,
    output logic                           w_valid_o,
    input  logic                           w_ready_i
);

  localparam int unsigned WCMD_DEPTH = 8;
  localparam int unsigned LINEQ_DEPTH = 4;
  localparam int unsigned DATA_DEPTH = 8;
  localparam int unsigned META_DEPTH = 8;
  localparam int unsigned DATA_CNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned META_CNT_W = $clog2(META_DEPTH + 1);

  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [LANE_CNT_W-1:0] lanes;
    logic [31:0]           meta;
    logic                  last_line;
    logic [BUF_IDX_W-1:0]  buf_idx;
  } rd_tag_t;

  typedef struct packed {
    logic [31:0] meta;
    logic [31:0] crc;
  } meta_t;

  // QUEUES
  logic                                hdr_beat_ready;
  logic                                hdr_beat_valid;
  logic    [          HARQ_DATA_W-1:0] hdr_beat_head;
  logic                                hdr_beat_pop;
  wcmd_t                               wcmd_head;
  logic                                wcmd_valid;
  logic                                wcmd_pop;
  logic    [ $clog2(WCMD_DEPTH+1)-1:0] wcmd_count;

  // BUFFER READS
  logic                                lineq_ready;
  logic                                lineq_valid;
  line_t                               lineq_head;
  logic                                lineq_pop;
  logic    [$clog2(LINEQ_DEPTH+1)-1:0] lineq_count;
  logic    [           BEAT_CNT_W-1:0] rd_beat_q;
  logic                                rd_last_beat;
  logic                                rd_fire;
  logic    [           DATA_CNT_W-1:0] inflight_q;
  logic    [           DATA_CNT_W-1:0] data_count;
  logic    [           META_CNT_W-1:0] meta_credit_q;
  rd_tag_t                             rd_tag;
  rd_tag_t                             tag_q             [SB_RD_LAT];
  logic                                tag_valid_q       [SB_RD_LAT];

  // RETURN AND LINE CRC
  logic                                c1_valid_q;
  rd_tag_t                             c1_tag_q;
  logic    [               BANK_W-1:0] c1_data_q;
  logic    [               BANK_W-1:0] lane_mask;
  logic    [               BANK_W-1:0] c1_masked;
  logic                                c2_valid_q;
  logic                                c2_first_q;
  logic                                c2_last_q;
  logic    [                     31:0] c2_meta_q;
  logic    [                     31:0] c2_part_q;
  logic    [                     31:0] c2_tail_q;
  logic    [                     31:0] data_part;
  logic    [                     31:0] tail_part;
  logic    [                     31:0] line_init;
  logic    [                     31:0] line_shifted;
  logic    [                     31:0] tail_shifted;
  logic    [                     31:0] line_state_q;
  logic                                c3_valid_q;
  logic    [                     31:0] c3_meta_q;
  logic    [                     31:0] c3_tail_q;
  meta_t                               meta_in;
  meta_t                               meta_head;
  logic                                meta_valid;
  logic                                meta_pop;
  logic                                meta_unused_ready;
  logic    [           META_CNT_W-1:0] meta_count;
  logic                                data_valid;
  logic    [               BANK_W-1:0] data_head;
  logic                                data_pop;
  logic                                data_unused_ready;

  // W CHANNEL
  harq_w_t                             w_q;
  logic                                w_valid_q;
  logic                                w_free;
  logic    [           BEAT_CNT_W-1:0] w_beat_q;

  // QUEUES
  wz_fifo #(
      .data_t(line_t),
      .DEPTH (LINEQ_DEPTH)
  ) u_lineq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (line_i),
      .in_valid_i (line_valid_i),
      .in_ready_o (lineq_ready),
      .out_data_o (lineq_head),
      .out_valid_o(lineq_valid),
      .out_ready_i(lineq_pop),
      .count_o    (lineq_count)
  );

  assign lineq_ready_o = lineq_ready;

  wz_fifo #(
      .data_t(wcmd_t),
      .DEPTH (WCMD_DEPTH)
  ) u_wcmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (wcmd_i),
      .in_valid_i (wcmd_valid_i),
      .in_ready_o (wcmd_ready_o),
      .out_data_o (wcmd_head),
      .out_valid_o(wcmd_valid),
      .out_ready_i(wcmd_pop),
      .count_o    (wcmd_count)
  );

  wz_fifo #(
      .data_t(logic [HARQ_DATA_W-1:0]),
      .DEPTH (HDR_DEPTH)
  ) u_hdr_beat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (hdr_beat_i),
      .in_valid_i (hdr_beat_valid_i),
      .in_ready_o (hdr_beat_ready),
      .out_data_o (hdr_beat_head),
      .out_valid_o(hdr_beat_valid),
      .out_ready_i(hdr_beat_pop),
      .count_o    (hdr_beat_count_o)
  );

  // BUFFER READS
  // A read is issued only with room for its data and, on a line's first beat,
  // for its meta beat, because returned data cannot be held off.
  assign rd_last_beat = (rd_beat_q == lineq_head.beats - 1'b1);
  assign wb_rd_valid_o = lineq_valid && ((data_count + inflight_q) < DATA_CNT_W'(DATA_DEPTH)) &&
      ((rd_beat_q != '0) || (meta_credit_q != '0));
  assign wb_rd_addr_o.buf_idx = lineq_head.buf_idx;
  assign wb_rd_addr_o.addr.bank = rd_beat_q;
  assign wb_rd_addr_o.addr.col = lineq_head.col;
  assign rd_fire = wb_rd_valid_o && wb_rd_ready_i;
  assign lineq_pop = rd_fire && rd_last_beat;

  always_comb begin
    rd_tag.first     = (rd_beat_q == '0);
    rd_tag.last      = rd_last_beat;
    rd_tag.lanes     = lineq_head.lanes;
    rd_tag.meta      = lineq_head.meta;
    rd_tag.last_line = lineq_head.last_line && rd_last_beat;
    rd_tag.buf_idx   = lineq_head.buf_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_q     <= '0;
      inflight_q    <= '0;
      meta_credit_q <= META_CNT_W'(META_DEPTH);
      for (int unsigned s = 0; s < SB_RD_LAT; s++) begin
        tag_valid_q[s] <= 1'b0;
        tag_q[s]       <= '0;
      end
    end else begin
      if (rd_fire) begin
        rd_beat_q <= rd_last_beat ? '0 : rd_beat_q + 1'b1;
      end
      inflight_q <= inflight_q + DATA_CNT_W'(rd_fire) - DATA_CNT_W'(c1_valid_q);
      meta_credit_q <= meta_credit_q - META_CNT_W'(rd_fire && (rd_beat_q == '0)) +
          META_CNT_W'(meta_pop);
      tag_valid_q[0] <= rd_fire;
      tag_q[0] <= rd_tag;
      for (int unsigned s = 1; s < SB_RD_LAT; s++) begin
        tag_valid_q[s] <= tag_valid_q[s-1];
        tag_q[s]       <= tag_q[s-1];
      end
    end
  end

  // RETURN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_tag_q   <= '0;
      c1_data_q  <= '0;
    end else begin
      c1_valid_q <= wb_rd_data_valid_i;
      if (wb_rd_data_valid_i) begin
        c1_tag_q  <= tag_q[SB_RD_LAT-1];
        c1_data_q <= wb_rd_data_i;
      end
    end
  end

  // Lanes at or above Zc are written as zero whatever the buffer holds.
  always_comb begin
    for (int unsigned b = 0; b < BANK_LANES; b++) begin
      lane_mask[b*LLR_W+:LLR_W] = (!c1_tag_q.last || (LANE_CNT_W'(b) < c1_tag_q.lanes)) ? '1 : '0;
    end
  end
  assign c1_masked = c1_data_q & lane_mask;

  wz_fifo #(
      .data_t(logic [BANK_W-1:0]),
      .DEPTH (DATA_DEPTH)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (c1_masked),
      .in_valid_i (c1_valid_q),
      .in_ready_o (data_unused_ready),
      .out_data_o (data_head),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop),
      .count_o    (data_count)
  );

  // LINE CRC
  wz_harq_crc32 #(
      .DATA_W(BANK_W)
  ) u_data_part (
      .data_i (c1_masked),
      .state_i('0),
      .state_o(data_part)
  );

  wz_harq_crc32 #(
      .DATA_W(32)
  ) u_tail_part (
      .data_i (c1_tag_q.meta),
      .state_i('0),
      .state_o(tail_part)
  );

  wz_harq_crc32 #(
      .DATA_W(BANK_W)
  ) u_line_init (
      .data_i ('0),
      .state_i('1),
      .state_o(line_init)
  );

  wz_harq_crc32 #(
      .DATA_W(BANK_W)
  ) u_line_state (
      .data_i ('0),
      .state_i(line_state_q),
      .state_o(line_shifted)
  );

  wz_harq_crc32 #(
      .DATA_W(32)
  ) u_tail_state (
      .data_i ('0),
      .state_i(line_state_q),
      .state_o(tail_shifted)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q   <= 1'b0;
      c2_first_q   <= 1'b0;
      c2_last_q    <= 1'b0;
      c2_meta_q    <= '0;
      c2_part_q    <= '0;
      c2_tail_q    <= '0;
      line_state_q <= '0;
      c3_valid_q   <= 1'b0;
      c3_meta_q    <= '0;
      c3_tail_q    <= '0;
    end else begin
      c2_valid_q <= c1_valid_q;
      if (c1_valid_q) begin
        c2_first_q <= c1_tag_q.first;
        c2_last_q  <= c1_tag_q.last;
        c2_meta_q  <= c1_tag_q.meta;
        c2_part_q  <= data_part;
        c2_tail_q  <= tail_part;
      end
      if (c2_valid_q) begin
        line_state_q <= (c2_first_q ? line_init : line_shifted) ^ c2_part_q;
      end
      c3_valid_q <= c2_valid_q && c2_last_q;
      if (c2_valid_q && c2_last_q) begin
        c3_meta_q <= c2_meta_q;
        c3_tail_q <= c2_tail_q;
      end
    end
  end

  assign meta_in.meta = c3_meta_q;
  assign meta_in.crc  = tail_shifted ^ c3_tail_q ^ 32'hFFFF_FFFF;

  wz_fifo #(
      .data_t(meta_t),
      .DEPTH (META_DEPTH)
  ) u_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (meta_in),
      .in_valid_i (c3_valid_q),
      .in_ready_o (meta_unused_ready),
      .out_data_o (meta_head),
      .out_valid_o(meta_valid),
      .out_ready_i(meta_pop),
      .count_o    (meta_count)
  );

  // W CHANNEL
  assign w_free = !w_valid_q || w_ready_i;
  assign hdr_beat_pop = w_free && wcmd_valid && wcmd_head.header && hdr_beat_valid;
  assign data_pop = w_free && wcmd_valid && !wcmd_head.header &&
      (w_beat_q != wcmd_head.beats) && data_valid;
  assign meta_pop = w_free && wcmd_valid && !wcmd_head.header &&
      (w_beat_q == wcmd_head.beats) && meta_valid;
  assign wcmd_pop = hdr_beat_pop || meta_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_q       <= '0;
      w_beat_q  <= '0;
    end else begin
      if (hdr_beat_pop || data_pop || meta_pop) begin
        w_valid_q <= 1'b1;
        w_q.strb  <= '1;
        w_q.last  <= hdr_beat_pop || meta_pop;
        if (hdr_beat_pop) begin
          w_q.data <= hdr_beat_head;
        end else if (data_pop) begin
          w_q.data <= data_head;
          w_beat_q <= w_beat_q + 1'b1;
        end else begin
          w_q.data <= {192'h0, meta_head.meta, meta_head.crc};
          w_beat_q <= '0;
        end
      end else if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign w_o             = w_q;
  assign w_valid_o       = w_valid_q;

  // RELEASE
  // The buffer of a block is free once the data of its last line read is back.
  assign release_valid_o = c1_valid_q && c1_tag_q.last_line;
  assign release_buf_o   = c1_tag_q.buf_idx;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o && !w_ready_i |=>
                   w_valid_o && $stable(
      w_o
  ))
  else $error("wz_harq_wb_beats: W changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_rd_valid_o && !wb_rd_ready_i |=>
                   wb_rd_valid_o && $stable(
      wb_rd_addr_o
  ))
  else $error("wz_harq_wb_beats: buffer read dropped before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wb_rd_data_valid_i == tag_valid_q[SB_RD_LAT-1])
  else $error("wz_harq_wb_beats: buffer data not SB_RD_LAT cycles after its read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) c1_valid_q |-> data_unused_ready)
  else $error("wz_harq_wb_beats: data FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) c3_valid_q |-> meta_unused_ready)
  else $error("wz_harq_wb_beats: meta FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_beat_valid_i |-> hdr_beat_ready)
  else $error("wz_harq_wb_beats: header beat FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (META_CNT_W + 1)'(meta_credit_q) + (META_CNT_W + 1)'(meta_count) <=
                   (META_CNT_W + 1)'(META_DEPTH))
  else $error("wz_harq_wb_beats: meta credit out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wcmd_count <= $bits(
      wcmd_count
  )'(WCMD_DEPTH) && lineq_count <= $bits(
      lineq_count
  )'(LINEQ_DEPTH))
  else $error("wz_harq_wb_beats: command queue overflow");
`endif

endmodule
