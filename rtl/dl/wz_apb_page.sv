// Splits the APB port into the uplink, downlink and UCI pages on PADDR bits 11 and 10.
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
    input  apb_rsp_t dl_rsp_i,
    output apb_req_t uci_req_o,
    input  apb_rsp_t uci_rsp_i
);

  localparam int unsigned PAGE_LSB = 10;
  localparam int unsigned PAGE_W = 2;

  // Pages by PADDR[11:10]: 0 and 1 uplink, 2 downlink, 3 UCI
  typedef enum logic [1:0] {
    P_UP,
    P_DL,
    P_UCI
  } page_e;

  function automatic page_e decode(input logic [PAGE_W-1:0] bits);
    unique case (bits)
      2'd2: decode = P_DL;
      2'd3: decode = P_UCI;
      default: decode = P_UP;
    endcase
  endfunction

  // The response mux is steered by a register so that PADDR never reaches
  // PREADY or PRDATA in the same cycle. PADDR is stable from the setup phase
  // through the access phase, so the page seen one cycle earlier is the page
  // of the transfer being answered.
  page_e page;
  page_e page_q;

  assign page = decode(apb_req_i.paddr[PAGE_LSB+:PAGE_W]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q <= P_UP;
    end else if (apb_req_i.psel) begin
      page_q <= page;
    end
  end

  // REQUEST ROUTING
  always_comb begin
    up_req_o = apb_req_i;
    dl_req_o = apb_req_i;
    uci_req_o = apb_req_i;
    up_req_o.psel = apb_req_i.psel && (page == P_UP);
    dl_req_o.psel = apb_req_i.psel && (page == P_DL);
    uci_req_o.psel = apb_req_i.psel && (page == P_UCI);
  end

  // RESPONSE
  always_comb begin
    unique case (page_q)
      P_DL: apb_rsp_o = dl_rsp_i;
      P_UCI: apb_rsp_o = uci_rsp_i;
      default: apb_rsp_o = up_rsp_i;
    endcase
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (page_q == P_UP || !up_rsp_i.pready) && (page_q == P_DL || !dl_rsp_i.pready) &&
                   (page_q == P_UCI || !uci_rsp_i.pready))
  else $error("wz_apb_page: a page not selected answered");
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable)
  else $error("wz_apb_page: PREADY outside the access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_q inside {P_UP, P_DL, P_UCI})
  else $error("wz_apb_page: page register holds no page");
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_o.pready)
  else $error("wz_apb_page: PREADY high in reset");
`endif

endmodule
