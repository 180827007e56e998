// Single-port RAM wrapper with registered read data and whole-word writes.
module wz_ram_1rw #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // Arrays above the flow's memory limit go to one-port SRAM macros when the
  // layout define is set. Simulation keeps the behavioural model by default.
`ifdef WZ_ASAP7_MACROS
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacros = (WIDTH * DEPTH) > MacroMinBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
    wz_ram_macro_1rw #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk_i    (clk_i),
        .en_i     (en_i),
        .we_i     (we_i),
        .addr_i   (addr_i),
        .wr_data_i(wr_data_i),
        .rd_data_o(rd_data_o)
    );
  end else begin : g_behavioural
    // BEHAVIOURAL MODEL
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wr_data_i;
        end else begin
          rd_data_o <= mem_q[addr_i];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < DEPTH)
  else $error("wz_ram_1rw: address out of range");
`endif

endmodule
