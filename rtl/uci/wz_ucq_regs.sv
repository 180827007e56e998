// UCI register page: the shared ring registers with the UCI DTX threshold, counters and causes.
module wz_ucq_regs
  import wz_pkg::*;
  import wz_uci_pkg::*;
#(
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t
) (
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  apb_req_t                   apb_req_i,
    output apb_rsp_t                   apb_rsp_o,
    // ring state
    output logic                       running_o,
    output logic                       halted_o,
    output addr_t                      desc_base_o,
    output addr_t                      cmpl_base_o,
    output logic     [ RING_IDX_W-1:0] ring_mask_o,
    output logic     [ RING_IDX_W-1:0] desc_head_o,
    output logic     [ RING_IDX_W-1:0] desc_tail_o,
    output logic     [ RING_IDX_W-1:0] cmpl_head_o,
    output logic     [ RING_IDX_W-1:0] cmpl_tail_o,
    input  logic                       fetch_i,          // UCI_DESC_HEAD advances
    // job events
    input  logic                       cmpl_ok_i,
    input  logic                       cmpl_fail_i,
    input  logic     [ RING_IDX_W-1:0] cmpl_fail_idx_i,
    input  logic                       reject_i,
    input  logic                       desc_err_i,
    input  logic                       done_valid_i,     // done record taken
    input  logic                       llr_err_i,
    input  logic                       out_err_i,
    input  logic     [UCI_MAX_SEG-1:0] decoded_i,        // segments decoded
    input  logic     [UCI_MAX_SEG-1:0] crc_fail_i,
    input  logic     [UCI_MAX_SEG-1:0] dtx_i,
    input  logic     [   UCI_SLOT_W:0] busy_count_i,
    // abort request and its outcome
    output logic                       abort_valid_o,
    output logic     [      TAG_W-1:0] abort_tag_o,
    input  logic                       abort_found_i,
    output logic     [  DTX_THR_W-1:0] dtx_thresh_o,
    output logic                       irq_o
);

  // PAGE REGISTERS
  localparam logic [APB_ADDR_W-1:0] A_DTX_THRESH = 12'hC60;
  localparam logic [APB_ADDR_W-1:0] A_CNT_BLOCKS = 12'hC78;
  localparam logic [APB_ADDR_W-1:0] A_CNT_CRC_FAIL = 12'hC7C;
  localparam logic [APB_ADDR_W-1:0] A_CNT_DTX = 12'hC80;

  logic page_wr;
  logic [APB_ADDR_W-1:0] page_addr;
  // verilator lint_off UNUSEDSIGNAL
  // The only UCI setting is 7 bits wide.
  logic [31:0] page_wdata;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0] page_rdata;

  // UCI_IRQ_STATUS
  // LLR_ERR and OUT_ERR sit between FATAL and REJECT.
  localparam int unsigned IRQ_W = 6;

  // RING REGISTERS
  wz_ring_regs #(
      .apb_req_t (apb_req_t),
      .apb_rsp_t (apb_rsp_t),
      .PAGE      (12'hC00),
      .ID_VALUE  (32'h575A_C100),
      .SLOT_IDX_W(UCI_SLOT_W),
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
      .irq_page_i     ({done_valid_i && out_err_i, done_valid_i && llr_err_i}),
      .busy_count_i   (busy_count_i),
      .abort_valid_o  (abort_valid_o),
      .abort_tag_o    (abort_tag_o),
      .abort_found_i  (abort_found_i),
      .page_wr_o      (page_wr),
      .page_addr_o    (page_addr),
      .page_wdata_o   (page_wdata),
      .page_rdata_i   (page_rdata),
      .irq_o          (irq_o)
  );

  // DTX THRESHOLD AND SEGMENT COUNTERS
  logic [DTX_THR_W-1:0] dtx_thresh_q;
  logic [31:0] cnt_blocks_q;
  logic [31:0] cnt_crc_fail_q;
  logic [31:0] cnt_dtx_q;

  function automatic logic [31:0] ones(input logic [UCI_MAX_SEG-1:0] bits);
    logic [31:0] count;
    count = '0;
    for (int unsigned i = 0; i < UCI_MAX_SEG; i++) count = count + 32'(bits[i]);
    return count;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dtx_thresh_q <= '0;
      cnt_blocks_q <= '0;
      cnt_crc_fail_q <= '0;
      cnt_dtx_q <= '0;
    end else begin
      if (page_wr && page_addr == A_DTX_THRESH) begin
        dtx_thresh_q <= page_wdata[DTX_THR_W-1:0];
      end
      if (done_valid_i) begin
        cnt_blocks_q   <= cnt_blocks_q + ones(decoded_i);
        cnt_crc_fail_q <= cnt_crc_fail_q + ones(crc_fail_i);
        cnt_dtx_q      <= cnt_dtx_q + ones(dtx_i);
      end
    end
  end

  always_comb begin
    case (page_addr)
      A_DTX_THRESH: page_rdata = 32'(dtx_thresh_q);
      A_CNT_BLOCKS: page_rdata = cnt_blocks_q;
      A_CNT_CRC_FAIL: page_rdata = cnt_crc_fail_q;
      A_CNT_DTX: page_rdata = cnt_dtx_q;
      default: page_rdata = '0;
    endcase
  end

  assign dtx_thresh_o = dtx_thresh_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_o |-> !cmpl_ok_i && !cmpl_fail_i)
  else $error("wz_ucq_regs: completion written while halted");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |->
                   (decoded_i & dtx_i) == '0 && (crc_fail_i & ~decoded_i) == '0)
  else $error("wz_ucq_regs: segment both decoded and DTX, or a CRC failure not decoded");
`endif

endmodule
