// CRC-32 register update over one whole word.
module wz_harq_crc32 #(
    parameter int unsigned DATA_W = 256
) (
    input  logic [DATA_W-1:0] data_i,
    input  logic [      31:0] state_i,
    output logic [      31:0] state_o
);

  // Reflected IEEE 802.3 polynomial, bit 0 of the word enters first as in zlib.
  localparam logic [31:0] POLY = 32'hEDB8_8320;

  typedef logic [31:0][DATA_W-1:0] data_masks_t;
  typedef logic [31:0][31:0] state_masks_t;

  // verilator coverage_off
  // Coverage: constant functions that build the CRC-32 masks at elaboration
  function automatic logic [31:0] shift(logic [31:0] value);
    return (value >> 1) ^ (value[0] ? POLY : 32'h0);
  endfunction

  // Data bit i enters with DATA_W - 1 - i shifts still to come.
  function automatic data_masks_t data_masks();
    data_masks_t masks;
    logic [31:0] column;
    masks  = '0;
    column = POLY;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      for (int unsigned b = 0; b < 32; b++) begin
        masks[b][i] = column[b];
      end
      column = shift(column);
    end
    return masks;
  endfunction

  function automatic state_masks_t state_masks();
    state_masks_t masks;
    logic [31:0] column;
    masks = '0;
    for (int unsigned s = 0; s < 32; s++) begin
      column = 32'h1 << s;
      for (int unsigned n = 0; n < DATA_W; n++) begin
        column = shift(column);
      end
      for (int unsigned b = 0; b < 32; b++) begin
        masks[b][s] = column[b];
      end
    end
    return masks;
  endfunction
  // verilator coverage_on

  localparam data_masks_t DATA_MASKS = data_masks();
  localparam state_masks_t STATE_MASKS = state_masks();

  // XOR TREES
  // Callers tie one input to a constant to get the data or state part alone.
  always_comb begin
    for (int unsigned b = 0; b < 32; b++) begin
      state_o[b] = ^{data_i & DATA_MASKS[b], state_i & STATE_MASKS[b]};
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (DATA_W % 8 == 0)
    else $fatal(1, "wz_harq_crc32: word must be whole bytes");
  end
`endif

endmodule
