// Hard-decision snapshot of two iterations with its one-bit readout rotator.
module wz_ldpc_snap
  import wz_pkg::*;
#(
    parameter int unsigned LANES = MAX_LANES,
    localparam int unsigned SNAP_ADDR_W = COL_W + 1,
    localparam int unsigned BOUND_W = ZC_W + 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [       ZC_W-1:0] zc_i,
    // write-back side
    input  logic                   wr_valid_i,
    input  logic [SNAP_ADDR_W-1:0] wr_addr_i,
    input  logic [      LANES-1:0] wr_bits_i,
    // check readout, rotated to natural order
    input  logic                   rd_valid_i,
    input  logic [SNAP_ADDR_W-1:0] rd_addr_i,
    input  logic [       ZC_W-1:0] rd_shift_i,
    input  logic                   rd_last_i,
    output logic                   ro_valid_o,
    output logic [            4:0] ro_col_o,
    output logic                   ro_last_o,
    output logic [      LANES-1:0] ro_bits_o,
    // restore into the posterior, still rotated
    input  logic                   rs_valid_i,
    input  logic [SNAP_ADDR_W-1:0] rs_addr_i,
    output logic                   rs_valid_o,
    output logic [      COL_W-1:0] rs_col_o,
    output logic [      LANES-1:0] rs_bits_o
);

  localparam int unsigned DEPTH = 2 * CW_COLS;
  localparam int unsigned SHIFT_W = $clog2(LANES + 1);

  typedef struct packed {
    logic             readout;
    logic             restore;
    logic [COL_W-1:0] col;
    logic [ZC_W-1:0]  shift;
    logic             last;
  } ctl_t;

  function automatic logic [LANES-1:0] lanes_below(logic [BOUND_W-1:0] bound);
    logic [LANES-1:0] mask;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      mask[lane] = (lane < 32'(bound));
    end
    return mask;
  endfunction

  // Buffer b of column c sits at b * CW_COLS + c, so both buffers fit 136 words.
  function automatic logic [SNAP_ADDR_W-1:0] word_addr(logic [SNAP_ADDR_W-1:0] addr);
    return addr[SNAP_ADDR_W-1] ? SNAP_ADDR_W'(CW_COLS) + SNAP_ADDR_W'(addr[COL_W-1:0]) : SNAP_ADDR_W'(addr[COL_W-1:0]);
  endfunction

  // SNAPSHOT RAM
  logic [LANES-1:0] rd_data;

  wz_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(DEPTH)
  ) u_snap_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_valid_i || rs_valid_i),
      .rd_addr_i(word_addr(rs_valid_i ? rs_addr_i : rd_addr_i)),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_valid_i),
      .wr_addr_i(word_addr(wr_addr_i)),
      .wr_data_i(wr_bits_i)
  );

  // PIPELINE CONTROL
  ctl_t ctl_s0;
  ctl_t ctl_s1_q;
  ctl_t ctl_s2_q;
  // verilator lint_off UNUSEDSIGNAL
  // The last stage only needs the readout flag, the column and the last flag.
  ctl_t ctl_s3_q;
  // verilator lint_on UNUSEDSIGNAL

  assign ctl_s0 = '{
          readout: rd_valid_i && !rs_valid_i,
          restore: rs_valid_i,
          col: rs_valid_i ? rs_addr_i[COL_W-1:0] : rd_addr_i[COL_W-1:0],
          shift: rd_shift_i,
          last: rd_last_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_s1_q <= '0;
      ctl_s2_q <= '0;
      ctl_s3_q <= '0;
    end else begin
      ctl_s1_q <= ctl_s0;
      ctl_s2_q <= ctl_s1_q;
      ctl_s3_q <= ctl_s2_q;
    end
  end

  // RAM OUTPUT REGISTER
  logic [LANES-1:0] data_s2_q;

  always_ff @(posedge clk_i) begin
    data_s2_q <= rd_data;
  end

  assign rs_valid_o = ctl_s2_q.restore;
  assign rs_col_o   = ctl_s2_q.col;
  assign rs_bits_o  = data_s2_q;

  // ROTATOR
  // Same split as the posterior shifter, one bit per lane. Lanes at or above
  // Zc come out zero.
  logic [LANES-1:0] shift_a_q;
  logic [LANES-1:0] shift_b_q;
  logic [ ZC_W-1:0] split_q;
  logic [ ZC_W-1:0] split;
  logic [LANES-1:0] lane_a;
  logic [LANES-1:0] zc_mask;

  assign split   = zc_i - ctl_s2_q.shift;
  assign lane_a  = lanes_below(BOUND_W'(split_q));
  assign zc_mask = lanes_below(BOUND_W'(zc_i));

  always_ff @(posedge clk_i) begin
    shift_a_q <= data_s2_q >> SHIFT_W'(ctl_s2_q.shift);
    shift_b_q <= data_s2_q << SHIFT_W'(split);
    split_q   <= split;
    ro_col_o  <= ctl_s3_q.col[4:0];
    ro_last_o <= ctl_s3_q.last;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_a[lane]) begin
        ro_bits_o[lane] <= shift_a_q[lane];
      end else begin
        ro_bits_o[lane] <= shift_b_q[lane] && zc_mask[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ro_valid_o <= 1'b0;
    end else begin
      ro_valid_o <= ctl_s3_q.readout;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_valid_i && rs_valid_i))
  else $error("wz_ldpc_snap: check readout and restore share the read port");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |->
                   rd_shift_i < zc_i && rd_addr_i[COL_W-1:0] < COL_W'(CW_COLS))
  else $error("wz_ldpc_snap: readout shift or column out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |->
                   wr_addr_i[COL_W-1:0] < COL_W'(CW_COLS))
  else $error("wz_ldpc_snap: snapshot column out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_valid_i |->
                   rs_addr_i[COL_W-1:0] < COL_W'(CW_COLS))
  else $error("wz_ldpc_snap: restore column out of range");
`endif

endmodule
