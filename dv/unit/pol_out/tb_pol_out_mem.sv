// Write-only AXI memory for the wz_pol_out bench, with random stalls, latency and error responses.
module tb_pol_out_mem
  import wz_pkg::*;
  import wz_uci_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  axi_sys_req_t req_i,
    output axi_sys_rsp_t rsp_o
);

  localparam int unsigned BYTES = SYS_DATA_W / 8;

  typedef struct {
    addr_t       addr;
    int unsigned len;
    int unsigned beat;
    logic [1:0]  resp;
    longint      ready_cycle;
  } burst_t;

  typedef struct {
    addr_t      addr;
    logic [1:0] resp;
  } fault_t;

  logic        [7:0] mem              [addr_t];
  int unsigned       writes_to        [addr_t];  // strobed writes per byte
  bit                answered         [addr_t];  // beats whose burst has had its response
  fault_t            faults           [     $];
  burst_t            writes           [     $];
  burst_t            responses        [     $];
  int unsigned       lat_min = 1;
  int unsigned       lat_max = 1;
  int unsigned       ready_pct = 100;
  int unsigned       bursts = 0;
  int unsigned       error_bursts = 0;
  int                errors = 0;
  longint            cycle = 0;

  function automatic void configure(int unsigned latency_min, int unsigned latency_max,
                                    int unsigned ready_percent);
    lat_min   = latency_min;
    lat_max   = latency_max;
    ready_pct = ready_percent;
  endfunction

  function automatic void add_fault(addr_t addr, logic [1:0] resp);
    fault_t fault;
    fault.addr = addr;
    fault.resp = resp;
    faults.push_back(fault);
  endfunction

  function automatic logic [7:0] peek(addr_t addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic bit responded(addr_t beat_addr);
    return answered.exists(beat_addr);
  endfunction

  function automatic int unsigned write_count(addr_t addr);
    return writes_to.exists(addr) ? writes_to[addr] : 0;
  endfunction

  // A burst that covers a fault address takes its response, and the fault is used up.
  function automatic logic [1:0] take_fault(addr_t addr, int unsigned len);
    logic [1:0] resp = RESP_OKAY;
    for (int i = faults.size() - 1; i >= 0; i--) begin
      if (faults[i].addr >= addr && faults[i].addr < addr + addr_t'((len + 1) * BYTES)) begin
        resp = faults[i].resp;
        faults.delete(i);
      end
    end
    return resp;
  endfunction

  function automatic void error(string what);
    $display("ERROR mem: %s", what);
    errors++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_o <= '0;
      writes.delete();
      responses.delete();
    end else begin
      automatic burst_t burst;
      automatic addr_t  beat_addr;
      cycle++;

      if (req_i.aw_valid && rsp_o.aw_ready) begin
        if (req_i.aw.id != SYS_ID_POL_OUT) error("AW ID is not SYS_ID_POL_OUT");
        if (req_i.aw.size != 3'($clog2(BYTES)) || req_i.aw.burst != BURST_INCR)
          error("AW size or burst type");
        if (req_i.aw.addr % BYTES != 0) error("AW address not aligned");
        if (int'(req_i.aw.addr % 4096) + (int'(req_i.aw.len) + 1) * BYTES > 4096)
          error($sformatf("burst at 0x%h len %0d crosses 4 KB", req_i.aw.addr, req_i.aw.len));
        if (req_i.aw.lock != 0 || req_i.aw.cache != 0 || req_i.aw.prot != 0 || req_i.aw.qos != 0)
          error("AW attributes nonzero");
        burst.addr = req_i.aw.addr;
        burst.len = req_i.aw.len;
        burst.beat = 0;
        burst.resp = take_fault(req_i.aw.addr, req_i.aw.len);
        burst.ready_cycle = 0;
        writes.push_back(burst);
        bursts++;
        if (burst.resp != RESP_OKAY) error_bursts++;
      end

      // The data of a burst that answers with an error is stored as well, so
      // the bench also checks what the unit issued after the error.
      if (req_i.w_valid && rsp_o.w_ready) begin
        beat_addr = writes[0].addr + addr_t'(writes[0].beat * BYTES);
        for (int i = 0; i < BYTES; i++) begin
          if (req_i.w.strb[i]) begin
            mem[beat_addr+addr_t'(i)] = req_i.w.data[8*i+:8];
            writes_to[beat_addr+addr_t'(i)] = write_count(beat_addr + addr_t'(i)) + 1;
          end
        end
        if (req_i.w.last != (writes[0].beat == writes[0].len)) error("WLAST misplaced");
        writes[0].beat++;
        if (writes[0].beat > writes[0].len) begin
          burst = writes.pop_front();
          burst.ready_cycle = cycle + longint'($urandom_range(lat_max, lat_min));
          responses.push_back(burst);
        end
      end

      if (rsp_o.b_valid && req_i.b_ready) begin
        for (int unsigned i = 0; i <= responses[0].len; i++) begin
          answered[responses[0].addr+addr_t'(i*BYTES)] = 1'b1;
        end
        void'(responses.pop_front());
      end
      if (!(rsp_o.b_valid && !req_i.b_ready)) begin
        if (responses.size() > 0 && responses[0].ready_cycle <= cycle) begin
          rsp_o.b_valid <= 1'b1;
          rsp_o.b.id    <= SYS_ID_POL_OUT;
          rsp_o.b.resp  <= responses[0].resp;
        end else begin
          rsp_o.b_valid <= 1'b0;
        end
      end

      rsp_o.aw_ready <= writes.size() + responses.size() < 16 && $urandom_range(99) < ready_pct;
      rsp_o.w_ready  <= writes.size() > 0 && $urandom_range(99) < ready_pct;
    end
  end

  // PROTOCOL ASSERTIONS
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_i.aw_valid && !rsp_o.aw_ready |=> req_i.aw_valid && $stable(
      req_i.aw
  ))
  else $error("mem: AW changed before AWREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_i.w_valid && !rsp_o.w_ready |=> req_i.w_valid && $stable(
      req_i.w
  ))
  else $error("mem: W changed before WREADY");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_o.b_valid |-> req_i.b_ready)
  else $error("mem: BREADY low with a response waiting");
  assert property (@(posedge clk) !rst_n |-> !req_i.aw_valid && !req_i.w_valid && !req_i.b_ready)
  else $error("mem: VALID or READY high during reset");

endmodule
