// Gold sequence generator of TS 38.211 clause 5.2.1, sixteen bits per step.
module wz_ingress_gold
  import wz_pkg::*;
(
    input  logic                 clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                 load_i,
    input  logic [         30:0] c_init_i,
    input  logic                 step_i,
    output logic [BEAT_LLRS-1:0] bits_o
);

  localparam int unsigned SEQ_W = 31;
  localparam int unsigned NC = 1600;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef seq_t [SEQ_W-1:0] matrix_t;

  // A window holds x(m) to x(m + 30) with x(m) in bit 0.
  // verilator coverage_off
  // Coverage: constant functions that build the Gold start matrix at elaboration
  function automatic seq_t x1_advance(seq_t window, int unsigned steps);
    seq_t result;
    result = window;
    for (int unsigned n = 0; n < steps; n++) begin
      result = {result[3] ^ result[0], result[SEQ_W-1:1]};
    end
    return result;
  endfunction

  function automatic seq_t x2_advance(seq_t window, int unsigned steps);
    seq_t result;
    result = window;
    for (int unsigned n = 0; n < steps; n++) begin
      result = {result[3] ^ result[2] ^ result[1] ^ result[0], result[SEQ_W-1:1]};
    end
    return result;
  endfunction

  // Column j is the x2 window after NC steps from c_init = 2^j.
  function automatic matrix_t x2_start_matrix();
    matrix_t columns;
    for (int unsigned j = 0; j < SEQ_W; j++) begin
      columns[j] = x2_advance(seq_t'(1) << j, NC);
    end
    return columns;
  endfunction
  // verilator coverage_on

  localparam seq_t X1_START = x1_advance(seq_t'(1), NC);
  localparam matrix_t X2_START = x2_start_matrix();

  seq_t x1_q;
  seq_t x2_q;
  seq_t x2_start;
  seq_t x1_next;
  seq_t x2_next;

  // START STATE
  always_comb begin
    x2_start = '0;
    for (int unsigned j = 0; j < SEQ_W; j++) begin
      if (c_init_i[j]) begin
        x2_start ^= X2_START[j];
      end
    end
  end

  // SIXTEEN STEPS
  // Every new bit depends only on bits 0 to 18 of the old window, so the
  // sixteen-step advance is one level of XOR.
  always_comb begin
    x1_next = x1_q >> BEAT_LLRS;
    x2_next = x2_q >> BEAT_LLRS;
    for (int unsigned m = 0; m < BEAT_LLRS; m++) begin
      x1_next[SEQ_W-BEAT_LLRS+m] = x1_q[m+3] ^ x1_q[m];
      x2_next[SEQ_W-BEAT_LLRS+m] = x2_q[m+3] ^ x2_q[m+2] ^ x2_q[m+1] ^ x2_q[m];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x1_q <= '0;
      x2_q <= '0;
    end else if (load_i) begin
      x1_q <= X1_START;
      x2_q <= x2_start;
    end else if (step_i) begin
      x1_q <= x1_next;
      x2_q <= x2_next;
    end
  end

  assign bits_o = x1_q[BEAT_LLRS-1:0] ^ x2_q[BEAT_LLRS-1:0];

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_i && step_i))
  else $error("wz_ingress_gold: load and step together");
`endif

endmodule
