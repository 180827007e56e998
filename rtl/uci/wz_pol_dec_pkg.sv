// Internal operations, fixed-point helpers and memory layout of the polar list decoder.
package wz_pol_dec_pkg;

  import wz_uci_pkg::*;

  // STAGES
  // Stage s holds 2^s LLRs per path. Stages 1 to 4 sit in flops, stages 5 to 9
  // in the stage RAM, and stage log N is the channel.
  localparam int unsigned POL_STAGE_W = 4;
  localparam int unsigned POL_CHUNK = POL_WORD_LLRS;  // LLRs per path and cycle
  localparam int unsigned POL_CHUNK_LOG = 4;
  localparam int unsigned POL_FLOP_TOP = POL_CHUNK_LOG;  // highest stage in flops
  localparam int unsigned POL_RAM_BOT = POL_FLOP_TOP + 1;
  localparam int unsigned POL_LLR_STAGES = POL_LOG_N_MAX - 1;  // stages 1 to 9 have pointers
  localparam int unsigned POL_CHUNK_IDX_W = POL_LOG_N_MAX - 1 - POL_CHUNK_LOG;  // chunks of stage 9
  localparam int unsigned POL_STAGE_ADDR_W = POL_LOG_N_MAX - 1 - POL_CHUNK_LOG;
  localparam int unsigned POL_CH_ADDR_W = POL_LOG_N_MAX - 1 - POL_CHUNK_LOG;

  // Partial sums of left children at stages 4 to 8 have pointers. Stages 0 to
  // 3 are per-path registers, and stage 9 is used once and never stored.
  localparam int unsigned POL_PS_BOT = POL_FLOP_TOP;
  localparam int unsigned POL_PS_TOP = POL_LOG_N_MAX - 2;
  localparam int unsigned POL_PS_STAGES = POL_PS_TOP - POL_PS_BOT + 1;
  localparam int unsigned POL_SMALL_PS_W = POL_CHUNK - 1;  // stages 0 to 3, 1 + 2 + 4 + 8 bits

  // Read data to write enable of one f or g chunk: RAM read, pointer select,
  // f or g, write.
  localparam int unsigned POL_FG_LAT = 3;
  // Leaf of an information bit to the next operation: candidates, compare,
  // rank, path update.
  localparam int unsigned POL_INFO_LAT = 3;

  typedef logic signed [POL_LLR_W-1:0] llr_t;

  // f or g over one chunk of every path, issued at E0 and written at E3
  typedef struct packed {
    logic                       valid;
    logic [POL_STAGE_W-1:0]     stage;    // stage written
    logic                       g;
    logic                       channel;  // the stage read is the channel
    logic                       first;
    logic                       last;
    logic [POL_CHUNK_IDX_W-1:0] chunk;
  } pol_ram_op_t;

  // f or g of a whole stage of 8 LLRs or fewer, read and written in one cycle
  typedef struct packed {
    logic                   valid;
    logic [POL_STAGE_W-1:0] stage;  // 1 to 3
    logic                   g;
  } pol_flop_op_t;

  // Leaf decision from the stage-1 pair
  typedef struct packed {
    logic                   valid;
    logic [POL_IDX_W-1:0]   index;
    pol_bit_e               kind;
    logic [POL_STAGE_W-1:0] ones;   // trailing ones of the index, the subtrees it closes
  } pol_leaf_op_t;

  // FIXED POINT
  function automatic logic [POL_LLR_W-1:0] pol_mag(llr_t value);
    return value[POL_LLR_W-1] ? POL_LLR_W'(-value) : POL_LLR_W'(value);
  endfunction

  function automatic llr_t pol_f(llr_t a, llr_t b);
    logic [POL_LLR_W-1:0] mag_a;
    logic [POL_LLR_W-1:0] mag_b;
    logic [POL_LLR_W-1:0] low;
    mag_a = pol_mag(a);
    mag_b = pol_mag(b);
    low   = (mag_a < mag_b) ? mag_a : mag_b;
    return (a[POL_LLR_W-1] ^ b[POL_LLR_W-1]) ? llr_t'(-low) : llr_t'(low);
  endfunction

  function automatic llr_t pol_g(llr_t a, llr_t b, logic u);
    logic signed [POL_LLR_W:0] sum;
    logic signed [POL_LLR_W:0] limit;
    limit = (POL_LLR_W + 1)'(POL_LLR_MAX);
    sum = u ? (POL_LLR_W + 1)'(b) - (POL_LLR_W + 1)'(a) : (POL_LLR_W + 1)'(b) + (POL_LLR_W + 1)'(a);
    if (sum > limit) begin
      return llr_t'(limit);
    end else if (sum < -limit) begin
      return llr_t'(-limit);
    end
    return llr_t'(sum);
  endfunction

  // Metric growth of deciding u against the leaf LLR
  function automatic logic [POL_LLR_W-1:0] pol_penalty(llr_t leaf, logic u);
    return (u != leaf[POL_LLR_W-1]) ? pol_mag(leaf) : '0;
  endfunction

  function automatic logic [POL_PM_W-1:0] pol_grow(logic [POL_PM_W-1:0] metric,
                                                   logic [POL_LLR_W-1:0] penalty);
    logic [POL_PM_W:0] sum;
    sum = (POL_PM_W + 1)'(metric) + (POL_PM_W + 1)'(penalty);
    return sum[POL_PM_W] ? '1 : sum[POL_PM_W-1:0];
  endfunction

  function automatic logic [POL_PM_W-1:0] pol_metric_sum(logic [POL_PM_W-1:0] a,
                                                         logic [POL_PM_W-1:0] b);
    logic [POL_PM_W:0] sum;
    sum = (POL_PM_W + 1)'(a) + (POL_PM_W + 1)'(b);
    return sum[POL_PM_W] ? '1 : sum[POL_PM_W-1:0];
  endfunction

  // STAGE RAM LAYOUT
  // Stage s of every path takes 2^(s-5) words in each bank, bank A holding its
  // first half and bank B its second, from word 2^(s-5) - 1 on.
  function automatic logic [POL_STAGE_ADDR_W-1:0] pol_stage_base(logic [POL_STAGE_W-1:0] stage);
    return POL_STAGE_ADDR_W'((1 << (stage - POL_STAGE_W'(POL_RAM_BOT))) - 1);
  endfunction

endpackage
