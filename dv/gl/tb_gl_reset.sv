// Gate-level check that every control output is known once reset is released.
`timescale 1ns / 1ps
`include "wz_gl_ports.svh"
module tb_gl_reset;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;

  logic                                clk = 1'b0;
  logic                                rst_n;
  logic [    `WZ_GL_WIDTH_LLR_REQ-1:0] llr_req;
  logic [    `WZ_GL_WIDTH_LLR_RSP-1:0] llr_rsp;
  logic [`WZ_GL_WIDTH_LLR_CMD_REQ-1:0] llr_cmd_req;
  logic [`WZ_GL_WIDTH_LLR_CMD_RSP-1:0] llr_cmd_rsp;
  logic [    `WZ_GL_WIDTH_SYS_REQ-1:0] sys_req;
  logic [    `WZ_GL_WIDTH_SYS_RSP-1:0] sys_rsp;
  logic [   `WZ_GL_WIDTH_HARQ_REQ-1:0] harq_req;
  logic [   `WZ_GL_WIDTH_HARQ_RSP-1:0] harq_rsp;
  logic [    `WZ_GL_WIDTH_APB_REQ-1:0] apb_req;
  logic [    `WZ_GL_WIDTH_APB_RSP-1:0] apb_rsp;
  logic                                irq;

  always #1.302 clk = ~clk;

  wz_top_gl u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_llr_req_i     (llr_req),
      .s_llr_rsp_o     (llr_rsp),
      .m_llr_req_o     (llr_cmd_req),
      .m_llr_rsp_i     (llr_cmd_rsp),
      .m_axi_sys_req_o (sys_req),
      .m_axi_sys_rsp_i (sys_rsp),
      .m_axi_harq_req_o(harq_req),
      .m_axi_harq_rsp_i(harq_rsp),
      .s_apb_req_i     (apb_req),
      .s_apb_rsp_o     (apb_rsp),
      .irq_o           (irq)
  );

  // CONTROL OUTPUTS
  localparam int unsigned OUTPUTS = 14;
  logic  [OUTPUTS-1:0] control;
  string               names   [OUTPUTS];

  initial begin
    names[0]  = "s_llr_rsp_o.tready";
    names[1]  = "m_llr_req_o.tvalid";
    names[2]  = "m_axi_sys_req_o.aw_valid";
    names[3]  = "m_axi_sys_req_o.w_valid";
    names[4]  = "m_axi_sys_req_o.b_ready";
    names[5]  = "m_axi_sys_req_o.ar_valid";
    names[6]  = "m_axi_sys_req_o.r_ready";
    names[7]  = "m_axi_harq_req_o.aw_valid";
    names[8]  = "m_axi_harq_req_o.w_valid";
    names[9]  = "m_axi_harq_req_o.b_ready";
    names[10] = "m_axi_harq_req_o.ar_valid";
    names[11] = "m_axi_harq_req_o.r_ready";
    names[12] = "s_apb_rsp_o.pready";
    names[13] = "irq_o";
  end

  assign control = {
    irq,
    apb_rsp[`WZ_GL_BIT_APB_PREADY],
    harq_req[`WZ_GL_BIT_HARQ_R_READY],
    harq_req[`WZ_GL_BIT_HARQ_AR_VALID],
    harq_req[`WZ_GL_BIT_HARQ_B_READY],
    harq_req[`WZ_GL_BIT_HARQ_W_VALID],
    harq_req[`WZ_GL_BIT_HARQ_AW_VALID],
    sys_req[`WZ_GL_BIT_SYS_R_READY],
    sys_req[`WZ_GL_BIT_SYS_AR_VALID],
    sys_req[`WZ_GL_BIT_SYS_B_READY],
    sys_req[`WZ_GL_BIT_SYS_W_VALID],
    sys_req[`WZ_GL_BIT_SYS_AW_VALID],
    llr_cmd_req[`WZ_GL_BIT_LLR_CMD_TVALID],
    llr_rsp[`WZ_GL_BIT_LLR_TREADY]
  };

  // STIMULUS
  // Inputs are idle and known, while every flop and macro word starts at X.
  int unsigned errors = 0;
  int unsigned checks = 0;
  logic [OUTPUTS-1:0] reported = '0;

  initial begin
    rst_n = 1'b0;
    llr_req = '0;
    llr_cmd_rsp = '0;
    sys_rsp = '0;
    harq_rsp = '0;
    apb_req = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      for (int i = 0; i < OUTPUTS; i++) begin
        checks++;
        if ($isunknown(control[i])) begin
          errors++;
          if (!reported[i]) begin
            $display("FAIL: %s is %b at cycle %0d after reset release", names[i], control[i],
                     cycle);
            reported[i] = 1'b1;
          end
        end
      end
    end

    for (int i = 0; i < OUTPUTS; i++) begin
      if (reported[i]) $display("%s: unknown", names[i]);
      else $display("%s: known", names[i]);
    end
    $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
