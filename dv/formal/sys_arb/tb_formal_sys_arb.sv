// Random simulation of the wz_sys_arb formal harness, with its properties as concurrent assertions.
module tb_formal_sys_arb #(
    parameter int unsigned N = 3
);

  localparam int unsigned ID_W = $clog2(N + 1);
  localparam int unsigned CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic [   N-1:0]      ar_valid;
  logic [   N-1:0][1:0] ar_tag;
  logic [   N-1:0]      aw_valid;
  logic [   N-1:0][1:0] aw_tag;
  logic [   N-1:0]      w_valid;
  logic [   N-1:0]      w_last;
  logic [   N-1:0]      r_ready;
  logic [   N-1:0]      b_ready;
  logic                 ar_ready;
  logic                 aw_ready;
  logic                 w_ready;
  logic                 r_valid;
  logic [ID_W-1:0]      r_id;
  logic [     1:0]      r_data;
  logic                 r_last;
  logic                 b_valid;
  logic [ID_W-1:0]      b_id;
  logic [     1:0]      b_resp;

  wz_formal_sys_arb #(
      .N(N)
  ) u_harness (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ar_valid_i(ar_valid),
      .ar_tag_i  (ar_tag),
      .aw_valid_i(aw_valid),
      .aw_tag_i  (aw_tag),
      .w_valid_i (w_valid),
      .w_last_i  (w_last),
      .r_ready_i (r_ready),
      .b_ready_i (b_ready),
      .ar_ready_i(ar_ready),
      .aw_ready_i(aw_ready),
      .w_ready_i (w_ready),
      .r_valid_i (r_valid),
      .r_id_i    (r_id),
      .r_data_i  (r_data),
      .r_last_i  (r_last),
      .b_valid_i (b_valid),
      .b_id_i    (b_id),
      .b_resp_i  (b_resp)
  );

  // Each phase uses its own ready and valid probabilities.
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned m_w_beats = 0;

  always @(negedge clk) begin
    for (int unsigned k = 0; k < N; k++) begin
      ar_valid[k] = ($urandom_range(99) < valid_pct);
      ar_tag[k]   = 2'($urandom());
      aw_valid[k] = ($urandom_range(99) < valid_pct);
      aw_tag[k]   = 2'($urandom());
      w_valid[k]  = ($urandom_range(99) < valid_pct);
      w_last[k]   = ($urandom_range(3) == 0);
      r_ready[k]  = ($urandom_range(99) < ready_pct);
      b_ready[k]  = ($urandom_range(99) < ready_pct);
    end
    ar_ready = ($urandom_range(99) < ready_pct);
    aw_ready = ($urandom_range(99) < ready_pct);
    w_ready  = ($urandom_range(99) < ready_pct);
    r_valid  = ($urandom_range(99) < valid_pct);
    r_id     = ID_W'($urandom());
    r_data   = 2'($urandom());
    r_last   = 1'($urandom());
    b_valid  = ($urandom_range(99) < valid_pct);
    b_id     = ID_W'($urandom());
    b_resp   = 2'($urandom());
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.m_req.w_valid && u_harness.m_rsp.w_ready) m_w_beats++;
  end

  initial begin
    valid_pct = 50;
    ready_pct = 50;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      valid_pct = (phase % 2 == 0) ? 80 : 30;
      ready_pct = (phase < 2) ? 90 : 25;
      repeat (CYCLES / 4) @(posedge clk);
    end
    // The run must have moved data, or the properties saw nothing.
    if (m_w_beats < CYCLES / 20) $display("tb_formal_sys_arb: only %0d W beats", m_w_beats);
    else $display("tb_formal_sys_arb: done, %0d W beats", m_w_beats);
    $finish;
  end

endmodule
