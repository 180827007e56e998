// Column rotations of the posterior and of the hard-decision snapshot.
module wz_ldpc_rot
  import wz_pkg::*;
  import wz_ldpc_rom_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [       ZC_W-1:0] zc_i,
    input  logic [       ZC_W-1:0] dp_zc_i,         // lifting size held by the datapath
    // load
    input  logic                   ld_valid_i,
    input  logic [      COL_W-1:0] ld_col_i,
    // row read at the last front-end stage
    input  logic                   rd_valid_i,
    input  logic [            1:0] rd_bank_i,
    input  logic [     EDGE_W-1:0] rd_edge_i,
    input  logic [      COL_W-1:0] rd_col_i,
    input  logic [       ZC_W-1:0] rd_shift_i,
    output logic [       ZC_W-1:0] rd_rel_shift_o,
    // write-back
    input  logic                   wr_issue_i,
    input  logic [            1:0] wr_bank_i,
    input  logic [EDGE_ADDR_W-1:0] wr_addr_i,
    input  logic                   wr_snap_i,
    output logic [     EDGE_W-1:0] wr_edge_o,
    output logic [      COL_W-1:0] wr_col_o,
    // readout shifts back to natural order
    input  logic [            4:0] ro_col_i,
    input  logic                   ro_buf_i,
    output logic [       ZC_W-1:0] ro_shift_o,
    output logic [       ZC_W-1:0] snap_shift_o,
    // restore of a snapshot
    input  logic                   rs_run_i,
    input  logic                   rs_buf_i,
    input  logic [      COL_W-1:0] rs_cols_i,
    output logic                   rs_issue_o,
    output logic [        COL_W:0] rs_addr_o,
    output logic                   rs_done_o
);

  localparam int unsigned ROW_BANKS = 4;

  // POSTERIOR ROTATION
  // Every posterior column is stored rotated by the shift of the edge that
  // wrote it last, so a read rotates by the difference only.
  logic [  CW_COLS-1:0][      ZC_W-1:0]            rot_q;
  logic [ROW_BANKS-1:0][MAX_DEGREE-1:0][COL_W-1:0] edge_col_q;
  logic [ROW_BANKS-1:0][MAX_DEGREE-1:0][ ZC_W-1:0] edge_shift_q;
  logic [     ZC_W-1:0]                            rd_rot;
  logic [     ZC_W-1:0]                            ro_rot;
  logic [     ZC_W-1:0]                            snap_rot;

  assign rd_rot = rot_q[rd_col_i];
  assign rd_rel_shift_o = (rd_shift_i >= rd_rot) ? rd_shift_i - rd_rot : rd_shift_i + zc_i - rd_rot;
  assign wr_edge_o = EDGE_WR[wr_addr_i];
  assign wr_col_o = edge_col_q[wr_bank_i][wr_edge_o];

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      edge_col_q[rd_bank_i][rd_edge_i]   <= rd_col_i;
      edge_shift_q[rd_bank_i][rd_edge_i] <= rd_shift_i;
    end
  end

  // SNAPSHOT ROTATION
  // Each snapshot column keeps the rotation its hard decisions were stored with.
  logic [1:0][CW_COLS-1:0][ZC_W-1:0] snap_rot_q;
  logic [COL_W-1:0] rs_col_q;

  assign ro_rot = rot_q[ro_col_i];
  assign snap_rot = snap_rot_q[ro_buf_i][ro_col_i];
  assign ro_shift_o = (ro_rot == '0) ? '0 : dp_zc_i - ro_rot;
  assign snap_shift_o = (snap_rot == '0) ? '0 : dp_zc_i - snap_rot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_rot_q <= '0;
    end else if (wr_issue_i) begin
      snap_rot_q[wr_snap_i][wr_col_o] <= edge_shift_q[wr_bank_i][wr_edge_o];
    end
  end

  // RESTORE
  // The restore writes the posterior three cycles after each issue, so it is
  // done three cycles after the last column.
  assign rs_issue_o = rs_run_i && (rs_col_q < rs_cols_i);
  assign rs_addr_o  = {rs_buf_i, rs_col_q};
  assign rs_done_o  = rs_run_i && (rs_col_q == rs_cols_i + COL_W'(2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_col_q <= '0;
    end else if (rs_run_i) begin
      rs_col_q <= rs_col_q + 1'b1;
    end else begin
      rs_col_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q <= '0;
    end else if (ld_valid_i) begin
      rot_q[ld_col_i] <= '0;
    end else if (wr_issue_i) begin
      rot_q[wr_col_o] <= edge_shift_q[wr_bank_i][wr_edge_o];
    end else if (rs_issue_o) begin
      rot_q[rs_col_q] <= snap_rot_q[rs_buf_i][rs_col_q];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ld_valid_i && wr_issue_i))
  else $error("wz_ldpc_rot: load and write-back update a rotation together");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_run_i |-> !ld_valid_i && !wr_issue_i)
  else $error("wz_ldpc_rot: restore overlaps a load or a write-back");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_issue_o |-> rs_cols_i <= COL_W'(CW_COLS))
  else $error("wz_ldpc_rot: restore past the last column");
`endif

endmodule
