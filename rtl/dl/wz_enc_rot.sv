// Cyclic rotation of the first Zc lanes of a column word, two register stages.
module wz_enc_rot
  import wz_pkg::*;
#(
    parameter int unsigned LANES = MAX_LANES
) (
    input  logic             clk_i,
    input  logic [LANES-1:0] data_i,
    input  logic [ ZC_W-1:0] shift_i,  // below zc_i
    input  logic [ ZC_W-1:0] zc_i,
    output logic [LANES-1:0] data_o    // lane l is input lane (l + shift) mod Zc
);

  // Stage one shifts the word both ways, stage two picks per lane. Lanes at
  // or above Zc come out zero.
  logic [LANES-1:0] down_q;
  logic [LANES-1:0] up_q;
  logic [ ZC_W-1:0] split_q;
  logic [ ZC_W-1:0] zc_q;

  always_ff @(posedge clk_i) begin
    down_q  <= data_i >> shift_i;
    up_q    <= data_i << (zc_i - shift_i);
    split_q <= zc_i - shift_i;
    zc_q    <= zc_i;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane < 32'(split_q)) begin
        data_o[lane] <= down_q[lane];
      end else if (lane < 32'(zc_q)) begin
        data_o[lane] <= up_q[lane];
      end else begin
        data_o[lane] <= 1'b0;
      end
    end
  end

endmodule
