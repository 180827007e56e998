// Descriptor fetch of a job ring, shared by the uplink, downlink and UCI queues.
module wz_ring_fetch
  import wz_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS,
    parameter int unsigned DESC_W = DESC_BYTES * 8,  // descriptor bits, whole beats
    parameter logic [SYS_ID_W-1:0] ID = SYS_ID_JOBQ,
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS),
    localparam int unsigned BEATS = DESC_W / SYS_DATA_W,
    localparam int unsigned BEAT_IDX_W = $clog2(BEATS)
) (
    input  logic                      clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    // ring state from the register page
    input  logic                      running_i,
    input  addr_t                     desc_base_i,
    input  logic     [RING_IDX_W-1:0] ring_mask_i,
    input  logic     [RING_IDX_W-1:0] desc_head_i,
    input  logic     [RING_IDX_W-1:0] desc_tail_i,
    input  logic     [RING_IDX_W-1:0] cmpl_tail_i,
    input  logic     [RING_IDX_W-1:0] ring_offset_i = '0,  // ring index minus desc_head_i
    input  logic     [     SLOTS-1:0] busy_i,
    output logic                      fetch_o,       // DESC_HEAD advances, its slot taken
    output logic     [SLOT_IDX_W-1:0] head_slot_o,
    // read half of the system port, the write half is left at zero
    output axi_req_t                  axi_req_o,
    // verilator lint_off UNUSEDSIGNAL
    // The write channels belong to the completion writer.
    input  axi_rsp_t                  axi_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    // descriptor beats in address order
    output logic                      beat_valid_o,
    output logic     [SLOT_IDX_W-1:0] beat_slot_o,
    output logic     [BEAT_IDX_W-1:0] beat_idx_o,
    output logic     [SYS_DATA_W-1:0] beat_data_o,
    output logic                      beat_last_o,
    output logic                      beat_err_o,    // a beat so far failed
    output logic     [     SLOTS-1:0] stored_o,      // descriptor fully received
    output logic     [     SLOTS-1:0] desc_err_o,    // stored with a failed beat
    output logic     [RING_IDX_W-1:0] stored_idx_o   // one past the last one stored
);

  localparam int unsigned DESC_SHIFT = $clog2(DESC_W / 8);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(SYS_STRB_W));

  typedef enum logic [1:0] {
    F_IDLE,
    F_AR,
    F_R
  } fetch_state_e;

  fetch_state_e fetch_state_q;
  logic [SLOT_IDX_W-1:0] fetch_slot_q;
  logic [BEAT_IDX_W-1:0] beat_q;
  logic beat_err_q;
  addr_t ar_addr_q;
  logic [SLOTS-1:0] stored_q;
  logic [SLOTS-1:0] desc_err_q;
  logic [RING_IDX_W-1:0] stored_idx_q;

  // DOORBELL
  logic [SLOT_IDX_W-1:0] head_slot;
  logic [RING_IDX_W-1:0] ring_used;
  logic [RING_IDX_W-1:0] ring_pos;
  logic can_fetch;
  logic r_beat;
  logic r_err;
  logic r_done;

  assign head_slot = desc_head_i[SLOT_IDX_W-1:0];
  assign ring_used = desc_head_i - cmpl_tail_i;
  assign ring_pos = (desc_head_i + ring_offset_i) & ring_mask_i;
  assign can_fetch = (fetch_state_q == F_IDLE) && running_i && (desc_head_i != desc_tail_i) &&
      !busy_i[head_slot] && (ring_used <= ring_mask_i);
  assign fetch_o = can_fetch;
  assign head_slot_o = head_slot;
  assign r_beat = (fetch_state_q == F_R) && axi_rsp_i.r_valid;
  assign r_err = axi_rsp_i.r.resp[1];
  assign r_done = r_beat && axi_rsp_i.r.last;

  // READ SEQUENCE
  // One descriptor is in flight at a time and its slot is reserved, so RREADY
  // stays high for the whole burst.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_state_q <= F_IDLE;
      fetch_slot_q <= '0;
      beat_q <= '0;
      beat_err_q <= 1'b0;
      ar_addr_q <= '0;
    end else begin
      unique case (fetch_state_q)
        F_IDLE: begin
          if (can_fetch) begin
            fetch_slot_q <= head_slot;
            ar_addr_q <= desc_base_i + (addr_t'(ring_pos) << DESC_SHIFT);
            beat_q <= '0;
            beat_err_q <= 1'b0;
            fetch_state_q <= F_AR;
          end
        end
        F_AR: begin
          if (axi_rsp_i.ar_ready) begin
            fetch_state_q <= F_R;
          end
        end
        F_R: begin
          if (r_beat) begin
            beat_q <= beat_q + 1'b1;
            beat_err_q <= beat_err_q || r_err;
            if (axi_rsp_i.r.last) begin
              fetch_state_q <= F_IDLE;
            end
          end
        end
      endcase
    end
  end

  // STORED DESCRIPTORS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
      desc_err_q <= '0;
      stored_idx_q <= '0;
    end else begin
      if (r_done) begin
        stored_idx_q <= stored_idx_q + 1'b1;
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (can_fetch && head_slot == SLOT_IDX_W'(s)) begin
          stored_q[s]   <= 1'b0;
          desc_err_q[s] <= 1'b0;
        end
        if (r_done && fetch_slot_q == SLOT_IDX_W'(s)) begin
          stored_q[s]   <= 1'b1;
          desc_err_q[s] <= beat_err_q || r_err;
        end
      end
    end
  end

  assign beat_valid_o = r_beat;
  assign beat_slot_o = fetch_slot_q;
  assign beat_idx_o = beat_q;
  assign beat_data_o = axi_rsp_i.r.data;
  assign beat_last_o = r_done;
  assign beat_err_o = beat_err_q || r_err;
  assign stored_o = stored_q;
  assign desc_err_o = desc_err_q;
  assign stored_idx_o = stored_idx_q;

  // SYSTEM PORT
  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar.id = ID;
    axi_req_o.ar.addr = ar_addr_q;
    axi_req_o.ar.len = 8'(BEATS - 1);
    axi_req_o.ar.size = BEAT_SIZE;
    axi_req_o.ar.burst = BURST_INCR;
    axi_req_o.ar_valid = (fetch_state_q == F_AR);
    axi_req_o.r_ready = (fetch_state_q == F_R);
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ))
  else $error("wz_ring_fetch: AR dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.r_valid |-> fetch_state_q == F_R && axi_req_o.r_ready)
  else $error("wz_ring_fetch: read data without an outstanding descriptor read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_beat |-> axi_rsp_i.r.id == ID &&
                   (axi_rsp_i.r.last == (beat_q == BEAT_IDX_W'(BEATS - 1))))
  else $error("wz_ring_fetch: descriptor burst with a wrong ID or length");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_beat |-> busy_i[fetch_slot_q] && !stored_q[fetch_slot_q])
  else $error("wz_ring_fetch: descriptor beat for a slot that is free or already stored");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (desc_head_i - stored_idx_q) <= RING_IDX_W'(1))
  else $error("wz_ring_fetch: more than one descriptor between the fetch and the store");
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.ar_valid && !axi_req_o.r_ready)
  else $error("wz_ring_fetch: read channel active in reset");
`endif

endmodule
