// Word-parallel CRC over the three polynomials of the NR uplink.
module wz_crc
  import wz_pkg::*;
#(
    parameter int unsigned DATA_W = 128
) (
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  crc_sel_e              sel_i,
    input  logic                  clear_i,
    input  logic                  valid_i,
    input  logic     [DATA_W-1:0] data_i,
    output logic     [      23:0] rem_o,
    output logic                  rem_zero_o
);

  localparam int unsigned REM_W = 24;
  localparam int unsigned NUM_POLY = 3;

  typedef logic [REM_W-1:0] rem_t;
  typedef rem_t [DATA_W-1:0] data_matrix_t;
  typedef rem_t [REM_W-1:0] state_matrix_t;
  typedef logic [REM_W-1:0][DATA_W-1:0] data_column_t;
  typedef logic [REM_W-1:0][REM_W-1:0] state_column_t;

  // GENERATOR POLYNOMIALS
  // Index follows crc_sel_e. The leading term is implied.
  localparam rem_t [NUM_POLY-1:0] POLY = '{24'h00_1021, 24'h80_0063, 24'h86_4CFB};
  localparam int unsigned POLY_DEG[NUM_POLY] = '{24, 24, 16};

  // verilator coverage_off
  // Coverage: constant functions that build the CRC matrices at elaboration
  function automatic rem_t mul_x(rem_t value, rem_t poly, int unsigned degree);
    rem_t result;
    logic carry;
    carry  = value[degree-1];
    result = (value << 1) & rem_t'((1 << degree) - 1);
    if (carry) result ^= poly;
    return result;
  endfunction

  function automatic rem_t x_pow(int unsigned power, rem_t poly, int unsigned degree);
    rem_t result;
    result = rem_t'(1);
    for (int unsigned i = 0; i < power; i++) begin
      result = mul_x(result, poly, degree);
    end
    return result;
  endfunction

  // data_i[k] is the coefficient of x^(DATA_W-1-k) within the word, and the
  // whole word is multiplied by x^degree as for any CRC.
  function automatic data_matrix_t data_matrix(rem_t poly, int unsigned degree);
    data_matrix_t matrix;
    for (int unsigned k = 0; k < DATA_W; k++) begin
      matrix[k] = x_pow(DATA_W - 1 - k + degree, poly, degree);
    end
    return matrix;
  endfunction

  function automatic state_matrix_t state_matrix(rem_t poly, int unsigned degree);
    state_matrix_t matrix;
    for (int unsigned j = 0; j < REM_W; j++) begin
      matrix[j] = (j < degree) ? x_pow(j + DATA_W, poly, degree) : '0;
    end
    return matrix;
  endfunction

  // Bit k of column j is bit j of row k, so each remainder bit is one
  // reduction XOR over the word.
  function automatic data_column_t data_columns(data_matrix_t matrix);
    data_column_t columns;
    for (int unsigned j = 0; j < REM_W; j++) begin
      for (int unsigned k = 0; k < DATA_W; k++) begin
        columns[j][k] = matrix[k][j];
      end
    end
    return columns;
  endfunction

  function automatic state_column_t state_columns(state_matrix_t matrix);
    state_column_t columns;
    for (int unsigned j = 0; j < REM_W; j++) begin
      for (int unsigned k = 0; k < REM_W; k++) begin
        columns[j][k] = matrix[k][j];
      end
    end
    return columns;
  endfunction
  // verilator coverage_on

  localparam data_column_t DATA_COLUMNS[NUM_POLY] = '{
      data_columns(data_matrix(POLY[0], POLY_DEG[0])),
      data_columns(data_matrix(POLY[1], POLY_DEG[1])),
      data_columns(data_matrix(POLY[2], POLY_DEG[2]))
  };
  localparam state_column_t STATE_COLUMNS[NUM_POLY] = '{
      state_columns(state_matrix(POLY[0], POLY_DEG[0])),
      state_columns(state_matrix(POLY[1], POLY_DEG[1])),
      state_columns(state_matrix(POLY[2], POLY_DEG[2]))
  };

  // STAGE 1: WORD CONTRIBUTION
  // All three polynomials are reduced in parallel and the select only picks
  // the result, so the select is off the XOR trees.
  rem_t     [NUM_POLY-1:0] word_parts;
  rem_t                    word_part_d;
  rem_t                    word_part_q;
  logic                    word_valid_q;
  logic                    word_clear_q;
  crc_sel_e                word_sel_q;
  logic     [         1:0] sel_index;

  assign sel_index = (sel_i == CRC_SEL_24B) ? 2'd1 : (sel_i == CRC_SEL_16) ? 2'd2 : 2'd0;

  always_comb begin
    for (int unsigned p = 0; p < NUM_POLY; p++) begin
      for (int unsigned j = 0; j < REM_W; j++) begin
        word_parts[p][j] = ^(data_i & DATA_COLUMNS[p][j]);
      end
    end
  end

  assign word_part_d = word_parts[sel_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_clear_q <= 1'b0;
      word_sel_q   <= CRC_SEL_24A;
      word_part_q  <= '0;
    end else begin
      word_valid_q <= valid_i;
      if (valid_i) begin
        word_clear_q <= clear_i;
        word_sel_q   <= sel_i;
        word_part_q  <= word_part_d;
      end
    end
  end

  // STAGE 2: STATE UPDATE
  rem_t [NUM_POLY-1:0] state_parts;
  rem_t state_q;
  rem_t state_shifted;
  logic [1:0] state_sel_index;

  assign state_sel_index = (word_sel_q == CRC_SEL_24B) ? 2'd1 : (word_sel_q == CRC_SEL_16) ? 2'd2 : 2'd0;

  always_comb begin
    for (int unsigned p = 0; p < NUM_POLY; p++) begin
      for (int unsigned j = 0; j < REM_W; j++) begin
        state_parts[p][j] = ^(state_q & STATE_COLUMNS[p][j]);
      end
    end
  end

  assign state_shifted = state_parts[state_sel_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (word_valid_q) begin
      state_q <= (word_clear_q ? '0 : state_shifted) ^ word_part_q;
    end
  end

  assign rem_o = state_q;
  assign rem_zero_o = (state_q == '0);

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {sel_i, clear_i, data_i}
  ))
  else $error("wz_crc: unknown input with valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> sel_i inside {
    CRC_SEL_24A, CRC_SEL_24B, CRC_SEL_16})
  else $error("wz_crc: undefined polynomial select");
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid_q && word_sel_q == CRC_SEL_16
                   |=> state_q[23:16] == '0)
  else $error("wz_crc: CRC16 remainder above bit 15");
`endif

endmodule
