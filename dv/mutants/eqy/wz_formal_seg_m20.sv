// Reset harness around wz_seg for the rank wrap check.
module wz_formal_seg_m20
  import wz_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input wz_seg_req_t req_i,
    input logic        req_valid_i,
    input logic        rsp_ready_i
);

  // RESET
  logic init_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assign rst_n = rst_ni && init_q;

  // DUT
  logic        req_ready;
  wz_seg_rsp_t rsp;
  logic        rsp_valid;

  wz_seg u_seg (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .req_i      (req_i),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready),
      .rsp_o      (rsp),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready_i)
  );

endmodule
