// Walk of the decoding tree: f and g operations per stage, leaf decisions and the path pointers.
module wz_pol_ctl
  import wz_uci_pkg::*;
  import wz_pol_dec_pkg::*;
#(
    parameter  int unsigned PATHS  = 8,
    localparam int unsigned PATH_W = (PATHS > 1) ? $clog2(PATHS) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [POL_LOG_N_W-1:0] log_n_i,
    output logic busy_o,
    output logic done_o,  // last leaf decided
    // kind of the current leaf
    output logic [POL_IDX_W-1:0] leaf_idx_o,
    input pol_bit_e kind_i,
    // survivors of an information bit, in the cycle they are applied
    input logic sel_valid_i,
    input logic [PATHS-1:0] sel_keep_i,
    input logic [PATHS-1:0][PATH_W-1:0] sel_parent_i,
    input logic [PATHS-1:0] active_i,
    output pol_ram_op_t ram_e0_o,
    output pol_ram_op_t ram_e1_o,
    output pol_ram_op_t ram_e2_o,
    output pol_ram_op_t ram_e3_o,
    output pol_flop_op_t flop_o,
    output pol_leaf_op_t leaf_o,
    output logic [PATHS-1:0][POL_LLR_STAGES-1:0][PATH_W-1:0] llr_ptr_o,
    output logic [PATHS-1:0][POL_PS_STAGES-1:0][PATH_W-1:0] ps_ptr_o
);

  localparam int unsigned LLR_PTR_W = $clog2(POL_LLR_STAGES);
  localparam int unsigned PS_PTR_W = $clog2(POL_PS_STAGES);

  typedef enum logic [2:0] {
    C_IDLE,
    C_STEP,   // one f or g operation or chunk per cycle
    C_DRAIN,  // last chunk of a RAM stage on its way to the write
    C_LEAF,
    C_INFO    // survivors of an information bit on their way
  } ctl_state_e;

  ctl_state_e                       state_q;
  logic       [    POL_LOG_N_W-1:0] log_n_q;
  logic       [      POL_IDX_W-1:0] leaf_q;
  logic       [    POL_STAGE_W-1:0] stage_q;
  logic                             g_q;
  logic       [POL_CHUNK_IDX_W-1:0] chunk_q;
  logic       [                1:0] wait_q;

  logic       [      POL_IDX_W-1:0] last_leaf;
  logic       [      POL_IDX_W-1:0] next_leaf;
  logic       [    POL_STAGE_W-1:0] next_zeros;
  logic       [    POL_STAGE_W-1:0] leaf_ones;
  logic       [POL_CHUNK_IDX_W-1:0] last_chunk;
  logic                             ram_stage;
  logic                             step_done;
  logic                             leaf_done;

  assign last_leaf = POL_IDX_W'((1 << log_n_q) - 1);
  assign next_leaf = leaf_q + 1'b1;
  assign ram_stage = stage_q >= POL_STAGE_W'(POL_RAM_BOT - 1);
  assign last_chunk = POL_CHUNK_IDX_W'((1 << (stage_q - POL_STAGE_W'(POL_FLOP_TOP))) - 1);
  assign busy_o = (state_q != C_IDLE);
  assign leaf_idx_o = leaf_q;

  // Trailing zeros of the next leaf give the stage of its g operation, and
  // trailing ones of this leaf the subtrees it completes.
  always_comb begin
    next_zeros = '0;
    for (int b = POL_IDX_W - 1; b >= 0; b--) begin
      if (next_leaf[b]) begin
        next_zeros = POL_STAGE_W'(b);
      end
    end
    leaf_ones = '0;
    for (int b = POL_IDX_W - 1; b >= 0; b--) begin
      if (!leaf_q[b]) begin
        leaf_ones = POL_STAGE_W'(b);
      end
    end
    if (leaf_q == '1) begin
      leaf_ones = POL_STAGE_W'(POL_IDX_W);
    end
  end

  // SEQUENCER
  assign step_done = (state_q == C_STEP && !ram_stage) || (state_q == C_DRAIN && wait_q == '0);
  assign leaf_done = (state_q == C_LEAF && kind_i != BIT_INFO) ||
      (state_q == C_INFO && wait_q == '0);
  assign done_o = leaf_done && leaf_q == last_leaf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= C_IDLE;
      log_n_q <= POL_LOG_N_W'(POL_LOG_N_MIN);
      leaf_q  <= '0;
      stage_q <= '0;
      g_q     <= 1'b0;
      chunk_q <= '0;
      wait_q  <= '0;
    end else begin
      case (state_q)
        C_IDLE: begin
          if (start_i) begin
            state_q <= C_STEP;
            log_n_q <= log_n_i;
            leaf_q  <= '0;
            stage_q <= POL_STAGE_W'(log_n_i) - 1'b1;
            g_q     <= 1'b0;
            chunk_q <= '0;
          end
        end
        C_STEP: begin
          if (ram_stage) begin
            chunk_q <= chunk_q + 1'b1;
            if (chunk_q == last_chunk) begin
              state_q <= C_DRAIN;
              wait_q  <= 2'(POL_FG_LAT - 1);
            end
          end
        end
        C_DRAIN: begin
          wait_q <= wait_q - 1'b1;
        end
        C_LEAF: begin
          if (kind_i == BIT_INFO) begin
            state_q <= C_INFO;
            wait_q  <= 2'(POL_INFO_LAT - 1);
          end
        end
        C_INFO: begin
          wait_q <= wait_q - 1'b1;
        end
        default: begin
          state_q <= C_IDLE;
        end
      endcase

      if (step_done) begin
        if (stage_q == POL_STAGE_W'(1)) begin
          state_q <= C_LEAF;
        end else begin
          state_q <= C_STEP;
          stage_q <= stage_q - 1'b1;
          g_q     <= 1'b0;
          chunk_q <= '0;
        end
      end

      if (leaf_done) begin
        if (leaf_q == last_leaf) begin
          state_q <= C_IDLE;
        end else begin
          leaf_q <= next_leaf;
          if (next_leaf[0]) begin
            state_q <= C_LEAF;
          end else begin
            state_q <= C_STEP;
            stage_q <= next_zeros;
            g_q     <= 1'b1;
            chunk_q <= '0;
          end
        end
      end
    end
  end

  // OPERATIONS
  pol_ram_op_t ram_e0;
  pol_ram_op_t ram_e1_q;
  pol_ram_op_t ram_e2_q;
  pol_ram_op_t ram_e3_q;

  always_comb begin
    ram_e0.valid = (state_q == C_STEP) && ram_stage;
    ram_e0.stage = stage_q;
    ram_e0.g = g_q;
    ram_e0.channel = (stage_q == POL_STAGE_W'(log_n_q) - 1'b1);
    ram_e0.first = (chunk_q == '0);
    ram_e0.last = (chunk_q == last_chunk);
    ram_e0.chunk = chunk_q;

    flop_o.valid = (state_q == C_STEP) && !ram_stage;
    flop_o.stage = stage_q;
    flop_o.g = g_q;

    leaf_o.valid = (state_q == C_LEAF);
    leaf_o.index = leaf_q;
    leaf_o.kind = kind_i;
    leaf_o.ones = leaf_ones;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_e1_q <= '0;
      ram_e2_q <= '0;
      ram_e3_q <= '0;
    end else begin
      ram_e1_q <= ram_e0;
      ram_e2_q <= ram_e1_q;
      ram_e3_q <= ram_e2_q;
    end
  end

  assign ram_e0_o = ram_e0;
  assign ram_e1_o = ram_e1_q;
  assign ram_e2_o = ram_e2_q;
  assign ram_e3_o = ram_e3_q;

  // LLR POINTERS
  // Index s - 1 holds stage s. A stage is written at the first chunk of its
  // operation, after the reads of the operations before it.
  logic                      llr_wr;
  logic [     LLR_PTR_W-1:0] llr_wr_stage;
  logic                      llr_rd;
  logic [POL_LLR_STAGES-1:0] llr_rd_stages;

  always_comb begin
    llr_wr = 1'b0;
    llr_wr_stage = '0;
    if (flop_o.valid) begin
      llr_wr = 1'b1;
      llr_wr_stage = LLR_PTR_W'(flop_o.stage - 1'b1);
    end else if (ram_e3_q.valid && ram_e3_q.first) begin
      llr_wr = 1'b1;
      llr_wr_stage = LLR_PTR_W'(ram_e3_q.stage - 1'b1);
    end
    llr_rd = 1'b0;
    llr_rd_stages = '0;
    if (flop_o.valid) begin
      llr_rd = 1'b1;
      llr_rd_stages[flop_o.stage] = 1'b1;
    end
    if (ram_e1_q.valid && !ram_e1_q.channel) begin
      llr_rd = 1'b1;
      llr_rd_stages[ram_e1_q.stage] = 1'b1;
    end
    if (leaf_o.valid) begin
      llr_rd = 1'b1;
      llr_rd_stages[0] = 1'b1;
    end
  end

  wz_pol_ptr #(
      .PATHS (PATHS),
      .STAGES(POL_LLR_STAGES)
  ) u_llr_ptr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (start_i && state_q == C_IDLE),
      .wr_valid_i   (llr_wr),
      .wr_stage_i   (llr_wr_stage),
      .copy_valid_i (sel_valid_i),
      .copy_keep_i  (sel_keep_i),
      .copy_parent_i(sel_parent_i),
      .rd_valid_i   (llr_rd),
      .rd_stages_i  (llr_rd_stages),
      .rd_paths_i   (active_i),
      .ptr_o        (llr_ptr_o)
  );

  // PARTIAL-SUM POINTERS
  // Index s - 4 holds the left-child partial sums of stage s. A g operation
  // at stage t writes those of stage t, and chunk c of it reads stage s below
  // t when bit s - 4 of c is clear.
  logic                     ps_wr;
  logic [     PS_PTR_W-1:0] ps_wr_stage;
  logic                     ps_rd;
  logic [POL_PS_STAGES-1:0] ps_rd_stages;

  always_comb begin
    ps_wr = ram_e3_q.valid && ram_e3_q.first && ram_e3_q.g &&
        ram_e3_q.stage <= POL_STAGE_W'(POL_PS_TOP);
    ps_wr_stage = PS_PTR_W'(ram_e3_q.stage - POL_STAGE_W'(POL_PS_BOT));
    ps_rd = ram_e1_q.valid && ram_e1_q.g;
    for (int unsigned s = 0; s < POL_PS_STAGES; s++) begin
      ps_rd_stages[s] = (32'(ram_e1_q.stage) > s + POL_PS_BOT) && !ram_e1_q.chunk[s];
    end
  end

  wz_pol_ptr #(
      .PATHS (PATHS),
      .STAGES(POL_PS_STAGES)
  ) u_ps_ptr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (start_i && state_q == C_IDLE),
      .wr_valid_i   (ps_wr),
      .wr_stage_i   (ps_wr_stage),
      .copy_valid_i (sel_valid_i),
      .copy_keep_i  (sel_keep_i),
      .copy_parent_i(sel_parent_i),
      .rd_valid_i   (ps_rd),
      .rd_stages_i  (ps_rd_stages),
      .rd_paths_i   (active_i),
      .ptr_o        (ps_ptr_o)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == C_IDLE)
  else $error("wz_pol_ctl: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> log_n_i >= POL_LOG_N_W'(POL_LOG_N_MIN) &&
                   log_n_i <= POL_LOG_N_W'(POL_LOG_N_MAX))
  else $error("wz_pol_ctl: code length out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sel_valid_i |-> state_q == C_INFO && wait_q == '0)
  else $error("wz_pol_ctl: survivors outside the information-bit window");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {ram_e0.valid, flop_o.valid, leaf_o.valid}
  ))
  else $error("wz_pol_ctl: two operations in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (flop_o.valid || leaf_o.valid || ram_e0.valid) |->
                   !ram_e1_q.valid && !ram_e2_q.valid && !ram_e3_q.valid ||
                   ram_e0.valid && !ram_e0.first)
  else $error("wz_pol_ctl: operation issued before the stage it reads is written");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_e0.valid |-> ram_e0.stage < POL_STAGE_W'(log_n_q) && ram_e0.chunk <= last_chunk)
  else $error("wz_pol_ctl: operation outside the code");
`endif

endmodule
