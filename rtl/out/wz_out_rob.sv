// Reorder buffer holding engine hard bits and block results until they are read in order.
module wz_out_rob
  import wz_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    localparam int unsigned ENGINES = CFG.engines,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned DEPTH = ROB_ENTRIES * BG1_SYS_COLS,
    localparam int unsigned RAM_ADDR_W = $clog2(DEPTH)
) (
    input  logic                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // The soft-buffer index of an allocation is of no use here.
    input  wz_blk_alloc_t                alloc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         alloc_valid_i,
    input  wz_hd_word_t    [ENGINES-1:0] hd_i,
    input  logic           [ENGINES-1:0] hd_valid_i,
    output logic           [ENGINES-1:0] hd_ready_o,
    input  wz_eng_result_t [ENGINES-1:0] res_i,
    input  logic           [ENGINES-1:0] res_valid_i,
    output logic           [ENGINES-1:0] res_ready_o,
    input  wz_harq_done_t                harq_done_i,
    input  logic                         harq_done_valid_i,
    output logic                         harq_done_ready_o,
    input  logic           [  ROB_W-1:0] head_i,             // entry read by the walker
    output logic                         head_complete_o,
    output wz_blk_tag_t                  head_tag_o,
    output wz_eng_result_t               head_result_o,
    output wz_harq_flags_t               head_harq_o,
    input  logic                         release_i,          // frees the head entry
    input  logic                         rd_en_i,
    input  logic           [  ROB_W-1:0] rd_rob_i,
    input  logic           [        4:0] rd_col_i,
    output logic           [  LANES-1:0] rd_data_o
);

  // ENTRY STATE
  logic           [ROB_ENTRIES-1:0] allocated_q;
  logic           [ROB_ENTRIES-1:0] res_seen_q;
  logic           [ROB_ENTRIES-1:0] harq_seen_q;
  wz_eng_result_t [ROB_ENTRIES-1:0] result_q;
  wz_harq_flags_t [ROB_ENTRIES-1:0] harq_q;
  wz_blk_tag_t    [ROB_ENTRIES-1:0] tag_q;
  logic           [      ROB_W-1:0] alloc_ptr_q;
  logic                             run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
      res_seen_q  <= '0;
      harq_seen_q <= '0;
      alloc_ptr_q <= '0;
      run_q       <= 1'b0;
    end else begin
      run_q <= 1'b1;

      // A release and a new allocation may name one entry in the same cycle.
      if (release_i) begin
        allocated_q[head_i] <= 1'b0;
        res_seen_q[head_i]  <= 1'b0;
        harq_seen_q[head_i] <= 1'b0;
      end
      if (alloc_valid_i) begin
        allocated_q[alloc_i.rob] <= 1'b1;
        alloc_ptr_q              <= alloc_i.rob + 1'b1;
      end

      for (int unsigned e = 0; e < ENGINES; e++) begin
        if (res_valid_i[e] && res_ready_o[e]) res_seen_q[res_i[e].rob] <= 1'b1;
      end
      if (harq_done_valid_i && harq_done_ready_o) harq_seen_q[harq_done_i.rob] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) tag_q[alloc_i.rob] <= alloc_i.tag;
    for (int unsigned e = 0; e < ENGINES; e++) begin
      if (res_valid_i[e] && res_ready_o[e]) result_q[res_i[e].rob] <= res_i[e];
    end
    if (harq_done_valid_i && harq_done_ready_o) harq_q[harq_done_i.rob] <= harq_done_i.flags;
  end

  // Results and HARQ outcomes land in flops, so both are always accepted.
  assign res_ready_o       = {ENGINES{run_q}};
  assign harq_done_ready_o = run_q;

  assign head_complete_o   = res_seen_q[head_i] && harq_seen_q[head_i];
  assign head_tag_o        = tag_q[head_i];
  assign head_result_o     = result_q[head_i];
  assign head_harq_o       = harq_q[head_i];

  // HARD-BIT WRITE ARBITER
  logic        [   ENGINES-1:0] grant;
  logic                         prio_q;  // engine favoured on a tie
  logic                         wr_en_q;
  logic        [RAM_ADDR_W-1:0] wr_addr_q;
  logic        [     LANES-1:0] wr_data_q;
  wz_hd_word_t                  wr_word;

  always_comb begin
    grant = '0;
    if (run_q) begin
      if (ENGINES == 1) begin
        grant[0] = hd_valid_i[0];
      end else if (hd_valid_i[prio_q]) begin
        grant[prio_q] = 1'b1;
      end else begin
        grant[!prio_q] = hd_valid_i[!prio_q];
      end
    end
  end

  assign hd_ready_o = grant;
  assign wr_word = (ENGINES > 1 && grant[ENGINES-1]) ? hd_i[ENGINES-1] : hd_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q  <= 1'b0;
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= |grant;
      if (ENGINES > 1 && |grant) prio_q <= !grant[prio_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (|grant) begin
      wr_addr_q <= RAM_ADDR_W'(wr_word.rob) * RAM_ADDR_W'(BG1_SYS_COLS) + RAM_ADDR_W'(wr_word.col);
      wr_data_q <= wr_word.bits[LANES-1:0];
    end
  end

  // STORAGE
  logic [RAM_ADDR_W-1:0] rd_addr;

  assign rd_addr = RAM_ADDR_W'(rd_rob_i) * RAM_ADDR_W'(BG1_SYS_COLS) + RAM_ADDR_W'(rd_col_i);

  wz_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data_o),
      .wr_en_i  (wr_en_q),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(wr_data_q)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> alloc_i.rob == alloc_ptr_q
                   && (!allocated_q[alloc_i.rob] || (release_i && head_i == alloc_i.rob)))
  else $error("wz_out_rob: entry allocated out of order or twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> allocated_q[head_i] &&
                   head_complete_o)
  else $error("wz_out_rob: release of an incomplete entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) harq_done_valid_i |->
                   allocated_q[harq_done_i.rob] && !harq_seen_q[harq_done_i.rob])
  else $error("wz_out_rob: HARQ outcome for a free or finished entry");
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i[e] |->
                     allocated_q[res_i[e].rob] && !res_seen_q[res_i[e].rob])
    else $error("wz_out_rob: result for a free or finished entry");
    assert property (@(posedge clk_i) disable iff (!rst_ni) hd_valid_i[e] |->
                     allocated_q[hd_i[e].rob] && !res_seen_q[hd_i[e].rob] &&
                     hd_i[e].col < 5'(BG1_SYS_COLS))
    else $error("wz_out_rob: hard bits for a free or finished entry");
    assert property (@(posedge clk_i) disable iff (!rst_ni) hd_valid_i[e] && !hd_ready_o[e] |=>
                     hd_valid_i[e] && $stable(
        hd_i[e]
    ))
    else $error("wz_out_rob: hard-bit word changed while stalled");
  end
  assert property (@(posedge clk_i) !rst_ni |-> hd_ready_o == '0 && res_ready_o == '0 &&
                   !harq_done_ready_o)
  else $error("wz_out_rob: ready in reset");
`endif

endmodule
