// Register structure of a job ring page, shared by the uplink, downlink and UCI pages.
module wz_ring_regs
  import wz_pkg::*;
#(
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t,
    parameter logic [APB_ADDR_W-1:0] PAGE = 12'h000,  // offset of the page's ID register
    parameter logic [31:0] ID_VALUE = 32'h575A_0100,
    parameter int unsigned SLOT_IDX_W = 3,
    parameter int unsigned IRQ_W = 7  // IRQ_STATUS bits, from the completion level to REJECT
) (
    input  logic                      clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // PPROT and PSTRB are ignored, whole words are written.
    input  apb_req_t                  apb_req_i,
    // verilator lint_on UNUSEDSIGNAL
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
    input  logic                      fetch_i,          // DESC_HEAD advances
    // job events
    input  logic                      cmpl_ok_i,
    input  logic                      cmpl_fail_i,
    input  logic     [RING_IDX_W-1:0] cmpl_fail_idx_i,
    input  logic                      reject_i,         // validation rejected a job
    input  logic                      desc_err_i,       // validation of a descriptor error
    input  logic     [     IRQ_W-2:3] irq_page_i,       // causes of the page raised this cycle
    input  logic     [  SLOT_IDX_W:0] busy_count_i,
    // abort request and its outcome
    output logic                      abort_valid_o,
    output logic     [     TAG_W-1:0] abort_tag_o,
    input  logic                      abort_found_i,
    // registers of the page beside the shared ones
    output logic                      page_wr_o,
    output logic     [APB_ADDR_W-1:0] page_addr_o,
    output logic     [APB_DATA_W-1:0] page_wdata_o,
    input  logic     [APB_DATA_W-1:0] page_rdata_i,     // read data of page_addr_o
    output logic                      irq_o
);

  // OFFSETS
  localparam logic [APB_ADDR_W-1:0] A_ID = PAGE;
  localparam logic [APB_ADDR_W-1:0] A_CTRL = PAGE + 12'h004;
  localparam logic [APB_ADDR_W-1:0] A_STATUS = PAGE + 12'h008;
  localparam logic [APB_ADDR_W-1:0] A_RESTART = PAGE + 12'h00C;
  localparam logic [APB_ADDR_W-1:0] A_DESC_BASE_LO = PAGE + 12'h010;
  localparam logic [APB_ADDR_W-1:0] A_DESC_BASE_HI = PAGE + 12'h014;
  localparam logic [APB_ADDR_W-1:0] A_RING_LOG2 = PAGE + 12'h018;
  localparam logic [APB_ADDR_W-1:0] A_DESC_TAIL = PAGE + 12'h01C;
  localparam logic [APB_ADDR_W-1:0] A_DESC_HEAD = PAGE + 12'h020;
  localparam logic [APB_ADDR_W-1:0] A_CMPL_BASE_LO = PAGE + 12'h024;
  localparam logic [APB_ADDR_W-1:0] A_CMPL_BASE_HI = PAGE + 12'h028;
  localparam logic [APB_ADDR_W-1:0] A_CMPL_HEAD = PAGE + 12'h02C;
  localparam logic [APB_ADDR_W-1:0] A_CMPL_TAIL = PAGE + 12'h030;
  localparam logic [APB_ADDR_W-1:0] A_IRQ_STATUS = PAGE + 12'h040;
  localparam logic [APB_ADDR_W-1:0] A_IRQ_ENABLE = PAGE + 12'h044;
  localparam logic [APB_ADDR_W-1:0] A_FATAL_INDEX = PAGE + 12'h048;
  localparam logic [APB_ADDR_W-1:0] A_ABORT = PAGE + 12'h050;
  localparam logic [APB_ADDR_W-1:0] A_ABORT_STATUS = PAGE + 12'h054;
  localparam logic [APB_ADDR_W-1:0] A_CNT_DONE = PAGE + 12'h070;
  localparam logic [APB_ADDR_W-1:0] A_CNT_REJECTED = PAGE + 12'h074;

  // IRQ_STATUS BITS
  // Every page has the completion level, DESC_ERR and FATAL at the bottom and
  // REJECT at the top, with its own causes between them.
  localparam int unsigned IRQ_CMPL = 0;
  localparam int unsigned IRQ_DESC_ERR = 1;
  localparam int unsigned IRQ_FATAL = 2;
  localparam int unsigned IRQ_REJECT = IRQ_W - 1;

  logic [IRQ_W-1:1] irq_set;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DESC_ERR] = desc_err_i;
    irq_set[IRQ_FATAL] = cmpl_fail_i;
    irq_set[IRQ_REJECT-1:IRQ_FATAL+1] = irq_page_i;
    irq_set[IRQ_REJECT] = reject_i;
  end

  logic ring_en_q;
  logic cmpl_ie_q;
  logic halted_q;
  logic [ADDR_W-1:6] desc_base_q;
  logic [ADDR_W-1:5] cmpl_base_q;
  logic [3:0] ring_log2_q;
  logic [RING_IDX_W-1:0] desc_tail_q;
  logic [RING_IDX_W-1:0] desc_head_q;
  logic [RING_IDX_W-1:0] cmpl_head_q;
  logic [RING_IDX_W-1:0] cmpl_tail_q;
  logic [IRQ_W-1:1] irq_status_q;
  logic [IRQ_W-1:1] irq_enable_q;
  logic [RING_IDX_W-1:0] fatal_index_q;
  logic [1:0] abort_status_q;
  logic [31:0] cnt_done_q;
  logic [31:0] cnt_rejected_q;
  logic [31:0] rdata_q;
  logic pready_q;
  logic irq_q;

  // APB DECODE
  logic setup;
  logic access;
  logic wr;
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0] wdata;

  assign setup = apb_req_i.psel && !pready_q;
  assign access = apb_req_i.psel && apb_req_i.penable && pready_q;
  assign wr = access && apb_req_i.pwrite;
  assign addr = {apb_req_i.paddr[APB_ADDR_W-1:2], 2'b00};
  assign wdata = apb_req_i.pwdata;

  // RING GEOMETRY
  logic [3:0] log2_eff;
  logic [RING_IDX_W-1:0] ring_mask;
  logic cmpl_level;
  logic [IRQ_W-1:0] irq_view;

  assign log2_eff   = (ring_log2_q == 4'd0 || ring_log2_q > 4'(RING_LOG2_MAX)) ? 4'd1 : ring_log2_q;
  assign ring_mask  = RING_IDX_W'((17'd1 << log2_eff) - 17'd1);
  assign cmpl_level = (cmpl_head_q != cmpl_tail_q);

  always_comb begin
    irq_view = {irq_status_q, 1'b0};
    irq_view[IRQ_CMPL] = cmpl_level;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_en_q <= 1'b0;
      cmpl_ie_q <= 1'b0;
      halted_q <= 1'b0;
      desc_base_q <= '0;
      cmpl_base_q <= '0;
      ring_log2_q <= '0;
      desc_tail_q <= '0;
      desc_head_q <= '0;
      cmpl_head_q <= '0;
      cmpl_tail_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      fatal_index_q <= '0;
      abort_status_q <= '0;
      cnt_done_q <= '0;
      cnt_rejected_q <= '0;
    end else begin
      // software writes
      if (wr) begin
        case (addr)
          A_CTRL: begin
            ring_en_q <= wdata[0];
            cmpl_ie_q <= wdata[1];
          end
          A_DESC_BASE_LO: desc_base_q[31:6] <= wdata[31:6];
          A_DESC_BASE_HI: desc_base_q[ADDR_W-1:32] <= wdata[ADDR_W-33:0];
          A_RING_LOG2: ring_log2_q <= wdata[3:0];
          A_DESC_TAIL: desc_tail_q <= wdata[RING_IDX_W-1:0];
          A_CMPL_BASE_LO: cmpl_base_q[31:5] <= wdata[31:5];
          A_CMPL_BASE_HI: cmpl_base_q[ADDR_W-1:32] <= wdata[ADDR_W-33:0];
          A_CMPL_TAIL: cmpl_tail_q <= wdata[RING_IDX_W-1:0];
          A_IRQ_ENABLE: irq_enable_q <= wdata[IRQ_W-1:1];
          default: ;
        endcase
      end

      // A cause raised in the cycle of its write-one-to-clear stays set.
      if (wr && addr == A_IRQ_STATUS) begin
        irq_status_q <= (irq_status_q & ~wdata[IRQ_W-1:1]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end

      // halt and restart
      if (cmpl_fail_i) begin
        halted_q <= 1'b1;
        fatal_index_q <= cmpl_fail_idx_i;
      end else if (wr && addr == A_RESTART && wdata[0]) begin
        halted_q <= 1'b0;
      end

      // ring indices
      if (fetch_i) begin
        desc_head_q <= desc_head_q + 1'b1;
      end
      if (cmpl_ok_i) begin
        cmpl_head_q <= cmpl_head_q + 1'b1;
      end

      // abort outcome
      if (abort_valid_o) begin
        abort_status_q <= abort_found_i ? 2'b01 : 2'b10;
      end

      // counters
      if (cmpl_ok_i) begin
        cnt_done_q <= cnt_done_q + 1'b1;
      end
      if (reject_i || desc_err_i) begin
        cnt_rejected_q <= cnt_rejected_q + 1'b1;
      end
    end
  end

  // READ DATA
  logic [31:0] rdata;

  always_comb begin
    rdata = '0;
    case (addr)
      A_ID: rdata = ID_VALUE;
      A_CTRL: rdata = {30'd0, cmpl_ie_q, ring_en_q};
      A_STATUS: rdata = 32'({busy_count_i, 1'b0, (busy_count_i == '0), halted_q, running_o});
      A_DESC_BASE_LO: rdata = {desc_base_q[31:6], 6'd0};
      A_DESC_BASE_HI: rdata = 32'(desc_base_q[ADDR_W-1:32]);
      A_RING_LOG2: rdata = 32'(ring_log2_q);
      A_DESC_TAIL: rdata = 32'(desc_tail_q);
      A_DESC_HEAD: rdata = 32'(desc_head_q);
      A_CMPL_BASE_LO: rdata = {cmpl_base_q[31:5], 5'd0};
      A_CMPL_BASE_HI: rdata = 32'(cmpl_base_q[ADDR_W-1:32]);
      A_CMPL_HEAD: rdata = 32'(cmpl_head_q);
      A_CMPL_TAIL: rdata = 32'(cmpl_tail_q);
      A_IRQ_STATUS: rdata = 32'(irq_view);
      A_IRQ_ENABLE: rdata = 32'({irq_enable_q, 1'b0});
      A_FATAL_INDEX: rdata = 32'(fatal_index_q);
      A_ABORT_STATUS: rdata = 32'(abort_status_q);
      A_CNT_DONE: rdata = cnt_done_q;
      A_CNT_REJECTED: rdata = cnt_rejected_q;
      default: rdata = page_rdata_i;
    endcase
  end

  // Read data and PREADY are registered in the setup phase, so that no APB
  // input reaches an APB output in the same cycle. A transfer whose setup
  // phase fell in reset gets one wait state instead of hanging.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q  <= '0;
      pready_q <= 1'b0;
      irq_q    <= 1'b0;
    end else begin
      if (setup) begin
        rdata_q <= apb_req_i.pwrite ? '0 : rdata;
      end
      pready_q <= setup;
      irq_q    <= (cmpl_level && cmpl_ie_q) || |(irq_status_q & irq_enable_q);
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = pready_q;
    apb_rsp_o.prdata = pready_q ? rdata_q : '0;
    apb_rsp_o.pslverr = 1'b0;
  end

  // OUTPUTS
  assign running_o = ring_en_q && !halted_q;
  assign halted_o = halted_q;
  assign desc_base_o = {desc_base_q, 6'd0};
  assign cmpl_base_o = {cmpl_base_q, 5'd0};
  assign ring_mask_o = ring_mask;
  assign desc_head_o = desc_head_q;
  assign desc_tail_o = desc_tail_q;
  assign cmpl_head_o = cmpl_head_q;
  assign cmpl_tail_o = cmpl_tail_q;
  assign abort_valid_o = wr && (addr == A_ABORT) && wdata[31];
  assign abort_tag_o = wdata[TAG_W-1:0];
  assign page_wr_o = wr;
  assign page_addr_o = addr;
  assign page_wdata_o = wdata;
  assign irq_o = irq_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable)
  else $error("wz_ring_regs: PREADY outside the access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !apb_rsp_o.pslverr)
  else $error("wz_ring_regs: PSLVERR raised");
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ))
  else $error("wz_ring_regs: APB setup phase not followed by its access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (desc_head_q - cmpl_head_q) == RING_IDX_W'(busy_count_i))
  else $error("wz_ring_regs: busy slots differ from jobs between the heads");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmpl_ok_i && cmpl_fail_i))
  else $error("wz_ring_regs: completion both written and failed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(reject_i && desc_err_i))
  else $error("wz_ring_regs: job both rejected and a descriptor error");
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_o.pready && !irq_o)
  else $error("wz_ring_regs: PREADY or irq high in reset");
`endif

endmodule
