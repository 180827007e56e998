// LLR stages of every path, the channel copy, the f and g units and the leaf LLRs.
module wz_pol_llr
  import wz_uci_pkg::*;
  import wz_pol_dec_pkg::*;
#(
    parameter  int unsigned PATHS  = 8,
    localparam int unsigned PATH_W = (PATHS > 1) ? $clog2(PATHS) : 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [POL_LOG_N_W-1:0] log_n_i,
    // channel LLRs in natural order, 16 per word
    input logic ld_valid_i,
    input logic [POL_WORD_IDX_W-1:0] ld_word_i,
    input wz_pol_chword_t ld_data_i,
    // The unit reads only the fields of the shared operation structs it needs.
    // verilator lint_off UNUSEDSIGNAL
    input pol_ram_op_t ram_e0_i,
    input pol_ram_op_t ram_e1_i,
    input pol_ram_op_t ram_e2_i,
    input pol_ram_op_t ram_e3_i,
    input pol_flop_op_t flop_i,
    input pol_leaf_op_t leaf_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [PATHS-1:0][POL_LLR_STAGES-1:0][PATH_W-1:0] ptr_i,
    input logic [PATHS-1:0][POL_CHUNK-1:0] ps_chunk_i,  // at E2
    input logic [PATHS-1:0][POL_SMALL_PS_W-1:0] small_ps_i,
    output llr_t [PATHS-1:0] leaf_llr_o
);

  localparam int unsigned CHUNK_W = POL_CHUNK * POL_LLR_W;
  localparam int unsigned ROW_W = PATHS * CHUNK_W;
  localparam int unsigned CH_DEPTH = 1 << POL_CH_ADDR_W;
  localparam int unsigned STAGE_DEPTH = (1 << POL_STAGE_ADDR_W) - 1;

  typedef llr_t [POL_CHUNK-1:0] chunk_t;

  // CHANNEL COPY
  // Bank A holds the first half of the channel LLRs and bank B the second, so
  // that f and g read one word of each.
  logic [POL_WORD_IDX_W-1:0] ch_half;
  logic                      ch_wr_a;
  logic                      ch_wr_b;
  logic [ POL_CH_ADDR_W-1:0] ch_wr_addr;
  logic                      ch_rd;
  logic [       CHUNK_W-1:0] ch_a;
  logic [       CHUNK_W-1:0] ch_b;

  assign ch_half = POL_WORD_IDX_W'(1 << (log_n_i - POL_LOG_N_W'(POL_LOG_N_MIN)));
  assign ch_wr_a = ld_valid_i && ld_word_i < ch_half;
  assign ch_wr_b = ld_valid_i && ld_word_i >= ch_half;
  assign ch_wr_addr = POL_CH_ADDR_W'(ch_wr_a ? ld_word_i : ld_word_i - ch_half);
  assign ch_rd = ram_e0_i.valid && ram_e0_i.channel;

  wz_ram_1r1w #(
      .WIDTH(CHUNK_W),
      .DEPTH(CH_DEPTH)
  ) u_ch_a (
      .clk_i    (clk_i),
      .rd_en_i  (ch_rd),
      .rd_addr_i(ram_e0_i.chunk),
      .rd_data_o(ch_a),
      .wr_en_i  (ch_wr_a),
      .wr_addr_i(ch_wr_addr),
      .wr_data_i(ld_data_i)
  );

  wz_ram_1r1w #(
      .WIDTH(CHUNK_W),
      .DEPTH(CH_DEPTH)
  ) u_ch_b (
      .clk_i    (clk_i),
      .rd_en_i  (ch_rd),
      .rd_addr_i(ram_e0_i.chunk),
      .rd_data_o(ch_b),
      .wr_en_i  (ch_wr_b),
      .wr_addr_i(ch_wr_addr),
      .wr_data_i(ld_data_i)
  );

  // STAGE RAM
  // One row holds the same chunk of every path's copy, so all paths read and
  // write in step, and a path picks the copy its pointer names.
  logic                        st_rd;
  logic [POL_STAGE_ADDR_W-1:0] st_rd_addr;
  logic [           ROW_W-1:0] st_a;
  logic [           ROW_W-1:0] st_b;
  logic                        st_wr;
  logic                        st_wr_a;
  logic                        st_wr_b;
  logic [POL_STAGE_ADDR_W-1:0] st_wr_addr;
  logic [ POL_CHUNK_IDX_W-1:0] st_wr_half;
  logic [           ROW_W-1:0] st_wr_data;

  assign st_rd = ram_e0_i.valid && !ram_e0_i.channel;
  assign st_rd_addr = pol_stage_base(ram_e0_i.stage + 1'b1) + POL_STAGE_ADDR_W'(ram_e0_i.chunk);
  assign st_wr = ram_e3_i.valid && ram_e3_i.stage >= POL_STAGE_W'(POL_RAM_BOT);
  assign st_wr_half = POL_CHUNK_IDX_W'(1 << (ram_e3_i.stage - POL_STAGE_W'(POL_RAM_BOT)));
  assign st_wr_a = st_wr && ram_e3_i.chunk < st_wr_half;
  assign st_wr_b = st_wr && ram_e3_i.chunk >= st_wr_half;
  assign st_wr_addr = pol_stage_base(
      ram_e3_i.stage
  ) + POL_STAGE_ADDR_W'(st_wr_a ? ram_e3_i.chunk : ram_e3_i.chunk - st_wr_half);

  wz_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage_a (
      .clk_i    (clk_i),
      .rd_en_i  (st_rd),
      .rd_addr_i(st_rd_addr),
      .rd_data_o(st_a),
      .wr_en_i  (st_wr_a),
      .wr_addr_i(st_wr_addr),
      .wr_data_i(st_wr_data)
  );

  wz_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage_b (
      .clk_i    (clk_i),
      .rd_en_i  (st_rd),
      .rd_addr_i(st_rd_addr),
      .rd_data_o(st_b),
      .wr_en_i  (st_wr_b),
      .wr_addr_i(st_wr_addr),
      .wr_data_i(st_wr_data)
  );

  // STAGE FLOPS
  llr_t [PATHS-1:0][1:0] st1_q;
  llr_t [PATHS-1:0][3:0] st2_q;
  llr_t [PATHS-1:0][7:0] st3_q;
  llr_t [PATHS-1:0][POL_CHUNK-1:0] st4_q;

  // E1: POINTER SELECT
  chunk_t [PATHS-1:0] a_q;
  chunk_t [PATHS-1:0] b_q;

  always_ff @(posedge clk_i) begin
    if (ram_e1_i.valid) begin
      for (int unsigned p = 0; p < PATHS; p++) begin
        if (ram_e1_i.channel) begin
          a_q[p] <= ch_a;
          b_q[p] <= ch_b;
        end else begin
          a_q[p] <= st_a[ptr_i[p][ram_e1_i.stage]*CHUNK_W+:CHUNK_W];
          b_q[p] <= st_b[ptr_i[p][ram_e1_i.stage]*CHUNK_W+:CHUNK_W];
        end
      end
    end
  end

  // E2: F AND G
  // The single-cycle stages below the flops share the units with the RAM
  // stages, whose operations never overlap them.
  chunk_t [PATHS-1:0]                a_in;
  chunk_t [PATHS-1:0]                b_in;
  logic   [PATHS-1:0][POL_CHUNK-1:0] u_in;
  logic                              g_in;
  chunk_t [PATHS-1:0]                fg_out;
  chunk_t [PATHS-1:0]                res_q;

  always_comb begin
    a_in = a_q;
    b_in = b_q;
    u_in = ps_chunk_i;
    g_in = ram_e2_i.g;
    if (flop_i.valid) begin
      g_in = flop_i.g;
      for (int unsigned p = 0; p < PATHS; p++) begin
        a_in[p] = '0;
        b_in[p] = '0;
        u_in[p] = '0;
        case (flop_i.stage)
          POL_STAGE_W'(3): begin
            for (int unsigned j = 0; j < 8; j++) begin
              a_in[p][j] = st4_q[ptr_i[p][3]][j];
              b_in[p][j] = st4_q[ptr_i[p][3]][j+8];
              u_in[p][j] = small_ps_i[p][7+j];
            end
          end
          POL_STAGE_W'(2): begin
            for (int unsigned j = 0; j < 4; j++) begin
              a_in[p][j] = st3_q[ptr_i[p][2]][j];
              b_in[p][j] = st3_q[ptr_i[p][2]][j+4];
              u_in[p][j] = small_ps_i[p][3+j];
            end
          end
          default: begin
            for (int unsigned j = 0; j < 2; j++) begin
              a_in[p][j] = st2_q[ptr_i[p][1]][j];
              b_in[p][j] = st2_q[ptr_i[p][1]][j+2];
              u_in[p][j] = small_ps_i[p][1+j];
            end
          end
        endcase
      end
    end
  end

  for (genvar p = 0; p < PATHS; p++) begin : g_path
    wz_pol_fg #(
        .LANES(POL_CHUNK)
    ) u_fg (
        .g_i  (g_in),
        .a_i  (a_in[p]),
        .b_i  (b_in[p]),
        .u_i  (u_in[p]),
        .llr_o(fg_out[p])
    );
  end

  always_ff @(posedge clk_i) begin
    if (ram_e2_i.valid) begin
      res_q <= fg_out;
    end
  end

  // E3: WRITE
  always_comb begin
    for (int unsigned p = 0; p < PATHS; p++) begin
      st_wr_data[p*CHUNK_W+:CHUNK_W] = res_q[p];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < PATHS; p++) begin
      if (ram_e3_i.valid && ram_e3_i.stage == POL_STAGE_W'(POL_FLOP_TOP)) begin
        st4_q[p] <= res_q[p];
      end
      if (flop_i.valid && flop_i.stage == POL_STAGE_W'(3)) begin
        st3_q[p] <= fg_out[p][7:0];
      end
      if (flop_i.valid && flop_i.stage == POL_STAGE_W'(2)) begin
        st2_q[p] <= fg_out[p][3:0];
      end
      if (flop_i.valid && flop_i.stage == POL_STAGE_W'(1)) begin
        st1_q[p] <= fg_out[p][1:0];
      end
    end
  end

  // LEAF
  // An even leaf is f of the stage-1 pair, an odd leaf g with the bit before it.
  always_comb begin
    for (int unsigned p = 0; p < PATHS; p++) begin
      leaf_llr_o[p] = leaf_i.index[0] ?
          pol_g(st1_q[ptr_i[p][0]][0], st1_q[ptr_i[p][0]][1], small_ps_i[p][0]) :
          pol_f(st1_q[ptr_i[p][0]][0], st1_q[ptr_i[p][0]][1]);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(flop_i.valid && ram_e2_i.valid))
  else $error("wz_pol_llr: f and g units claimed twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_valid_i |-> ld_word_i < 2 * ch_half)
  else $error("wz_pol_llr: channel word beyond the code length");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_e0_i.valid && !ram_e0_i.channel |-> ram_e0_i.stage >= POL_STAGE_W'(POL_FLOP_TOP)
                   && ram_e0_i.stage < POL_STAGE_W'(POL_LOG_N_MAX - 1))
  else $error("wz_pol_llr: stage RAM read outside its stages");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_e3_i.valid |-> ram_e3_i.stage >= POL_STAGE_W'(POL_FLOP_TOP))
  else $error("wz_pol_llr: RAM operation below the stage RAM");
`endif

endmodule
