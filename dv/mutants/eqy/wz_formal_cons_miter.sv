// Miter of wz_pol_cons and a mutant of it with shared inputs and equal initial data registers.
module wz_formal_cons_miter
  import wz_pkg::*;
  import wz_uci_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input wz_pol_cons_req_t  req_i,
    input logic              req_valid_i,
    input logic              mask_rd_valid_i,
    input wz_pol_mask_rd_t   mask_rd_i,
    input wz_pol_mask_word_t ram_rd_data_i
);

  // RESET
  logic init_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assign rst_n = rst_ni && init_q;

  // DESIGN AND MUTANT
  logic                             gold_req_ready;
  logic              [POL_BUFS-1:0] gold_done;
  logic                             gold_mask_valid;
  wz_pol_mask_word_t                gold_mask;
  logic                             mutant_req_ready;
  logic              [POL_BUFS-1:0] mutant_done;
  logic                             mutant_mask_valid;
  wz_pol_mask_word_t                mutant_mask;

  wz_pol_cons u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .req_i          (req_i),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (gold_req_ready),
      .done_o         (gold_done),
      .mask_rd_valid_i(mask_rd_valid_i),
      .mask_rd_i      (mask_rd_i),
      .mask_valid_o   (gold_mask_valid),
      .mask_o         (gold_mask)
  );

  wz_pol_cons_mutant u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .req_i          (req_i),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (mutant_req_ready),
      .done_o         (mutant_done),
      .mask_rd_valid_i(mask_rd_valid_i),
      .mask_rd_i      (mask_rd_i),
      .mask_valid_o   (mutant_mask_valid),
      .mask_o         (mutant_mask)
  );

  // EQUAL POWER-UP STATE
  // The registers without reset start from the same unknown values in both,
  // since the mutant changes only a reset value.
  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      assume (u_gold.s1_group_q == u_mutant.s1_group_q);
      assume (u_gold.s1_word_q == u_mutant.s1_word_q);
      assume (u_gold.s2_group_q == u_mutant.s2_group_q);
      assume (u_gold.s2_idx_q == u_mutant.s2_idx_q);
      assume (u_gold.s2_elig_q == u_mutant.s2_elig_q);
      assume (u_gold.s3_idx_q == u_mutant.s3_idx_q);
      assume (u_gold.s3_cand_q == u_mutant.s3_cand_q);
      assume (u_gold.s3_wt_q == u_mutant.s3_wt_q);
      assume (u_gold.pc_idx_q == u_mutant.pc_idx_q);
      assume (u_gold.best_wt_q == u_mutant.best_wt_q);
      assume (u_gold.best_idx_q == u_mutant.best_idx_q);
      assume (u_gold.f1_word_q == u_mutant.f1_word_q);
      assume (u_gold.f1_rank_q == u_mutant.f1_rank_q);
      assume (u_gold.mask_o == u_mutant.mask_o);
    end
  end

  // MASK RAM
  // The RAM is cut out, and both copies read the free input ram_rd_data_i.
  // Its read data is the same in both while every write is, since both start
  // from the same contents and share the read port, so the writes are checked.
  always_ff @(posedge clk_i) begin
    assert (u_gold.f1_valid_q == u_mutant.f1_valid_q);
    if (u_gold.f1_valid_q) begin
      assert (u_gold.buf_q == u_mutant.buf_q);
      assert (u_gold.f1_word_q == u_mutant.f1_word_q);
      assert (u_gold.fill_kinds == u_mutant.fill_kinds);
    end
  end

  // STATE RELATION
  // Every register of the two copies is equal, except the walk counter, the
  // last pick, the parity-check positions, the stage 2 and 3 valid bits and
  // the buffer index before the first request. These invariants make the
  // output checks inductive.
  logic taken_q;  // a request was taken since reset

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else if (req_valid_i && gold_req_ready) begin
      taken_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    assert (u_gold.state_q == u_mutant.state_q);
    assert (u_gold.done_q == u_mutant.done_q);
    assert (u_gold.shift_q == u_mutant.shift_q);
    assert (u_gold.log_n_q == u_mutant.log_n_q);
    assert (u_gold.rm_q == u_mutant.rm_q);
    assert (u_gold.rm_lim_q == u_mutant.rm_lim_q);
    assert (u_gold.low_lim_q == u_mutant.low_lim_q);
    assert (u_gold.k_q == u_mutant.k_q);
    assert (u_gold.target_q == u_mutant.target_q);
    assert (u_gold.pc_q == u_mutant.pc_q);
    assert (u_gold.wm_q == u_mutant.wm_q);
    assert (u_gold.issue_q == u_mutant.issue_q);
    assert (u_gold.group_q == u_mutant.group_q);
    assert (u_gold.fill_issue_q == u_mutant.fill_issue_q);
    assert (u_gold.fill_word_q == u_mutant.fill_word_q);
    assert (u_gold.s1_valid_q == u_mutant.s1_valid_q);
    assert (u_gold.pc_valid_q == u_mutant.pc_valid_q);
    assert (u_gold.best_valid_q == u_mutant.best_valid_q);
    assert (u_gold.f1_valid_q == u_mutant.f1_valid_q);
    assert (u_gold.rd_pending_q == u_mutant.rd_pending_q);
    assert (u_gold.s1_group_q == u_mutant.s1_group_q);
    assert (u_gold.s1_word_q == u_mutant.s1_word_q);
    assert (u_gold.s2_group_q == u_mutant.s2_group_q);
    assert (u_gold.s2_idx_q == u_mutant.s2_idx_q);
    assert (u_gold.s2_elig_q == u_mutant.s2_elig_q);
    assert (u_gold.s3_idx_q == u_mutant.s3_idx_q);
    assert (u_gold.s3_cand_q == u_mutant.s3_cand_q);
    assert (u_gold.s3_wt_q == u_mutant.s3_wt_q);
    assert (u_gold.best_wt_q == u_mutant.best_wt_q);
    assert (u_gold.best_idx_q == u_mutant.best_idx_q);
    assert (u_gold.f1_word_q == u_mutant.f1_word_q);
    assert (u_gold.f1_rank_q == u_mutant.f1_rank_q);
    assert (!taken_q || u_gold.buf_q == u_mutant.buf_q);
    assert (!taken_q || u_gold.count_q == u_mutant.count_q);
    assert (!taken_q || u_gold.jstar_q == u_mutant.jstar_q);
    assert (!taken_q || u_gold.s2_valid_q == u_mutant.s2_valid_q);
    assert (u_gold.s3_valid_q == u_mutant.s3_valid_q ||
            (u_gold.s3_cand_q == '0 && (gold_req_ready || u_gold.issue_q)));
    assert (taken_q || (gold_req_ready && u_gold.k_q == '0 && !u_gold.s1_valid_q && !u_gold.s2_valid_q &&
                        !u_gold.s3_valid_q && !u_gold.pc_q && u_gold.pc_valid_q == '0 && !u_gold.best_valid_q));
    for (int unsigned slot = 0; slot < POL_NPC; slot++) begin
      assert (!u_gold.pc_valid_q[slot] || u_gold.pc_idx_q[slot] == u_mutant.pc_idx_q[slot]);
    end
  end

  // OUTPUTS
  always_ff @(posedge clk_i) begin
    assert (gold_req_ready == mutant_req_ready);
    assert (gold_done == mutant_done);
    assert (gold_mask_valid == mutant_mask_valid);
    assert (gold_mask == mutant_mask);
  end

  // The mutant's state differs from the design's when a request arrives.
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      cover (req_valid_i && ({u_gold.buf_q, u_gold.count_q, u_gold.jstar_q} !=
                             {u_mutant.buf_q, u_mutant.count_q, u_mutant.jstar_q}));
    end
  end

endmodule
