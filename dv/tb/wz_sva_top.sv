// Port assertions bound into wz_top.
module wz_sva_top
  import wz_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input llr_req_t      s_llr_req_i,
    input llr_rsp_t      s_llr_rsp_o,
    input axi_sys_req_t  m_axi_sys_req_o,
    input axi_sys_rsp_t  m_axi_sys_rsp_i,
    input axi_harq_req_t m_axi_harq_req_o,
    input axi_harq_rsp_t m_axi_harq_rsp_i,
    input apb_req_t      s_apb_req_i,
    input apb_rsp_t      s_apb_rsp_o,
    input logic          irq_o
);

  localparam logic [2:0] SYS_SIZE = 3'($clog2(SYS_DATA_W / 8));
  localparam logic [2:0] HARQ_SIZE = 3'($clog2(HARQ_DATA_W / 8));

  // UCI requesters of the system port (interface specification, UCI system port)
  localparam logic [SYS_ID_W-1:0] ID_UCI_QUEUE = SYS_ID_W'(5);
  localparam logic [SYS_ID_W-1:0] ID_UCI_LLR = SYS_ID_W'(6);
  localparam logic [SYS_ID_W-1:0] ID_UCI_PAYLOAD = SYS_ID_W'(7);

  function automatic bit inside_4k(addr_t addr, logic [7:0] len, int unsigned bytes);
    return int'(addr[11:0]) + (int'(len) + 1) * bytes <= 4096;
  endfunction

  logic outputs_quiet;

  assign outputs_quiet = !s_llr_rsp_o.tready && !s_apb_rsp_o.pready && !irq_o &&
      !m_axi_sys_req_o.ar_valid && !m_axi_sys_req_o.aw_valid && !m_axi_sys_req_o.w_valid &&
      !m_axi_sys_req_o.r_ready && !m_axi_sys_req_o.b_ready && !m_axi_harq_req_o.ar_valid &&
      !m_axi_harq_req_o.aw_valid && !m_axi_harq_req_o.w_valid && !m_axi_harq_req_o.r_ready &&
      !m_axi_harq_req_o.b_ready;

  // RESET
  assert property (@(posedge clk) !rst_n |-> outputs_quiet)
  else $error("sva: output active during reset");
  assert property (@(posedge clk) $rose(rst_n) |-> outputs_quiet ##1 outputs_quiet)
  else $error("sva: output active in the synchronizer cycles after reset");

  // SYSTEM PORT
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_sys_req_o.ar_valid && !m_axi_sys_rsp_i.ar_ready |=>
                   m_axi_sys_req_o.ar_valid && $stable(
      m_axi_sys_req_o.ar
  ))
  else $error("sva: sys AR dropped or changed before ARREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_sys_req_o.aw_valid && !m_axi_sys_rsp_i.aw_ready |=>
                   m_axi_sys_req_o.aw_valid && $stable(
      m_axi_sys_req_o.aw
  ))
  else $error("sva: sys AW dropped or changed before AWREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_sys_req_o.w_valid && !m_axi_sys_rsp_i.w_ready |=>
                   m_axi_sys_req_o.w_valid && $stable(
      m_axi_sys_req_o.w
  ))
  else $error("sva: sys W dropped or changed before WREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_sys_req_o.ar_valid |-> m_axi_sys_req_o.ar.id inside {
                     SYS_ID_JOBQ, SYS_ID_DLQ, SYS_ID_ENC_SRC, ID_UCI_QUEUE, ID_UCI_LLR} &&
                   m_axi_sys_req_o.ar.burst == BURST_INCR &&
                   m_axi_sys_req_o.ar.size == SYS_SIZE &&
                   inside_4k(
      m_axi_sys_req_o.ar.addr, m_axi_sys_req_o.ar.len, SYS_DATA_W / 8
  ))
  else $error("sva: sys AR with a wrong ID, burst, size or 4 KB crossing");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_sys_req_o.aw_valid |-> m_axi_sys_req_o.aw.id inside {
                     SYS_ID_OUT, SYS_ID_DLQ, SYS_ID_RM, ID_UCI_QUEUE, ID_UCI_PAYLOAD} &&
                   m_axi_sys_req_o.aw.burst == BURST_INCR &&
                   m_axi_sys_req_o.aw.size == SYS_SIZE &&
                   inside_4k(
      m_axi_sys_req_o.aw.addr, m_axi_sys_req_o.aw.len, SYS_DATA_W / 8
  ))
  else $error("sva: sys AW with a wrong ID, burst, size or 4 KB crossing");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_sys_req_o.w_valid && !m_axi_sys_req_o.w.last |->
                   &m_axi_sys_req_o.w.strb)
  else $error("sva: sys write strobes partial before the last beat");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_sys_rsp_i.b_valid |-> m_axi_sys_req_o.b_ready)
  else $error("sva: sys BREADY low with a response pending");

  // Descriptor storage may hold RREADY low for one cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_sys_rsp_i.r_valid && !m_axi_sys_req_o.r_ready |=>
                   m_axi_sys_req_o.r_ready)
  else $error("sva: sys RREADY low for more than one cycle");

  // HARQ PORT
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_harq_req_o.ar_valid && !m_axi_harq_rsp_i.ar_ready |=>
                   m_axi_harq_req_o.ar_valid && $stable(
      m_axi_harq_req_o.ar
  ))
  else $error("sva: harq AR dropped or changed before ARREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_harq_req_o.aw_valid && !m_axi_harq_rsp_i.aw_ready |=>
                   m_axi_harq_req_o.aw_valid && $stable(
      m_axi_harq_req_o.aw
  ))
  else $error("sva: harq AW dropped or changed before AWREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_harq_req_o.w_valid && !m_axi_harq_rsp_i.w_ready |=>
                   m_axi_harq_req_o.w_valid && $stable(
      m_axi_harq_req_o.w
  ))
  else $error("sva: harq W dropped or changed before WREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_harq_req_o.ar_valid |-> m_axi_harq_req_o.ar.id == 0 &&
                   m_axi_harq_req_o.ar.burst == BURST_INCR &&
                   m_axi_harq_req_o.ar.size == HARQ_SIZE &&
                   inside_4k(
      m_axi_harq_req_o.ar.addr, m_axi_harq_req_o.ar.len, HARQ_DATA_W / 8
  ))
  else $error("sva: harq AR with a wrong ID, burst, size or 4 KB crossing");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_harq_req_o.aw_valid |-> m_axi_harq_req_o.aw.id == 1 &&
                   m_axi_harq_req_o.aw.burst == BURST_INCR &&
                   m_axi_harq_req_o.aw.size == HARQ_SIZE &&
                   inside_4k(
      m_axi_harq_req_o.aw.addr, m_axi_harq_req_o.aw.len, HARQ_DATA_W / 8
  ))
  else $error("sva: harq AW with a wrong ID, burst, size or 4 KB crossing");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_harq_req_o.w_valid |-> &m_axi_harq_req_o.w.strb)
  else $error("sva: harq write strobes not all set");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_harq_rsp_i.r_valid |-> m_axi_harq_req_o.r_ready)
  else $error("sva: harq RREADY low with read data pending");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_harq_rsp_i.b_valid |-> m_axi_harq_req_o.b_ready)
  else $error("sva: harq BREADY low with a response pending");

  // STREAM AND APB
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_llr_req_i.tvalid && !s_llr_rsp_o.tready |=>
                   s_llr_req_i.tvalid && $stable(
      s_llr_req_i.tdata
  ) && $stable(
      s_llr_req_i.tuser
  ) && $stable(
      s_llr_req_i.tlast
  ))
  else $error("sva: stream beat changed before TREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_req_i.psel && s_apb_req_i.penable |-> s_apb_rsp_o.pready)
  else $error("sva: APB access phase longer than one cycle");
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_req_i.psel && s_apb_req_i.penable |-> !s_apb_rsp_o.pslverr)
  else $error("sva: PSLVERR asserted");

endmodule

bind wz_top wz_sva_top u_sva_top (.*);
