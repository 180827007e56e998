// Parity of one code block at one circulant per cycle, from the generated base-graph tables.
module wz_enc_par
  import wz_pkg::*;
  import wz_ldpc_rom_pkg::*;
#(
    parameter int unsigned LANES = MAX_LANES
) (
    input  logic             clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic             start_i,
    input  logic             bg2_i,
    input  logic [ ZC_W-1:0] zc_i,
    input  logic [      2:0] ils_i,
    input  logic [ KP_W-1:0] kp_i,
    input  logic [  K_W-1:0] k_i,
    input  logic [NCB_W-1:0] ncb_i,
    input  logic [NCB_W-1:0] k0_i,
    input  logic [  E_W-1:0] e_i,
    output logic             busy_o,
    output logic             done_o,
    output logic [ROW_W-1:0] rows_o,     // rows encoded, extension rows included
    // codeword buffer, read data one cycle after the request
    output logic             rd_en_o,
    output logic [COL_W-1:0] rd_col_o,
    input  logic [LANES-1:0] rd_data_i,
    output logic             wr_en_o,
    output logic [COL_W-1:0] wr_col_o,
    output logic [LANES-1:0] wr_data_o
);

  localparam int unsigned SPAN_W = E_W + 2;
  localparam int unsigned FLIGHT_W = 4;

  typedef enum logic [2:0] {
    P_IDLE,
    P_SETUP,
    P_LIMIT,
    P_ISSUE,
    P_DRAIN,
    P_INJECT,
    P_DONE
  } par_state_e;

  // Core rows 0 to 3 are first summed over the systematic columns only, then
  // rows 0 to 2 are run in full, one after the other, then the extension rows.
  typedef enum logic [1:0] {
    PH_SUM,
    PH_P0,
    PH_CORE,
    PH_EXT
  } phase_e;

  typedef struct packed {
    logic             valid;
    logic             sum;     // systematic columns only
    logic             first;
    logic             last;
    logic             clear;
    logic             write;
    logic [COL_W-1:0] target;
  } edge_meta_t;

  par_state_e                   state_q;
  phase_e                       phase_q;
  logic                         bg2_q;
  logic       [       ZC_W-1:0] zc_q;
  logic       [            2:0] ils_q;
  logic       [            3:0] tz_q;
  logic       [            2:0] odd_idx_q;
  logic       [      COL_W-1:0] sys_q;
  logic       [      ROW_W-1:0] num_rows_q;
  logic       [      NCB_W-1:0] last_pos_q;  // last circular-buffer position rate matching reads
  logic       [     SPAN_W-1:0] span_q;
  logic       [      NCB_W-1:0] fill_start_q;
  logic       [      NCB_W-1:0] fill_end_q;
  logic       [      NCB_W-1:0] fill_len_q;
  logic       [      NCB_W-1:0] k0_q;
  logic       [      NCB_W-1:0] ncb_q;
  logic       [     SPAN_W-1:0] col_pos_q;  // first buffer position of the row's parity column
  logic       [      ROW_W-1:0] row_q;
  logic       [     EDGE_W-1:0] edge_q;
  logic       [     EDGE_W-1:0] deg_q;
  logic       [EDGE_ADDR_W-1:0] addr_q;
  logic       [EDGE_ADDR_W-1:0] next_base_q;
  logic       [     EDGE_W-1:0] next_deg_q;
  logic       [       ZC_W-1:0] odd_q;  // shift of p0 in the sum of rows 0 to 3
  logic       [   FLIGHT_W-1:0] flight_q;

  logic       [            6:0] rom_row;
  logic       [            6:0] rom_next;
  logic       [            3:0] zc_tz;
  logic                         issue;
  logic                         inject;
  logic                         retire;
  logic                         row_end;
  logic                         ext_more;

  function automatic logic [6:0] rom_index(logic bg2, logic [ROW_W-1:0] row);
    return bg2 ? 7'(BG1_ROWS) + 7'(row) : 7'(row);
  endfunction

  assign rom_row = rom_index(bg2_q, row_q);
  assign rom_next = rom_index(bg2_q, row_q + 1'b1);
  assign issue = (state_q == P_ISSUE);
  assign inject = (state_q == P_INJECT);
  assign row_end = issue && (edge_q == deg_q - 1'b1);
  assign ext_more = (row_q + 1'b1 < num_rows_q) &&
      (col_pos_q + SPAN_W'(zc_q) <= SPAN_W'(last_pos_q));
  assign busy_o = (state_q != P_IDLE);
  assign done_o = (state_q == P_DONE);

  always_comb begin
    zc_tz = '0;
    for (int bit_idx = ZC_W - 1; bit_idx >= 0; bit_idx--) begin
      if (zc_i[bit_idx]) begin
        zc_tz = 4'(bit_idx);
      end
    end
  end

  // SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= P_IDLE;
      phase_q <= PH_SUM;
      row_q   <= '0;
      edge_q  <= '0;
      rows_o  <= '0;
    end else begin
      case (state_q)
        P_IDLE: begin
          if (start_i) begin
            state_q <= P_SETUP;
            phase_q <= PH_SUM;
            row_q   <= '0;
            edge_q  <= '0;
            rows_o  <= ROW_W'(4);
          end
        end
        P_SETUP:  state_q <= P_LIMIT;
        P_LIMIT:  state_q <= P_ISSUE;
        P_ISSUE: begin
          edge_q <= edge_q + 1'b1;
          if (row_end) begin
            edge_q <= '0;
            case (phase_q)
              PH_SUM: begin
                if (row_q == ROW_W'(3)) begin
                  state_q <= P_DRAIN;
                end else begin
                  row_q <= row_q + 1'b1;
                end
              end
              PH_EXT: begin
                if (ext_more) begin
                  row_q  <= row_q + 1'b1;
                  rows_o <= rows_o + 1'b1;
                end else begin
                  state_q <= P_DRAIN;
                end
              end
              default: state_q <= P_DRAIN;
            endcase
          end
        end
        P_INJECT: state_q <= P_DRAIN;
        P_DRAIN: begin
          if (flight_q == '0) begin
            case (phase_q)
              PH_SUM: begin
                phase_q <= PH_P0;
                state_q <= P_INJECT;
              end
              PH_P0: begin
                phase_q <= PH_CORE;
                row_q   <= '0;
                state_q <= P_ISSUE;
              end
              PH_CORE: begin
                if (row_q == ROW_W'(2)) begin
                  phase_q <= PH_EXT;
                  row_q   <= ROW_W'(4);
                  if (col_pos_q <= SPAN_W'(last_pos_q) && num_rows_q > ROW_W'(4)) begin
                    state_q <= P_ISSUE;
                    rows_o  <= rows_o + 1'b1;
                  end else begin
                    state_q <= P_DONE;
                  end
                end else begin
                  row_q   <= row_q + 1'b1;
                  state_q <= P_ISSUE;
                end
              end
              default: state_q <= P_DONE;
            endcase
          end
        end
        P_DONE:   state_q <= P_IDLE;
        default:  state_q <= P_IDLE;
      endcase
    end
  end

  // ROW TABLES
  // The next row's base and degree are looked up one row ahead, so back to
  // back rows issue without a gap. Every row has at least three edges.
  always_ff @(posedge clk_i) begin
    next_base_q <= ROW_BASE[rom_next];
    next_deg_q  <= ROW_DEG[rom_next];
    if (state_q == P_SETUP) begin
      addr_q <= ROW_BASE[rom_row];
      deg_q  <= ROW_DEG[rom_row];
    end else if (state_q == P_DRAIN && flight_q == '0) begin
      if (phase_q == PH_P0) begin
        addr_q <= ROW_BASE[rom_index(bg2_q, '0)];
        deg_q  <= ROW_DEG[rom_index(bg2_q, '0)];
      end else if (row_q == ROW_W'(2)) begin
        addr_q <= ROW_BASE[rom_index(bg2_q, ROW_W'(4))];
        deg_q  <= ROW_DEG[rom_index(bg2_q, ROW_W'(4))];
      end else begin
        addr_q <= next_base_q;
        deg_q  <= next_deg_q;
      end
    end else if (issue) begin
      if (row_end) begin
        addr_q <= next_base_q;
        deg_q  <= next_deg_q;
      end else begin
        addr_q <= addr_q + 1'b1;
      end
    end
  end

  // JOB GEOMETRY
  // The parity columns are computed up to the last one that rate matching
  // reads, from [k0, k0 + E + F) when the span reaches the filler, wrapped
  // at Ncb. A start inside the filler counts the filler as well, which can
  // only add a column.
  always_ff @(posedge clk_i) begin
    if (start_i && state_q == P_IDLE) begin
      bg2_q        <= bg2_i;
      zc_q         <= zc_i;
      ils_q        <= ils_i;
      tz_q         <= zc_tz;
      odd_idx_q    <= 3'((zc_i >> zc_tz) >> 1);
      sys_q        <= bg2_i ? COL_W'(BG2_SYS_COLS) : COL_W'(BG1_SYS_COLS);
      num_rows_q   <= bg2_i ? ROW_W'(BG2_ROWS) : ROW_W'(BG1_ROWS);
      span_q       <= SPAN_W'(k0_i) + SPAN_W'(e_i);
      fill_start_q <= NCB_W'(kp_i) - NCB_W'({zc_i, 1'b0});
      fill_end_q   <= NCB_W'(k_i) - NCB_W'({zc_i, 1'b0});
      fill_len_q   <= NCB_W'(k_i - K_W'(kp_i));
      k0_q         <= k0_i;
      ncb_q        <= ncb_i;
    end
    if (state_q == P_SETUP) begin
      if (k0_q < fill_end_q && span_q > SPAN_W'(fill_start_q)) begin
        span_q <= span_q + SPAN_W'(fill_len_q);
      end
      col_pos_q <= bg2_q ? SPAN_W'(zc_q) * SPAN_W'(BG2_SYS_COLS + 2) :
          SPAN_W'(zc_q) * SPAN_W'(BG1_SYS_COLS + 2);
    end
    if (state_q == P_LIMIT) begin
      last_pos_q <= (span_q > SPAN_W'(ncb_q)) ? ncb_q - 1'b1 : NCB_W'(span_q - 1'b1);
    end
    if (issue && row_end && phase_q == PH_EXT) begin
      col_pos_q <= col_pos_q + SPAN_W'(zc_q);
    end
  end

  // EDGE LOOKUP
  edge_meta_t             meta_d1_q;
  edge_meta_t             meta_d2_q;
  edge_meta_t             meta_d3_q;
  edge_meta_t             meta_issue;
  logic       [COL_W-1:0] edge_col;
  logic       [ ZC_W-1:0] edge_shift;

  always_comb begin
    meta_issue.valid  = issue;
    meta_issue.sum    = (phase_q == PH_SUM);
    meta_issue.first  = (edge_q == '0);
    meta_issue.last   = row_end;
    meta_issue.clear  = (phase_q != PH_SUM) || (row_q == '0);
    meta_issue.write  = (phase_q != PH_SUM);
    meta_issue.target = (phase_q == PH_EXT) ? sys_q + COL_W'(row_q) : sys_q + COL_W'(row_q) + 1'b1;
  end

  wz_ldpc_shift u_shift (
      .clk_i    (clk_i),
      .advance_i(1'b1),
      .valid_i  (issue),
      .addr_i   (addr_q),
      .ils_i    (ils_q),
      .tz_i     (tz_q),
      .odd_idx_i(odd_idx_q),
      .col_o    (edge_col),
      .shift_o  (edge_shift)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_d1_q <= '0;
      meta_d2_q <= '0;
      meta_d3_q <= '0;
    end else begin
      meta_d1_q <= meta_issue;
      meta_d2_q <= meta_d1_q;
      meta_d3_q <= meta_d2_q;
    end
  end

  // READ
  logic use_edge;

  assign use_edge = meta_d3_q.valid &&
      (meta_d3_q.sum ? (edge_col < sys_q) : (edge_col != meta_d3_q.target));
  assign rd_en_o = use_edge;
  assign rd_col_o = edge_col;

  always_ff @(posedge clk_i) begin
    if (start_i && state_q == P_IDLE) begin
      odd_q <= '0;
    end else if (meta_d3_q.valid && meta_d3_q.sum && edge_col == sys_q) begin
      odd_q <= odd_q ^ edge_shift;
    end
  end

  // ROTATE
  // p0 is the sum of rows 0 to 3 rotated back by the odd shift of its column,
  // so the accumulator itself is sent through the rotator once.
  edge_meta_t             meta_rd_q;
  logic                   use_rd_q;
  logic                   inject_q;
  logic       [ ZC_W-1:0] shift_rd_q;
  edge_meta_t             meta_rot_q;
  logic                   use_rot_q;
  // verilator lint_off UNUSEDSIGNAL
  // The filter mode is spent at the read stage.
  edge_meta_t             meta_acc_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                   use_acc_q;
  logic       [LANES-1:0] rot_in;
  logic       [LANES-1:0] rot_out;
  logic       [LANES-1:0] acc_q;
  logic       [LANES-1:0] acc_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_rd_q  <= '0;
      use_rd_q   <= 1'b0;
      inject_q   <= 1'b0;
      shift_rd_q <= '0;
      meta_rot_q <= '0;
      use_rot_q  <= 1'b0;
      meta_acc_q <= '0;
      use_acc_q  <= 1'b0;
    end else begin
      if (inject) begin
        meta_rd_q <= '{
            valid: 1'b1,
            sum: 1'b0,
            first: 1'b1,
            last: 1'b1,
            clear: 1'b1,
            write: 1'b1,
            target: sys_q
        };
        use_rd_q <= 1'b1;
        inject_q <= 1'b1;
        shift_rd_q <= (odd_q == '0) ? '0 : zc_q - odd_q;
      end else begin
        meta_rd_q  <= meta_d3_q;
        use_rd_q   <= use_edge;
        inject_q   <= 1'b0;
        shift_rd_q <= edge_shift;
      end
      meta_rot_q <= meta_rd_q;
      use_rot_q  <= use_rd_q;
      meta_acc_q <= meta_rot_q;
      use_acc_q  <= use_rot_q;
    end
  end

  assign rot_in = inject_q ? acc_q : rd_data_i;

  wz_enc_rot #(
      .LANES(LANES)
  ) u_rot (
      .clk_i  (clk_i),
      .data_i (rot_in),
      .shift_i(shift_rd_q),
      .zc_i   (zc_q),
      .data_o (rot_out)
  );

  // ACCUMULATE
  assign acc_next = ((meta_acc_q.first && meta_acc_q.clear) ? '0 : acc_q) ^
      (use_acc_q ? rot_out : '0);
  assign retire = meta_acc_q.valid;
  assign wr_en_o = meta_acc_q.valid && meta_acc_q.last && meta_acc_q.write;
  assign wr_col_o = meta_acc_q.target;
  assign wr_data_o = acc_next;

  always_ff @(posedge clk_i) begin
    if (meta_acc_q.valid) begin
      acc_q <= acc_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(issue || inject) - FLIGHT_W'(retire);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == P_IDLE)
  else $error("wz_enc_par: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) use_edge |-> edge_col < COL_W'(CW_COLS) &&
                   edge_shift < zc_q)
  else $error("wz_enc_par: edge column or shift out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) use_edge && !meta_d3_q.sum |->
                   edge_col < meta_d3_q.target)
  else $error("wz_enc_par: row reads a parity column not yet written");
  assert property (@(posedge clk_i) disable iff (!rst_ni) inject |-> flight_q == '0)
  else $error("wz_enc_par: p0 rotation before the row sum is complete");
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_q < FLIGHT_W'(12))
  else $error("wz_enc_par: pipeline count out of range");
`endif

endmodule
