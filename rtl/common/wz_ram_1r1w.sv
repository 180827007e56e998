// One-read one-write RAM wrapper with registered read data and whole-word writes.
module wz_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  // Arrays above the flow's memory limit go to register-file macros when the
  // layout define is set. Simulation keeps the behavioural model by default.
`ifdef WZ_ASAP7_MACROS
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacros = (WIDTH * DEPTH) > MacroMinBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
    wz_ram_macro_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i)
    );
  end else begin : g_behavioural
    // BEHAVIOURAL MODEL
    // Read and write of one address in one cycle return the old word, as the
    // register-file macros of the reference PDK do.
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) rd_en_i |-> 32'(rd_addr_i) < DEPTH)
  else $error("wz_ram_1r1w: read address out of range");
  assert property (@(posedge clk_i) wr_en_i |-> 32'(wr_addr_i) < DEPTH)
  else $error("wz_ram_1r1w: write address out of range");
`endif

endmodule
