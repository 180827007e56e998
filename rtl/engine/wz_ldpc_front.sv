// Edge front end of the row schedule with its write-back scoreboard.
module wz_ldpc_front
  import wz_pkg::*;
  import wz_ldpc_rom_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [            2:0] ils_i,
    input  logic [            3:0] tz_i,
    input  logic [            2:0] odd_idx_i,
    input  logic [       ZC_W-1:0] zc_i,
    input  logic                   check_i,     // parity-only pass, nothing is written back
    input  logic                   flush_i,     // drops every edge and pending column
    // edge issue
    input  logic                   issue_i,
    input  logic [EDGE_ADDR_W-1:0] addr_i,
    input  logic [      ROW_W-1:0] row_i,
    input  logic [            1:0] bank_i,
    input  logic                   init_i,
    input  logic [     EDGE_W-1:0] edge_i,
    input  logic [     EDGE_W-1:0] deg_i,
    output logic                   advance_o,
    // edge at the last stage
    output logic                   f3_read_o,
    output logic [      ROW_W-1:0] f3_row_o,
    output logic [            1:0] f3_bank_o,
    output logic                   f3_init_o,
    output logic [     EDGE_W-1:0] f3_edge_o,
    output logic                   f3_first_o,
    output logic                   f3_last_o,
    output logic [      COL_W-1:0] f3_col_o,
    output logic [       ZC_W-1:0] f3_shift_o,
    // scoreboard release
    input  logic                   wb_valid_i,
    input  logic [      COL_W-1:0] wb_col_i,
    output logic                   idle_o
);

  typedef struct packed {
    logic              valid;
    logic [ROW_W-1:0]  row;
    logic [1:0]        bank;
    logic              init;
    logic [EDGE_W-1:0] edge_idx;
    logic              first;
    logic              last;
  } edge_ctl_t;

  // EDGE PIPELINE
  // The edge control moves beside the ROM and shift stages and holds with
  // them while the scoreboard stalls.
  edge_ctl_t edge_f1_q;
  edge_ctl_t edge_f2_q;
  edge_ctl_t edge_f3_q;
  logic      stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_f1_q <= '0;
      edge_f2_q <= '0;
      edge_f3_q <= '0;
    end else if (flush_i) begin
      edge_f1_q.valid <= 1'b0;
      edge_f2_q.valid <= 1'b0;
      edge_f3_q.valid <= 1'b0;
    end else if (advance_o) begin
      edge_f1_q <= '{
          valid: issue_i,
          row: row_i,
          bank: bank_i,
          init: init_i,
          edge_idx: edge_i,
          first: (edge_i == '0),
          last: (edge_i == deg_i - 1'b1)
      };
      edge_f2_q <= edge_f1_q;
      edge_f3_q <= edge_f2_q;
    end
  end

  wz_ldpc_shift u_shift (
      .clk_i    (clk_i),
      .advance_i(advance_o),
      .valid_i  (issue_i),
      .addr_i   (addr_i),
      .ils_i    (ils_i),
      .tz_i     (tz_i),
      .odd_idx_i(odd_idx_i),
      .col_o    (f3_col_o),
      .shift_o  (f3_shift_o)
  );

  assign f3_read_o  = edge_f3_q.valid && !stall && !flush_i;
  assign f3_row_o   = edge_f3_q.row;
  assign f3_bank_o  = edge_f3_q.bank;
  assign f3_init_o  = edge_f3_q.init;
  assign f3_edge_o  = edge_f3_q.edge_idx;
  assign f3_first_o = edge_f3_q.first;
  assign f3_last_o  = edge_f3_q.last;

  // WRITE-BACK SCOREBOARD
  // A column is pending from the read of an edge until its write-back enters
  // the datapath, which forwards the new value to a read that comes before the
  // RAM is written. An edge that reaches the last front-end stage with its
  // column pending holds the whole front end.
  logic [CW_COLS-1:0] pending_q;

  assign stall     = edge_f3_q.valid && pending_q[f3_col_o];
  assign advance_o = !stall;
  assign idle_o    = (pending_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (flush_i) begin
      pending_q <= '0;
    end else begin
      if (wb_valid_i) begin
        pending_q[wb_col_i] <= 1'b0;
      end
      if (edge_f3_q.valid && !stall && !check_i) begin
        pending_q[f3_col_o] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_i |-> pending_q[wb_col_i])
  else $error("wz_ldpc_front: write-back landed on a column that was not pending");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |->
                   addr_i < EDGE_ADDR_W'(NUM_EDGES) && deg_i != '0)
  else $error("wz_ldpc_front: edge address out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) edge_f3_q.valid |-> f3_shift_o < zc_i)
  else $error("wz_ldpc_front: shift not reduced below Zc");
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> !issue_i)
  else $error("wz_ldpc_front: edge issued during a flush");
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> idle_o && !edge_f3_q.valid)
  else $error("wz_ldpc_front: edge or pending column left after a flush");
`endif

endmodule
