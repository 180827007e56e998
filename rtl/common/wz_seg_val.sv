// Validation sequencer of the LDPC queues, with the segmentation request and the shared rules.
module wz_seg_val
  import wz_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter int unsigned SLOTS = NUM_SLOTS,
    parameter type seg_req_t = wz_pkg::wz_seg_req_t,
    parameter type seg_rsp_t = wz_pkg::wz_seg_rsp_t,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic     [RING_IDX_W-1:0] stored_idx_i,  // one past the last descriptor received
    input  logic     [     SLOTS-1:0] stored_i,
    input  logic     [     SLOTS-1:0] desc_err_i,
    input  logic     [     SLOTS-1:0] busy_i,
    output logic     [SLOT_IDX_W-1:0] val_slot_o,
    // verilator lint_off UNUSEDSIGNAL
    // The rules read only some descriptor fields.
    input  wz_desc_t                  desc_i,        // descriptor of val_slot_o
    // verilator lint_on UNUSEDSIGNAL
    input  status_e                   own_status_i,  // first failing rule of the queue's own, or OK

    output seg_req_t    seg_req_o,
    output logic        seg_req_valid_o,
    input  logic        seg_req_ready_i,
    input  seg_rsp_t    seg_rsp_i,
    input  logic        seg_rsp_valid_i,
    output logic        seg_rsp_ready_o,
    output logic        seg_take_o,       // segmentation result of val_slot_o taken
    output wz_seg_rsp_t seg_o,            // held from seg_take_o to the next job

    output logic    [2:0] state_o,
    output logic          write_o,    // validation write of val_slot_o
    output status_e       status_o,
    output logic          reject_o,
    output logic          desc_err_o
);

  typedef enum logic [2:0] {
    V_IDLE,
    V_SEG_REQ,
    V_SEG_RSP,
    V_CHECK,
    V_SUM,
    V_STATUS,
    V_WRITE
  } val_state_e;

  val_state_e val_state_q;
  logic [RING_IDX_W-1:0] val_idx_q;  // next job to validate, in ring order
  logic [SLOT_IDX_W-1:0] val_slot;
  // verilator lint_off UNUSEDSIGNAL
  // The rules read only some segmentation fields.
  wz_seg_rsp_t seg_q;
  // verilator lint_on UNUSEDSIGNAL
  wz_seg_bad_t bad_q;
  status_e own_status_q;
  status_e status_q;
  logic [E_W+CB_W-1:0] g_part0_q;
  logic [E_W+CB_W-1:0] g_part1_q;
  logic g_whole_q;  // the E values add up to G

  assign val_slot = val_idx_q[SLOT_IDX_W-1:0];

  // STATUS
  // G is a whole number of QM LAYERS groups exactly when the E values add up
  // to it. The queue's own rules follow the shared ones.
  status_e status;

  always_comb begin
    status = own_status_q;
    if (bad_q.crc_type) status = ST_BAD_CRC_TYPE;
    else if (bad_q.tbs) status = ST_BAD_TBS;
    else if (bad_q.zc) status = ST_BAD_ZC;
    else if (bad_q.seg_align) status = ST_BAD_SEG_ALIGN;
    else if (bad_q.too_many_cb) status = ST_TOO_MANY_CB;
    else if (bad_q.qm) status = ST_BAD_QM;
    else if (bad_q.layers) status = ST_BAD_LAYERS;
    else if (bad_q.g_range || !g_whole_q) status = ST_BAD_G;
    else if (bad_q.ncb) status = ST_BAD_NCB;
  end

  // SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      val_state_q <= V_IDLE;
      val_idx_q <= '0;
      seg_q <= '0;
      bad_q <= '0;
      own_status_q <= ST_OK;
      status_q <= ST_OK;
      g_part0_q <= '0;
      g_part1_q <= '0;
      g_whole_q <= 1'b0;
    end else begin
      unique case (val_state_q)
        V_IDLE: begin
          if (val_idx_q != stored_idx_i) begin
            if (desc_err_i[val_slot]) begin
              status_q <= ST_DESC_ERR;
              val_state_q <= V_WRITE;
            end else begin
              val_state_q <= V_SEG_REQ;
            end
          end
        end
        V_SEG_REQ: begin
          if (seg_req_ready_i) begin
            val_state_q <= V_SEG_RSP;
          end
        end
        V_SEG_RSP: begin
          if (seg_rsp_valid_i) begin
            seg_q <= wz_seg_rsp_t'(seg_rsp_i);
            val_state_q <= V_CHECK;
          end
        end
        V_CHECK: begin
          bad_q <= wz_seg_checks(desc_i, seg_q, CFG.lanes, CFG.max_cb);
          own_status_q <= own_status_i;
          g_part0_q <= (E_W + CB_W)'(seg_q.n_e0) * (E_W + CB_W)'(seg_q.e0);
          g_part1_q <= (E_W + CB_W)'(CB_W'(seg_q.c) - seg_q.n_e0) * (E_W + CB_W)'(seg_q.e1);
          val_state_q <= V_SUM;
        end
        V_SUM: begin
          g_whole_q   <= (g_part0_q + g_part1_q == desc_i.g_raw);
          val_state_q <= V_STATUS;
        end
        V_STATUS: begin
          status_q <= status;
          val_state_q <= V_WRITE;
        end
        V_WRITE: begin
          val_idx_q   <= val_idx_q + 1'b1;
          val_state_q <= V_IDLE;
        end
        default: val_state_q <= V_IDLE;
      endcase
    end
  end

  assign val_slot_o = val_slot;
  assign state_o = val_state_q;
  assign write_o = (val_state_q == V_WRITE);
  assign status_o = status_q;
  assign reject_o = write_o && (status_q != ST_OK) && (status_q != ST_DESC_ERR);
  assign desc_err_o = write_o && (status_q == ST_DESC_ERR);
  assign seg_take_o = (val_state_q == V_SEG_RSP) && seg_rsp_valid_i;
  assign seg_o = seg_q;

  // SEGMENTATION REQUEST
  always_comb begin
    wz_seg_req_t request;
    request = '0;
    request.slot = SLOT_W'(val_slot);
    request.bg2 = desc_i.bg2;
    request.crc_type = desc_i.crc_type;
    request.tbs = desc_i.tbs_raw[TBS_W-1:0];
    request.g = desc_i.g_raw[G_W-1:0];
    request.qm = desc_i.qm;
    request.layers = desc_i.layers;
    request.rv = desc_i.rv;
    request.lbrm = desc_i.lbrm;
    request.n_ref = desc_i.n_ref;
    seg_req_o = seg_req_t'(request);
  end

  assign seg_req_valid_o = (val_state_q == V_SEG_REQ);
  assign seg_rsp_ready_o = (val_state_q == V_SEG_RSP);

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_req_valid_o && !seg_req_ready_i |=>
                   seg_req_valid_o && $stable(
      seg_req_o
  ))
  else $error("wz_seg_val: segmentation request dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_state_q != V_IDLE |->
                   busy_i[val_slot] && stored_i[val_slot])
  else $error("wz_seg_val: validating a slot without a stored descriptor");
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_status_i inside {ST_OK,
                   ST_BAD_ITER, ST_BAD_ET, ST_BAD_OFFSET, ST_BAD_ALIGN, ST_DUP_TAG})
  else $error("wz_seg_val: queue rule with a status of the shared rules");
  assert property (@(posedge clk_i) !rst_ni |-> !seg_req_valid_o && !seg_rsp_ready_o)
  else $error("wz_seg_val: handshake output high in reset");
`endif

endmodule
