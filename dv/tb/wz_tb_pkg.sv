// Types and file helpers shared by the top-level testbench and its models.
package wz_tb_pkg;

  import wz_pkg::*;

  typedef logic [7:0] byte_mem_t[addr_t];
  typedef bit byte_flag_t[addr_t];

  // One burst as seen by a memory model. A read leaves bytes and b_cycle at zero.
  typedef struct {
    addr_t       addr;
    int unsigned beats;
    int unsigned bytes;     // bytes enabled by the strobes
    logic [1:0]  resp;
    longint      aw_cycle;  // address handshake
    longint      b_cycle;
  } write_rec_t;

  typedef write_rec_t write_log_t[$];

  typedef struct {
    addr_t base;
    addr_t limit;  // exclusive
  } range_t;

  // One stream beat built by the testbench
  typedef struct {
    logic [TAG_W-1:0]  tuser;
    logic              tlast;
    logic [BEAT_W-1:0] tdata;
  } beat_rec_t;

  // Register state that the expected memory implies at the end of a run
  typedef struct {
    int unsigned rejected;
    int unsigned blocks_failed;
    int unsigned harq_errors;
    bit          harq_errors_known;  // every report of an accepted job is expected
    int          dropped_recent;     // -1 when the vectors do not say
    int          dropped_stray;
    logic [6:0]  causes;             // IRQ_STATUS bits that must be set
    logic [6:0]  causes_known;       // IRQ_STATUS bits whose value is implied
  } reg_summary_t;

  // COMPLETION RING ORDER
  // Shared by the downlink and UCI checkers. ring_tally counts the OKAY bytes of each
  // completion entry that one write covers, and notes each entry when its first OKAY byte
  // arrives. ring_order_errors then wants every entry up to the job count filled once
  // with OKAY, in index order, and no other entry written.
  function automatic void ring_tally(input addr_t first, input addr_t last, input addr_t base,
                                     input int unsigned entry_bytes,
                                     ref int unsigned okay_bytes[], ref int unsigned order[$]);
    for (addr_t addr = first; addr <= last; addr += addr_t'(SYS_STRB_W)) begin
      int unsigned entry;
      entry = int'(addr - base) / entry_bytes;
      if (okay_bytes[entry] == 0) order.push_back(entry);
      okay_bytes[entry] += SYS_STRB_W;
    end
  endfunction

  function automatic int ring_order_errors(input string who, input int unsigned jobs,
                                           input int unsigned entry_bytes,
                                           const ref int unsigned okay_bytes[],
                                           const ref int unsigned order[$]);
    int errors = 0;
    foreach (order[i]) begin
      if (order[i] != i) begin
        $display("ERROR %s: completion %0d written as the %0d-th completion", who, order[i], i);
        errors++;
        break;
      end
    end
    foreach (okay_bytes[entry]) begin
      int unsigned wanted = entry < jobs ? entry_bytes : 0;
      if (okay_bytes[entry] != wanted) begin
        $display("ERROR %s: completion entry %0d got %0d bytes with OKAY, expected %0d", who,
                 entry, okay_bytes[entry], wanted);
        errors++;
      end
    end
    return errors;
  endfunction

  // FILE HELPERS
  function automatic bit skip_line(string line);
    if (line.len() == 0) return 1;
    if (line[0] == "#" || line[0] == "\n" || int'(line[0]) == 13) return 1;
    return 0;
  endfunction

  function automatic int unsigned hex_nibble(byte character);
    int unsigned code = int'(character);
    if (code >= 48 && code <= 57) return code - 48;  // 0 to 9
    if (code >= 97 && code <= 102) return code - 87;  // a to f
    if (code >= 65 && code <= 70) return code - 55;  // A to F
    return 16;
  endfunction

  // Splits "addr bytes" with the first byte leftmost. Returns 0 on a malformed line.
  function automatic bit parse_bytes_line(input string line, output addr_t addr,
                                          output logic [7:0] data[$]);
    string digits;
    data.delete();
    if ($sscanf(line, "%h %s", addr, digits) != 2) return 0;
    if (digits.len() % 2 != 0) return 0;
    for (int i = 0; i < digits.len(); i += 2) begin
      int unsigned high = hex_nibble(digits[i]);
      int unsigned low = hex_nibble(digits[i+1]);
      if (high > 15 || low > 15) return 0;
      data.push_back(8'(high * 16 + low));
    end
    return 1;
  endfunction

  function automatic bit file_exists(string path);
    int fd = $fopen(path, "r");
    if (fd == 0) return 0;
    $fclose(fd);
    return 1;
  endfunction

  // Loads every "addr bytes" line of a file into a byte memory. Returns -1 when the file is
  // missing or malformed, otherwise the number of bytes loaded.
  function automatic longint load_bytes_file(input string path, ref byte_mem_t mem);
    int fd;
    string line;
    addr_t addr;
    logic [7:0] data[$];
    longint count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (skip_line(line)) continue;
      if (!parse_bytes_line(line, addr, data)) begin
        $display("ERROR %s: malformed line '%s'", path, line);
        $fclose(fd);
        return -1;
      end
      foreach (data[i]) mem[addr+addr_t'(i)] = data[i];
      count += longint'(data.size());
    end
    $fclose(fd);
    return count;
  endfunction

endpackage
