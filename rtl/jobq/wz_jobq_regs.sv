// Uplink register page: the shared ring registers with the uplink settings, counters and causes.
module wz_jobq_regs
  import wz_pkg::*;
#(
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t
) (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  apb_req_t                    apb_req_i,
    output apb_rsp_t                    apb_rsp_o,
    // ring state seen by the fetch logic
    output logic                        running_o,
    output addr_t                       desc_base_o,
    output logic       [RING_IDX_W-1:0] ring_mask_o,
    output logic       [RING_IDX_W-1:0] desc_head_o,
    output logic       [RING_IDX_W-1:0] desc_tail_o,
    output logic       [RING_IDX_W-1:0] cmpl_tail_o,
    input  logic                        fetch_i,          // DESC_HEAD advances
    // job events
    input  logic                        cmpl_ok_i,
    input  logic                        cmpl_fail_i,
    input  logic       [RING_IDX_W-1:0] cmpl_fail_idx_i,
    input  logic                        reject_i,
    input  logic                        desc_err_i,
    input  wz_events_t                  events_i,
    input  logic       [      SLOT_W:0] busy_count_i,
    // abort request and its outcome
    output logic                        abort_valid_o,
    output logic       [     TAG_W-1:0] abort_tag_o,
    input  logic                        abort_found_i,
    // values for the other units
    output wz_regs_t                    regs_o,
    output logic                        irq_o
);

  // PAGE REGISTERS
  localparam logic [APB_ADDR_W-1:0] A_DTX_THRESH = 12'h060;
  localparam logic [APB_ADDR_W-1:0] A_TIMEOUT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] A_CNT_DROPPED = 12'h078;
  localparam logic [APB_ADDR_W-1:0] A_CNT_BLK_FAIL = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] A_CNT_HARQ_ERR = 12'h080;

  logic halted;
  addr_t cmpl_base;
  logic page_wr;
  logic [APB_ADDR_W-1:0] page_addr;
  // verilator lint_off UNUSEDSIGNAL
  // The widest uplink setting is 24 bits.
  logic [31:0] page_wdata;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0] page_rdata;

  // IRQ_STATUS
  // STRAY, HARQ_ERR and OUT_ERR sit between FATAL and REJECT.
  localparam int unsigned IRQ_W = 7;

  // RING REGISTERS
  wz_ring_regs #(
      .apb_req_t (apb_req_t),
      .apb_rsp_t (apb_rsp_t),
      .PAGE      (12'h000),
      .ID_VALUE  (32'h575A_0100),
      .SLOT_IDX_W(SLOT_W),
      .IRQ_W     (IRQ_W)
  ) u_ring (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .running_o      (running_o),
      .halted_o       (halted),
      .desc_base_o    (desc_base_o),
      .cmpl_base_o    (cmpl_base),
      .ring_mask_o    (ring_mask_o),
      .desc_head_o    (desc_head_o),
      .desc_tail_o    (desc_tail_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .cmpl_head_o    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .cmpl_tail_o    (cmpl_tail_o),
      .fetch_i        (fetch_i),
      .cmpl_ok_i      (cmpl_ok_i),
      .cmpl_fail_i    (cmpl_fail_i),
      .cmpl_fail_idx_i(cmpl_fail_idx_i),
      .reject_i       (reject_i),
      .desc_err_i     (desc_err_i),
      .irq_page_i     ({events_i.out_err, events_i.harq_err, events_i.stray_beat}),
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

  // UPLINK SETTINGS AND COUNTERS
  logic [DTX_THR_W-1:0] dtx_thresh_q;
  logic [TIMEOUT_W-1:0] timeout_q;
  logic [31:0] cnt_dropped_q;
  logic [31:0] cnt_blk_fail_q;
  logic [31:0] cnt_harq_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dtx_thresh_q <= '0;
      timeout_q <= '0;
      cnt_dropped_q <= '0;
      cnt_blk_fail_q <= '0;
      cnt_harq_err_q <= '0;
    end else begin
      if (page_wr && page_addr == A_DTX_THRESH) begin
        dtx_thresh_q <= page_wdata[DTX_THR_W-1:0];
      end
      if (page_wr && page_addr == A_TIMEOUT) begin
        timeout_q <= page_wdata[TIMEOUT_W-1:0];
      end
      if (events_i.stray_beat) begin
        cnt_dropped_q <= cnt_dropped_q + 1'b1;
      end
      if (events_i.blk_fail) begin
        cnt_blk_fail_q <= cnt_blk_fail_q + 1'b1;
      end
      if (events_i.harq_err) begin
        cnt_harq_err_q <= cnt_harq_err_q + 1'b1;
      end
    end
  end

  always_comb begin
    case (page_addr)
      A_DTX_THRESH: page_rdata = 32'(dtx_thresh_q);
      A_TIMEOUT: page_rdata = 32'(timeout_q);
      A_CNT_DROPPED: page_rdata = cnt_dropped_q;
      A_CNT_BLK_FAIL: page_rdata = cnt_blk_fail_q;
      A_CNT_HARQ_ERR: page_rdata = cnt_harq_err_q;
      default: page_rdata = '0;
    endcase
  end

  always_comb begin
    regs_o = '0;
    regs_o.dtx_thresh = dtx_thresh_q;
    regs_o.timeout = timeout_q;
    regs_o.cmpl_base[0] = cmpl_base;
    regs_o.ring_mask[0] = ring_mask_o;
    regs_o.rings_running = !halted;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_fail_i |=> !regs_o.rings_running)
  else $error("wz_jobq_regs: rings still running after a completion write error");
`endif

endmodule
