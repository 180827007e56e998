// Runs the RAM wrapper check at every tile shape and row count of the mapping.
module tb_ram_shapes;

  // Width and depth pairs that reach each macro tile and several row counts
  localparam int unsigned SHAPES = 6;
  localparam int unsigned WIDTHS[SHAPES] = '{256, 64, 40, 1280, 132, 520};
  localparam int unsigned DEPTHS[SHAPES] = '{66, 176, 130, 46, 57, 300};

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic        [SHAPES-1:0] done;
  int unsigned              checks[SHAPES];
  int unsigned              errors[SHAPES];

  for (genvar s = 0; s < SHAPES; s++) begin : g_shape
    tb_ram_macro #(
        .WIDTH(WIDTHS[s]),
        .DEPTH(DEPTHS[s])
    ) u_check (
        .clk     (clk),
        .done_o  (done[s]),
        .checks_o(checks[s]),
        .errors_o(errors[s])
    );
  end

  initial begin
    int unsigned total_checks;
    int unsigned total_errors;
    wait (&done);
    total_checks = 0;
    total_errors = 0;
    for (int s = 0; s < SHAPES; s++) begin
      $display("%0dx%0d: %0d checks, %0d errors", WIDTHS[s], DEPTHS[s], checks[s], errors[s]);
      total_checks += checks[s];
      total_errors += errors[s];
    end
    $display("%0d passed, %0d failed", total_checks - total_errors, total_errors);
    $finish;
  end

endmodule
