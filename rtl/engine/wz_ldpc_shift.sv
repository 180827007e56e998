// Edge ROM lookup and reduction of the base-graph shift to V mod Zc.
module wz_ldpc_shift
  import wz_pkg::*;
  import wz_ldpc_rom_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   advance_i,  // all three stages move
    input  logic                   valid_i,
    input  logic [EDGE_ADDR_W-1:0] addr_i,
    input  logic [            2:0] ils_i,
    input  logic [            3:0] tz_i,       // trailing zeros of Zc
    input  logic [            2:0] odd_idx_i,  // odd factor of Zc, halved
    output logic [      COL_W-1:0] col_o,
    output logic [       ZC_W-1:0] shift_o
);

  // With Zc = odd * 2^tz, V mod Zc is ((V >> tz) mod odd) << tz plus the low
  // tz bits of V, so a small table replaces the divider.
  logic [COL_W-1:0] col_f1_q;
  logic [COL_W-1:0] col_f2_q;
  logic [     71:0] shift_word_f1_q;
  logic [ ZC_W-1:0] v_high_f2_q;
  logic [ ZC_W-1:0] v_low_f2_q;
  logic [ ZC_W-1:0] v_f1;
  logic [ ZC_W-1:0] low_mask;
  logic [ ZC_W-1:0] mod_high;

  assign v_f1 = shift_word_f1_q[9*ils_i+:ZC_W];
  assign low_mask = ZC_W'((1 << tz_i) - 1);
  assign mod_high = ZC_W'(MOD_ODD[32'(odd_idx_i)*MOD_X+32'(v_high_f2_q)]);

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      col_f1_q        <= EDGE_COL[addr_i];
      shift_word_f1_q <= EDGE_SHIFT[addr_i];
      col_f2_q        <= col_f1_q;
      v_high_f2_q     <= v_f1 >> tz_i;
      v_low_f2_q      <= v_f1 & low_mask;
      col_o           <= col_f2_q;
      shift_o         <= (mod_high << tz_i) | v_low_f2_q;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) advance_i && valid_i |-> addr_i < EDGE_ADDR_W'(NUM_EDGES))
  else $error("wz_ldpc_shift: edge address out of range");
`endif

endmodule
