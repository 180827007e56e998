// Bench for wz_bitpack feeding wz_crc with streams from gen_cases.py.
module tb_crc;
  import wz_pkg::*;

  parameter int unsigned IN_W = 384;
  localparam int unsigned OUT_W = 128;
  localparam int unsigned IN_CNT_W = $clog2(IN_W + 1);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_W + 1);
  localparam int unsigned WATCHDOG = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  always #5 clk = ~clk;

  // DUT
  logic                     in_valid;
  logic                     in_ready;
  logic     [     IN_W-1:0] in_data;
  logic     [ IN_CNT_W-1:0] in_count;
  logic                     in_last;
  logic                     out_valid;
  logic                     out_ready;
  logic     [    OUT_W-1:0] out_data;
  logic     [OUT_CNT_W-1:0] out_count;
  logic                     out_last;
  crc_sel_e                 crc_sel;
  logic                     crc_clear;
  logic     [         23:0] rem;
  logic                     rem_zero;

  wz_bitpack #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_pack (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .in_count_i (in_count),
      .in_last_i  (in_last),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .out_count_o(out_count),
      .out_last_o (out_last)
  );

  wz_crc #(
      .DATA_W(OUT_W)
  ) u_crc (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .sel_i     (crc_sel),
      .clear_i   (crc_clear),
      .valid_i   (out_valid && out_ready),
      .data_i    (out_data),
      .rem_o     (rem),
      .rem_zero_o(rem_zero)
  );

  // CASES
  typedef struct {
    crc_sel_e    sel;
    int unsigned first_chunk;
    int unsigned num_chunks;
    logic        exp_zero;
    logic [23:0] exp_rem;
    bit          fast;         // no gaps or back-pressure, throughput is checked
    int unsigned first_bit;
    int unsigned num_bits;
  } stream_t;

  stream_t                streams          [$];
  logic        [IN_W-1:0] chunk_data       [$];
  int unsigned            chunk_count      [$];
  logic                   chunk_last       [$];
  bit                     exp_bits         [$];

  int                     passed = 0;
  int                     failed = 0;
  int unsigned            cycle = 0;
  int unsigned            ready_pct = 80;
  int unsigned            gap_pct = 20;
  bit                     fast_mode = 1'b0;

  task automatic load_cases(input string path);
    int fd;
    int code;
    string kind;
    stream_t s;
    int unsigned sel;
    int unsigned count;
    int unsigned last;
    int unsigned zero;
    int unsigned fast;
    logic [IN_W-1:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, " %s", kind);
      if (code != 1) break;
      if (kind == "S") begin
        code = $fscanf(fd, " %d %d %d %h %d", sel, s.num_chunks, zero, s.exp_rem, fast);
        if (code != 5) $fatal(1, "bad stream line");
        s.fast = fast[0];
        s.sel = crc_sel_e'(sel);
        s.exp_zero = zero[0];
        s.first_chunk = chunk_data.size();
        s.first_bit = exp_bits.size();
        s.num_bits = 0;
        streams.push_back(s);
      end else if (kind == "C") begin
        code = $fscanf(fd, " %d %d %h", count, last, data);
        if (code != 3) $fatal(1, "bad chunk line");
        chunk_data.push_back(data);
        chunk_count.push_back(count);
        chunk_last.push_back(last[0]);
        for (int unsigned i = 0; i < count; i++) exp_bits.push_back(data[i]);
        streams[streams.size()-1].num_bits += count;
      end else begin
        $fatal(1, "bad line kind %s", kind);
      end
    end
    $fclose(fd);
  endtask

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  // DRIVER
  task automatic drive_all();
    for (int unsigned n = 0; n < streams.size(); n++) begin
      drive_stream(streams[n]);
    end
    in_valid <= 1'b0;
  endtask

  task automatic drive_stream(input stream_t s);
    if (s.fast) begin
      // Let the previous streams drain so that the count starts clean.
      in_valid <= 1'b0;
      while (out_stream < streams.size() && !streams[out_stream].fast) @(posedge clk);
      fast_mode = 1'b1;
    end
    for (int unsigned c = s.first_chunk; c < s.first_chunk + s.num_chunks; c++) begin
      while (!s.fast && $urandom_range(
          99
      ) < gap_pct) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      in_valid <= 1'b1;
      in_data  <= chunk_data[c];
      in_count <= IN_CNT_W'(chunk_count[c]);
      in_last  <= chunk_last[c];
      @(posedge clk);
      while (!in_ready) @(posedge clk);
    end
  endtask

  always @(posedge clk) begin
    out_ready <= rst_n && (fast_mode || $urandom_range(99) < ready_pct);
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // MONITOR
  int unsigned out_stream = 0;
  int unsigned out_pos = 0;
  bit          stream_ok = 1'b1;
  bit          first_word = 1'b1;
  int unsigned first_cycle;
  int unsigned words;
  int          check_due         [$];
  int unsigned check_stream      [$];

  // Select and clear are updated with the monitor state through nonblocking
  // assignments, so the CRC samples them without a race.
  initial begin
    crc_sel   = CRC_SEL_24A;
    crc_clear = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      stream_t s;
      int unsigned left;
      s = streams[out_stream];
      left = s.num_bits - out_pos;
      if (int'(out_count) != ((left < OUT_W) ? left : OUT_W)) stream_ok = 1'b0;
      if (out_last != (left <= OUT_W)) stream_ok = 1'b0;
      for (int unsigned i = 0; i < OUT_W; i++) begin
        if (i < out_count) begin
          if (out_data[i] !== exp_bits[s.first_bit+out_pos+i]) stream_ok = 1'b0;
        end else if (out_data[i] !== 1'b0) begin
          stream_ok = 1'b0;
        end
      end
      if (first_word) begin
        first_cycle = cycle;
        words = 0;
      end
      words++;
      out_pos += int'(out_count);
      first_word = 1'b0;
      if (out_last || left <= OUT_W) begin
        check(stream_ok, $sformatf("packed stream %0d differs from its input", out_stream));
        check_due.push_back(cycle + CRC_LAT);
        check_stream.push_back(out_stream);
        if (s.fast && IN_W % OUT_W == 0) begin
          check(
              cycle - first_cycle + 1 == words, $sformatf(
              "stream %0d took %0d cycles for %0d words", out_stream, cycle - first_cycle + 1, words
              ));
        end
        out_stream++;
        out_pos = 0;
        stream_ok = 1'b1;
        first_word = 1'b1;
      end
    end

    crc_clear <= first_word;
    if (out_stream < streams.size()) crc_sel <= streams[out_stream].sel;

    if (check_due.size() != 0 && check_due[0] == cycle) begin
      stream_t s;
      s = streams[check_stream[0]];
      check(rem == s.exp_rem && rem_zero == s.exp_zero, $sformatf(
            "stream %0d remainder %06x zero %0d, expected %06x zero %0d",
            check_stream[0],
            rem,
            rem_zero,
            s.exp_rem,
            s.exp_zero
            ));
      void'(check_due.pop_front());
      void'(check_stream.pop_front());
    end
  end

  initial begin
    string path;
    in_valid  = 1'b0;
    in_data   = '0;
    in_count  = '0;
    in_last   = 1'b0;
    out_ready = 1'b0;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases file");
    load_cases(path);
    if (streams.size() == 0) $fatal(1, "no streams in %s", path);
    crc_sel = streams[0].sel;

    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(!in_ready && !out_valid, "handshake active in reset");
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    drive_all();
    while (out_stream < streams.size() || check_due.size() != 0) @(posedge clk);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
