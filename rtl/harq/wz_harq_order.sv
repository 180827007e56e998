// Flags a block whose job has an earlier job with the same HARQ base still in the job table.
module wz_harq_order
  import wz_pkg::*;
  import wz_harq_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  wz_job_t [ NUM_SLOTS-1:0] job_table_i,
    input  logic    [    PAGE_W-1:0] job_page_i,
    input  logic    [RING_IDX_W-1:0] job_idx_i,
    output logic                     blocked_o
);

  logic [NUM_SLOTS-1:0] hit;

  // SLOT COMPARE
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      logic [RING_IDX_W-1:0] distance;
      logic                  earlier;
      distance = job_idx_i - job_table_i[s].idx;
      earlier = (distance != '0) && !distance[RING_IDX_W-1];
      hit[s] = job_table_i[s].busy && earlier &&
          (job_table_i[s].desc.harq_base[ADDR_W-1:0] == {job_page_i, 12'h000});
    end
  end

  // Registered, so a caller must hold its inputs one cycle before trusting the flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_o <= 1'b1;
    end else begin
      blocked_o <= |hit;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(blocked_o))
  else $error("wz_harq_order: unknown hazard flag");
`endif

endmodule
