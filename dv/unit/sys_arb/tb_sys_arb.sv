// Unit testbench of wz_sys_arb: eight random requesters, the UCI ones included, and a reordering AXI slave.
module tb_sys_arb;
  timeprecision 100fs;  // room for the reset edge before the first clock edge at 1 ps
  import wz_pkg::*;
  import wz_uci_pkg::*;

  localparam int unsigned N = SYS_REQUESTERS;
  localparam int unsigned MAX_BURSTS = 4096;
  localparam int unsigned TIMEOUT = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  always #1 clk = !clk;

  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // PLUSARGS
  int                   bursts;
  bit                   full_rate;
  int                   ready_pct;
  int                   aw_ready_pct;
  bit                   need_lead;
  int                   gap_pct;
  int                   max_len;
  int                   resp_delay;

  // DUT
  axi_sys_req_t [N-1:0] req;
  axi_sys_rsp_t [N-1:0] rsp;
  axi_sys_req_t         m_req;
  axi_sys_rsp_t         m_rsp;

  wz_sys_arb u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (req),
      .rsp_o  (rsp),
      .m_req_o(m_req),
      .m_rsp_i(m_rsp)
  );

  int errors = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Every burst has a unique address, and every beat carries its address and index.
  function automatic addr_t burst_addr(int k, int seq, bit write);
    return addr_t'((64'(k) << 32) | (64'(write) << 28) | (64'(seq) << 12));
  endfunction

  function automatic logic [SYS_DATA_W-1:0] beat_data(addr_t addr, int beat);
    return {addr, 16'(beat), 64'(addr) ^ 64'hA5A5_5A5A_0F0F_F0F0};
  endfunction

  // REQUESTERS
  int unsigned ar_seq[N];
  int unsigned aw_seq[N];
  int unsigned w_seq[N];
  int unsigned w_beat[N];
  int unsigned r_seq[N];
  int unsigned r_beat[N];
  int unsigned b_seq[N];
  int unsigned rd_len[N][MAX_BURSTS];
  int unsigned wr_len[N][MAX_BURSTS];
  int unsigned rd_beats_total;
  int unsigned wr_beats_total;

  // Handshakes, judged at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < N; k++) begin
        if (req[k].ar_valid && rsp[k].ar_ready) ar_seq[k]++;
        if (req[k].aw_valid && rsp[k].aw_ready) aw_seq[k]++;
        if (req[k].w_valid && rsp[k].w_ready) begin
          if (w_beat[k] == wr_len[k][w_seq[k]]) begin
            w_beat[k] = 0;
            w_seq[k]++;
          end else begin
            w_beat[k]++;
          end
        end
        if (rsp[k].r_valid && req[k].r_ready) begin
          addr_t a;
          a = burst_addr(k, int'(r_seq[k]), 1'b0);
          if (rsp[k].r.id != SYS_ID_W'(k))
            fail($sformatf("R for ID %0d at requester %0d", rsp[k].r.id, k));
          if (r_seq[k] >= ar_seq[k])
            fail($sformatf("R beat at requester %0d with no read open", k));
          if (rsp[k].r.data != beat_data(a, int'(r_beat[k])))
            fail($sformatf(
                 "requester %0d read %0d beat %0d wrong or out of order", k, r_seq[k], r_beat[k]));
          if (rsp[k].r.last != (r_beat[k] == rd_len[k][r_seq[k]])) fail("RLAST out of place");
          if (r_beat[k] == rd_len[k][r_seq[k]]) begin
            r_beat[k] = 0;
            r_seq[k]++;
          end else begin
            r_beat[k]++;
          end
        end
        if (rsp[k].b_valid && req[k].b_ready) begin
          if (rsp[k].b.id != SYS_ID_W'(k))
            fail($sformatf("B for ID %0d at requester %0d", rsp[k].b.id, k));
          if (rsp[k].b.resp != 2'(b_seq[k] % 4)) fail($sformatf("requester %0d B out of order", k));
          if (b_seq[k] >= w_seq[k]) fail($sformatf("B at requester %0d before its W finished", k));
          b_seq[k]++;
        end
      end
    end
  end

  // ROUND ROBIN BOUND
  // A request held on AR or AW sees at most one grant of every other
  // requester before its own.
  int unsigned ar_wait[N];
  int unsigned aw_wait[N];
  int unsigned ar_wait_max[N];
  int unsigned aw_wait_max[N];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < N; k++) begin
        for (int j = 0; j < N; j++) begin
          if (j != k && req[k].ar_valid && req[j].ar_valid && rsp[j].ar_ready) ar_wait[k]++;
          if (j != k && req[k].aw_valid && req[j].aw_valid && rsp[j].aw_ready) aw_wait[k]++;
        end
        if (ar_wait[k] > ar_wait_max[k]) ar_wait_max[k] = ar_wait[k];
        if (aw_wait[k] > aw_wait_max[k]) aw_wait_max[k] = aw_wait[k];
        if (ar_wait[k] > N - 1 || aw_wait[k] > N - 1) begin
          fail($sformatf("requester %0d waited %0d AR or %0d AW grants of others", k, ar_wait[k],
                         aw_wait[k]));
        end
        if (!req[k].ar_valid || rsp[k].ar_ready) ar_wait[k] = 0;
        if (!req[k].aw_valid || rsp[k].aw_ready) aw_wait[k] = 0;
      end
    end
  end

  // Requests, driven at the falling edge and held until taken
  always @(negedge clk) begin
    for (int k = 0; k < N; k++) begin
      if (!rst_n) begin
        req[k] = '0;
      end else begin
        // AR
        if (req[k].ar_valid && ar_seq[k] > 0 && req[k].ar.addr != burst_addr(
                k, int'(ar_seq[k]), 1'b0
            )) begin
          req[k].ar_valid = 1'b0;
        end
        if (!req[k].ar_valid && ar_seq[k] < bursts && (full_rate || $urandom_range(
                99
            ) >= gap_pct)) begin
          req[k].ar_valid = 1'b1;
          req[k].ar = '0;
          req[k].ar.id = SYS_ID_W'(k);
          req[k].ar.addr = burst_addr(k, int'(ar_seq[k]), 1'b0);
          req[k].ar.len = 8'(rd_len[k][ar_seq[k]]);
          req[k].ar.size = 3'd4;
          req[k].ar.burst = BURST_INCR;
        end
        // AW
        if (req[k].aw_valid && req[k].aw.addr != burst_addr(k, int'(aw_seq[k]), 1'b1)) begin
          req[k].aw_valid = 1'b0;
        end
        if (!req[k].aw_valid && aw_seq[k] < bursts && (full_rate || $urandom_range(
                99
            ) >= gap_pct)) begin
          req[k].aw_valid = 1'b1;
          req[k].aw = '0;
          req[k].aw.id = SYS_ID_W'(k);
          req[k].aw.addr = burst_addr(k, int'(aw_seq[k]), 1'b1);
          req[k].aw.len = 8'(wr_len[k][aw_seq[k]]);
          req[k].aw.size = 3'd4;
          req[k].aw.burst = BURST_INCR;
        end
        // W, for bursts whose AW is out; a beat once offered stays until taken
        if (req[k].w_valid && (req[k].w.data != beat_data(
                burst_addr(k, int'(w_seq[k]), 1'b1), int'(w_beat[k])
            ) || w_seq[k] >= aw_seq[k])) begin
          req[k].w_valid = 1'b0;
        end
        if (!req[k].w_valid && w_seq[k] < aw_seq[k] && (full_rate || $urandom_range(
                99
            ) >= gap_pct)) begin
          req[k].w_valid = 1'b1;
          req[k].w.data  = beat_data(burst_addr(k, int'(w_seq[k]), 1'b1), int'(w_beat[k]));
          req[k].w.strb  = '1;
          req[k].w.last  = (w_beat[k] == wr_len[k][w_seq[k]]);
        end
        req[k].r_ready = full_rate || ($urandom_range(99) < ready_pct);
        req[k].b_ready = full_rate || ($urandom_range(99) < ready_pct);
      end
    end
  end

  // SLAVE
  // Reads and write responses of one ID return in order, and different IDs
  // are interleaved at random.
  typedef struct {
    addr_t addr;
    int unsigned len;
    int unsigned due;
  } txn_t;

  // A W beat that reached the master before its AW, checked when the AW comes
  typedef struct {
    int unsigned burst;
    int unsigned beat;
    sys_w_t w;
  } early_w_t;

  txn_t rd_q[N][$];
  txn_t b_q[N][$];
  txn_t aw_log[$];  // every AW taken at the master, in order
  early_w_t early_w[$];
  int unsigned r_cur_beat[N];
  int unsigned m_w_burst = 0;  // W bursts finished at the master
  int unsigned m_w_beat = 0;
  int unsigned lead_bursts = 0;  // W bursts that began ahead of their AW
  int unsigned slave_w_beats = 0;
  int unsigned slave_r_beats = 0;
  int unsigned b_count[N];
  int r_hold = -1;
  int b_hold = -1;

  function automatic int id_of(addr_t addr);
    return int'(addr[35:32]);
  endfunction

  task automatic check_w(int unsigned burst, int unsigned beat, sys_w_t w);
    if (w.data != beat_data(aw_log[burst].addr, int'(beat)))
      fail($sformatf(
           "W beat at the master out of AW order (AW %h beat %0d)", aw_log[burst].addr, beat));
    if (w.last != (beat == aw_log[burst].len)) fail("WLAST at the master out of place");
  endtask

  task automatic respond(int unsigned burst);
    int k;
    k = id_of(aw_log[burst].addr);
    b_q[k].push_back('{aw_log[burst].addr, 0, cycle + $urandom_range(resp_delay)});
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_req.ar_valid && m_rsp.ar_ready) begin
        int k;
        k = int'(m_req.ar.id);
        if (k >= N || id_of(m_req.ar.addr) != k) fail("AR with a wrong ID at the master");
        else
          rd_q[k].push_back('{m_req.ar.addr, int'(m_req.ar.len), cycle + $urandom_range(resp_delay)
                            });
      end
      // W LEAD MONITOR
      // W of a burst may lead its own AW, but only once the AWs of all
      // earlier bursts have been taken.
      if (m_req.w_valid && m_w_burst > aw_log.size()) begin
        fail(
            $sformatf(
            "W of burst %0d offered at the master with only %0d AWs taken", m_w_burst, aw_log.size()
            ));
      end
      if (m_req.aw_valid && m_rsp.aw_ready) begin
        int k;
        int unsigned burst;
        k = int'(m_req.aw.id);
        if (k >= N || id_of(m_req.aw.addr) != k) fail("AW with a wrong ID at the master");
        burst = aw_log.size();
        aw_log.push_back('{m_req.aw.addr, int'(m_req.aw.len), 0});
        while (early_w.size() != 0 && early_w[0].burst == burst) begin
          check_w(burst, early_w[0].beat, early_w[0].w);
          if (early_w[0].w.last) respond(burst);
          void'(early_w.pop_front());
        end
      end
      if (m_req.w_valid && m_rsp.w_ready) begin
        slave_w_beats++;
        if (m_w_burst < aw_log.size()) begin
          check_w(m_w_burst, m_w_beat, m_req.w);
          if (m_req.w.last) respond(m_w_burst);
        end else begin
          if (m_w_beat == 0) lead_bursts++;
          early_w.push_back('{m_w_burst, m_w_beat, m_req.w});
        end
        if (m_req.w.last) begin
          m_w_burst++;
          m_w_beat = 0;
        end else begin
          m_w_beat++;
        end
      end
      if (m_rsp.r_valid && m_req.r_ready) begin
        int k;
        k = int'(m_rsp.r.id);
        slave_r_beats++;
        if (m_rsp.r.last) begin
          void'(rd_q[k].pop_front());
          r_cur_beat[k] = 0;
        end else begin
          r_cur_beat[k]++;
        end
        r_hold = -1;
      end
      if (m_rsp.b_valid && m_req.b_ready) begin
        void'(b_q[int'(m_rsp.b.id)].pop_front());
        b_count[int'(m_rsp.b.id)]++;
        b_hold = -1;
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      m_rsp = '0;
    end else begin
      m_rsp.ar_ready = full_rate || ($urandom_range(99) < ready_pct);
      m_rsp.aw_ready = full_rate || ($urandom_range(99) < aw_ready_pct);
      m_rsp.w_ready  = full_rate || ($urandom_range(99) < ready_pct);
      // A response once offered is held until taken.
      if (r_hold < 0) begin
        int start;
        m_rsp.r_valid = 1'b0;
        start = $urandom_range(N - 1);
        for (int i = 0; i < N; i++) begin
          int k;
          k = (start + i) % N;
          if (r_hold < 0 && rd_q[k].size() != 0 && rd_q[k][0].due <= cycle) r_hold = k;
        end
        if (r_hold >= 0) begin
          m_rsp.r_valid = 1'b1;
          m_rsp.r.id = SYS_ID_W'(r_hold);
          m_rsp.r.data = beat_data(rd_q[r_hold][0].addr, int'(r_cur_beat[r_hold]));
          m_rsp.r.resp = RESP_OKAY;
          m_rsp.r.last = (r_cur_beat[r_hold] == rd_q[r_hold][0].len);
        end
      end
      if (b_hold < 0) begin
        int start;
        m_rsp.b_valid = 1'b0;
        start = $urandom_range(N - 1);
        for (int i = 0; i < N; i++) begin
          int k;
          k = (start + i) % N;
          if (b_hold < 0 && b_q[k].size() != 0 && b_q[k][0].due <= cycle) b_hold = k;
        end
        if (b_hold >= 0) begin
          m_rsp.b_valid = 1'b1;
          m_rsp.b.id = SYS_ID_W'(b_hold);
          // The response code carries the burst number, so the requester sees the order.
          m_rsp.b.resp = 2'(b_count[b_hold] % 4);
        end
      end
    end
  end

  // THROUGHPUT
  int unsigned busy_cycles = 0;
  int unsigned first_cycle = 0;
  int unsigned last_w_cycle = 0;
  int unsigned last_r_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && m_req.w_valid && m_rsp.w_ready) last_w_cycle = cycle;
    if (rst_n && m_rsp.r_valid && m_req.r_ready) last_r_cycle = cycle;
  end

  // MAIN
  int passed = 0;
  int failed = 0;

  function automatic bit all_done();
    for (int k = 0; k < N; k++) begin
      if (r_seq[k] != bursts || b_seq[k] != bursts || w_seq[k] != bursts) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 300;
    full_rate = $test$plusargs("full_rate");
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("aw_ready=%d", aw_ready_pct)) aw_ready_pct = ready_pct;
    need_lead = $test$plusargs("need_lead");
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 30;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 15;
    if (!$value$plusargs("resp_delay=%d", resp_delay)) resp_delay = 30;
    if (full_rate) resp_delay = 0;
    rd_beats_total = 0;
    wr_beats_total = 0;
    for (int k = 0; k < N; k++) begin
      for (int s = 0; s < bursts; s++) begin
        rd_len[k][s] = $urandom_range(max_len);
        wr_len[k][s] = $urandom_range(max_len);
        rd_beats_total += rd_len[k][s] + 1;
        wr_beats_total += wr_len[k][s] + 1;
      end
    end
    #100fs rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    first_cycle = cycle;
    fork
      while (!all_done()) @(posedge clk);
      begin
        repeat (TIMEOUT) @(posedge clk);
        fail("timeout");
      end
    join_any
    repeat (10) @(posedge clk);

    if (slave_w_beats != wr_beats_total)
      fail($sformatf("%0d W beats at the master, %0d sent", slave_w_beats, wr_beats_total));
    if (early_w.size() != 0 || aw_log.size() != bursts * N)
      fail($sformatf(
           "%0d AWs at the master and %0d W beats still without one", aw_log.size(), early_w.size()
           ));
    if (slave_r_beats != rd_beats_total)
      fail($sformatf("%0d R beats from the master, %0d expected", slave_r_beats, rd_beats_total));
    for (int k = 0; k < N; k++) begin
      if (r_seq[k] != bursts || b_seq[k] != bursts || w_seq[k] != bursts) begin
        fail($sformatf(
             "requester %0d finished %0d reads, %0d writes and %0d responses of %0d",
             k,
             r_seq[k],
             w_seq[k],
             b_seq[k],
             bursts
             ));
      end
    end
    $display("transfers: %0d read beats and %0d write beats in %0d bursts each way",
             rd_beats_total, wr_beats_total, bursts * N);
    $display("transfers: longest AR wait %0d and AW wait %0d grants of others at the UCI IDs %0d %0d %0d",
             ar_wait_max[SYS_ID_UCQ] > ar_wait_max[SYS_ID_POL_SRC] ?
                 ar_wait_max[SYS_ID_UCQ] : ar_wait_max[SYS_ID_POL_SRC],
             aw_wait_max[SYS_ID_UCQ] > aw_wait_max[SYS_ID_POL_OUT] ?
                 aw_wait_max[SYS_ID_UCQ] : aw_wait_max[SYS_ID_POL_OUT],
             SYS_ID_UCQ, SYS_ID_POL_SRC, SYS_ID_POL_OUT);
    $display("transfers: %0d W bursts began ahead of their AW", lead_bursts);
    if (need_lead && lead_bursts == 0) fail("no W burst began ahead of its AW");
    if (N != 32'(SYS_ID_POL_OUT) + 1 || SYS_ID_UCQ != SYS_ID_RM + 1'b1 ||
        SYS_ID_POL_SRC != SYS_ID_UCQ + 1'b1)
      fail("the UCI requester IDs do not follow the others");
    if (full_rate) begin
      real w_rate;
      real r_rate;
      w_rate = real'(wr_beats_total) / real'(last_w_cycle - first_cycle);
      r_rate = real'(rd_beats_total) / real'(last_r_cycle - first_cycle);
      $display("measure: %0.3f W beats and %0.3f R beats per cycle at the master", w_rate, r_rate);
      if (w_rate < 0.95 || r_rate < 0.95)
        fail("W or R below 0.95 beats per cycle with no back-pressure");
    end
    if (errors == 0) passed++;
    else failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
