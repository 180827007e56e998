// Round-robin arbiter that shares the segmentation engine between the uplink and downlink job queues.
module wz_seg_arb
  import wz_pkg::*;
#(
    parameter  type         req_t      = wz_pkg::wz_seg_req_t,
    parameter  type         rsp_t      = wz_pkg::wz_seg_rsp_t,
    localparam int unsigned REQUESTERS = 2
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Requesters, 0 wz_jobq and 1 wz_dlq
    input  req_t [REQUESTERS-1:0] req_i,
    input  logic [REQUESTERS-1:0] req_valid_i,
    output logic [REQUESTERS-1:0] req_ready_o,
    output rsp_t [REQUESTERS-1:0] rsp_o,
    output logic [REQUESTERS-1:0] rsp_valid_o,
    input  logic [REQUESTERS-1:0] rsp_ready_i,

    // Segmentation engine
    output req_t seg_req_o,
    output logic seg_req_valid_o,
    input  logic seg_req_ready_i,
    input  rsp_t seg_rsp_i,
    input  logic seg_rsp_valid_i,
    output logic seg_rsp_ready_o
);

  typedef enum logic [1:0] {
    S_IDLE,
    S_REQ,
    S_RSP
  } state_e;

  state_e state_q;
  logic   owner_q;  // requester being served
  logic   last_q;  // requester granted last

  // GRANT
  // The grant is chosen in S_IDLE and held until the response is taken, so the
  // request seen by wz_seg never changes while it waits.
  logic   pick;

  always_comb begin
    if (req_valid_i[0] && req_valid_i[1]) begin
      pick = !last_q;
    end else begin
      pick = req_valid_i[1];
    end
  end

  logic req_fire;
  logic rsp_fire;

  assign req_fire = seg_req_valid_o && seg_req_ready_i;
  assign rsp_fire = seg_rsp_valid_i && seg_rsp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      owner_q <= 1'b0;
      last_q  <= 1'b1;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (|req_valid_i) begin
            owner_q <= pick;
            state_q <= S_REQ;
          end
        end
        S_REQ: begin
          if (req_fire) begin
            last_q  <= owner_q;
            state_q <= S_RSP;
          end
        end
        S_RSP: begin
          if (rsp_fire) begin
            state_q <= S_IDLE;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  // ROUTING
  assign seg_req_o       = req_i[owner_q];
  assign seg_req_valid_o = (state_q == S_REQ) && req_valid_i[owner_q];
  assign seg_rsp_ready_o = (state_q == S_RSP) && rsp_ready_i[owner_q];

  always_comb begin
    req_ready_o = '0;
    rsp_valid_o = '0;
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      rsp_o[i] = seg_rsp_i;
    end
    req_ready_o[owner_q] = (state_q == S_REQ) && seg_req_ready_i;
    rsp_valid_o[owner_q] = (state_q == S_RSP) && seg_rsp_valid_i;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar i = 0; i < REQUESTERS; i++) begin : g_requester_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i[i] && !req_ready_o[i] |=>
                     req_valid_i[i] && $stable(
        req_i[i]
    ))
    else $error("wz_seg_arb: request %0d dropped or changed while stalled", i);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_rsp_valid_i |-> state_q == S_RSP)
  else $error("wz_seg_arb: response without a request in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      req_ready_o
  ) && $onehot0(
      rsp_valid_o
  ))
  else $error("wz_seg_arb: more than one requester served");
  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_req_valid_o && !seg_req_ready_i |=>
                   seg_req_valid_o && $stable(
      seg_req_o
  ))
  else $error("wz_seg_arb: request to wz_seg changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == S_REQ && req_valid_i[!owner_q]
                   && !req_fire |=> state_q == S_REQ && $stable(
      owner_q
  ))
  else $error("wz_seg_arb: grant moved before the request was taken");
`endif

endmodule
