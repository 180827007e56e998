// Unit testbench of wz_seg_arb with two random requesters and a stand-in segmentation engine.
module tb_seg_arb;
  timeprecision 100fs;  // room for the reset edge before the first clock edge at 1 ps
  import wz_pkg::*;

  localparam int unsigned REQUESTS = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  always #1 clk = !clk;

  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  wz_seg_req_t [1:0] req;
  logic        [1:0] req_valid;
  logic        [1:0] req_ready;
  wz_seg_rsp_t [1:0] rsp;
  logic        [1:0] rsp_valid;
  logic        [1:0] rsp_ready;
  wz_seg_req_t       seg_req;
  logic              seg_req_valid;
  logic              seg_req_ready;
  wz_seg_rsp_t       seg_rsp;
  logic              seg_rsp_valid;
  logic              seg_rsp_ready;

  wz_seg_arb u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_i          (req),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .rsp_o          (rsp),
      .rsp_valid_o    (rsp_valid),
      .rsp_ready_i    (rsp_ready),
      .seg_req_o      (seg_req),
      .seg_req_valid_o(seg_req_valid),
      .seg_req_ready_i(seg_req_ready),
      .seg_rsp_i      (seg_rsp),
      .seg_rsp_valid_i(seg_rsp_valid),
      .seg_rsp_ready_o(seg_rsp_ready)
  );

  int errors = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // A request carries its requester in bit 20 of TBS and its number below it.
  function automatic logic [TBS_W-1:0] tbs_of(int k, int n);
    return TBS_W'((k << 20) | n);
  endfunction

  // STAND-IN ENGINE
  // One request at a time, answered after a random delay with B = TBS.
  bit                      engine_busy = 1'b0;
  int unsigned             engine_due;
  logic        [TBS_W-1:0] engine_tbs;
  bit                      contend;
  int unsigned             sent               [2];
  int unsigned             answered           [2];
  int unsigned             last_owner = 2;
  int unsigned             alternations = 0;
  int unsigned             both_waiting = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (seg_req_valid && seg_req_ready) begin
        int k;
        if (engine_busy) fail("second request while the engine is busy");
        engine_busy = 1'b1;
        engine_tbs = seg_req.tbs;
        engine_due = cycle + $urandom_range(12);
        k = int'(seg_req.tbs[20]);
        if (last_owner != 2 && last_owner != k) alternations++;
        if (req_valid[0] && req_valid[1]) both_waiting++;
        last_owner = k;
      end
      if (seg_rsp_valid && seg_rsp_ready) engine_busy = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (req_valid[k] && req_ready[k]) sent[k]++;
        if (rsp_valid[k] && rsp_ready[k]) begin
          if (rsp[k].b_bits != 26'(tbs_of(k, int'(answered[k]))))
            fail($sformatf("requester %0d got the answer to another request", k));
          answered[k]++;
        end
      end
    end
  end

  always @(negedge clk) begin
    seg_req_ready = rst_n && !engine_busy && ($urandom_range(3) != 0);
    seg_rsp_valid = engine_busy && (cycle >= engine_due);
    seg_rsp = '0;
    seg_rsp.b_bits = 26'(engine_tbs);
    for (int k = 0; k < 2; k++) begin
      // A request once raised stays until it is taken.
      if (!rst_n) begin
        req_valid[k] = 1'b0;
        req[k] = '0;
      end else if (req_valid[k] && req[k].tbs != tbs_of(k, int'(sent[k]))) begin
        req_valid[k] = 1'b0;
      end
      if (rst_n && !req_valid[k] && sent[k] == answered[k] && sent[k] < REQUESTS &&
          (contend || $urandom_range(
              3
          ) == 0)) begin
        req_valid[k] = 1'b1;
        req[k] = '0;
        req[k].tbs = tbs_of(k, int'(sent[k]));
        req[k].slot = SLOT_W'($urandom());
      end
      rsp_ready[k] = ($urandom_range(2) != 0);
    end
  end

  int passed = 0;
  int failed = 0;

  initial begin
    contend = 1'b0;
    #100fs rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    while (answered[0] + answered[1] < REQUESTS) @(posedge clk);
    contend = 1'b1;
    alternations = 0;
    both_waiting = 0;
    fork
      while (answered[0] < REQUESTS || answered[1] < REQUESTS) @(posedge clk);
      begin
        repeat (200000) @(posedge clk);
        fail("timeout");
      end
    join_any
    // With both requesters always asking, every grant alternates.
    $display("seg_arb: %0d and %0d requests answered, %0d owner changes at %0d contended grants",
             answered[0], answered[1], alternations, both_waiting);
    if (both_waiting == 0 || alternations + 1 < both_waiting) fail("round robin did not alternate");
    if (errors == 0) passed++;
    else failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
