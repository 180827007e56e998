// Elaboration-time listing of the top-level port widths and control bit positions.
module wz_gl_ports;
  import wz_pkg::*;

  // slang prints each $info line, and dv/gl/run.sh turns them into defines
  // for the Icarus bench, which cannot read the package.
  `define WZ_GL_WIDTH(NAME, TYPE) \
  $info("WZ_GL_WIDTH_%s %0d", `"NAME`", $bits(TYPE));

  `define WZ_GL_BIT(NAME, TYPE, FIELD) \
  function automatic int position_``NAME(); \
    TYPE value; \
    value = '0; \
    value.FIELD = 1'b1; \
    for (int i = 0; i < $bits(TYPE); i++) begin \
      if (value[i]) return i; \
    end \
    return -1; \
  endfunction \
  $info("WZ_GL_BIT_%s %0d", `"NAME`", position_``NAME());

  // WIDTHS
  `WZ_GL_WIDTH(LLR_REQ, llr_req_t)
  `WZ_GL_WIDTH(LLR_RSP, llr_rsp_t)
  `WZ_GL_WIDTH(LLR_CMD_REQ, llr_cmd_req_t)
  `WZ_GL_WIDTH(LLR_CMD_RSP, llr_cmd_rsp_t)
  `WZ_GL_WIDTH(SYS_REQ, axi_sys_req_t)
  `WZ_GL_WIDTH(SYS_RSP, axi_sys_rsp_t)
  `WZ_GL_WIDTH(HARQ_REQ, axi_harq_req_t)
  `WZ_GL_WIDTH(HARQ_RSP, axi_harq_rsp_t)
  `WZ_GL_WIDTH(APB_REQ, apb_req_t)
  `WZ_GL_WIDTH(APB_RSP, apb_rsp_t)

  // CONTROL BITS
  `WZ_GL_BIT(LLR_TREADY, llr_rsp_t, tready)
  `WZ_GL_BIT(LLR_CMD_TVALID, llr_cmd_req_t, tvalid)
  `WZ_GL_BIT(SYS_AW_VALID, axi_sys_req_t, aw_valid)
  `WZ_GL_BIT(SYS_W_VALID, axi_sys_req_t, w_valid)
  `WZ_GL_BIT(SYS_B_READY, axi_sys_req_t, b_ready)
  `WZ_GL_BIT(SYS_AR_VALID, axi_sys_req_t, ar_valid)
  `WZ_GL_BIT(SYS_R_READY, axi_sys_req_t, r_ready)
  `WZ_GL_BIT(HARQ_AW_VALID, axi_harq_req_t, aw_valid)
  `WZ_GL_BIT(HARQ_W_VALID, axi_harq_req_t, w_valid)
  `WZ_GL_BIT(HARQ_B_READY, axi_harq_req_t, b_ready)
  `WZ_GL_BIT(HARQ_AR_VALID, axi_harq_req_t, ar_valid)
  `WZ_GL_BIT(HARQ_R_READY, axi_harq_req_t, r_ready)
  `WZ_GL_BIT(APB_PREADY, apb_rsp_t, pready)

endmodule
