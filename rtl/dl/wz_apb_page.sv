// Splits the APB port into the uplink page and the downlink page on PADDR bit 11.
module wz_apb_page
  import wz_pkg::*;
#(
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t
) (
    input  logic     clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output apb_req_t up_req_o,
    input  apb_rsp_t up_rsp_i,
    output apb_req_t dl_req_o,
    input  apb_rsp_t dl_rsp_i
);

  localparam int unsigned PAGE_BIT = 11;

  // The response mux is steered by a register so that PADDR never reaches
  // PREADY or PRDATA in the same cycle. PADDR is stable from the setup phase
  // through the access phase, so the page seen one cycle earlier is the page
  // of the transfer being answered.
  logic page_q;  // 1 selects the downlink page

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q <= 1'b0;
    end else if (apb_req_i.psel) begin
      page_q <= apb_req_i.paddr[PAGE_BIT];
    end
  end

  // REQUEST ROUTING
  always_comb begin
    up_req_o = apb_req_i;
    dl_req_o = apb_req_i;
    up_req_o.psel = apb_req_i.psel && !apb_req_i.paddr[PAGE_BIT];
    dl_req_o.psel = apb_req_i.psel && apb_req_i.paddr[PAGE_BIT];
  end

  // RESPONSE
  assign apb_rsp_o = page_q ? dl_rsp_i : up_rsp_i;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(page_q ? up_rsp_i.pready : dl_rsp_i.pready))
  else $error("wz_apb_page: the page not selected answered");
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable)
  else $error("wz_apb_page: PREADY outside the access phase");
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_o.pready)
  else $error("wz_apb_page: PREADY high in reset");
`endif

endmodule
