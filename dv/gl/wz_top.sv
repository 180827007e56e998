// Stand-in for wz_top that runs the synthesized netlist inside the top-level testbench.
module wz_top
  import wz_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The netlist is synthesized at its own configuration, so CFG only keeps
    // the testbench's parameter list valid.
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    // verilator lint_on UNUSEDPARAM
    parameter type llr_req_t = wz_pkg::llr_req_t,
    parameter type llr_rsp_t = wz_pkg::llr_rsp_t,
    parameter type llr_cmd_req_t = wz_pkg::llr_cmd_req_t,
    parameter type llr_cmd_rsp_t = wz_pkg::llr_cmd_rsp_t,
    parameter type sys_req_t = wz_pkg::axi_sys_req_t,
    parameter type sys_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter type harq_req_t = wz_pkg::axi_harq_req_t,
    parameter type harq_rsp_t = wz_pkg::axi_harq_rsp_t,
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  llr_req_t  s_llr_req_i,
    output llr_rsp_t  s_llr_rsp_o,
    output llr_cmd_req_t m_llr_req_o,
    input  llr_cmd_rsp_t m_llr_rsp_i,
    output sys_req_t  m_axi_sys_req_o,
    input  sys_rsp_t  m_axi_sys_rsp_i,
    output harq_req_t m_axi_harq_req_o,
    input  harq_rsp_t m_axi_harq_rsp_i,
    input  apb_req_t  s_apb_req_i,
    output apb_rsp_t  s_apb_rsp_o,
    output logic      irq_o
);

  wz_top_gl u_netlist (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_llr_req_i     (s_llr_req_i),
      .s_llr_rsp_o     (s_llr_rsp_o),
      .m_llr_req_o     (m_llr_req_o),
      .m_llr_rsp_i     (m_llr_rsp_i),
      .m_axi_sys_req_o (m_axi_sys_req_o),
      .m_axi_sys_rsp_i (m_axi_sys_rsp_i),
      .m_axi_harq_req_o(m_axi_harq_req_o),
      .m_axi_harq_rsp_i(m_axi_harq_rsp_i),
      .s_apb_req_i     (s_apb_req_i),
      .s_apb_rsp_o     (s_apb_rsp_o),
      .irq_o           (irq_o)
  );

  // ENGINE HANDSHAKES
  // The testbench watches these four engine nets for its engine balance
  // check. Synthesis kept none of their names, so they are tied low here and
  // dv/gl/run.sh refuses the engine_balance test, the one that reads them.
  for (genvar e = 0; e < 2; e++) begin : g_engine
    if (1) begin : u_engine
      logic start_valid_i;
      logic start_ready_o;
      logic res_valid_o;
      logic res_ready_i;

      assign start_valid_i = 1'b0;
      assign start_ready_o = 1'b0;
      assign res_valid_o   = 1'b0;
      assign res_ready_i   = 1'b0;
    end
  end

endmodule
