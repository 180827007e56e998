// Random check of the macro-mapped RAM wrappers against a plain array.
module tb_ram_macro #(
    parameter int unsigned WIDTH  = 256,
    parameter int unsigned DEPTH  = 66,
    parameter int unsigned CYCLES = 20000
) (
    input  logic        clk,
    output logic        done_o,
    output int unsigned checks_o,
    output int unsigned errors_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // ONE-READ ONE-WRITE
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  wz_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram_1r1w (
      .clk_i    (clk),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  // SINGLE PORT
  logic              port_en;
  logic              port_we;
  logic [ADDR_W-1:0] port_addr;
  logic [ WIDTH-1:0] port_wr_data;
  logic [ WIDTH-1:0] port_rd_data;

  wz_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram_1rw (
      .clk_i    (clk),
      .en_i     (port_en),
      .we_i     (port_we),
      .addr_i   (port_addr),
      .wr_data_i(port_wr_data),
      .rd_data_o(port_rd_data)
  );

  // REFERENCE
  logic [WIDTH-1:0] ref_1r1w       [DEPTH];
  logic [WIDTH-1:0] ref_1rw        [DEPTH];
  logic [WIDTH-1:0] expect_1r1w;
  logic [WIDTH-1:0] expect_1rw;
  bit               read_1r1w_seen;
  bit               read_1rw_seen;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_address(input logic [ADDR_W-1:0] near);
    // Half of the accesses land on the other port's address to exercise collisions.
    if ($urandom_range(1) == 0) begin
      return near;
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  int unsigned checks = 0;
  int unsigned errors = 0;

  initial begin
    done_o = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    port_en = 1'b0;
    port_we = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    port_addr = '0;
    wr_data = '0;
    port_wr_data = '0;

    // Fill both memories so every read has a known expected word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      wr_en = 1'b1;
      wr_addr = ADDR_W'(a);
      wr_data = random_word();
      port_en = 1'b1;
      port_we = 1'b1;
      port_addr = ADDR_W'(a);
      port_wr_data = random_word();
      @(posedge clk);
      ref_1r1w[a] = wr_data;
      ref_1rw[a]  = port_wr_data;
    end

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (read_1r1w_seen) begin
        checks++;
        if (rd_data !== expect_1r1w) begin
          errors++;
          if (errors < 10)
            $display(
                "FAIL: %0dx%0d 1r1w cycle %0d read %h expected %h",
                WIDTH,
                DEPTH,
                cycle,
                rd_data,
                expect_1r1w
            );
        end
      end
      if (read_1rw_seen) begin
        checks++;
        if (port_rd_data !== expect_1rw) begin
          errors++;
          if (errors < 10)
            $display(
                "FAIL: %0dx%0d 1rw cycle %0d read %h expected %h",
                WIDTH,
                DEPTH,
                cycle,
                port_rd_data,
                expect_1rw
            );
        end
      end

      wr_en = $urandom_range(3) != 0;
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      rd_en = $urandom_range(3) != 0;
      rd_addr = random_address(wr_addr);
      port_en = $urandom_range(3) != 0;
      port_we = $urandom_range(1) != 0;
      port_addr = ADDR_W'($urandom_range(DEPTH - 1));
      port_wr_data = random_word();

      @(posedge clk);
      if (rd_en) begin
        expect_1r1w = ref_1r1w[rd_addr];
        read_1r1w_seen = 1'b1;
      end
      if (wr_en) ref_1r1w[wr_addr] = wr_data;
      if (port_en && !port_we) begin
        expect_1rw = ref_1rw[port_addr];
        read_1rw_seen = 1'b1;
      end
      if (port_en && port_we) ref_1rw[port_addr] = port_wr_data;
    end

    done_o = 1'b1;
  end

  assign checks_o = checks;
  assign errors_o = errors;

endmodule
