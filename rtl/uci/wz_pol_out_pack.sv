// Packs UCI payload chunks into 128-bit beats and groups the beats into bursts.
module wz_pol_out_pack
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_pol_out_pkg::*;
#(
    parameter  int unsigned BEAT_DEPTH  = 2 * BURST_BEATS,
    parameter  int unsigned BURST_DEPTH = 2,
    localparam int unsigned BEAT_CNT_W  = $clog2(BEAT_DEPTH + 1)
) (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  pol_chunk_t                  chunk_i,
    input  logic                        chunk_valid_i,
    output logic                        chunk_ready_o,
    output logic       [SYS_DATA_W-1:0] beat_o,         // a_t of the beat in bit t mod 128
    output logic                        beat_valid_o,
    input  logic                        beat_ready_i,
    output pol_burst_t                  burst_o,
    output logic                        burst_valid_o,
    input  logic                        burst_ready_i
);

  localparam int unsigned WIDE_W = SYS_DATA_W + POL_OUT_W;
  localparam int unsigned GROUP_LSB = $clog2(BEAT_BYTES);
  localparam int unsigned GROUP_MSB = $clog2(BEAT_BYTES * BURST_BEATS) - 1;

  // A burst stays open until the next beat starts a new 64-byte group or the
  // job ends, so the job's last burst is known when it is closed. The beat
  // buffer must therefore hold an open burst and one more beat.
  if (BEAT_DEPTH <= BURST_BEATS) begin : g_depth_check
    $error("wz_pol_out_pack: BEAT_DEPTH must exceed BURST_BEATS");
  end

  typedef enum logic [1:0] {
    PACK_RUN   = 2'd0,
    PACK_FLUSH = 2'd1,  // push the partial last beat of the job
    PACK_CLOSE = 2'd2   // close the job's last burst
  } pack_state_e;

  pack_state_e                             state_q;
  logic        [           SYS_DATA_W-1:0] stream_q;  // zero at and above pos_q
  logic        [           BEAT_POS_W-1:0] pos_q;
  addr_t                                   next_addr_q;
  logic                                    open_q;
  addr_t                                   open_addr_q;
  logic        [              BURST_W-1:0] open_beats_q;
  logic        [           SYS_STRB_W-1:0] last_strb_q;

  // BUFFER ROOM
  logic                                    beat_room;
  logic                                    burst_room;
  logic                                    room;
  logic        [           BEAT_CNT_W-1:0] beat_count;
  logic        [$clog2(BURST_DEPTH+1)-1:0] burst_count;

  assign room = beat_room && burst_room;
  assign chunk_ready_o = (state_q == PACK_RUN) && room;

  // CHUNK MERGE
  logic                take_chunk;
  logic [  WIDE_W-1:0] wide;
  logic [BEAT_POS_W:0] pos_sum;
  logic                full_beat;

  assign take_chunk = chunk_valid_i && chunk_ready_o;
  assign wide = WIDE_W'(stream_q) | (WIDE_W'(chunk_i.data) << pos_q);
  assign pos_sum = {1'b0, pos_q} + (BEAT_POS_W + 1)'(chunk_i.count);
  assign full_beat = pos_sum[BEAT_POS_W];

  // BEAT PUSH
  logic                   flush_act;
  logic                   close_act;
  logic                   beat_push;
  logic  [SYS_DATA_W-1:0] beat_in;
  addr_t                  beat_addr;
  logic                   new_burst;
  logic  [           4:0] tail_bytes;
  logic  [SYS_STRB_W-1:0] tail_strb;

  assign flush_act = (state_q == PACK_FLUSH) && room;
  assign close_act = (state_q == PACK_CLOSE) && burst_room;
  assign beat_push = (take_chunk && full_beat) || (flush_act && pos_q != '0);
  assign beat_in = flush_act ? stream_q : wide[SYS_DATA_W-1:0];
  assign beat_addr = (take_chunk && chunk_i.first) ? chunk_i.addr : next_addr_q;
  assign new_burst = !open_q || beat_addr[GROUP_MSB:GROUP_LSB] == '0;
  assign tail_bytes = 5'(({1'b0, pos_q} + (BEAT_POS_W + 1)'(7)) >> 3);
  assign tail_strb = SYS_STRB_W'(((SYS_STRB_W + 1)'(1) << tail_bytes) - 1'b1);

  // BURST RECORDS
  logic       burst_push;
  pol_burst_t burst_in;

  assign burst_push = (beat_push && open_q && new_burst) || (close_act && open_q);

  always_comb begin
    burst_in.addr      = open_addr_q;
    burst_in.beats     = open_beats_q;
    burst_in.last_strb = close_act ? last_strb_q : '1;
    burst_in.job_end   = close_act;
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= PACK_RUN;
      stream_q     <= '0;
      pos_q        <= '0;
      next_addr_q  <= '0;
      open_q       <= 1'b0;
      open_addr_q  <= '0;
      open_beats_q <= '0;
      last_strb_q  <= '0;
    end else begin
      case (state_q)
        PACK_RUN: begin
          if (take_chunk) begin
            stream_q <= full_beat ? SYS_DATA_W'(wide[WIDE_W-1:SYS_DATA_W]) : wide[SYS_DATA_W-1:0];
            pos_q    <= pos_sum[BEAT_POS_W-1:0];
            if (chunk_i.last) state_q <= PACK_FLUSH;
          end
        end
        PACK_FLUSH: begin
          if (flush_act) begin
            stream_q    <= '0;
            pos_q       <= '0;
            last_strb_q <= (pos_q != '0) ? tail_strb : '1;
            state_q     <= PACK_CLOSE;
          end
        end
        PACK_CLOSE: begin
          if (close_act) begin
            open_q  <= 1'b0;
            state_q <= PACK_RUN;
          end
        end
        default: state_q <= PACK_RUN;
      endcase

      if (beat_push) begin
        next_addr_q <= beat_addr + addr_t'(BEAT_BYTES);
        open_q      <= 1'b1;
        if (new_burst) begin
          open_addr_q  <= beat_addr;
          open_beats_q <= BURST_W'(1);
        end else begin
          open_beats_q <= open_beats_q + 1'b1;
        end
      end else if (take_chunk && chunk_i.first) begin
        next_addr_q <= chunk_i.addr;
      end
    end
  end

  // BUFFERS
  wz_fifo #(
      .data_t(logic [SYS_DATA_W-1:0]),
      .DEPTH (BEAT_DEPTH)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (beat_in),
      .in_valid_i (beat_push),
      .in_ready_o (beat_room),
      .out_data_o (beat_o),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .count_o    (beat_count)
  );

  wz_fifo #(
      .data_t(pol_burst_t),
      .DEPTH (BURST_DEPTH)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (burst_in),
      .in_valid_i (burst_push),
      .in_ready_o (burst_room),
      .out_data_o (burst_o),
      .out_valid_o(burst_valid_o),
      .out_ready_i(burst_ready_i),
      .count_o    (burst_count)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) !rst_ni |-> !beat_valid_o && !burst_valid_o)
  else $error("wz_pol_out_pack: valid in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chunk_valid_i && !chunk_ready_o |=>
                   chunk_valid_i && $stable(
      chunk_i
  ))
  else $error("wz_pol_out_pack: chunk changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_chunk |->
                   chunk_i.count <= CHUNK_CNT_W'(POL_OUT_W) &&
                   (chunk_i.data >> chunk_i.count) == '0)
  else $error("wz_pol_out_pack: chunk bits above its count");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_chunk && chunk_i.first |->
                   !open_q && pos_q == '0 && chunk_i.addr[GROUP_LSB-1:0] == '0)
  else $error("wz_pol_out_pack: job started on an open burst or an unaligned address");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stream_q >> pos_q) == '0)
  else $error("wz_pol_out_pack: stream bits above the fill level");
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |->
                   open_beats_q != '0 && open_beats_q <= BURST_W'(BURST_BEATS) &&
                   32'(open_addr_q[GROUP_MSB:GROUP_LSB]) + 32'(open_beats_q) <= BURST_BEATS)
  else $error("wz_pol_out_pack: open burst leaves its 64-byte group");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_push |-> beat_room)
  else $error("wz_pol_out_pack: beat buffer overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_push |-> burst_room)
  else $error("wz_pol_out_pack: burst buffer overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == PACK_CLOSE |-> pos_q == '0)
  else $error("wz_pol_out_pack: beat left unpushed at the job's end");

  // Beats named by a burst record and not yet sent, plus the open burst,
  // are exactly the beats in the buffer.
  logic [BEAT_CNT_W-1:0] claimed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) claimed_q <= '0;
    else
      claimed_q <= claimed_q + (burst_push ? BEAT_CNT_W'(burst_in.beats) : '0) -
          BEAT_CNT_W'(beat_valid_o && beat_ready_i);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_count == claimed_q + (open_q ? BEAT_CNT_W'(open_beats_q) : '0) &&
                   32'(claimed_q) >= 32'(burst_count))
  else $error("wz_pol_out_pack: buffered beats and burst records out of step");
`endif

endmodule
