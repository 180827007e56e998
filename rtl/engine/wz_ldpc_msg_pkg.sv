// Check-message record and message helpers shared by the decoder datapath modules.
package wz_ldpc_msg_pkg;
  import wz_pkg::*;

  localparam int unsigned REC_W = 2 * MSG_MAG_W + EDGE_W + 1;
  localparam int unsigned MSG_W = MSG_MAG_W + 1;
  localparam logic [MSG_MAG_W-1:0] MAG_MAX = '1;
  localparam int unsigned ROW_BANKS = 4;  // rows in flight, one finished record each

  typedef logic signed [MSG_W-1:0] msg_t;

  // Check-node record of one row
  typedef struct packed {
    logic                 sign_xor;
    logic [EDGE_W-1:0]    idx;
    logic [MSG_MAG_W-1:0] min2;
    logic [MSG_MAG_W-1:0] min1;
  } rec_t;

  function automatic logic [MSG_MAG_W-1:0] less_offset(logic [MSG_MAG_W-1:0] mag,
                                                       logic [OFFSET_W-1:0] amount);
    return (mag > MSG_MAG_W'(amount)) ? mag - MSG_MAG_W'(amount) : '0;
  endfunction

  function automatic msg_t check_msg(rec_t rec, logic [EDGE_W-1:0] edge_idx, logic edge_sign,
                                     logic [OFFSET_W-1:0] amount);
    logic [MSG_MAG_W-1:0] mag;
    mag = less_offset((rec.idx == edge_idx) ? rec.min2 : rec.min1, amount);
    return (rec.sign_xor ^ edge_sign) ? -msg_t'({1'b0, mag}) : msg_t'({1'b0, mag});
  endfunction

endpackage
