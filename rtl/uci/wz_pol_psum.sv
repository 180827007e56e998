// Partial sums of every path: small stages per path, larger stages by pointer, and their g chunks.
module wz_pol_psum
  import wz_uci_pkg::*;
  import wz_pol_dec_pkg::*;
#(
    parameter  int unsigned PATHS  = 8,
    localparam int unsigned PATH_W = (PATHS > 1) ? $clog2(PATHS) : 1
) (
    input  logic                                                          clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                                                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    // leaf decided: slot p takes the small sums of slot src[p] and the bit u[p]
    input  logic                                                          upd_valid_i,
    input  logic        [POL_STAGE_W-1:0]                                 upd_ones_i,
    input  logic        [      PATHS-1:0][        PATH_W-1:0]             upd_src_i,
    input  logic        [      PATHS-1:0]                                 upd_u_i,
    // The unit reads only the fields of the shared operation structs it needs.
    // verilator lint_off UNUSEDSIGNAL
    input  pol_ram_op_t                                                   ram_e0_i,
    input  pol_ram_op_t                                                   ram_e1_i,
    input  pol_ram_op_t                                                   ram_e3_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [      PATHS-1:0][ POL_PS_STAGES-1:0][PATH_W-1:0] ptr_i,
    output logic        [      PATHS-1:0][POL_SMALL_PS_W-1:0]             small_ps_o,
    output logic        [      PATHS-1:0][     POL_CHUNK-1:0]             chunk_o       // at E2
);

  localparam int unsigned ROW_W = PATHS * POL_CHUNK;
  localparam int unsigned SMALL_STAGES = POL_CHUNK_LOG;

  typedef logic [PATHS-1:0][POL_CHUNK-1:0] row_t;

  // Offset of stage s in the small sums, stage s holding 2^s bits
  function automatic int unsigned small_base(int unsigned stage);
    return (1 << stage) - 1;
  endfunction

  // LEAF UPDATE
  // The leaf closes the subtrees of stages below its trailing ones. Their
  // sums fold into the partial sums of the left child that closes, at most 16
  // bits here: bit r is u plus the stored sums of every closed stage s whose
  // bit s of r is clear. Below stage 4 they are stored per path. From stage 4
  // on they are held for the g chunks that fold in the larger stages.
  logic [PATHS-1:0][POL_SMALL_PS_W-1:0] small_q;
  logic [PATHS-1:0][     POL_CHUNK-1:0] fold_q;  // stage-4 fold of the last leaf
  logic [PATHS-1:0][POL_SMALL_PS_W-1:0] small_src;
  logic [PATHS-1:0][     POL_CHUNK-1:0] fold;

  always_comb begin
    for (int unsigned p = 0; p < PATHS; p++) begin
      small_src[p] = small_q[upd_src_i[p]];
      for (int unsigned r = 0; r < POL_CHUNK; r++) begin
        fold[p][r] = upd_u_i[p];
        for (int unsigned s = 0; s < SMALL_STAGES; s++) begin
          if (32'(upd_ones_i) > s && !r[s]) begin
            fold[p][r] = fold[p][r] ^ small_src[p][small_base(s)+(r%(1<<s))];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_valid_i) begin
      for (int unsigned p = 0; p < PATHS; p++) begin
        small_q[p] <= small_src[p];
        for (int unsigned s = 0; s < SMALL_STAGES; s++) begin
          if (upd_ones_i == POL_STAGE_W'(s)) begin
            for (int unsigned r = 0; r < (1 << s); r++) begin
              small_q[p][small_base(s)+r] <= fold[p][r];
            end
          end
        end
        if (upd_ones_i >= POL_STAGE_W'(SMALL_STAGES)) begin
          fold_q[p] <= fold[p];
        end
      end
    end
  end

  assign small_ps_o = small_q;

  // LEFT-CHILD SUMS FROM STAGE 4 ON
  // Chunk c of the left child's sums at stage t is the stage-4 fold plus, for
  // every stage s from 4 to t - 1 with bit s - 4 of c clear, chunk c mod
  // 2^(s-4) of the sums of stage s. Stages 4 and 5 are flops, 6 to 8 RAM.
  row_t [0:0] ps4_q;
  row_t [1:0] ps5_q;
  row_t [POL_PS_STAGES-1:0] stage_rows;
  row_t chunk;
  row_t wr_q;
  logic ram_rd;

  assign ram_rd = ram_e0_i.valid && ram_e0_i.g;
  assign stage_rows[0] = ps4_q[0];
  assign stage_rows[1] = ps5_q[ram_e1_i.chunk[0]];

  for (genvar s = 2; s < POL_PS_STAGES; s++) begin : g_ram
    localparam int unsigned DEPTH = 1 << s;
    logic [$clog2(DEPTH)-1:0] rd_addr;
    logic [$clog2(DEPTH)-1:0] wr_addr;
    logic                     wr_en;

    assign rd_addr = ram_e0_i.chunk[$clog2(DEPTH)-1:0];
    assign wr_addr = ram_e3_i.chunk[$clog2(DEPTH)-1:0];
    assign wr_en   = ram_e3_i.valid && ram_e3_i.g && ram_e3_i.stage == POL_STAGE_W'(s + POL_PS_BOT);

    wz_ram_1r1w #(
        .WIDTH(ROW_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (ram_rd),
        .rd_addr_i(rd_addr),
        .rd_data_o(stage_rows[s]),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_q)
    );
  end

  // E1: FOLD THE STORED STAGES

  always_comb begin
    for (int unsigned p = 0; p < PATHS; p++) begin
      chunk[p] = fold_q[p];
      for (int unsigned s = 0; s < POL_PS_STAGES; s++) begin
        if (32'(ram_e1_i.stage) > s + POL_PS_BOT && !ram_e1_i.chunk[s]) begin
          chunk[p] = chunk[p] ^ stage_rows[s][ptr_i[p][s]];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_e1_i.valid) begin
      chunk_o <= chunk;
    end
  end

  // E3: STORE THE LEFT CHILD'S CHUNK
  // Stage 9's sums serve only the g that folds them and are not stored.
  always_ff @(posedge clk_i) begin
    wr_q <= chunk_o;
    if (ram_e3_i.valid && ram_e3_i.g && ram_e3_i.stage == POL_STAGE_W'(POL_PS_BOT)) begin
      ps4_q[0] <= wr_q;
    end
    if (ram_e3_i.valid && ram_e3_i.g && ram_e3_i.stage == POL_STAGE_W'(POL_PS_BOT + 1)) begin
      ps5_q[ram_e3_i.chunk[0]] <= wr_q;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(upd_valid_i && (ram_e1_i.valid || ram_e3_i.valid)))
  else $error("wz_pol_psum: leaf update while a g chunk folds the sums");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_e3_i.valid && ram_e3_i.g && ram_e3_i.stage <= POL_STAGE_W'(POL_PS_TOP) |->
                   32'(ram_e3_i.chunk) < (1 << (ram_e3_i.stage - POL_STAGE_W'(POL_PS_BOT))))
  else $error("wz_pol_psum: partial-sum chunk beyond its stage");
`endif

endmodule
