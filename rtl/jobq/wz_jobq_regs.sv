// Uplink register pages: the ring registers of every cell with the uplink settings, time base and causes.
module wz_jobq_regs
  import wz_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t,
    localparam int unsigned CELLS = CFG.cells
) (
    input  logic                                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  apb_req_t                              apb_req_i,
    output apb_rsp_t                              apb_rsp_o,
    // ring state seen by the fetch logic
    output logic     [CELLS-1:0]                  running_o,
    output addr_t    [CELLS-1:0]                  desc_base_o,
    output logic     [CELLS-1:0][ RING_IDX_W-1:0] ring_mask_o,
    output logic     [CELLS-1:0][ RING_IDX_W-1:0] desc_head_o,
    output logic     [CELLS-1:0][ RING_IDX_W-1:0] desc_tail_o,
    output logic     [CELLS-1:0][ RING_IDX_W-1:0] cmpl_tail_o,
    input  logic     [CELLS-1:0]                  fetch_i,          // DESC_HEAD advances
    // job events
    input  logic                                  cmpl_ok_i,
    input  logic                                  cmpl_fail_i,
    input  logic     [RING_IDX_W-1:0]             cmpl_fail_idx_i,
    input  logic     [    CELL_W-1:0]             cmpl_cell_i = '0,  // cell of the completion
    input  logic                                  cmpl_miss_i = 1'b0,  // status DEADLINE or flag LATE
    input  logic                                  reject_i,
    input  logic                                  desc_err_i,
    input  wz_events_t                            events_i,
    input  logic     [CELLS-1:0][     SLOT_W:0]   busy_count_i,     // jobs between the heads
    // abort request and its outcome
    output logic                                  abort_valid_o,
    output logic     [     TAG_W-1:0]             abort_tag_o,
    input  logic                                  abort_found_i,
    // time base and scheduling settings
    output logic                                  time_change_o,    // TIME ticked or was written
    output logic     [CELLS-1:0][   SLACK_W-1:0]  slack_o,
    // values for the other units
    output wz_regs_t                              regs_o,
    output logic                                  irq_o
);

  // PAGE REGISTERS
  localparam logic [APB_ADDR_W-1:0] A_DTX_THRESH = 12'h060;
  localparam logic [APB_ADDR_W-1:0] A_TIMEOUT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] A_CNT_DROPPED = 12'h078;
  localparam logic [APB_ADDR_W-1:0] A_CNT_BLK_FAIL = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] A_CNT_HARQ_ERR = 12'h080;
  localparam logic [APB_ADDR_W-1:0] A_MODE = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] A_TIME = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] A_TIME_DIV = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] A_FATAL_CELL = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] A_IRQ_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] A_IRQ_ENABLE = 12'h044;

  // registers of each cell page, at 0x100 per cell
  localparam logic [7:0] O_CTRL = 8'h04;
  localparam logic [7:0] O_SLACK = 8'h90;
  localparam logic [7:0] O_CNT_CMPL = 8'h94;
  localparam logic [7:0] O_CNT_MISS = 8'h98;
  localparam int unsigned MODE_IDLE_BIT = 8;

  logic halted;
  addr_t [CELLS-1:0] cmpl_base;
  logic page_wr;
  logic [APB_ADDR_W-1:0] page_addr;
  // verilator lint_off UNUSEDSIGNAL
  // The widest uplink setting is 32 bits only for TIME.
  logic [31:0] page_wdata;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0] page_rdata;
  logic ring_irq;

  // IRQ_STATUS
  // STRAY, HARQ_ERR and OUT_ERR sit between FATAL and REJECT. MODE_ERR and the
  // miss causes of the cells sit above REJECT and are kept here.
  localparam int unsigned IRQ_W = 7;
  localparam int unsigned IRQ_MODE_ERR = 7;
  localparam int unsigned IRQ_MISS = 8;
  localparam int unsigned IRQ_TOP = IRQ_MISS + MAX_CELLS - 1;

  // RING REGISTERS
  logic [CELLS-1:0] cmpl_ok_cell;

  always_comb begin
    cmpl_ok_cell = '0;
    cmpl_ok_cell[cmpl_cell_i] = cmpl_ok_i;
  end

  wz_ring_regs #(
      .apb_req_t (apb_req_t),
      .apb_rsp_t (apb_rsp_t),
      .PAGE      (12'h000),
      .ID_VALUE  (32'h575A_0100),
      .SLOT_IDX_W(SLOT_W),
      .IRQ_W     (IRQ_W),
      .CELLS     (CELLS)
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
      .cmpl_ok_i      (cmpl_ok_cell),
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
      .irq_o          (ring_irq)
  );

  // CELL PAGE DECODE
  logic [CELLS-1:0] cell_page;
  logic [7:0] offset;

  assign offset = page_addr[7:0];

  always_comb begin
    for (int unsigned k = 0; k < CELLS; k++) begin
      cell_page[k] = page_addr[APB_ADDR_W-1:8] == (APB_ADDR_W - 8)'(k);
    end
  end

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

  // CELL SETTINGS AND COUNTERS
  // RING_EN is mirrored here for MODE.IDLE, because the ring block only shows it through
  // RUNNING, which also falls while the rings are halted.
  logic [CELLS-1:0] enabled_q;
  logic [CELLS-1:0][SLACK_W-1:0] slack_q;
  logic [CELLS-1:0][31:0] cnt_cmpl_q;
  logic [CELLS-1:0][31:0] cnt_miss_q;
  logic [CELLS-1:0] miss_cell;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= '0;
      slack_q <= {CELLS{SLACK_W'(SLACK_RESET)}};
      cnt_cmpl_q <= '0;
      cnt_miss_q <= '0;
    end else begin
      for (int unsigned k = 0; k < CELLS; k++) begin
        if (page_wr && cell_page[k] && offset == O_CTRL) begin
          enabled_q[k] <= page_wdata[0];
        end
        if (page_wr && cell_page[k] && offset == O_SLACK) begin
          slack_q[k] <= page_wdata[SLACK_W-1:0];
        end
        if (cmpl_ok_cell[k]) begin
          cnt_cmpl_q[k] <= cnt_cmpl_q[k] + 1'b1;
        end
        if (miss_cell[k]) begin
          cnt_miss_q[k] <= cnt_miss_q[k] + 1'b1;
        end
      end
    end
  end

  assign miss_cell = cmpl_miss_i ? cmpl_ok_cell : '0;
  assign slack_o   = slack_q;

  // MODE
  // A MODE write is taken only while every cell is disabled and no job is in the block.
  logic deadline_mode_q;
  logic mode_idle;
  logic mode_wr;
  logic mode_err;
  logic [CELLS-1:0] cell_empty;

  always_comb begin
    for (int unsigned k = 0; k < CELLS; k++) begin
      cell_empty[k] = (busy_count_i[k] == '0);
    end
  end

  assign mode_idle = (enabled_q == '0) && (&cell_empty);
  assign mode_wr   = page_wr && page_addr == A_MODE;
  assign mode_err  = mode_wr && !mode_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deadline_mode_q <= 1'b0;
    end else if (mode_wr && mode_idle) begin
      deadline_mode_q <= page_wdata[0];
    end
  end

  // TIME BASE
  logic [TIME_W-1:0] time_q;
  logic [TIME_DIV_W-1:0] time_div_q;
  logic [TIME_DIV_W-1:0] div_count_q;
  logic time_wr;
  logic tick;
  logic time_change_q;

  assign time_wr = page_wr && page_addr == A_TIME;
  assign tick = (div_count_q >= time_div_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
      time_div_q <= '0;
      div_count_q <= '0;
      time_change_q <= 1'b0;
    end else begin
      if (page_wr && page_addr == A_TIME_DIV) begin
        time_div_q <= page_wdata[TIME_DIV_W-1:0];
      end
      if (time_wr) begin
        time_q <= page_wdata[TIME_W-1:0];
        div_count_q <= '0;
      end else if (tick) begin
        time_q <= time_q + 1'b1;
        div_count_q <= '0;
      end else begin
        div_count_q <= div_count_q + 1'b1;
      end
      time_change_q <= time_wr || tick;
    end
  end

  assign time_change_o = time_change_q;

  // CAUSES ABOVE REJECT
  logic [IRQ_TOP:IRQ_MODE_ERR] irq_high_q;
  logic [IRQ_TOP:IRQ_MODE_ERR] irq_high_en_q;
  logic [IRQ_TOP:IRQ_MODE_ERR] irq_high_set;
  logic [CELL_W-1:0] fatal_cell_q;
  logic irq_high_out_q;

  always_comb begin
    irq_high_set = '0;
    irq_high_set[IRQ_MODE_ERR] = mode_err;
    irq_high_set[IRQ_MISS+:CELLS] = miss_cell;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_high_q <= '0;
      irq_high_en_q <= '0;
      fatal_cell_q <= '0;
      irq_high_out_q <= 1'b0;
    end else begin
      if (page_wr && page_addr == A_IRQ_STATUS) begin
        irq_high_q <= (irq_high_q & ~page_wdata[IRQ_TOP:IRQ_MODE_ERR]) | irq_high_set;
      end else begin
        irq_high_q <= irq_high_q | irq_high_set;
      end
      if (page_wr && page_addr == A_IRQ_ENABLE) begin
        irq_high_en_q <= page_wdata[IRQ_TOP:IRQ_MODE_ERR];
      end
      if (cmpl_fail_i) begin
        fatal_cell_q <= cmpl_cell_i;
      end
      irq_high_out_q <= |(irq_high_q & irq_high_en_q);
    end
  end

  assign irq_o = ring_irq || irq_high_out_q;

  // READ DATA
  always_comb begin
    page_rdata = '0;
    case (page_addr)
      A_DTX_THRESH: page_rdata = 32'(dtx_thresh_q);
      A_TIMEOUT: page_rdata = 32'(timeout_q);
      A_CNT_DROPPED: page_rdata = cnt_dropped_q;
      A_CNT_BLK_FAIL: page_rdata = cnt_blk_fail_q;
      A_CNT_HARQ_ERR: page_rdata = cnt_harq_err_q;
      A_IRQ_STATUS: page_rdata = 32'({irq_high_q, IRQ_MODE_ERR'(0)});
      A_IRQ_ENABLE: page_rdata = 32'({irq_high_en_q, IRQ_MODE_ERR'(0)});
      A_MODE: page_rdata = (32'(mode_idle) << MODE_IDLE_BIT) | 32'(deadline_mode_q);
      A_TIME: page_rdata = time_q;
      A_TIME_DIV: page_rdata = 32'(time_div_q);
      A_FATAL_CELL: page_rdata = 32'(fatal_cell_q);
      default: ;
    endcase
    for (int unsigned k = 0; k < CELLS; k++) begin
      if (cell_page[k]) begin
        case (offset)
          O_SLACK: page_rdata = 32'(slack_q[k]);
          O_CNT_CMPL: page_rdata = cnt_cmpl_q[k];
          O_CNT_MISS: page_rdata = cnt_miss_q[k];
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    regs_o = '0;
    regs_o.dtx_thresh = dtx_thresh_q;
    regs_o.timeout = timeout_q;
    // Only cell 0 is seen downstream in in-order mode.
    for (int unsigned k = 0; k < CELLS; k++) begin
      if (k == 0 || deadline_mode_q) begin
        regs_o.cmpl_base[k] = cmpl_base[k];
        regs_o.ring_mask[k] = ring_mask_o[k];
      end
    end
    regs_o.rings_running = !halted;
    regs_o.deadline_mode = deadline_mode_q;
    regs_o.time_now = time_q;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_fail_i |=> !regs_o.rings_running)
  else $error("wz_jobq_regs: rings still running after a completion write error");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmpl_ok_i && cmpl_fail_i))
  else $error("wz_jobq_regs: completion both written and failed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(cmpl_cell_i) < CELLS)
  else $error("wz_jobq_regs: completion of cell %0d past the cell count", cmpl_cell_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(deadline_mode_q) |-> $past(mode_idle))
  else $error("wz_jobq_regs: mode changed while the block was not idle");
`endif

endmodule
