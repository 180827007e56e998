// Per-path, per-stage pointers to the physical copy of a stage that each path reads.
module wz_pol_ptr #(
    parameter  int unsigned PATHS   = 8,
    parameter  int unsigned STAGES  = 9,
    localparam int unsigned PATH_W  = (PATHS > 1) ? $clog2(PATHS) : 1,
    localparam int unsigned STAGE_W = (STAGES > 1) ? $clog2(STAGES) : 1
) (
    input  logic                                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                       init_i,         // start of a block
    // every path writes its own copy of one stage
    input  logic                                       wr_valid_i,
    input  logic [STAGE_W-1:0]                         wr_stage_i,
    // slot p takes the pointers of slot parent[p] where keep[p] is set
    input  logic                                       copy_valid_i,
    input  logic [  PATHS-1:0]                         copy_keep_i,
    input  logic [  PATHS-1:0][PATH_W-1:0]             copy_parent_i,
    // reads through the pointers, checked by the assertions only
    input  logic                                       rd_valid_i,
    input  logic [ STAGES-1:0]                         rd_stages_i,
    input  logic [  PATHS-1:0]                         rd_paths_i,
    output logic [  PATHS-1:0][STAGES-1:0][PATH_W-1:0] ptr_o
);

  logic [PATHS-1:0][STAGES-1:0][PATH_W-1:0] ptr_q;
  logic [PATHS-1:0][STAGES-1:0][PATH_W-1:0] ptr_d;

  assign ptr_o = ptr_q;

  // POINTER UPDATE
  // A write points every path at its own copy, so a copy shared after a
  // selection is left to the paths that still read it.
  always_comb begin
    ptr_d = ptr_q;
    for (int unsigned p = 0; p < PATHS; p++) begin
      if (init_i) begin
        for (int unsigned s = 0; s < STAGES; s++) begin
          ptr_d[p][s] = PATH_W'(p);
        end
      end else if (copy_valid_i && copy_keep_i[p]) begin
        ptr_d[p] = ptr_q[copy_parent_i[p]];
      end else if (wr_valid_i) begin
        ptr_d[p][wr_stage_i] = PATH_W'(p);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < PATHS; p++) begin
        for (int unsigned s = 0; s < STAGES; s++) begin
          ptr_q[p][s] <= PATH_W'(p);
        end
      end
    end else begin
      ptr_q <= ptr_d;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Shadow of the data each pointer reaches. A write stores path p's values
  // in copy p, so after it a path's view of the stage is its own exactly when
  // its pointer names its own copy. A selection hands the parent's views over
  // with its pointers. A path may read a stage only through a view that no
  // other path has overwritten, and only after it was written in this block.
  logic [PATHS-1:0][STAGES-1:0] fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PATHS; p++) begin
        if (init_i) begin
          fresh_q[p] <= '0;
        end else if (copy_valid_i && copy_keep_i[p]) begin
          fresh_q[p] <= fresh_q[copy_parent_i[p]];
        end else if (wr_valid_i) begin
          fresh_q[p][wr_stage_i] <= (ptr_d[p][wr_stage_i] == PATH_W'(p));
        end
      end
    end
  end

  for (genvar p = 0; p < PATHS; p++) begin : g_rule
    for (genvar s = 0; s < STAGES; s++) begin : g_stage
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       rd_valid_i && rd_paths_i[p] && rd_stages_i[s] |-> fresh_q[p][s])
      else $error("wz_pol_ptr: path %0d reads stage index %0d through a stale pointer", p, s);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(copy_valid_i && wr_valid_i) && !(init_i && (copy_valid_i || wr_valid_i)))
  else $error("wz_pol_ptr: write and selection in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> 32'(wr_stage_i) < STAGES)
  else $error("wz_pol_ptr: write stage out of range");
`endif

endmodule
