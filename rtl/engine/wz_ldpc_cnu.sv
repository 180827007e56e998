// Check-node unit of the decoder datapath with the finished records and the new posteriors.
module wz_ldpc_cnu
  import wz_pkg::*;
  import wz_ldpc_msg_pkg::*;
#(
    parameter  int unsigned LANES  = MAX_LANES,
    localparam int unsigned QBUF_W = Q_W + 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [OFFSET_W-1:0] offset_i,

    // check-node input
    input  logic                             in_valid_i,
    input  logic                             in_first_i,
    input  logic [EDGE_W-1:0]                in_edge_i,
    input  logic [ LANES-1:0]                in_sign_i,
    input  logic [ LANES-1:0][MSG_MAG_W-1:0] in_mag_i,
    output rec_t [ LANES-1:0]                acc_o,
    input  logic                             fin_valid_i,  // row finished, record stored
    input  logic [       1:0]                fin_bank_i,

    // write-back
    input  logic [ LANES-1:0][QBUF_W-1:0] wb_q_i,     // Q buffer word, one cycle before wb_bank_i
    input  logic [       1:0]             wb_bank_i,
    input  logic [EDGE_W-1:0]             wb_edge_i,
    output logic [ LANES-1:0][POST_W-1:0] p_new_o,
    output logic [ LANES-1:0]             hd_old_o
);

  // CHECK-NODE ACCUMULATION
  rec_t [    LANES-1:0]            acc_q;
  rec_t [ROW_BANKS-1:0][LANES-1:0] rec_fin_q;  // finished rows, one per bank
  rec_t [    LANES-1:0]            rec_fin_next;
  rec_t [    LANES-1:0]            rec_fin_wb;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (in_first_i) begin
          acc_q[lane] <= '{
              sign_xor: in_sign_i[lane],
              idx: in_edge_i,
              min2: MAG_MAX,
              min1: in_mag_i[lane]
          };
        end else begin
          acc_q[lane].sign_xor <= acc_q[lane].sign_xor ^ in_sign_i[lane];
          if (in_mag_i[lane] < acc_q[lane].min1) begin
            acc_q[lane].min1 <= in_mag_i[lane];
            acc_q[lane].min2 <= acc_q[lane].min1;
            acc_q[lane].idx  <= in_edge_i;
          end else if (in_mag_i[lane] < acc_q[lane].min2) begin
            acc_q[lane].min2 <= in_mag_i[lane];
          end
        end
      end
    end
    if (fin_valid_i) begin
      rec_fin_q[fin_bank_i] <= rec_fin_next;
    end
  end

  assign acc_o = acc_q;

  // FINISHED RECORDS
  // The finished copy used by the write-back already has the offset applied.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rec_fin_next[lane] = '{
          sign_xor: acc_q[lane].sign_xor,
          idx: acc_q[lane].idx,
          min2: less_offset(acc_q[lane].min2, offset_i),
          min1: less_offset(acc_q[lane].min1, offset_i)
      };
    end
  end

  // NEW POSTERIOR
  logic [LANES-1:0][QBUF_W-1:0] qbuf_s2_q;

  assign rec_fin_wb = rec_fin_q[wb_bank_i];

  always_ff @(posedge clk_i) begin
    qbuf_s2_q <= wb_q_i;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [Q_W-1:0] q;
      msg_t r_new;
      logic signed [Q_W-1:0] sum;
      q = qbuf_s2_q[lane][Q_W-1:0];
      r_new = check_msg(rec_fin_wb[lane], wb_edge_i, q[Q_W-1], '0);
      sum = $signed(q) + Q_W'($signed(r_new));
      hd_old_o[lane] <= qbuf_s2_q[lane][Q_W];
      if (sum > 511) begin
        p_new_o[lane] <= POST_W'(511);
      end else if (sum < -511) begin
        p_new_o[lane] <= POST_W'(-511);
      end else begin
        p_new_o[lane] <= sum[POST_W-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator coverage_off
  // Coverage: order flags that only feed the assertion below
  logic [LANES-1:0] acc_ordered;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      acc_ordered[lane] = acc_q[lane].min1 <= acc_q[lane].min2;
    end
  end
  // verilator coverage_on

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |=> &acc_ordered)
  else $error("wz_ldpc_cnu: smallest magnitude above the second smallest");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_edge_i < EDGE_W'(MAX_DEGREE))
  else $error("wz_ldpc_cnu: edge out of range");
`endif

endmodule
