#(
    parameter  int unsigned PATHS    = 8,
    parameter  int unsigned METRIC_W = 4,
    localparam int unsigned CANDS    = 2 * PATHS,
    localparam int unsigned CAND_W   = $clog2(CANDS)
) (
    input logic                           clk_i,
    // verilator lint_off SYNCASYNCNET
    // The properties sample the reset in their disable condition.
    input logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic                           in_valid_i,
    input logic [CANDS-1:0]               in_active_i,
    input logic [CANDS-1:0][METRIC_W-1:0] in_metric_i
);
