// AXI4 slave memory with random latency, error injection and a burst log.
module wz_axi_mem
  import wz_pkg::*;
  import wz_tb_pkg::*;
#(
    parameter string       NAME            = "axi",
    parameter int unsigned DATA_W          = 128,
    parameter int unsigned ID_W            = 4,
    parameter type         axi_req_t       = wz_pkg::axi_sys_req_t,
    parameter type         axi_rsp_t       = wz_pkg::axi_sys_rsp_t,
    parameter int unsigned MAX_OUTSTANDING = 16                      // bursts per direction
) (
    input  logic     clk,
    input  logic     rst_n,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned SIZE = $clog2(BYTES);
  localparam int unsigned MAX_EARLY_BEATS = 1024;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t           addr;
    int unsigned     len;
    int unsigned     beat;
    logic [1:0]      resp;
    longint          ready_cycle;
    longint          aw_cycle;
    int unsigned     bytes;
    logic [255:0]    bad_beats;    // beats answered with SLVERR inside an OKAY burst
  } burst_t;

  // One read beat answered with an error, at its R handshake
  typedef struct {
    addr_t  addr;
    longint cycle;
  } error_beat_t;

  // Expected AXI ID by address, for ports shared by several requesters
  typedef struct {
    addr_t           base;
    addr_t           limit;
    logic [ID_W-1:0] read_id;
    logic [ID_W-1:0] write_id;
  } id_range_t;

  // W beat taken before the address of its burst
  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
  } w_beat_t;

  // R beats inside [base, limit) stop after the given count until released
  typedef struct {
    addr_t       base;
    addr_t       limit;
    int unsigned beats;
    int unsigned returned;
    bit          armed;
  } read_hold_t;

  // CONTENTS AND SETTINGS
  byte_mem_t mem;
  byte_flag_t written;  // bytes stored by any write
  byte_flag_t written_okay;  // bytes stored by a write answered with OKAY
  write_log_t write_log;
  write_log_t read_log;
  error_beat_t read_error_log[$];
  addr_t faults[$];
  addr_t beat_faults[$];  // single read beats answered with SLVERR
  id_range_t id_map[$];  // empty: ID 0 for reads and 1 for writes
  read_hold_t read_holds[$];
  range_t allowed[$];
  bit check_allowed = 0;
  int unsigned lat_min = 1;
  int unsigned lat_max = 1;
  int unsigned ready_pct = 100;
  int aw_ready_pct = -1;  // AWREADY percentage, ready_pct when negative
  int unsigned w_ready_pct = 100;  // extra WREADY draw, taken only below 100
  bit w_before_aw = 0;  // WREADY also while no write address is open
  bit hold_writes = 0;  // AWREADY and WREADY low and no new write response
  int errors = 0;

  // HELD BEATS
  // The read beat at read_gate_addr and the response of the write burst holding
  // write_gate_addr wait while their gate is armed and closed, so that the testbench can
  // release the two in a chosen order. Each *_gate_cycle is the handshake of the held item.
  bit read_gate_armed = 0;
  bit read_gate_open = 0;
  addr_t read_gate_addr;
  bit read_gate_waiting = 0;  // the held beat is due and not presented
  longint read_gate_cycle = -1;
  bit write_gate_armed = 0;
  bit write_gate_open = 0;
  addr_t write_gate_addr;
  bit write_gate_waiting = 0;
  longint write_gate_cycle = -1;

  // COVERAGE COUNTERS
  int unsigned max_reads_open = 0;
  int unsigned max_writes_open = 0;
  int unsigned errors_injected = 0;
  longint r_backpressure = 0;

  burst_t reads[$];
  burst_t writes[$];  // address accepted, data still arriving
  w_beat_t early_beats[$];  // data of bursts whose address has not arrived
  burst_t responses[$];
  longint cycle;

  // SETUP TASKS
  function automatic void configure(int unsigned latency_min, int unsigned latency_max,
                                    int unsigned ready_percent);
    lat_min   = latency_min;
    lat_max   = latency_max < latency_min ? latency_min : latency_max;
    ready_pct = ready_percent;
  endfunction

  function automatic void clear();
    mem.delete();
    written.delete();
    written_okay.delete();
    write_log.delete();
    read_log.delete();
    read_error_log.delete();
    faults.delete();
    beat_faults.delete();
    id_map.delete();
    read_holds.delete();
    allowed.delete();
    early_beats.delete();
    check_allowed    = 0;
    errors_injected  = 0;
    read_gate_armed  = 0;
    read_gate_open   = 0;
    read_gate_cycle  = -1;
    write_gate_armed = 0;
    write_gate_open  = 0;
    write_gate_cycle = -1;
  endfunction

  function automatic longint preload(string path);
    return load_bytes_file(path, mem);
  endfunction

  // Reads the "slverr_<port> ADDR" lines meant for this port. Returns -1 on a bad file.
  function automatic int load_faults(string path, string kind);
    int fd;
    string line;
    string line_kind;
    addr_t addr;
    if (kind == "slverr_beat") beat_faults.delete();
    else faults.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (skip_line(line)) continue;
      if ($sscanf(line, "%s %h", line_kind, addr) != 2) begin
        $display("ERROR %s: malformed fault line '%s'", NAME, line);
        $fclose(fd);
        return -1;
      end
      if (line_kind == kind && kind == "slverr_beat") beat_faults.push_back(addr);
      else if (line_kind == kind) faults.push_back(addr);
    end
    $fclose(fd);
    return kind == "slverr_beat" ? beat_faults.size() : faults.size();
  endfunction

  function automatic int load_allowed(string path);
    int fd;
    string line;
    addr_t base;
    addr_t limit;
    allowed.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (skip_line(line)) continue;
      if ($sscanf(line, "%h %h", base, limit) != 2) begin
        $display("ERROR %s: malformed range line '%s'", NAME, line);
        $fclose(fd);
        return -1;
      end
      allowed.push_back('{base: base, limit: limit});
    end
    $fclose(fd);
    check_allowed = 1;
    return allowed.size();
  endfunction

  function automatic logic [7:0] peek(addr_t addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic bit idle();
    return reads.size() == 0 && writes.size() == 0 && responses.size() == 0 &&
        early_beats.size() == 0;
  endfunction

  // BURST HELPERS
  function automatic int unsigned latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  // Takes the first fault inside the burst, so that only its first access fails.
  function automatic logic [1:0] take_fault(addr_t addr, int unsigned len);
    int unsigned span = (len + 1) * BYTES;
    addr_t limit = addr + addr_t'(span);
    foreach (faults[i]) begin
      if (faults[i] >= addr && faults[i] < limit) begin
        faults.delete(i);
        errors_injected++;
        return RESP_SLVERR;
      end
    end
    return RESP_OKAY;
  endfunction

  // Marks the beats of a read burst that hold a single-beat fault, each fault once.
  function automatic logic [255:0] take_beat_faults(addr_t addr, int unsigned len);
    logic [255:0] mask = '0;
    int unsigned span = (len + 1) * BYTES;
    addr_t limit = addr + addr_t'(span);
    for (int i = beat_faults.size() - 1; i >= 0; i--) begin
      if (beat_faults[i] >= addr && beat_faults[i] < limit) begin
        mask[int'((beat_faults[i]-addr)/addr_t'(BYTES))] = 1'b1;
        beat_faults.delete(i);
        errors_injected++;
      end
    end
    return mask;
  endfunction

  function automatic logic [ID_W-1:0] expected_id(addr_t addr, bit write);
    foreach (id_map[i]) begin
      if (addr >= id_map[i].base && addr < id_map[i].limit)
        return write ? id_map[i].write_id : id_map[i].read_id;
    end
    return write ? ID_W'(1) : ID_W'(0);
  endfunction

  function automatic bit read_held(addr_t addr);
    foreach (read_holds[i]) begin
      if (read_holds[i].armed && addr >= read_holds[i].base && addr < read_holds[i].limit &&
          read_holds[i].returned >= read_holds[i].beats)
        return 1;
    end
    return 0;
  endfunction

  function automatic void count_held_beat(addr_t addr);
    foreach (read_holds[i]) begin
      if (addr >= read_holds[i].base && addr < read_holds[i].limit) read_holds[i].returned++;
    end
  endfunction

  function automatic void check_address(string channel, logic [ID_W-1:0] id, addr_t addr,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                        logic lock, logic [3:0] cache, logic [2:0] prot,
                                        logic [3:0] qos, logic [ID_W-1:0] expected_id);
    int unsigned span = (int'(len) + 1) * BYTES;
    if (size != 3'(SIZE)) begin
      $display("ERROR %s: %s size %0d, bus needs %0d", NAME, channel, size, SIZE);
      errors++;
    end
    if (burst != BURST_INCR) begin
      $display("ERROR %s: %s burst type %0d is not INCR", NAME, channel, burst);
      errors++;
    end
    if (addr[SIZE-1:0] != 0) begin
      $display("ERROR %s: %s address 0x%012h not aligned to the bus", NAME, channel, addr);
      errors++;
    end
    if (int'(addr % 4096) + span > 4096) begin
      $display("ERROR %s: %s burst at 0x%012h len %0d crosses 4 KB", NAME, channel, addr, len);
      errors++;
    end
    if (lock != 0 || cache != 0 || prot != 0 || qos != 0) begin
      $display("ERROR %s: %s AxLOCK, AxCACHE, AxPROT or AxQOS nonzero", NAME, channel);
      errors++;
    end
    if (id != expected_id) begin
      $display("ERROR %s: %s ID %0d, expected %0d", NAME, channel, id, expected_id);
      errors++;
    end
  endfunction

  function automatic bit inside_allowed(addr_t addr, int unsigned span);
    foreach (allowed[i]) begin
      if (addr >= allowed[i].base && addr + addr_t'(span) <= allowed[i].limit) return 1;
    end
    return 0;
  endfunction

  function automatic bit read_gated();
    return read_gate_armed && reads.size() > 0 &&
        reads[0].addr + addr_t'(reads[0].beat * BYTES) == read_gate_addr;
  endfunction

  function automatic bit write_gated();
    int unsigned span;
    if (!write_gate_armed || responses.size() == 0) return 0;
    span = (responses[0].len + 1) * BYTES;
    return write_gate_addr >= responses[0].addr &&
        write_gate_addr < responses[0].addr + addr_t'(span);
  endfunction

  function automatic logic [DATA_W-1:0] read_beat(addr_t addr);
    logic [DATA_W-1:0] data;
    for (int i = 0; i < BYTES; i++) data[8*i+:8] = peek(addr + addr_t'(i));
    return data;
  endfunction

  // Stores one W beat into the oldest open write burst. A burst answered with an error still
  // stores its data, as the model expects for HARQ lines.
  function automatic void store_beat(w_beat_t beat);
    burst_t burst;
    addr_t  beat_addr = writes[0].addr + addr_t'(writes[0].beat * BYTES);
    for (int i = 0; i < BYTES; i++) begin
      if (beat.strb[i]) begin
        writes[0].bytes++;
        mem[beat_addr+addr_t'(i)] = beat.data[8*i+:8];
        written[beat_addr+addr_t'(i)] = 1'b1;
        if (writes[0].resp == RESP_OKAY) written_okay[beat_addr+addr_t'(i)] = 1'b1;
      end
    end
    if (beat.last != (writes[0].beat == writes[0].len)) begin
      $display("ERROR %s: WLAST %0d on beat %0d of a %0d-beat burst at 0x%012h", NAME, beat.last,
               writes[0].beat, writes[0].len + 1, writes[0].addr);
      errors++;
    end
    writes[0].beat++;
    if (writes[0].beat > writes[0].len) begin
      burst             = writes.pop_front();
      burst.ready_cycle = cycle + longint'(latency());
      responses.push_back(burst);
    end
  endfunction

  // CHANNEL PROCESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_o <= '0;
      reads.delete();
      writes.delete();
      early_beats.delete();
      responses.delete();
      cycle = 0;
    end else begin
      burst_t burst;
      addr_t  beat_addr;
      cycle++;

      // Read address
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        check_address("AR", req_i.ar.id, req_i.ar.addr, req_i.ar.len, req_i.ar.size, req_i.ar.burst,
                      req_i.ar.lock, req_i.ar.cache, req_i.ar.prot, req_i.ar.qos, expected_id(
                      req_i.ar.addr, 1'b0));
        burst             = '{default: 0};
        burst.id          = req_i.ar.id;
        burst.addr        = req_i.ar.addr;
        burst.len         = int'(req_i.ar.len);
        burst.resp        = take_fault(req_i.ar.addr, int'(req_i.ar.len));
        burst.bad_beats   = take_beat_faults(req_i.ar.addr, int'(req_i.ar.len));
        burst.ready_cycle = cycle + longint'(latency());
        reads.push_back(burst);
        if (reads.size() > max_reads_open) max_reads_open = reads.size();
        read_log.push_back('{addr: burst.addr, beats: burst.len + 1, bytes: 0, resp: burst.resp,
                           aw_cycle: cycle, b_cycle: 0});
      end

      // Read data
      if (rsp_o.r_valid && !req_i.r_ready) r_backpressure++;
      if (rsp_o.r_valid && req_i.r_ready) begin
        beat_addr = reads[0].addr + addr_t'(reads[0].beat * BYTES);
        count_held_beat(beat_addr);
        if (rsp_o.r.resp != RESP_OKAY) read_error_log.push_back('{addr: beat_addr, cycle: cycle});
        if (read_gated()) read_gate_cycle = cycle;
        reads[0].beat++;
        if (reads[0].beat > reads[0].len) void'(reads.pop_front());
      end
      // An opened gate presents its beat at once, without the random ready draw.
      read_gate_waiting = read_gated() && !read_gate_open && reads[0].ready_cycle <= cycle;
      if (!(rsp_o.r_valid && !req_i.r_ready)) begin
        if (reads.size() > 0 && reads[0].ready_cycle <= cycle && !read_gate_waiting &&
            !read_held(reads[0].addr + addr_t'(reads[0].beat * BYTES)) &&
            ((read_gated() && read_gate_open) || $urandom_range(99) < ready_pct)) begin
          logic [1:0] resp;
          resp = reads[0].resp;
          if (resp == RESP_OKAY && reads[0].bad_beats[reads[0].beat]) resp = RESP_SLVERR;
          rsp_o.r_valid <= 1'b1;
          rsp_o.r.id    <= reads[0].id;
          rsp_o.r.resp  <= resp;
          rsp_o.r.last  <= reads[0].beat == reads[0].len;
          // Error beats carry random data, which the block must not use.
          if (resp == RESP_OKAY)
            rsp_o.r.data <= read_beat(reads[0].addr + addr_t'(reads[0].beat * BYTES));
          else rsp_o.r.data <= {(DATA_W / 32) {$urandom()}};
        end else begin
          rsp_o.r_valid <= 1'b0;
          rsp_o.r.data  <= {(DATA_W / 32) {$urandom()}};
        end
      end

      // Write address
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        check_address("AW", req_i.aw.id, req_i.aw.addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst,
                      req_i.aw.lock, req_i.aw.cache, req_i.aw.prot, req_i.aw.qos, expected_id(
                      req_i.aw.addr, 1'b1));
        if (check_allowed && !inside_allowed(req_i.aw.addr, (int'(req_i.aw.len) + 1) * BYTES)) begin
          $display("ERROR %s: write at 0x%012h len %0d outside every allowed range", NAME,
                   req_i.aw.addr, req_i.aw.len);
          errors++;
        end
        burst          = '{default: 0};
        burst.id       = req_i.aw.id;
        burst.addr     = req_i.aw.addr;
        burst.len      = int'(req_i.aw.len);
        burst.resp     = take_fault(req_i.aw.addr, int'(req_i.aw.len));
        burst.aw_cycle = cycle;
        writes.push_back(burst);
        if (writes.size() + responses.size() > max_writes_open)
          max_writes_open = writes.size() + responses.size();
        // Beats taken ahead of this address belong to it, in W order.
        while (early_beats.size() > 0 && writes.size() > 0) store_beat(early_beats.pop_front());
      end

      // Write data
      if (req_i.w_valid && rsp_o.w_ready) begin
        w_beat_t beat;
        beat.data = req_i.w.data;
        beat.strb = req_i.w.strb;
        beat.last = req_i.w.last;
        if (writes.size() > 0) store_beat(beat);
        else early_beats.push_back(beat);
      end

      // Write response
      if (rsp_o.b_valid && req_i.b_ready) begin
        write_rec_t record;
        record.addr     = responses[0].addr;
        record.beats    = responses[0].len + 1;
        record.bytes    = responses[0].bytes;
        record.resp     = responses[0].resp;
        record.aw_cycle = responses[0].aw_cycle;
        record.b_cycle  = cycle;
        if (write_gated()) write_gate_cycle = cycle;
        write_log.push_back(record);
        void'(responses.pop_front());
      end
      write_gate_waiting = write_gated() && !write_gate_open && responses[0].ready_cycle <= cycle;
      if (!(rsp_o.b_valid && !req_i.b_ready)) begin
        if (!hold_writes && responses.size() > 0 && responses[0].ready_cycle <= cycle &&
            !write_gate_waiting) begin
          rsp_o.b_valid <= 1'b1;
          rsp_o.b.id    <= responses[0].id;
          rsp_o.b.resp  <= responses[0].resp;
        end else begin
          rsp_o.b_valid <= 1'b0;
        end
      end

      // Address and data acceptance
      rsp_o.ar_ready <= reads.size() < MAX_OUTSTANDING && $urandom_range(99) < ready_pct;
      rsp_o.aw_ready <= !hold_writes && writes.size() + responses.size() < MAX_OUTSTANDING &&
          $urandom_range(
          99
      ) < (aw_ready_pct < 0 ? ready_pct : aw_ready_pct);
      rsp_o.w_ready <= !hold_writes && (writes.size() > 0 || (w_before_aw &&
          early_beats.size() < MAX_EARLY_BEATS)) && $urandom_range(
          99
      ) < ready_pct;
      // Drawn only when set, so that other runs keep their random sequence.
      if (w_ready_pct < 100) begin
        if ($urandom_range(99) >= w_ready_pct) rsp_o.w_ready <= 1'b0;
      end
    end
  end

  // PROTOCOL ASSERTIONS
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_i.ar_valid && !rsp_o.ar_ready |=> req_i.ar_valid && $stable(
      req_i.ar
  ))
  else $error("%s: AR changed before ARREADY", NAME);
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_i.aw_valid && !rsp_o.aw_ready |=> req_i.aw_valid && $stable(
      req_i.aw
  ))
  else $error("%s: AW changed before AWREADY", NAME);
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_i.w_valid && !rsp_o.w_ready |=> req_i.w_valid && $stable(
      req_i.w
  ))
  else $error("%s: W changed before WREADY", NAME);
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_o.r_valid && !req_i.r_ready |=> rsp_o.r_valid && $stable(
      rsp_o.r
  ))
  else $error("%s: model changed R before RREADY", NAME);
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_o.b_valid && !req_i.b_ready |=> rsp_o.b_valid && $stable(
      rsp_o.b
  ))
  else $error("%s: model changed B before BREADY", NAME);
  assert property (@(posedge clk) !rst_n |-> !req_i.ar_valid && !req_i.aw_valid &&
                   !req_i.w_valid && !req_i.r_ready && !req_i.b_ready)
  else $error("%s: VALID or READY high during reset", NAME);

endmodule
