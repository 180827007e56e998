// Register structure of a job ring page, shared by the uplink, downlink and UCI pages.
module wz_ring_regs
  import wz_pkg::*;
#(
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t,
    parameter logic [APB_ADDR_W-1:0] PAGE = 12'h000,  // offset of the page's ID register
    parameter logic [31:0] ID_VALUE = 32'h575A_0100,
    parameter int unsigned SLOT_IDX_W = 3,
    parameter int unsigned IRQ_W = 7,  // IRQ_STATUS bits, from the completion level to REJECT
    parameter int unsigned CELLS = 1  // ring pages, one every 0x100 from PAGE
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
    output logic     [CELLS-1:0]                 running_o,
    output logic                                 halted_o,
    output addr_t    [CELLS-1:0]                 desc_base_o,
    output addr_t    [CELLS-1:0]                 cmpl_base_o,
    output logic     [CELLS-1:0][RING_IDX_W-1:0] ring_mask_o,
    output logic     [CELLS-1:0][RING_IDX_W-1:0] desc_head_o,
    output logic     [CELLS-1:0][RING_IDX_W-1:0] desc_tail_o,
    output logic     [CELLS-1:0][RING_IDX_W-1:0] cmpl_head_o,
    output logic     [CELLS-1:0][RING_IDX_W-1:0] cmpl_tail_o,
    input  logic     [CELLS-1:0]                 fetch_i,          // DESC_HEAD advances
    // job events
    input  logic     [CELLS-1:0]                 cmpl_ok_i,
    input  logic                      cmpl_fail_i,
    input  logic     [RING_IDX_W-1:0] cmpl_fail_idx_i,
    input  logic                      reject_i,         // validation rejected a job
    input  logic                      desc_err_i,       // validation of a descriptor error
    input  logic     [     IRQ_W-2:3] irq_page_i,       // causes of the page raised this cycle
    input  logic     [CELLS-1:0][SLOT_IDX_W:0] busy_count_i,  // jobs between the heads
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
  // The shared registers sit in the first page only. Every page has the ring registers of
  // its cell at the same offsets.
  localparam logic [7:0] O_ID = 8'h00;
  localparam logic [7:0] O_CTRL = 8'h04;
  localparam logic [7:0] O_STATUS = 8'h08;
  localparam logic [7:0] O_RESTART = 8'h0C;
  localparam logic [7:0] O_DESC_BASE_LO = 8'h10;
  localparam logic [7:0] O_DESC_BASE_HI = 8'h14;
  localparam logic [7:0] O_RING_LOG2 = 8'h18;
  localparam logic [7:0] O_DESC_TAIL = 8'h1C;
  localparam logic [7:0] O_DESC_HEAD = 8'h20;
  localparam logic [7:0] O_CMPL_BASE_LO = 8'h24;
  localparam logic [7:0] O_CMPL_BASE_HI = 8'h28;
  localparam logic [7:0] O_CMPL_HEAD = 8'h2C;
  localparam logic [7:0] O_CMPL_TAIL = 8'h30;
  localparam logic [7:0] O_IRQ_STATUS = 8'h40;
  localparam logic [7:0] O_IRQ_ENABLE = 8'h44;
  localparam logic [7:0] O_FATAL_INDEX = 8'h48;
  localparam logic [7:0] O_ABORT = 8'h50;
  localparam logic [7:0] O_ABORT_STATUS = 8'h54;
  localparam logic [7:0] O_CNT_DONE = 8'h70;
  localparam logic [7:0] O_CNT_REJECTED = 8'h74;
  localparam int unsigned PAGE_SEL_W = APB_ADDR_W - 8;

  // IRQ_STATUS BITS
  // Every page has the completion level, DESC_ERR and FATAL at the bottom and
  // REJECT at the top, with its own causes between them. The completion
  // levels of the other cells are read-only bits from IRQ_CELL_LEVEL + 1 up.
  localparam int unsigned IRQ_CMPL = 0;
  localparam int unsigned IRQ_DESC_ERR = 1;
  localparam int unsigned IRQ_FATAL = 2;
  localparam int unsigned IRQ_REJECT = IRQ_W - 1;
  localparam int unsigned IRQ_CELL_LEVEL = 12;

  logic [IRQ_W-1:1] irq_set;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DESC_ERR] = desc_err_i;
    irq_set[IRQ_FATAL] = cmpl_fail_i;
    irq_set[IRQ_REJECT-1:IRQ_FATAL+1] = irq_page_i;
    irq_set[IRQ_REJECT] = reject_i;
  end

  // per cell
  logic [CELLS-1:0] ring_en_q;
  logic [CELLS-1:0] cmpl_ie_q;
  logic [CELLS-1:0][ADDR_W-1:6] desc_base_q;
  logic [CELLS-1:0][ADDR_W-1:5] cmpl_base_q;
  logic [CELLS-1:0][3:0] ring_log2_q;
  logic [CELLS-1:0][RING_IDX_W-1:0] desc_tail_q;
  logic [CELLS-1:0][RING_IDX_W-1:0] desc_head_q;
  logic [CELLS-1:0][RING_IDX_W-1:0] cmpl_head_q;
  logic [CELLS-1:0][RING_IDX_W-1:0] cmpl_tail_q;
  // shared
  logic halted_q;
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
  logic [APB_ADDR_W-1:0] page_rel;  // address from PAGE
  logic [7:0] offset;
  logic [CELLS-1:0] page_hit;
  logic shared_hit;

  assign setup = apb_req_i.psel && !pready_q;
  assign access = apb_req_i.psel && apb_req_i.penable && pready_q;
  assign wr = access && apb_req_i.pwrite;
  assign addr = {apb_req_i.paddr[APB_ADDR_W-1:2], 2'b00};
  assign wdata = apb_req_i.pwdata;
  assign page_rel = addr - PAGE;
  assign offset = page_rel[7:0];

  always_comb begin
    for (int unsigned k = 0; k < CELLS; k++) begin
      page_hit[k] = page_rel[APB_ADDR_W-1:8] == PAGE_SEL_W'(k);
    end
  end

  assign shared_hit = page_hit[0];

  // RING GEOMETRY
  logic [CELLS-1:0][3:0] log2_eff;
  logic [CELLS-1:0][RING_IDX_W-1:0] ring_mask;
  logic [CELLS-1:0] cmpl_level;
  logic [IRQ_W-1:0] irq_view;

  always_comb begin
    for (int unsigned k = 0; k < CELLS; k++) begin
      log2_eff[k] = (ring_log2_q[k] == 4'd0 || ring_log2_q[k] > 4'(RING_LOG2_MAX)) ? 4'd1 :
          ring_log2_q[k];
      ring_mask[k] = RING_IDX_W'((17'd1 << log2_eff[k]) - 17'd1);
      cmpl_level[k] = (cmpl_head_q[k] != cmpl_tail_q[k]);
    end
  end

  always_comb begin
    irq_view = {irq_status_q, 1'b0};
    irq_view[IRQ_CMPL] = cmpl_level[0];
  end

  // REGISTERS OF EACH CELL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_en_q <= '0;
      cmpl_ie_q <= '0;
      desc_base_q <= '0;
      cmpl_base_q <= '0;
      ring_log2_q <= '0;
      desc_tail_q <= '0;
      desc_head_q <= '0;
      cmpl_head_q <= '0;
      cmpl_tail_q <= '0;
    end else begin
      for (int unsigned k = 0; k < CELLS; k++) begin
        if (wr && page_hit[k]) begin
          case (offset)
            O_CTRL: begin
              ring_en_q[k] <= wdata[0];
              cmpl_ie_q[k] <= wdata[1];
            end
            O_DESC_BASE_LO: desc_base_q[k][31:6] <= wdata[31:6];
            O_DESC_BASE_HI: desc_base_q[k][ADDR_W-1:32] <= wdata[ADDR_W-33:0];
            O_RING_LOG2: ring_log2_q[k] <= wdata[3:0];
            O_DESC_TAIL: desc_tail_q[k] <= wdata[RING_IDX_W-1:0];
            O_CMPL_BASE_LO: cmpl_base_q[k][31:5] <= wdata[31:5];
            O_CMPL_BASE_HI: cmpl_base_q[k][ADDR_W-1:32] <= wdata[ADDR_W-33:0];
            O_CMPL_TAIL: cmpl_tail_q[k] <= wdata[RING_IDX_W-1:0];
            default: ;
          endcase
        end
        if (fetch_i[k]) begin
          desc_head_q[k] <= desc_head_q[k] + 1'b1;
        end
        if (cmpl_ok_i[k]) begin
          cmpl_head_q[k] <= cmpl_head_q[k] + 1'b1;
        end
      end
    end
  end

  // SHARED REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      fatal_index_q <= '0;
      abort_status_q <= '0;
      cnt_done_q <= '0;
      cnt_rejected_q <= '0;
    end else begin
      if (wr && shared_hit && offset == O_IRQ_ENABLE) begin
        irq_enable_q <= wdata[IRQ_W-1:1];
      end

      // A cause raised in the cycle of its write-one-to-clear stays set.
      if (wr && shared_hit && offset == O_IRQ_STATUS) begin
        irq_status_q <= (irq_status_q & ~wdata[IRQ_W-1:1]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end

      // halt and restart of every cell
      if (cmpl_fail_i) begin
        halted_q <= 1'b1;
        fatal_index_q <= cmpl_fail_idx_i;
      end else if (wr && shared_hit && offset == O_RESTART && wdata[0]) begin
        halted_q <= 1'b0;
      end

      // abort outcome
      if (abort_valid_o) begin
        abort_status_q <= abort_found_i ? 2'b01 : 2'b10;
      end

      // counters
      if (|cmpl_ok_i) begin
        cnt_done_q <= cnt_done_q + 1'b1;
      end
      if (reject_i || desc_err_i) begin
        cnt_rejected_q <= cnt_rejected_q + 1'b1;
      end
    end
  end

  // READ DATA
  // The page's own causes and enables above the shared ones come in on page_rdata_i.
  logic [31:0] rdata;
  logic [31:0] cell_levels;

  always_comb begin
    cell_levels = '0;
    for (int unsigned k = 1; k < CELLS; k++) begin
      cell_levels[IRQ_CELL_LEVEL+k] = cmpl_level[k];
    end
  end

  always_comb begin
    rdata = page_rdata_i;
    if (shared_hit) begin
      case (offset)
        O_ID: rdata = ID_VALUE;
        O_STATUS: rdata = 32'({busy_count_i[0], 1'b0, (busy_count_i[0] == '0), halted_q, running_o[0]});
        O_RESTART: rdata = '0;
        O_IRQ_STATUS: rdata = 32'(irq_view) | cell_levels | page_rdata_i;
        O_IRQ_ENABLE: rdata = 32'({irq_enable_q, 1'b0}) | page_rdata_i;
        O_FATAL_INDEX: rdata = 32'(fatal_index_q);
        O_ABORT_STATUS: rdata = 32'(abort_status_q);
        O_CNT_DONE: rdata = cnt_done_q;
        O_CNT_REJECTED: rdata = cnt_rejected_q;
        default: ;
      endcase
    end
    for (int unsigned k = 0; k < CELLS; k++) begin
      if (page_hit[k]) begin
        case (offset)
          O_CTRL: rdata = {30'd0, cmpl_ie_q[k], ring_en_q[k]};
          O_STATUS: begin
            if (k != 0) rdata = {29'd0, (busy_count_i[k] == '0), halted_q, running_o[k]};
          end
          O_DESC_BASE_LO: rdata = {desc_base_q[k][31:6], 6'd0};
          O_DESC_BASE_HI: rdata = 32'(desc_base_q[k][ADDR_W-1:32]);
          O_RING_LOG2: rdata = 32'(ring_log2_q[k]);
          O_DESC_TAIL: rdata = 32'(desc_tail_q[k]);
          O_DESC_HEAD: rdata = 32'(desc_head_q[k]);
          O_CMPL_BASE_LO: rdata = {cmpl_base_q[k][31:5], 5'd0};
          O_CMPL_BASE_HI: rdata = 32'(cmpl_base_q[k][ADDR_W-1:32]);
          O_CMPL_HEAD: rdata = 32'(cmpl_head_q[k]);
          O_CMPL_TAIL: rdata = 32'(cmpl_tail_q[k]);
          default: ;
        endcase
      end
    end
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
      irq_q    <= |(cmpl_level & cmpl_ie_q) || |(irq_status_q & irq_enable_q);
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = pready_q;
    apb_rsp_o.prdata = pready_q ? rdata_q : '0;
    apb_rsp_o.pslverr = 1'b0;
  end

  // OUTPUTS
  always_comb begin
    for (int unsigned k = 0; k < CELLS; k++) begin
      running_o[k]   = ring_en_q[k] && !halted_q;
      desc_base_o[k] = {desc_base_q[k], 6'd0};
      cmpl_base_o[k] = {cmpl_base_q[k], 5'd0};
    end
  end

  assign halted_o = halted_q;
  assign ring_mask_o = ring_mask;
  assign desc_head_o = desc_head_q;
  assign desc_tail_o = desc_tail_q;
  assign cmpl_head_o = cmpl_head_q;
  assign cmpl_tail_o = cmpl_tail_q;
  assign abort_valid_o = wr && shared_hit && (offset == O_ABORT) && wdata[31];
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
  for (genvar k = 0; k < CELLS; k++) begin : g_cell_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (desc_head_q[k] - cmpl_head_q[k]) == RING_IDX_W'(busy_count_i[k]))
    else $error("wz_ring_regs: cell %0d has busy jobs other than those between its heads", k);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cmpl_ok_i) && !(|cmpl_ok_i && cmpl_fail_i))
  else $error("wz_ring_regs: completion both written and failed, or two written at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(reject_i && desc_err_i))
  else $error("wz_ring_regs: job both rejected and a descriptor error");
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_o.pready && !irq_o)
  else $error("wz_ring_regs: PREADY or irq high in reset");
`endif

endmodule
