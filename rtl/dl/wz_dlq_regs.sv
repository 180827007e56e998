// Downlink register page: the shared ring registers with the downlink counter and causes.
module wz_dlq_regs
  import wz_pkg::*;
#(
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t
) (
    input  logic                      clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  apb_req_t                  apb_req_i,
    output apb_rsp_t                  apb_rsp_o,
    // ring state
    output logic                      running_o,
    output logic                      halted_o,
    output addr_t                     desc_base_o,
    output addr_t                     cmpl_base_o,
    output logic     [RING_IDX_W-1:0] ring_mask_o,
    output logic     [RING_IDX_W-1:0] desc_head_o,
    output logic     [RING_IDX_W-1:0] desc_tail_o,
    output logic     [RING_IDX_W-1:0] cmpl_head_o,
    output logic     [RING_IDX_W-1:0] cmpl_tail_o,
    input  logic                      fetch_i,          // DL_DESC_HEAD advances
    // job events
    input  logic                      cmpl_ok_i,
    input  logic                      cmpl_fail_i,
    input  logic     [RING_IDX_W-1:0] cmpl_fail_idx_i,
    input  logic                      reject_i,
    input  logic                      desc_err_i,
    input  logic                      payload_err_i,
    input  logic                      out_err_i,
    input  logic                      blocks_valid_i,
    input  logic     [      CB_W-1:0] blocks_i,
    input  logic     [   DL_SLOT_W:0] busy_count_i,
    // abort request and its outcome
    output logic                      abort_valid_o,
    output logic     [     TAG_W-1:0] abort_tag_o,
    input  logic                      abort_found_i,
    output logic                      irq_o
);

  localparam logic [APB_ADDR_W-1:0] A_CNT_BLOCKS = 12'h878;

  logic [APB_ADDR_W-1:0] page_addr;
  logic [31:0] page_rdata;

  // DL_IRQ_STATUS
  // PAYLOAD_ERR and OUT_ERR sit between FATAL and REJECT.
  localparam int unsigned IRQ_W = 6;

  // RING REGISTERS
  wz_ring_regs #(
      .apb_req_t (apb_req_t),
      .apb_rsp_t (apb_rsp_t),
      .PAGE      (12'h800),
      .ID_VALUE  (32'h575A_D100),
      .SLOT_IDX_W(DL_SLOT_W),
      .IRQ_W     (IRQ_W)
  ) u_ring (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .running_o      (running_o),
      .halted_o       (halted_o),
      .desc_base_o    (desc_base_o),
      .cmpl_base_o    (cmpl_base_o),
      .ring_mask_o    (ring_mask_o),
      .desc_head_o    (desc_head_o),
      .desc_tail_o    (desc_tail_o),
      .cmpl_head_o    (cmpl_head_o),
      .cmpl_tail_o    (cmpl_tail_o),
      .fetch_i        (fetch_i),
      .cmpl_ok_i      (cmpl_ok_i),
      .cmpl_fail_i    (cmpl_fail_i),
      .cmpl_fail_idx_i(cmpl_fail_idx_i),
      .reject_i       (reject_i),
      .desc_err_i     (desc_err_i),
      .irq_page_i     ({out_err_i, payload_err_i}),
      .busy_count_i   (busy_count_i),
      .abort_valid_o  (abort_valid_o),
      .abort_tag_o    (abort_tag_o),
      .abort_found_i  (abort_found_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .page_wr_o      (),
      .page_wdata_o   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .page_addr_o    (page_addr),
      .page_rdata_i   (page_rdata),
      .irq_o          (irq_o)
  );

  // BLOCK COUNTER
  logic [31:0] cnt_blocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_blocks_q <= '0;
    end else if (blocks_valid_i) begin
      cnt_blocks_q <= cnt_blocks_q + 32'(blocks_i);
    end
  end

  assign page_rdata = (page_addr == A_CNT_BLOCKS) ? cnt_blocks_q : '0;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_o |-> !cmpl_ok_i && !cmpl_fail_i)
  else $error("wz_dlq_regs: completion written while halted");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (payload_err_i || out_err_i) |-> blocks_valid_i)
  else $error("wz_dlq_regs: job error without its done report");
`endif

endmodule
