// Harness of the tree walk and its path pointers with free bit kinds and free survivor parents.
module wz_formal_pol_ptr
  import wz_uci_pkg::*;
  import wz_pol_dec_pkg::*;
#(
    parameter  int unsigned PATHS  = 8,
    localparam int unsigned PATH_W = $clog2(PATHS)
) (
    input logic                             clk_i,
    // verilator lint_off SYNCASYNCNET
    // The properties sample the reset in their disable condition.
    input logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic                             start_i,
    input logic                             long_i,   // N = 64, else N = 32
    input pol_bit_e                         kind_i,
    input logic     [PATHS-1:0][PATH_W-1:0] parent_i
);

  // RESET
  logic rst_n;

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assign rst_n = rst_ni && init_q;
`else
  assign rst_n = rst_ni;
`endif

  // SURVIVORS
  // Slots 0 to A - 1 are active; an information bit keeps min(L, 2A) of them,
  // each a copy of any active parent, three cycles after its leaf.
  localparam int unsigned LAT = POL_INFO_LAT;

  logic                                                           busy;
  logic                                                           done;
  logic                                                           start;
  logic         [POL_LOG_N_W-1:0]                                 log_n;
  pol_bit_e                                                       kind;
  logic         [  POL_IDX_W-1:0]                                 leaf_idx;
  pol_ram_op_t                                                    ram_e0;
  pol_ram_op_t                                                    ram_e1;
  pol_ram_op_t                                                    ram_e2;
  pol_ram_op_t                                                    ram_e3;
  pol_flop_op_t                                                   flop_op;
  pol_leaf_op_t                                                   leaf_op;
  logic         [      PATHS-1:0][POL_LLR_STAGES-1:0][PATH_W-1:0] llr_ptr;
  logic         [      PATHS-1:0][ POL_PS_STAGES-1:0][PATH_W-1:0] ps_ptr;
  logic         [      PATHS-1:0]                                 active_q;
  logic         [        LAT-1:0]                                 info_q;
  logic                                                           sel_valid;
  logic         [      PATHS-1:0]                                 sel_keep;
  logic         [      PATHS-1:0][        PATH_W-1:0]             sel_parent;

  assign start = start_i && !busy;
  assign log_n = long_i ? POL_LOG_N_W'(6) : POL_LOG_N_W'(5);
  assign kind = (kind_i == BIT_PC) ? BIT_PC : ((kind_i == BIT_INFO) ? BIT_INFO : BIT_FROZEN);
  assign sel_valid = info_q[LAT-1];

  always_comb begin
    for (int unsigned p = 0; p < PATHS; p++) begin
      sel_keep[p]   = (p == 0) || active_q[p/2];
      sel_parent[p] = active_q[parent_i[p]] ? parent_i[p] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      info_q   <= '0;
    end else begin
      info_q <= {info_q[LAT-2:0], leaf_op.valid && leaf_op.kind == BIT_INFO};
      if (start) begin
        active_q <= PATHS'(1);
      end else if (sel_valid) begin
        active_q <= sel_keep;
      end
    end
  end

  // DUT
  wz_pol_ctl #(
      .PATHS(PATHS)
  ) u_ctl (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .start_i     (start),
      .log_n_i     (log_n),
      .busy_o      (busy),
      .done_o      (done),
      .leaf_idx_o  (leaf_idx),
      .kind_i      (kind),
      .sel_valid_i (sel_valid),
      .sel_keep_i  (sel_keep),
      .sel_parent_i(sel_parent),
      .active_i    (active_q),
      .ram_e0_o    (ram_e0),
      .ram_e1_o    (ram_e1),
      .ram_e2_o    (ram_e2),
      .ram_e3_o    (ram_e3),
      .flop_o      (flop_op),
      .leaf_o      (leaf_op),
      .llr_ptr_o   (llr_ptr),
      .ps_ptr_o    (ps_ptr)
  );

  // WHERE EACH PATH'S VALUES LIVE
  // A stage write puts path p's values in copy p of the stage, for LLRs and
  // for left-child partial sums alike. A survivor's values are its parent's,
  // wherever they are. A path may read a stage only if its values there were
  // written in this block and its pointer names the copy that holds them,
  // which no other path has overwritten since.
  logic [        PATHS-1:0][POL_LLR_STAGES-1:0][PATH_W-1:0] llr_loc_q;
  logic [        PATHS-1:0][POL_LLR_STAGES-1:0]             llr_has_q;
  logic [        PATHS-1:0][ POL_PS_STAGES-1:0][PATH_W-1:0] ps_loc_q;
  logic [        PATHS-1:0][ POL_PS_STAGES-1:0]             ps_has_q;
  logic                                                     llr_wr;
  logic [  POL_STAGE_W-1:0]                                 llr_wr_stage;  // stage written
  logic                                                     ps_wr;
  logic [ POL_LLR_STAGES:0]                                 llr_rd;  // bit s: stage s read
  logic [POL_PS_STAGES-1:0]                                 ps_rd;  // bit s: stage s + 4 read

  always_comb begin
    llr_wr = flop_op.valid || (ram_e3.valid && ram_e3.first);
    llr_wr_stage = flop_op.valid ? flop_op.stage : ram_e3.stage;
    ps_wr = ram_e3.valid && ram_e3.first && ram_e3.g && ram_e3.stage <= POL_STAGE_W'(POL_PS_TOP);
    llr_rd = '0;
    if (flop_op.valid) llr_rd[flop_op.stage+1] = 1'b1;
    if (ram_e1.valid && !ram_e1.channel) llr_rd[ram_e1.stage+1] = 1'b1;
    if (leaf_op.valid) llr_rd[1] = 1'b1;
    for (int unsigned s = 0; s < POL_PS_STAGES; s++) begin
      ps_rd[s] = ram_e1.valid && ram_e1.g && 32'(ram_e1.stage) > s + POL_PS_BOT && !ram_e1.chunk[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      llr_loc_q <= '0;
      llr_has_q <= '0;
      ps_loc_q  <= '0;
      ps_has_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < PATHS; p++) begin
        if (start) begin
          llr_has_q[p] <= '0;
          ps_has_q[p]  <= '0;
        end else if (sel_valid && sel_keep[p]) begin
          llr_loc_q[p] <= llr_loc_q[sel_parent[p]];
          llr_has_q[p] <= llr_has_q[sel_parent[p]];
          ps_loc_q[p]  <= ps_loc_q[sel_parent[p]];
          ps_has_q[p]  <= ps_has_q[sel_parent[p]];
        end else begin
          if (llr_wr) begin
            llr_loc_q[p][llr_wr_stage-1] <= PATH_W'(p);
            llr_has_q[p][llr_wr_stage-1] <= 1'b1;
          end
          if (ps_wr) begin
            ps_loc_q[p][ram_e3.stage-POL_STAGE_W'(POL_PS_BOT)] <= PATH_W'(p);
            ps_has_q[p][ram_e3.stage-POL_STAGE_W'(POL_PS_BOT)] <= 1'b1;
          end
        end
      end
    end
  end

  // WALK ORDER
  // Every path holds values at a stage exactly when the stage was written in
  // this block, since all paths write in step and survivors copy paths. What is left is that the walk reads a stage only after
  // writing it in the same block.
  logic [ POL_LLR_STAGES:0] written_q;  // bit s: stage s
  logic [POL_PS_STAGES-1:0] ps_written_q;
  logic                     walk_ok;
  logic                     apart_ok;  // no selection beside a stage write
  logic                     range_ok;  // writes to stages that have pointers
  logic                     step_ok;
  logic                     rule_ok;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      written_q    <= '0;
      ps_written_q <= '0;
    end else if (start) begin
      written_q    <= '0;
      ps_written_q <= '0;
    end else begin
      if (llr_wr) written_q[llr_wr_stage] <= 1'b1;
      if (ps_wr) ps_written_q[ram_e3.stage-POL_STAGE_W'(POL_PS_BOT)] <= 1'b1;
    end
  end

  always_comb begin
    walk_ok = ((llr_rd & ~written_q) == '0) && ((ps_rd & ~ps_written_q) == '0);
    apart_ok = !(sel_valid && (llr_wr || ps_wr || start));
    range_ok = (!llr_wr || (llr_wr_stage >= 1 && llr_wr_stage <= POL_STAGE_W'(POL_LLR_STAGES))) &&
        (!ps_wr || ram_e3.stage >= POL_STAGE_W'(POL_PS_BOT));
    step_ok = 1'b1;
    rule_ok = 1'b1;
    for (int unsigned p = 0; p < PATHS; p++) begin
      step_ok &= (llr_has_q[p] == written_q[POL_LLR_STAGES:1]) && (ps_has_q[p] == ps_written_q);
      if (active_q[p]) begin
        for (int unsigned s = 1; s <= POL_LLR_STAGES; s++) begin
          if (llr_rd[s]) begin
            rule_ok &= llr_has_q[p][s-1] && llr_ptr[p][s-1] == llr_loc_q[p][s-1];
          end
        end
        for (int unsigned s = 0; s < POL_PS_STAGES; s++) begin
          if (ps_rd[s]) begin
            rule_ok &= ps_has_q[p][s] && ps_ptr[p][s] == ps_loc_q[p][s];
          end
        end
      end
      for (int unsigned s = 0; s < POL_LLR_STAGES; s++) begin
        if (llr_has_q[p][s]) begin
          step_ok &= llr_ptr[p][s] == llr_loc_q[p][s];
        end
      end
      for (int unsigned s = 0; s < POL_PS_STAGES; s++) begin
        if (ps_has_q[p][s]) begin
          step_ok &= ps_ptr[p][s] == ps_loc_q[p][s];
        end
      end
    end
  end

  // A block ends in bounded time.
  logic [9:0] block_cycles_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      block_cycles_q <= '0;
    end else if (start) begin
      block_cycles_q <= '0;
    end else if (busy && block_cycles_q != '1) begin
      block_cycles_q <= block_cycles_q + 1'b1;
    end
  end

  // PROPERTIES
  // The walk order, selections apart from stage writes and writes within the
  // pointer stages are proved on the tree walk alone. The pointer rule is proved by induction over the
  // pointers with those two assumed, and the lockstep lemma (step_ok)
  // asserted beside it.
`ifdef FORMAL
`ifdef PTR_WALK
  assert property (@(posedge clk_i) disable iff (!rst_n) walk_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) apart_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) range_ok);
`else
  assume property (@(posedge clk_i) disable iff (!rst_n) walk_ok);
  assume property (@(posedge clk_i) disable iff (!rst_n) apart_ok);
  assume property (@(posedge clk_i) disable iff (!rst_n) range_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) step_ok);
  assert property (@(posedge clk_i) disable iff (!rst_n) rule_ok);
`endif
`else
  assert property (@(posedge clk_i) disable iff (!rst_n) (|llr_rd || |ps_rd) |-> walk_ok)
  else $error("wz_formal_pol_ptr: a stage is read before it is written in the block");
  assert property (@(posedge clk_i) disable iff (!rst_n) apart_ok)
  else $error("wz_formal_pol_ptr: selection beside a stage write or a start");
  assert property (@(posedge clk_i) disable iff (!rst_n) range_ok)
  else $error("wz_formal_pol_ptr: write to a stage without pointers");
  assert property (@(posedge clk_i) disable iff (!rst_n) step_ok)
  else $error("wz_formal_pol_ptr: a pointer does not name the copy holding its path's values");
  assert property (@(posedge clk_i) disable iff (!rst_n) (|llr_rd || |ps_rd) |-> rule_ok)
  else $error("wz_formal_pol_ptr: a path reads a stage copy that does not hold its values");
  assert property (@(posedge clk_i) disable iff (!rst_n) block_cycles_q != '1)
  else $error("wz_formal_pol_ptr: block longer than 1023 cycles");
`endif

endmodule
