// Completion record writer of a job ring, shared by the downlink and UCI queues.
module wz_ring_cmpl
  import wz_pkg::*;
#(
    parameter logic [SYS_ID_W-1:0] ID = SYS_ID_DLQ
) (
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       start_valid_i,  // oldest job may complete
    input  logic    [CMPL_BYTES*8-1:0] record_i,
    input  addr_t                      addr_i,
    input  logic                       halted_i,
    output logic                       start_o,        // record taken, job is closing
    output logic                       ok_o,
    output logic                       fail_o,
    output sys_ax_t                    aw_o,
    output logic                       aw_valid_o,
    input  logic                       aw_ready_i,
    output sys_w_t                     w_o,
    output logic                       w_valid_o,
    input  logic                       w_ready_i,
    // verilator lint_off UNUSEDSIGNAL
    // Write responses return by ID, so the ID is not checked here.
    input  sys_b_t                     b_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       b_valid_i,
    output logic                       b_ready_o
);

  localparam int unsigned BEATS = CMPL_BYTES / SYS_STRB_W;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(SYS_STRB_W));

  typedef enum logic [2:0] {
    C_IDLE,
    C_AW,
    C_W,
    C_B,
    C_HALT
  } state_e;

  state_e state_q;
  logic [CMPL_BYTES*8-1:0] record_q;
  addr_t addr_q;
  logic beat_q;

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = aw_valid_o && aw_ready_i;
  assign w_fire  = w_valid_o && w_ready_i;
  assign b_fire  = b_valid_i && b_ready_o;
  assign start_o = (state_q == C_IDLE) && start_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= C_IDLE;
      record_q <= '0;
      addr_q   <= '0;
      beat_q   <= 1'b0;
    end else begin
      unique case (state_q)
        C_IDLE: begin
          if (start_valid_i) begin
            record_q <= record_i;
            addr_q   <= addr_i;
            state_q  <= C_AW;
          end
        end
        C_AW: begin
          beat_q <= 1'b0;
          if (aw_ready_i) begin
            state_q <= C_W;
          end
        end
        C_W: begin
          if (w_ready_i) begin
            beat_q <= 1'b1;
            if (beat_q) begin
              state_q <= C_B;
            end
          end
        end
        C_B: begin
          if (b_valid_i) begin
            state_q <= b_i.resp[1] ? C_HALT : C_IDLE;
          end
        end
        C_HALT: begin
          // The failed record is written again once software clears HALTED.
          if (!halted_i) begin
            state_q <= C_AW;
          end
        end
        default: state_q <= C_IDLE;
      endcase
    end
  end

  // AXI CHANNELS
  always_comb begin
    aw_o = '0;
    aw_o.id = ID;
    aw_o.addr = addr_q;
    aw_o.len = 8'(BEATS - 1);
    aw_o.size = BEAT_SIZE;
    aw_o.burst = BURST_INCR;
    w_o = '0;
    w_o.data = beat_q ? record_q[SYS_DATA_W+:SYS_DATA_W] : record_q[0+:SYS_DATA_W];
    w_o.strb = '1;
    w_o.last = beat_q;
  end

  assign aw_valid_o = (state_q == C_AW);
  assign w_valid_o = (state_q == C_W);
  assign b_ready_o = (state_q == C_B);
  assign ok_o = b_fire && !b_i.resp[1];
  assign fail_o = b_fire && b_i.resp[1];

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ))
  else $error("wz_ring_cmpl: AW dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ))
  else $error("wz_ring_cmpl: W dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |=> w_valid_o && !w_o.last)
  else $error("wz_ring_cmpl: completion data does not follow its address");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire && w_o.last |=> b_ready_o)
  else $error("wz_ring_cmpl: BREADY low with a write outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == C_HALT |-> !start_o && !aw_valid_o)
  else $error("wz_ring_cmpl: new completion while the failed one waits");
  assert property (@(posedge clk_i) !rst_ni |-> !aw_valid_o && !w_valid_o && !b_ready_o)
  else $error("wz_ring_cmpl: write channel active in reset");
`endif

endmodule
