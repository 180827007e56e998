// Sweep of the UCI code parameter sequencer against the model's validation and code parameters.
module tb_ucq_code;
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  always #1ns clk = ~clk;

  logic req_valid;
  logic req_ready;
  logic [UCI_A_W-1:0] a;
  logic [UCI_EUCI_W-1:0] e_uci;
  logic misaligned;
  logic rsp_valid;
  logic [7:0] status;
  logic two_seg;
  logic filler;
  wz_pol_code_t code;

  wz_ucq_code dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .a_i         (a),
      .e_uci_i     (e_uci),
      .misaligned_i(misaligned),
      .rsp_valid_o (rsp_valid),
      .status_o    (status),
      .two_seg_o   (two_seg),
      .filler_o    (filler),
      .code_o      (code)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned reported = 0;

  task automatic check(string what, logic [63:0] got, logic [63:0] want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      if (reported < 40) $display("FAIL %s: got 0x%0h, expected 0x%0h", what, got, want);
      reported++;
    end
  endtask

  initial begin
    string path;
    string line;
    int fd;
    int unsigned cases;
    int unsigned accepted;
    longint unsigned cycles;
    req_valid = 1'b0;
    a = '0;
    e_uci = '0;
    misaligned = 1'b0;
    cases = 0;
    accepted = 0;
    cycles = 0;
    if (!$value$plusargs("cases=%s", path)) path = "code_cases.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL case file %s missing", path);
      $display("0 passed, 1 failed");
      $finish;
    end
    #100ps rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while ($fgets(
        line, fd
    ) != 0) begin
      int unsigned f[15];
      longint unsigned e_value;
      string label;
      if (skip_line(line)) continue;
      if ($sscanf(
              line,
              "%d %d %d %h %d %d %d %d %d %d %d %d %d %d %d",
              f[0],
              e_value,
              f[2],
              f[3],
              f[4],
              f[5],
              f[6],
              f[7],
              f[8],
              f[9],
              f[10],
              f[11],
              f[12],
              f[13],
              f[14]
          ) != 15) begin
        check($sformatf("malformed line '%s'", line), 0, 1);
        continue;
      end
      label = $sformatf("A %0d E_UCI %0d", f[0], e_value);

      // request, then the response after the search
      @(negedge clk);
      a = UCI_A_W'(f[0]);
      e_uci = UCI_EUCI_W'(e_value);
      misaligned = f[2][0];
      req_valid = 1'b1;
      while (!req_ready) @(negedge clk);
      @(negedge clk);
      req_valid = 1'b0;
      a = UCI_A_W'($urandom);
      e_uci = $urandom;
      misaligned = 1'($urandom);
      while (!rsp_valid) begin
        @(negedge clk);
        cycles++;
        if (cycles > 64 * longint'(cases + 1)) begin
          check($sformatf("%s: no response", label), 0, 1);
          $display("%0d passed, %0d failed", passed, failed);
          $finish;
        end
      end
      cases++;
      check($sformatf("%s status", label), 64'(status), 64'(f[3]));
      if (!(f[3] inside {8'h30, 8'h31})) check($sformatf("%s C", label), 64'(two_seg), 64'(f[4]));
      if (f[3] == 0) begin
        accepted++;
        check($sformatf("%s filler log_n k", label), {16'(filler), 16'(code.log_n), 32'(code.k)}, {
              16'(f[5]), 16'(f[6]), 32'(f[7])});
        check($sformatf("%s crc11 pc pc_wm rm", label), {
              16'(code.crc11), 16'(code.pc), 16'(code.pc_wm), 16'(code.rm)}, {
              16'(f[8]), 16'(f[9]), 16'(f[10]), 16'(f[11])});
        check($sformatf("%s E_r T", label), {32'(code.e), 32'(code.t)}, {32'(f[12]), 32'(f[13])});
      end
    end
    $fclose(fd);
    $display("%0d cases, %0d accepted, %0d cycles waiting for responses", cases, accepted, cycles);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
