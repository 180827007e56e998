// Write-only AXI memory for the wz_out bench, with random stalls, latency and SLVERR faults.
module tb_out_mem
  import wz_pkg::*;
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
    longint      aw_cycle;
    longint      ready_cycle;
  } burst_t;

  typedef struct {
    addr_t      addr;
    logic [1:0] resp;
    longint     aw_cycle;
    longint     b_cycle;
  } record_t;

  logic        [7:0] mem             [addr_t];
  bit                written         [addr_t];
  record_t           write_log       [     $];
  addr_t             faults          [     $];
  burst_t            writes          [     $];
  burst_t            responses       [     $];
  int unsigned       lat_min = 1;
  int unsigned       lat_max = 1;
  int unsigned       ready_pct = 100;
  int                errors = 0;
  longint            cycle = 0;

  function automatic void configure(int unsigned latency_min, int unsigned latency_max,
                                    int unsigned ready_percent);
    lat_min   = latency_min;
    lat_max   = latency_max;
    ready_pct = ready_percent;
  endfunction

  function automatic logic [7:0] peek(addr_t addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic logic [1:0] take_fault(addr_t addr, int unsigned len);
    foreach (faults[i]) begin
      if (faults[i] >= addr && faults[i] < addr + addr_t'((len + 1) * BYTES)) begin
        faults.delete(i);
        return RESP_SLVERR;
      end
    end
    return RESP_OKAY;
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
        if (req_i.aw.id != SYS_ID_W'(1)) error("AW ID is not 1");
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
        burst.aw_cycle = cycle;
        burst.ready_cycle = 0;
        writes.push_back(burst);
      end

      if (req_i.w_valid && rsp_o.w_ready) begin
        beat_addr = writes[0].addr + addr_t'(writes[0].beat * BYTES);
        for (int i = 0; i < BYTES; i++) begin
          if (req_i.w.strb[i] && writes[0].resp == RESP_OKAY) begin
            mem[beat_addr+addr_t'(i)]     = req_i.w.data[8*i+:8];
            written[beat_addr+addr_t'(i)] = 1'b1;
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
        automatic record_t record;
        record.addr = responses[0].addr;
        record.resp = responses[0].resp;
        record.aw_cycle = responses[0].aw_cycle;
        record.b_cycle = cycle;
        write_log.push_back(record);
        void'(responses.pop_front());
      end
      if (!(rsp_o.b_valid && !req_i.b_ready)) begin
        if (responses.size() > 0 && responses[0].ready_cycle <= cycle) begin
          rsp_o.b_valid <= 1'b1;
          rsp_o.b.id    <= SYS_ID_W'(1);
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
