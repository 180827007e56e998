// Harness of the same-page mask inside an abstract job ring.
module wz_formal_hmask
  import wz_pkg::*;
(
    input logic                 clk_i,
    // verilator lint_off SYNCASYNCNET
    // The properties sample the reset in their disable condition.
    input logic                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic                 fetch_i,
    input logic                 validate_i,
    input logic                 accept_i,     // the validated job is accepted
    input logic                 done_i,
    input logic [   SLOT_W-1:0] done_slot_i,
    input logic [NUM_SLOTS-1:0] same_page_i
);

  typedef logic [SLOT_W:0] seq_t;

  // RESET
  logic rst_n;

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assign rst_n = rst_ni && init_q;
`else
  assign rst_n = rst_ni;
`endif

  // JOB RING
  // Fetch and validation run in ring order, completions come in any order. A job is
  // accepted or rejected at validation.
  seq_t                 head_q;  // next job to fetch
  seq_t                 val_q;  // next job to validate
  logic [NUM_SLOTS-1:0] busy_q;
  logic [NUM_SLOTS-1:0] ready_q;
  logic [NUM_SLOTS-1:0] accepted_q;
  logic [NUM_SLOTS-1:0] lap_q;
  logic [   SLOT_W-1:0] head_slot;
  logic [   SLOT_W-1:0] val_slot;
  logic                 fetch;
  logic                 validate;
  logic                 done;

  assign head_slot = head_q[SLOT_W-1:0];
  assign val_slot = val_q[SLOT_W-1:0];
  assign fetch = fetch_i && !busy_q[head_slot];
  assign validate = validate_i && (val_q != head_q);
  assign done = done_i && busy_q[done_slot_i] && ready_q[done_slot_i];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= '0;
      val_q      <= '0;
      busy_q     <= '0;
      ready_q    <= '0;
      accepted_q <= '0;
      lap_q      <= '0;
    end else begin
      if (fetch) begin
        head_q <= head_q + 1'b1;
        busy_q[head_slot] <= 1'b1;
        ready_q[head_slot] <= 1'b0;
        accepted_q[head_slot] <= 1'b0;
        lap_q[head_slot] <= head_q[SLOT_W];
      end
      if (validate) begin
        val_q <= val_q + 1'b1;
        ready_q[val_slot] <= 1'b1;
        accepted_q[val_slot] <= accept_i;
      end
      if (done) begin
        busy_q[done_slot_i]     <= 1'b0;
        ready_q[done_slot_i]    <= 1'b0;
        accepted_q[done_slot_i] <= 1'b0;
      end
    end
  end

  // DUT
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] mask;
  logic [NUM_SLOTS-1:0]                wait_vec;

  wz_jobq_hmask u_hmask (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .busy_i       (busy_q),
      .ready_i      (ready_q),
      .accepted_i   (accepted_q),
      .lap_i        (lap_q),
      .set_valid_i  (validate && accept_i),
      .set_slot_i   (val_slot),
      .same_page_i  (same_page_i),
      .fetch_valid_i(fetch),
      .fetch_slot_i (head_slot),
      .done_valid_i (done),
      .done_slot_i  (done_slot_i),
      .mask_o       (mask),
      .wait_o       (wait_vec)
  );

  // PROPERTIES
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] older;  // older[s][j], job in j is before job in s

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      for (int unsigned j = 0; j < NUM_SLOTS; j++) begin
        seq_t distance;
        distance = {lap_q[s], SLOT_W'(s)} - {lap_q[j], SLOT_W'(j)};
        older[s][j] = !distance[SLOT_W] && (distance != '0);
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    for (genvar j = 0; j < NUM_SLOTS; j++) begin : g_bit
      assert property (@(posedge clk_i) disable iff (!rst_n)
                       !mask[s][j] || (busy_q[j] && accepted_q[j] && older[s][j]));
    end
    assert property (@(posedge clk_i) disable iff (!rst_n) accepted_q[s] || (mask[s] == '0));
    assert property (@(posedge clk_i) disable iff (!rst_n) !mask[s][s]);
    assert property (@(posedge clk_i) disable iff (!rst_n) busy_q[s] || (mask[s] == '0));
    assert property (@(posedge clk_i) disable iff (!rst_n) wait_vec[s] == |mask[s]);
  end

endmodule
