// AXI4-Stream LLR source that replays a beat file with random TVALID gaps.
module wz_llr_source #(
    parameter type llr_req_t = wz_pkg::llr_req_t,
    parameter type llr_rsp_t = wz_pkg::llr_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable_i,
    input  int unsigned gap_pct_i,  // percentage of cycles offered without a beat
    output llr_req_t    req_o,
    input  llr_rsp_t    rsp_i
);

  import wz_pkg::*;

  typedef struct packed {
    logic [TAG_W-1:0]  tuser;
    logic              tlast;
    logic [BEAT_W-1:0] tdata;
  } beat_t;

  beat_t beats[$];
  int unsigned next_beat;
  int unsigned accepted;  // beats taken by the block since reset
  longint stall_cycles;  // TVALID high and TREADY low
  longint gap_cycles;
  int unsigned hold_at = '1;  // beats from this position on wait until it is raised

  // Reads "tuser tlast tdata" lines. Returns the beat count, or -1 on a missing or bad file.
  function automatic int load(string path);
    int fd;
    string line;
    logic [TAG_W-1:0] tuser;
    logic tlast;
    logic [BEAT_W-1:0] tdata;
    beats.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (wz_tb_pkg::skip_line(line)) continue;
      if ($sscanf(line, "%h %h %h", tuser, tlast, tdata) != 3) begin
        $display("ERROR llr source: malformed line '%s' in %s", line, path);
        $fclose(fd);
        return -1;
      end
      beats.push_back('{tuser: tuser, tlast: tlast, tdata: tdata});
    end
    $fclose(fd);
    return beats.size();
  endfunction

  // Appends a beat built by the testbench during the run.
  function automatic void push_beat(logic [TAG_W-1:0] tuser, logic tlast, logic [BEAT_W-1:0] tdata);
    beats.push_back('{tuser: tuser, tlast: tlast, tdata: tdata});
  endfunction

  function automatic bit finished();
    return accepted == beats.size();
  endfunction

  function automatic bit offer_next();
    return next_beat < beats.size() && next_beat < hold_at;
  endfunction

  // BEAT SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_o <= '0;
      next_beat    = 0;
      accepted     = 0;
      stall_cycles = 0;
      gap_cycles   = 0;
    end else begin
      if (req_o.tvalid && rsp_i.tready) accepted++;
      if (req_o.tvalid && !rsp_i.tready) begin
        stall_cycles++;
      end else if (enable_i && offer_next() && $urandom_range(99) >= gap_pct_i) begin
        req_o.tvalid <= 1'b1;
        req_o.tuser  <= beats[next_beat].tuser;
        req_o.tlast  <= beats[next_beat].tlast;
        req_o.tdata  <= beats[next_beat].tdata;
        next_beat++;
      end else begin
        // Idle cycles carry random payload so that a beat taken without TVALID shows up.
        if (enable_i && next_beat < beats.size()) gap_cycles++;
        req_o.tvalid <= 1'b0;
        req_o.tuser  <= TAG_W'($urandom());
        req_o.tlast  <= 1'($urandom());
        req_o.tdata  <= {$urandom(), $urandom(), $urandom(), $urandom()};
      end
    end
  end

  // STREAM RULES
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_o.tvalid && !rsp_i.tready |=> req_o.tvalid && $stable(
      req_o.tdata
  ) && $stable(
      req_o.tuser
  ) && $stable(
      req_o.tlast
  ))
  else $error("llr source: beat changed while TREADY was low");
  assert property (@(posedge clk) !rst_n |-> !rsp_i.tready)
  else $error("llr source: TREADY high during reset");

endmodule
