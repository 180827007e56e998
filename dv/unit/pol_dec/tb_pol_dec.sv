// Bench for wz_pol_dec against decoded blocks from the Python model.
module tb_pol_dec
  import wz_pkg::*;
  import wz_uci_pkg::*;
#(
    parameter int unsigned POL_LIST = 8  // paths of the decoder under test
);
  timeprecision 100fs;  // room for the reset edge before the first clock edge at 1 ps

  function automatic wz_cfg_t list_cfg();
    wz_cfg_t cfg = WZ_CFG_DEFAULT;
    cfg.pol_list = POL_LIST;
    return cfg;
  endfunction
  localparam wz_cfg_t CFG = list_cfg();

  localparam int unsigned MAX_WORDS = POL_N_MAX / POL_OUT_W;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge
  always #1 clk = ~clk;

  // BLOCK DATA
  typedef struct {
    int case_idx;    // -1 for a marker block
    int log_n;
    int k;
    int crc11;
    int pc;
    int dtx;
    int llr_err;
    int aborted;
    int mag_sum;
    int crc_ok;
    int metric;
    int first_word;  // into exp_words
    int llr_base;    // into llr_words
    int mask_base;   // into mask_words
  } blk_data_t;

  blk_data_t                         blocks     [$];
  wz_pol_chword_t                    llr_words  [$];
  wz_pol_mask_word_t                 mask_words [$];
  logic              [POL_OUT_W-1:0] exp_words  [$];
  int                                passed = 0;
  int                                failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic int open_file(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    return fd;
  endfunction

  // Decoder vectors of the model (dec_cases, dec_llr, dec_kinds, dec_exp),
  // with a marker block (DTX, LLR read error, abort in turn) after every
  // MARKER_EVERY decoded blocks.
  task automatic load_blocks(string dir, int marker_every);
    int fd_case;
    int fd_llr;
    int fd_kind;
    int fd_exp;
    int decoded;
    string line;
    fd_case = open_file({dir, "/dec_cases.txt"});
    fd_llr  = open_file({dir, "/dec_llr.txt"});
    fd_kind = open_file({dir, "/dec_kinds.txt"});
    fd_exp  = open_file({dir, "/dec_exp.txt"});
    decoded = 0;
    while ($fgets(
        line, fd_case
    ) > 0) begin
      blk_data_t bd;
      int pc_wm;
      int rm;
      int e;
      int t;
      int path;
      int ties;
      int n;
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      if ($sscanf(
              line,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d",
              bd.case_idx,
              bd.log_n,
              bd.k,
              bd.crc11,
              bd.pc,
              pc_wm,
              rm,
              e,
              t,
              bd.crc_ok,
              bd.metric,
              path,
              ties
          ) != 13) begin
        $fatal(1, "bad case line: %s", line);
      end
      bd.dtx = 0;
      bd.llr_err = 0;
      bd.aborted = 0;
      bd.mag_sum = e * 3 + bd.case_idx;
      n = 1 << bd.log_n;
      bd.llr_base = llr_words.size();
      for (int w = 0; w < n / POL_WORD_LLRS; w++) begin
        wz_pol_chword_t word;
        if ($fscanf(fd_llr, "%h", word) != 1) $fatal(1, "short LLR data in case %0d", bd.case_idx);
        llr_words.push_back(word);
      end
      bd.mask_base = mask_words.size();
      for (int w = 0; w < n / POL_MASK_WORD; w++) begin
        logic [$bits(wz_pol_mask_word_t)-1:0] word;
        if ($fscanf(fd_kind, "%h", word) != 1) $fatal(1, "short kinds in case %0d", bd.case_idx);
        mask_words.push_back(wz_pol_mask_word_t'(word));
      end
      bd.first_word = exp_words.size();
      for (int w = 0; w < (bd.k + POL_OUT_W - 1) / POL_OUT_W; w++) begin
        logic [POL_OUT_W-1:0] word;
        if ($fscanf(fd_exp, "%h", word) != 1)
          $fatal(1, "short expected bits in case %0d", bd.case_idx);
        exp_words.push_back(word);
      end
      blocks.push_back(bd);
      decoded++;
      if (marker_every > 0 && decoded % marker_every == 0) begin
        blk_data_t marker = bd;
        marker.case_idx = -1;
        marker.dtx = (decoded / marker_every) % 3 == 0;
        marker.llr_err = (decoded / marker_every) % 3 == 1;
        marker.aborted = (decoded / marker_every) % 3 == 2;
        blocks.push_back(marker);
      end
    end
    $fclose(fd_case);
    $fclose(fd_llr);
    $fclose(fd_kind);
    $fclose(fd_exp);
    if (blocks.size() == 0) $fatal(1, "no decoder cases in %s", dir);
  endtask

  // DUT
  wz_pol_blk_t       blk;
  logic              blk_valid = 1'b0;
  logic              blk_ready;
  wz_pol_chrd_t      chrd;
  logic              chrd_valid;
  wz_pol_chword_t    chrd_data;
  logic              release_valid;
  logic              release_buf;
  wz_pol_mask_rd_t   mask_rd;
  logic              mask_rd_valid;
  wz_pol_mask_word_t mask_rd_data;
  wz_pol_dout_t      dout;
  logic              dout_valid;
  logic              dout_ready = 1'b0;

  wz_pol_dec #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .blk_i          (blk),
      .blk_valid_i    (blk_valid),
      .blk_ready_o    (blk_ready),
      .chrd_o         (chrd),
      .chrd_valid_o   (chrd_valid),
      .chrd_data_i    (chrd_data),
      .release_valid_o(release_valid),
      .release_buf_o  (release_buf),
      .mask_rd_o      (mask_rd),
      .mask_rd_valid_o(mask_rd_valid),
      .mask_rd_data_i (mask_rd_data),
      .dout_o         (dout),
      .dout_valid_o   (dout_valid),
      .dout_ready_i   (dout_ready)
  );

  // CHANNEL BUFFERS AND MASKS
  // Two buffers as rate recovery fills them. The buffer of a decoded block is
  // owned by the decoder from the hand-over to its release; that of a marker
  // block is taken back at the hand-over, as wz_pol_src does. The model
  // scrambles a buffer it takes back, and a read or release of a buffer the
  // decoder does not own is an error.
  wz_pol_chword_t    buf_llr       [POL_BUFS] [     POL_WORDS];
  wz_pol_mask_word_t buf_mask      [POL_BUFS] [POL_MASK_WORDS];
  bit                buf_owned     [POL_BUFS];
  int                releases = 0;
  int                bad_reads = 0;
  wz_pol_chword_t    ch_pipe;
  wz_pol_mask_word_t mask_pipe;
  longint            cycle = 0;

  always @(posedge clk) begin
    cycle++;
    ch_pipe <= buf_llr[chrd.buf_idx][chrd.word];
    chrd_data <= ch_pipe;
    mask_pipe <= buf_mask[mask_rd.buf_idx][mask_rd.word];
    mask_rd_data <= mask_pipe;
    if (rst_n && chrd_valid && !buf_owned[chrd.buf_idx]) begin
      bad_reads++;
      $display("FAIL: channel read of buffer %0d, which the decoder does not own", chrd.buf_idx);
    end
    if (rst_n && mask_rd_valid && !buf_owned[mask_rd.buf_idx]) begin
      bad_reads++;
      $display("FAIL: mask read of buffer %0d, which the decoder does not own", mask_rd.buf_idx);
    end
    if (rst_n && release_valid) begin
      if (!buf_owned[release_buf]) begin
        bad_reads++;
        $display("FAIL: release of buffer %0d, which the decoder does not own", release_buf);
      end
      buf_owned[release_buf] = 1'b0;
      for (int w = 0; w < POL_WORDS; w++)
      buf_llr[release_buf][w] = {$urandom, $urandom, $urandom, $urandom};
      for (int w = 0; w < POL_MASK_WORDS; w++) buf_mask[release_buf][w] = {$urandom, $urandom};
      releases++;
    end
  end

  // BLOCK DRIVER
  int     gap_pct = 30;
  int     ready_pct = 70;
  longint accept_cycle   [$];

  task automatic drive();
    for (int b = 0; b < blocks.size(); b++) begin
      automatic blk_data_t bd = blocks[b];
      automatic int        buf_idx = b % POL_BUFS;
      automatic int        n = 1 << bd.log_n;
      while (buf_owned[buf_idx]) @(negedge clk);
      for (int w = 0; w < n / POL_WORD_LLRS; w++) buf_llr[buf_idx][w] = llr_words[bd.llr_base+w];
      for (int w = 0; w < n / POL_MASK_WORD; w++) buf_mask[buf_idx][w] = mask_words[bd.mask_base+w];
      while ($urandom_range(99) < gap_pct) @(negedge clk);
      blk = '0;
      blk.tag.slot = UCI_SLOT_W'(b);
      blk.tag.idx = RING_IDX_W'(b);
      blk.tag.seg = b[0];
      blk.tag.last = b[1];
      blk.buf_idx = buf_idx[0];
      blk.code.log_n = POL_LOG_N_W'(bd.log_n);
      blk.code.k = POL_K_W'(bd.k);
      blk.code.crc11 = bd.crc11[0];
      blk.code.pc = bd.pc[0];
      blk.a = UCI_A_W'(bd.k);
      blk.payload_addr = addr_t'(64'h1000 * b);
      blk.dtx = bd.dtx[0];
      blk.llr_err = bd.llr_err[0];
      blk.aborted = bd.aborted[0];
      blk.mag_sum = UCI_MAG_W'(bd.mag_sum);
      buf_owned[buf_idx] = 1'b1;
      blk_valid = 1'b1;
      @(posedge clk);
      while (!blk_ready) @(posedge clk);
      accept_cycle.push_back(cycle);
      if (bd.case_idx < 0) buf_owned[buf_idx] = 1'b0;
      @(negedge clk);
      blk_valid = 1'b0;
      blk = wz_pol_blk_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    end
  endtask

  // OUTPUT MONITOR
  int     out_blk = 0;
  int     out_word = 0;
  longint done_cycle   [$];

  always @(negedge clk) begin
    dout_ready <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && dout_valid && dout_ready) begin
      if (out_blk >= blocks.size()) begin
        check(0, "output word beyond the last block");
      end else begin
        automatic blk_data_t bd = blocks[out_blk];
        automatic bit skipped = (bd.dtx != 0) || (bd.llr_err != 0) || (bd.aborted != 0);
        automatic int words = skipped ? 1 : (bd.k + POL_OUT_W - 1) / POL_OUT_W;
        automatic bit last = (out_word == words - 1);
        automatic int count = skipped ? 0 : (last ? bd.k - POL_OUT_W * out_word : POL_OUT_W);
        automatic
        logic [POL_OUT_W-1:0]
        mask = (count == POL_OUT_W) ? '1 : (POL_OUT_W'(1) << count) - 1'b1;
        automatic bit ok = 1'b1;
        automatic string why = "";
        if (int'(dout.count) != count || dout.last != last) begin
          ok = 1'b0;
          why =
              $sformatf("count %0d last %0d, expected %0d %0d", dout.count, dout.last, count, last);
        end else if (!skipped && ((dout.bits ^ exp_words[bd.first_word+out_word]) & mask) != '0) begin
          ok = 1'b0;
          why = $sformatf("bits %h, expected %h", dout.bits & mask,
                          exp_words[bd.first_word+out_word] & mask);
        end else if (dout.blk.tag.idx != RING_IDX_W'(out_blk) || dout.blk.buf_idx != out_blk[0]) begin
          ok  = 1'b0;
          why = "block tag not carried";
        end else if (last && (dout.res.decoded != !skipped || dout.res.dtx != bd.dtx[0] ||
                              dout.res.llr_err != bd.llr_err[0] || dout.res.aborted != bd.aborted[0] ||
                              int'(dout.res.mag_sum) != bd.mag_sum)) begin
          ok  = 1'b0;
          why = "result flags differ";
        end else if (last && !skipped && (dout.res.crc_ok != bd.crc_ok[0] ||
                                          int'(dout.res.metric) != bd.metric)) begin
          ok = 1'b0;
          why = $sformatf(
              "crc_ok %0d metric %0d, expected %0d %0d",
              dout.res.crc_ok,
              dout.res.metric,
              bd.crc_ok,
              bd.metric
          );
        end
        check(ok, $sformatf("block %0d (case %0d) word %0d: %s", out_blk, bd.case_idx, out_word, why
              ));
        if (last) begin
          done_cycle.push_back(cycle);
          out_blk++;
          out_word = 0;
        end else begin
          out_word++;
        end
      end
    end
  end

  // RUN
  initial begin
    string dir;
    int marker_every;
    int decoded_blocks;
    longint limit;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir=<vector directory> missing");
    marker_every = 7;
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("marker_every=%d", marker_every));
    load_blocks(dir, marker_every);
    decoded_blocks = 0;
    foreach (blocks[b]) decoded_blocks += int'(blocks[b].case_idx >= 0);
    for (int b = 0; b < POL_BUFS; b++) begin
      buf_owned[b] = 1'b0;
    end
    #100fs rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    limit = 0;
    foreach (blocks[b]) limit += 64'(20000);
    fork
      drive();
    join_none
    while (out_blk < blocks.size() && cycle < limit) @(negedge clk);
    repeat (20) @(negedge clk);
    check(out_blk == blocks.size(), $sformatf("%0d of %0d blocks came out", out_blk, blocks.size()
          ));
    check(releases == decoded_blocks, $sformatf(
          "%0d releases for %0d decoded blocks", releases, decoded_blocks));
    check(bad_reads == 0, $sformatf("%0d reads or releases of buffers not owned", bad_reads));
    for (int b = 0; b < out_blk; b++) begin
      if (blocks[b].case_idx >= 0) begin
        $display("measure case %0d log_n %0d k %0d cycles %0d", blocks[b].case_idx,
                 blocks[b].log_n, blocks[b].k, done_cycle[b] - accept_cycle[b]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
