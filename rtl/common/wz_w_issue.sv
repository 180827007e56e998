// Queues issued bursts and sends their W beats with every payload byte mirrored.
module wz_w_issue
  import wz_pkg::*;
#(
    parameter  type         job_t   = logic,             // kept with each burst for its own stage
    parameter  int unsigned BEATS_W = 5,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  job_t                  burst_i,
    input  logic [   BEATS_W-1:0] burst_beats_i,  // 1 or more
    input  logic                  burst_valid_i,
    output logic                  burst_ready_o,
    output job_t                  job_o,          // head burst
    output logic                  job_valid_o,
    input  logic [SYS_DATA_W-1:0] payload_i,      // bit 0 first in time
    input  logic                  beat_valid_i,   // the next beat of the head burst can go
    output logic [SYS_DATA_W-1:0] data_o,
    output logic                  w_valid_o,
    input  logic                  w_ready_i,
    output logic                  w_fire_o,
    output logic                  w_last_o
);

  localparam int unsigned BYTES = SYS_DATA_W / 8;

  typedef struct packed {
    job_t               job;
    logic [BEATS_W-1:0] beats;
  } entry_t;

  // BURST QUEUE
  entry_t               entry_in;
  entry_t               head;
  logic   [BEATS_W-1:0] beat_q;
  logic   [COUNT_W-1:0] count;

  assign entry_in.job   = burst_i;
  assign entry_in.beats = burst_beats_i;

  wz_fifo #(
      .data_t(entry_t),
      .DEPTH (DEPTH)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (entry_in),
      .in_valid_i (burst_valid_i),
      .in_ready_o (burst_ready_o),
      .out_data_o (head),
      .out_valid_o(job_valid_o),
      .out_ready_i(w_fire_o && w_last_o),
      .count_o    (count)
  );

  // BEAT COUNTER
  assign w_valid_o = job_valid_o && beat_valid_i;
  assign w_fire_o  = w_valid_o && w_ready_i;
  assign w_last_o  = (beat_q == head.beats - 1'b1);
  assign job_o     = head.job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (w_fire_o) begin
      beat_q <= w_last_o ? '0 : beat_q + 1'b1;
    end
  end

  // BYTE MIRROR
  // Bit t of the payload goes to bit 7 - t mod 8 of its byte.
  always_comb begin
    for (int unsigned j = 0; j < BYTES; j++) begin
      for (int unsigned b = 0; b < 8; b++) begin
        data_o[8*j+7-b] = payload_i[8*j+b];
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) !rst_ni |-> !job_valid_o && !w_valid_o)
  else $error("wz_w_issue: valid in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_valid_i && burst_ready_o |->
                   burst_beats_i != '0)
  else $error("wz_w_issue: burst without beats");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o && !w_ready_i |=>
                   w_valid_o && $stable(
      beat_q
  ) && $stable(
      job_o
  ))
  else $error("wz_w_issue: W beat changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) <= DEPTH &&
                   (job_valid_o ? beat_q < head.beats : beat_q == '0))
  else $error("wz_w_issue: beat counter out of step");
`endif

endmodule
