// Soft-buffer stand-in for the ownership proof, with no storage.
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// The stand-in takes the name of the real buffer and ignores its inputs.
module wz_sb_buf
  import wz_pkg::*;
#(
    parameter int unsigned BANKS = MAX_BANKS
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  logic                                  wr_valid_i,
    input  wz_sb_addr_t                           wr_addr_i,
    input  logic        [ BANK_W-1:0]             wr_data_i,
    input  logic                                  wr_touch_i,
    input  logic        [  BANKS-1:0]             rd_en_i,
    input  logic        [  COL_W-1:0]             rd_col_i,
    output logic        [  BANKS-1:0][BANK_W-1:0] rd_data_o,
    output logic        [SB_COLS-1:0]             touched_o,
    output logic        [SB_COLS-1:0]             has_data_o
);

  assign rd_data_o  = '0;
  assign touched_o  = '0;
  assign has_data_o = '0;

endmodule
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME
