// Completion record writer of a job ring, shared by the downlink and UCI queues.
module wz_ring_cmpl
  import wz_pkg::*;
#(
    parameter logic [SYS_ID_W-1:0] ID = SYS_ID_DLQ,
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t
) (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                        start_valid_i,  // oldest job may complete
    input  logic     [CMPL_BYTES*8-1:0] record_i,
    input  addr_t                       addr_i,
    input  logic                        halted_i,
    output logic                        start_o,        // record taken, job is closing
    output logic                        ok_o,
    output logic                        fail_o,
    // write half of the system port, the read half is left at zero
    output axi_req_t                    axi_req_o,
    // verilator lint_off UNUSEDSIGNAL
    // The read channels belong to the descriptor fetch.
    input  axi_rsp_t                    axi_rsp_i
    // verilator lint_on UNUSEDSIGNAL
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

  sys_ax_t aw;
  logic aw_valid;
  logic aw_ready;
  sys_w_t w;
  logic w_valid;
  logic w_ready;
  sys_b_t b;
  logic b_valid;
  logic b_ready;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_ready = axi_rsp_i.aw_ready;
  assign w_ready = axi_rsp_i.w_ready;
  assign b = axi_rsp_i.b;
  assign b_valid = axi_rsp_i.b_valid;

  assign aw_fire = aw_valid && aw_ready;
  assign w_fire = w_valid && w_ready;
  assign b_fire = b_valid && b_ready;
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
          if (aw_ready) begin
            state_q <= C_W;
          end
        end
        C_W: begin
          if (w_ready) begin
            beat_q <= 1'b1;
            if (beat_q) begin
              state_q <= C_B;
            end
          end
        end
        C_B: begin
          if (b_valid) begin
            state_q <= b.resp[1] ? C_HALT : C_IDLE;
          end
        end
        C_HALT: begin
          // The failed record is written again once software clears HALTED, at the address
          // formed again from the completion base, which software may have corrected. The
          // completion head did not move, so the address names the same ring position.
          if (!halted_i) begin
            addr_q  <= addr_i;
            state_q <= C_AW;
          end
        end
        default: state_q <= C_IDLE;
      endcase
    end
  end

  // AXI CHANNELS
  always_comb begin
    aw = '0;
    aw.id = ID;
    aw.addr = addr_q;
    aw.len = 8'(BEATS - 1);
    aw.size = BEAT_SIZE;
    aw.burst = BURST_INCR;
    w = '0;
    w.data = beat_q ? record_q[SYS_DATA_W+:SYS_DATA_W] : record_q[0+:SYS_DATA_W];
    w.strb = '1;
    w.last = beat_q;
  end

  assign aw_valid = (state_q == C_AW);
  assign w_valid  = (state_q == C_W);
  assign b_ready  = (state_q == C_B);

  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw = aw;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w = w;
    axi_req_o.w_valid = w_valid;
    axi_req_o.b_ready = b_ready;
  end

  assign ok_o   = b_fire && !b.resp[1];
  assign fail_o = b_fire && b.resp[1];

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid && !aw_ready |=> aw_valid && $stable(
      aw
  ))
  else $error("wz_ring_cmpl: AW dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid && !w_ready |=> w_valid && $stable(
      w
  ))
  else $error("wz_ring_cmpl: W dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |=> w_valid && !w.last)
  else $error("wz_ring_cmpl: completion data does not follow its address");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire && w.last |=> b_ready)
  else $error("wz_ring_cmpl: BREADY low with a write outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> b.id == ID)
  else $error("wz_ring_cmpl: write response with another requester's ID");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == C_HALT |-> !start_o && !aw_valid)
  else $error("wz_ring_cmpl: new completion while the failed one waits");
  assert property (@(posedge clk_i) !rst_ni |-> !aw_valid && !w_valid && !b_ready)
  else $error("wz_ring_cmpl: write channel active in reset");
`endif

endmodule
