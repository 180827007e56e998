// Path metrics, parity-check and CRC registers, candidates of each information bit and survivor update.
module wz_pol_path
  import wz_uci_pkg::*;
  import wz_pol_dec_pkg::*;
#(
    parameter  int unsigned PATHS  = 8,
    localparam int unsigned PATH_W = (PATHS > 1) ? $clog2(PATHS) : 1,
    localparam int unsigned CANDS  = 2 * PATHS,
    localparam int unsigned CAND_W = $clog2(CANDS)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         init_i,         // start of a block
    input  logic                                         crc11_i,
    // The unit reads only the fields of the shared operation structs it needs.
    // verilator lint_off UNUSEDSIGNAL
    input  pol_leaf_op_t                                 leaf_i,
    // verilator lint_on UNUSEDSIGNAL
    input  llr_t         [      PATHS-1:0]               leaf_llr_i,
    input  logic                                         final_i,        // rank the final metrics
    // selector
    output logic                                         cand_valid_o,
    output logic         [      CANDS-1:0]               cand_active_o,
    output logic         [      CANDS-1:0][POL_PM_W-1:0] cand_metric_o,
    input  logic                                         sel_valid_i,
    input  logic         [      PATHS-1:0]               sel_keep_i,
    input  logic         [      PATHS-1:0][  CAND_W-1:0] sel_cand_i,
    input  logic         [      PATHS-1:0][POL_PM_W-1:0] sel_metric_i,
    // survivors of an information bit, applied in this cycle
    output logic                                         info_valid_o,
    output logic         [      PATHS-1:0][  PATH_W-1:0] info_parent_o,
    output logic         [      PATHS-1:0]               info_u_o,
    // leaf decided, for the partial sums
    output logic                                         upd_valid_o,
    output logic         [POL_STAGE_W-1:0]               upd_ones_o,
    output logic         [      PATHS-1:0][  PATH_W-1:0] upd_src_o,
    output logic         [      PATHS-1:0]               upd_u_o,
    // final ranking, slot r holding the path of rank r
    output logic                                         rank_valid_o,
    output logic         [      PATHS-1:0]               active_o,
    output logic         [      PATHS-1:0][POL_PM_W-1:0] metric_o,
    output logic         [   POL_PM_W-1:0]               offset_o,       // rank-0 metrics taken off
    output logic         [      PATHS-1:0]               crc_ok_o
);

  localparam int unsigned CRC_W = CRC11_LEN;
  localparam int unsigned PC_W = 5;
  localparam logic [CRC_W-1:0] CRC11_POLY = 11'h621;  // D^11 + D^10 + D^9 + D^5 + 1
  localparam logic [CRC_W-1:0] CRC6_POLY = 11'h021;  // D^6 + D^5 + 1

  typedef logic [PC_W-1:0] pc_t;
  typedef logic [CRC_W-1:0] crc_t;

  function automatic crc_t crc_step(crc_t value, logic u, logic crc11);
    logic feedback;
    if (crc11) begin
      feedback = value[CRC11_LEN-1] ^ u;
      return {value[CRC_W-2:0], 1'b0} ^ (feedback ? CRC11_POLY : '0);
    end
    feedback = value[CRC6_LEN-1] ^ u;
    return CRC_W'({value[CRC6_LEN-2:0], 1'b0}) ^ (feedback ? CRC6_POLY : '0);
  endfunction

  // y0 is bit 0, and (y0, y1, y2, y3, y4) becomes (y1, y2, y3, y4, y0)
  function automatic pc_t pc_rotate(pc_t value);
    return {value[0], value[PC_W-1:1]};
  endfunction

  logic [       PATHS-1:0]                  active_q;
  logic [       PATHS-1:0][   POL_PM_W-1:0] metric_q;
  logic [    POL_PM_W-1:0]                  offset_q;
  pc_t  [       PATHS-1:0]                  pc_q;
  crc_t [       PATHS-1:0]                  crc_q;

  // SELECTION PIPELINE
  // The selector answers three cycles after the candidates; the tag tells an
  // information bit from the final ranking.
  logic [POL_INFO_LAT-1:0]                  info_pipe_q;
  logic [POL_INFO_LAT-1:0]                  final_pipe_q;
  logic [POL_INFO_LAT-1:0][POL_STAGE_W-1:0] ones_pipe_q;
  logic                                     leaf_info;
  logic                                     leaf_plain;
  logic                                     apply;

  assign leaf_info = leaf_i.valid && leaf_i.kind == BIT_INFO;
  assign leaf_plain = leaf_i.valid && leaf_i.kind != BIT_INFO;
  assign apply = info_pipe_q[POL_INFO_LAT-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_pipe_q  <= '0;
      final_pipe_q <= '0;
      ones_pipe_q  <= '0;
    end else begin
      info_pipe_q  <= {info_pipe_q[POL_INFO_LAT-2:0], leaf_info};
      final_pipe_q <= {final_pipe_q[POL_INFO_LAT-2:0], final_i};
      ones_pipe_q  <= {ones_pipe_q[POL_INFO_LAT-2:0], leaf_i.ones};
    end
  end

  // CANDIDATES
  // Path p proposes 2p with bit 0 and 2p + 1 with bit 1. The final ranking
  // offers each path's metric as candidate 2p alone.
  always_comb begin
    cand_valid_o = leaf_info || final_i;
    for (int unsigned p = 0; p < PATHS; p++) begin
      if (final_i) begin
        cand_metric_o[2*p]   = metric_q[p];
        cand_metric_o[2*p+1] = '0;
        cand_active_o[2*p]   = active_q[p];
        cand_active_o[2*p+1] = 1'b0;
      end else begin
        cand_metric_o[2*p]   = pol_grow(metric_q[p], pol_penalty(leaf_llr_i[p], 1'b0));
        cand_metric_o[2*p+1] = pol_grow(metric_q[p], pol_penalty(leaf_llr_i[p], 1'b1));
        cand_active_o[2*p]   = active_q[p];
        cand_active_o[2*p+1] = active_q[p];
      end
    end
  end

  // FROZEN AND PARITY-CHECK BITS
  // Every path takes the known value in the leaf cycle, with no selection.
  logic [PATHS-1:0] plain_u;
  pc_t  [PATHS-1:0] pc_turned;

  always_comb begin
    for (int unsigned p = 0; p < PATHS; p++) begin
      pc_turned[p] = pc_rotate(pc_q[p]);
      plain_u[p]   = (leaf_i.kind == BIT_PC) && pc_turned[p][0];
    end
  end

  // SURVIVORS
  logic [PATHS-1:0][PATH_W-1:0] parent;
  logic [PATHS-1:0]             bit_u;

  always_comb begin
    for (int unsigned p = 0; p < PATHS; p++) begin
      parent[p] = sel_cand_i[p][CAND_W-1:1];
      bit_u[p]  = sel_cand_i[p][0];
    end
  end

  assign info_valid_o = apply;
  assign info_parent_o = parent;
  assign info_u_o = bit_u;

  // Slots without a survivor keep their own state and stay inactive.
  always_comb begin
    upd_valid_o = leaf_plain || apply;
    upd_ones_o  = apply ? ones_pipe_q[POL_INFO_LAT-1] : leaf_i.ones;
    for (int unsigned p = 0; p < PATHS; p++) begin
      if (apply && sel_keep_i[p]) begin
        upd_src_o[p] = parent[p];
        upd_u_o[p]   = bit_u[p];
      end else begin
        upd_src_o[p] = PATH_W'(p);
        upd_u_o[p]   = apply ? 1'b0 : plain_u[p];
      end
    end
  end

  // STATE
  // The offset sums the rank-0 metrics taken off at the selections, so that
  // the block can report a metric without normalization.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else if (init_i) begin
      offset_q <= '0;
    end else if (apply) begin
      offset_q <= pol_metric_sum(offset_q, sel_metric_i[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      metric_q <= '0;
      pc_q     <= '0;
      crc_q    <= '0;
    end else if (init_i) begin
      active_q <= PATHS'(1);
      metric_q <= '0;
      pc_q     <= '0;
      crc_q    <= '0;
    end else if (leaf_plain) begin
      for (int unsigned p = 0; p < PATHS; p++) begin
        metric_q[p] <= pol_grow(metric_q[p], pol_penalty(leaf_llr_i[p], plain_u[p]));
        pc_q[p]     <= pc_turned[p];
      end
    end else if (apply) begin
      for (int unsigned p = 0; p < PATHS; p++) begin
        active_q[p] <= sel_keep_i[p];
        if (sel_keep_i[p]) begin
          metric_q[p] <= sel_metric_i[p] - sel_metric_i[0];
          pc_q[p]     <= pc_rotate(pc_q[parent[p]]) ^ PC_W'(bit_u[p]);
          crc_q[p]    <= crc_step(crc_q[parent[p]], bit_u[p], crc11_i);
        end
      end
    end
  end

  assign rank_valid_o = final_pipe_q[POL_INFO_LAT-1];
  assign active_o = active_q;
  assign metric_o = metric_q;
  assign offset_o = offset_q;

  always_comb begin
    for (int unsigned p = 0; p < PATHS; p++) begin
      crc_ok_o[p] = crc11_i ? (crc_q[p] == '0) : (crc_q[p][CRC6_LEN-1:0] == '0);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) (apply || final_pipe_q[POL_INFO_LAT-1]) |-> sel_valid_i)
  else $error("wz_pol_path: selector result missing");
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_valid_i |-> apply || final_pipe_q[POL_INFO_LAT-1])
  else $error("wz_pol_path: selector result without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply |-> sel_keep_i[0])
  else $error("wz_pol_path: no survivor in slot 0");
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply |-> $countones(
      sel_keep_i
  ) == ($countones(
      active_q
  ) * 2 > PATHS ? PATHS : $countones(
      active_q
  ) * 2))
  else $error("wz_pol_path: survivor count differs from min(L, 2 x active)");
  assert property (@(posedge clk_i) disable iff (!rst_ni) leaf_i.valid |-> active_q[0] && !(final_i || apply))
  else $error("wz_pol_path: leaf while a selection is pending or with no path");
  for (genvar p = 0; p < PATHS; p++) begin : g_keep_active
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     apply && sel_keep_i[p] |-> active_q[parent[p]])
    else $error("wz_pol_path: slot %0d copies an inactive path", p);
  end
`endif

endmodule
