// LLR source that sends the job streams asked for on m_llr_req, in request order.
module wz_llr_req_source #(
    parameter type llr_req_t = wz_pkg::llr_req_t,
    parameter type llr_rsp_t = wz_pkg::llr_rsp_t,
    parameter type cmd_req_t = wz_pkg::llr_cmd_req_t,
    parameter type cmd_rsp_t = wz_pkg::llr_cmd_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable_i,       // streams may be sent
    input  logic        requests_on_i,  // deadline mode, m_llr_req may carry transfers
    input  int unsigned gap_pct_i,      // percentage of stream cycles without a beat
    input  int unsigned ready_pct_i,    // percentage of cycles with TREADY high on m_llr_req
    input  cmd_req_t    cmd_i,
    output cmd_rsp_t    cmd_o,
    output llr_req_t    req_o,
    input  llr_rsp_t    rsp_i
);

  import wz_pkg::*;

  localparam int unsigned CANCEL_BEATS = 64;  // a cancelled stream ends within this many beats

  typedef logic [CELL_W+TAG_W-1:0] key_t;  // cell_id and tag

  typedef struct {
    logic [TAG_W-1:0]  tuser;
    logic              tlast;
    logic [BEAT_W-1:0] tdata;
  } beat_t;

  typedef beat_t stream_t[$];

  typedef struct {
    logic [TAG_W-1:0]  tag;
    logic [CELL_W-1:0] cell_id;
    bit                ring;           // in-order stream, sent without a request
    bit                has_stream;
    stream_t           beats;
    longint            request_cycle;
    longint            cancel_cycle;   // -1 until a cancel is taken
    longint            first_cycle;    // first beat taken
    longint            last_cycle;     // TLAST taken
    int unsigned       beats_sent;     // beats offered
    int unsigned       beats_taken;
    int unsigned       taken_at_cancel;
    int unsigned       tlasts_taken;
    int                cancel_budget;  // beats still allowed before the forced TLAST, -1 none
  } request_t;

  logic        [1:0] power_on = '0;
  longint            cycle = 0;

  // STREAMS AND REQUESTS
  stream_t     streams           [key_t][$];  // requested streams in file order
  stream_t     ring_streams      [$];  // in-order streams, queued at the start
  request_t    requests          [$];  // in send order
  int unsigned holds             [logic [TAG_W-1:0]];  // stream stops before this beat
  int unsigned taken_by_tag      [logic [TAG_W-1:0]];  // beats taken since reset
  int unsigned next_request;  // first request whose stream is not fully offered
  int unsigned wait_cycles;  // latency left before the next stream starts
  bit          latency_drawn;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned cancel_beats_max = CANCEL_BEATS - 1;
  int          errors;

  // COUNTERS
  int unsigned requests_taken;
  int unsigned cancels_taken;
  int unsigned cancels_before_begin;
  int unsigned cancels_mid_stream;
  int unsigned cancels_after_end;  // raced with the stream's last beat
  int unsigned cancel_beats_seen;  // most beats taken from a cancel to its TLAST
  longint      stall_cycles;
  longint      gap_cycles;

  function automatic void flag(string message);
    $display("ERROR llr request source: %s", message);
    errors++;
  endfunction

  function automatic key_t key_of(logic [CELL_W-1:0] cell_id, logic [TAG_W-1:0] tag);
    return {cell_id, tag};
  endfunction

  // SETUP
  // Reads "stream K TAG BEATS ORDER" headers, each followed by its beats. Returns the
  // stream count, or -1 on a missing or bad file.
  function automatic int load(string path);
    int fd;
    string line;
    string order;
    int unsigned cell_id;
    logic [TAG_W-1:0] tag;
    int unsigned count;
    int streams_read = 0;
    streams.delete();
    ring_streams.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      stream_t beats;
      if (wz_tb_pkg::skip_line(line)) continue;
      if ($sscanf(line, "stream %d %h %d %s", cell_id, tag, count, order) != 4 ||
          !(order inside {"req", "ring"}) || count == 0) begin
        $display("ERROR llr request source: bad stream header '%s' in %s", line, path);
        $fclose(fd);
        return -1;
      end
      while (beats.size() < count) begin
        logic [TAG_W-1:0] tuser;
        logic tlast;
        logic [BEAT_W-1:0] tdata;
        if ($fgets(line, fd) == 0 || $sscanf(line, "%h %h %h", tuser, tlast, tdata) != 3) begin
          $display("ERROR llr request source: stream of tag %04h short or malformed in %s", tag,
                   path);
          $fclose(fd);
          return -1;
        end
        beats.push_back('{tuser: tuser, tlast: tlast, tdata: tdata});
      end
      if (order == "ring") ring_streams.push_back(beats);
      else streams[key_of(CELL_W'(cell_id), tag)].push_back(beats);
      streams_read++;
    end
    $fclose(fd);
    return streams_read;
  endfunction

  // Reads "hold TAG N" lines. Returns -1 on a bad file.
  function automatic int load_holds(string path);
    int fd;
    string line;
    logic [TAG_W-1:0] tag;
    int unsigned beat;
    holds.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (wz_tb_pkg::skip_line(line)) continue;
      if ($sscanf(line, "hold %h %d", tag, beat) != 2) begin
        $display("ERROR llr request source: malformed line '%s' in %s", line, path);
        $fclose(fd);
        return -1;
      end
      holds[tag] = beat;
    end
    $fclose(fd);
    return holds.size();
  endfunction

  function automatic void configure(int unsigned lat_min, int unsigned lat_max,
                                    int unsigned cancel_max);
    latency_min = lat_min;
    latency_max = lat_max < lat_min ? lat_min : lat_max;
    cancel_beats_max = cancel_max > CANCEL_BEATS - 1 ? CANCEL_BEATS - 1 : cancel_max;
  endfunction

  // The in-order streams enter the queue ahead of every request.
  function automatic void start();
    foreach (ring_streams[i]) begin
      request_t entry = new_entry(ring_streams[i][0].tuser, '0, 1'b1);
      entry.has_stream = 1;
      entry.beats = ring_streams[i];
      requests.push_back(entry);
    end
  endfunction

  function automatic void release_hold(logic [TAG_W-1:0] tag);
    holds.delete(tag);
  endfunction

  function automatic int unsigned beats_taken_of(logic [TAG_W-1:0] tag);
    return taken_by_tag.exists(tag) ? taken_by_tag[tag] : 0;
  endfunction

  function automatic request_t new_entry(logic [TAG_W-1:0] tag, logic [CELL_W-1:0] cell_id, bit ring);
    request_t entry;
    entry.tag = tag;
    entry.cell_id = cell_id;
    entry.ring = ring;
    entry.has_stream = 0;
    entry.request_cycle = cycle;
    entry.cancel_cycle = -1;
    entry.first_cycle = -1;
    entry.last_cycle = -1;
    entry.beats_sent = 0;
    entry.beats_taken = 0;
    entry.taken_at_cancel = 0;
    entry.tlasts_taken = 0;
    entry.cancel_budget = -1;
    return entry;
  endfunction

  function automatic int open_request(logic [TAG_W-1:0] tag, logic [CELL_W-1:0] cell_id);
    foreach (requests[i])
      if (!requests[i].ring && requests[i].tag == tag && requests[i].cell_id == cell_id &&
          requests[i].tlasts_taken == 0)
        return i;
    return -1;
  endfunction

  function automatic int last_request(logic [TAG_W-1:0] tag, logic [CELL_W-1:0] cell_id);
    for (int i = requests.size() - 1; i >= 0; i--)
      if (!requests[i].ring && requests[i].tag == tag && requests[i].cell_id == cell_id) return i;
    return -1;
  endfunction

  // Every requested stream must have ended with exactly one TLAST by the end of a run.
  function automatic int check_end();
    int missing = 0;
    foreach (requests[i]) begin
      if (requests[i].ring || requests[i].tlasts_taken == 1) continue;
      if (missing < 5)
        flag($sformatf(
             "stream of tag %04h cell %0d requested at cycle %0d ended with %0d TLAST beats, %0d of %0d beats taken",
             requests[i].tag,
             requests[i].cell_id,
             requests[i].request_cycle,
             requests[i].tlasts_taken,
             requests[i].beats_taken,
             requests[i].beats_sent
             ));
      missing++;
    end
    return missing;
  endfunction

  // REQUEST PORT
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (power_on != 2'b11) power_on <= power_on + 1'b1;
  end

  // TREADY is drawn only in deadline mode, so that other runs keep their random sequence.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_o <= '0;
    else cmd_o.tready <= requests_on_i && $urandom_range(99) < ready_pct_i;
  end

  always @(posedge clk) begin
    if (power_on == 2'b11 && cmd_i.tvalid && (!rst_n || !requests_on_i))
      flag($sformatf(
           "m_llr_req valid while it must be idle (%s), tag %04h cell %0d cancel %0b",
           !rst_n ? "reset" : "in-order mode",
           cmd_i.tdata,
           cmd_i.tdest,
           cmd_i.tuser
           ));
    if (rst_n && requests_on_i && cmd_i.tvalid && cmd_o.tready) begin
      if (!cmd_i.tuser) take_request(cmd_i.tdata, cmd_i.tdest);
      else take_cancel(cmd_i.tdata, cmd_i.tdest);
    end
  end

  // Repeated streams of one tag are used in file order, and the last one serves again.
  function automatic void take_request(logic [TAG_W-1:0] tag, logic [CELL_W-1:0] cell_id);
    request_t entry = new_entry(tag, cell_id, 1'b0);
    key_t key = key_of(cell_id, tag);
    if (tag[TAG_W-1-:CELL_W] != cell_id)
      flag($sformatf("request for tag %04h names cell %0d", tag, cell_id));
    if (open_request(tag, cell_id) >= 0)
      flag($sformatf("second request for tag %04h before its stream ended", tag));
    if (streams.exists(key) && streams[key].size() > 0) begin
      entry.has_stream = 1;
      entry.beats = streams[key][0];
      if (streams[key].size() > 1) void'(streams[key].pop_front());
    end else begin
      flag($sformatf("request for tag %04h cell %0d, which has no stream", tag, cell_id));
    end
    requests.push_back(entry);
    requests_taken++;
  endfunction

  // A cancel that meets a stream already ended raced with its TLAST and changes nothing.
  function automatic void take_cancel(logic [TAG_W-1:0] tag, logic [CELL_W-1:0] cell_id);
    int index = open_request(tag, cell_id);
    bit held;
    cancels_taken++;
    if (index < 0) begin
      index = last_request(tag, cell_id);
      if (index < 0) flag($sformatf("cancel for tag %04h cell %0d, never requested", tag, cell_id));
      else if (requests[index].cancel_cycle >= 0)
        flag($sformatf("second cancel for tag %04h", tag));
      else begin
        requests[index].cancel_cycle = cycle;
        cancels_after_end++;
      end
      return;
    end
    if (requests[index].cancel_cycle >= 0) begin
      flag($sformatf("second cancel for tag %04h", tag));
      return;
    end
    held = held_at(requests[index]);
    requests[index].cancel_cycle = cycle;
    requests[index].taken_at_cancel = requests[index].beats_taken;
    if (requests[index].beats_sent == 0) begin
      cancels_before_begin++;
      requests[index].cancel_budget = 0;
    end else if (held) begin
      cancels_mid_stream++;
      requests[index].cancel_budget = 0;
    end else begin
      // A beat already offered counts against the 64.
      int unsigned pending = req_o.tvalid && index == int'(next_request) ? 1 : 0;
      int unsigned most = cancel_beats_max;
      if (most + pending > CANCEL_BEATS - 1) most = CANCEL_BEATS - 1 - pending;
      cancels_mid_stream++;
      requests[index].cancel_budget = $urandom_range(most, 0);
    end
  endfunction

  // BEAT SEQUENCER
  function automatic bit held_at(request_t entry);
    return entry.cancel_cycle < 0 && holds.exists(entry.tag) && entry.beats_sent >= holds[entry.tag];
  endfunction

  // A stream cancelled before it began is one TLAST beat with zero data. A started one gets
  // its TLAST forced once the cancel budget is spent.
  function automatic beat_t next_beat(request_t entry);
    beat_t beat;
    if (entry.cancel_cycle >= 0 && entry.beats_sent == 0 || !entry.has_stream)
      return '{tuser: entry.tag, tlast: 1'b1, tdata: '0};
    beat = entry.beats[entry.beats_sent];
    if (entry.cancel_budget == 0) beat.tlast = 1'b1;
    return beat;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_o <= '0;
      requests.delete();
      taken_by_tag.delete();
      next_request = 0;
      latency_drawn = 0;
      stall_cycles = 0;
      gap_cycles = 0;
    end else if (enable_i) begin
      if (req_o.tvalid && !rsp_i.tready) begin
        stall_cycles++;
      end else begin
        automatic bit offer = 0;
        if (next_request < requests.size() && !held_at(requests[next_request])) begin
          if (!latency_drawn) begin
            wait_cycles = $urandom_range(latency_max, latency_min);
            latency_drawn = 1;
          end
          if (wait_cycles > 0) wait_cycles--;
          else offer = $urandom_range(99) >= gap_pct_i;
        end
        if (offer) begin
          automatic beat_t beat = next_beat(requests[next_request]);
          req_o.tvalid <= 1'b1;
          req_o.tuser  <= beat.tuser;
          req_o.tlast  <= beat.tlast;
          req_o.tdata  <= beat.tdata;
          requests[next_request].beats_sent++;
          if (requests[next_request].cancel_budget > 0) requests[next_request].cancel_budget--;
          if (beat.tlast) begin
            next_request++;
            latency_drawn = 0;
          end
        end else begin
          if (next_request < requests.size()) gap_cycles++;
          req_o.tvalid <= 1'b0;
          req_o.tuser  <= TAG_W'($urandom());
          req_o.tlast  <= 1'($urandom());
          req_o.tdata  <= {$urandom(), $urandom(), $urandom(), $urandom()};
        end
      end
    end else if (!(req_o.tvalid && !rsp_i.tready)) begin
      req_o.tvalid <= 1'b0;
    end
  end

  // STREAM MONITOR
  // Beats taken at the port are matched to the streams in send order.
  int unsigned taking;  // stream whose beats are being taken

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taking = 0;
    end else if (req_o.tvalid && rsp_i.tready) begin
      taken_by_tag[req_o.tuser] = beats_taken_of(req_o.tuser) + 1;
      if (taking >= requests.size()) begin
        flag($sformatf("beat of tag %04h taken with no stream open", req_o.tuser));
      end else begin
        if (req_o.tuser != requests[taking].tag)
          flag($sformatf(
               "beat of tag %04h taken while the stream of tag %04h is open",
               req_o.tuser,
               requests[taking].tag
               ));
        if (requests[taking].beats_taken == 0) requests[taking].first_cycle = cycle;
        requests[taking].beats_taken++;
        if (req_o.tlast) begin
          requests[taking].tlasts_taken++;
          requests[taking].last_cycle = cycle;
          if (requests[taking].cancel_cycle >= 0 && requests[taking].tlasts_taken == 1 &&
              requests[taking].taken_at_cancel < requests[taking].beats_taken) begin
            automatic int unsigned after_cancel =
                requests[taking].beats_taken - requests[taking].taken_at_cancel;
            if (after_cancel > cancel_beats_seen) cancel_beats_seen = after_cancel;
            if (after_cancel > CANCEL_BEATS)
              flag($sformatf(
                   "cancelled stream of tag %04h took %0d beats after its cancel",
                   req_o.tuser,
                   after_cancel
                   ));
          end
          taking++;
        end
      end
    end
  end

  // PORT RULES
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_i.tvalid && !cmd_o.tready |=> cmd_i.tvalid && $stable(
      cmd_i.tdata
  ) && $stable(
      cmd_i.tdest
  ) && $stable(
      cmd_i.tuser
  ))
  else begin
    $error("llr request source: m_llr_req changed while TREADY was low");
    errors++;
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_o.tvalid && !rsp_i.tready |=> req_o.tvalid && $stable(
      req_o.tdata
  ) && $stable(
      req_o.tuser
  ) && $stable(
      req_o.tlast
  ))
  else $error("llr request source: beat changed while TREADY was low");

endmodule
