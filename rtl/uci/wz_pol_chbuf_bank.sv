// One lane bank of the polar channel buffers: full-width accumulation by read-modify-write.
module wz_pol_chbuf_bank
  import wz_pkg::*;
  import wz_uci_pkg::*;
#(
    parameter int unsigned IN_LLRS = 2,  // entries offered per cycle
    parameter int unsigned LANES = 8,  // positions per bank word
    parameter int unsigned FIFO_DEPTH = 6,
    localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_valid_i,
    input logic alloc_buf_i,
    input logic fill_buf_i,
    input logic [IN_LLRS-1:0] in_valid_i,
    input logic [IN_LLRS-1:0][POL_WORD_IDX_W-1:0] in_word_i,
    input logic [IN_LLRS-1:0][LANE_W-1:0] in_lane_i,
    input logic [IN_LLRS-1:0][POL_CH_W-1:0] in_llr_i,
    output logic room_o,  // every entry of one offer fits
    output logic idle_o,
    input logic rd_valid_i,
    input logic rd_buf_i,
    input logic [POL_WORD_IDX_W-1:0] rd_word_i,
    output logic [LANES-1:0][POL_ACC_W-1:0] rd_acc_o,  // one cycle after the read
    output logic [LANES-1:0] rd_written_o
);

  localparam int unsigned ENTRY_W = POL_ACC_W + 1;  // accumulator and written bit
  localparam int unsigned WORD_W = LANES * ENTRY_W;
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned CNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic [POL_WORD_IDX_W-1:0] word;
    logic [LANE_W-1:0]         lane;
    logic [POL_CH_W-1:0]       llr;
  } update_t;

  typedef struct packed {
    logic                 written;
    logic [POL_ACC_W-1:0] acc;
  } entry_t;

  // UPDATE FIFO
  update_t             fifo_q     [FIFO_DEPTH];
  logic    [PTR_W-1:0] wr_ptr_q;
  logic    [PTR_W-1:0] rd_ptr_q;
  logic    [CNT_W-1:0] count_q;
  logic    [CNT_W-1:0] push_count;
  logic                pop;

  function automatic logic [PTR_W-1:0] ptr_add(input logic [PTR_W-1:0] ptr,
                                               input int unsigned step);
    int unsigned sum;
    sum = 32'(ptr) + step;
    if (sum >= FIFO_DEPTH) sum = sum - FIFO_DEPTH;
    return PTR_W'(sum);
  endfunction

  always_comb begin
    push_count = '0;
    for (int unsigned e = 0; e < IN_LLRS; e++) begin
      push_count = push_count + CNT_W'(in_valid_i[e]);
    end
  end

  assign room_o = (32'(count_q) + IN_LLRS <= FIFO_DEPTH);
  assign pop = (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= ptr_add(wr_ptr_q, 32'(push_count));
      if (pop) begin
        rd_ptr_q <= ptr_add(rd_ptr_q, 1);
      end
      count_q <= count_q + push_count - CNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    int unsigned slot;
    slot = 0;
    for (int unsigned e = 0; e < IN_LLRS; e++) begin
      if (in_valid_i[e]) begin
        fifo_q[ptr_add(
            wr_ptr_q, slot
        )] <=
        '{word: in_word_i[e], lane: in_lane_i[e], llr: in_llr_i[e]};
        slot = slot + 1;
      end
    end
  end

  // MERGE STAGE
  // The word read at the pop is merged and written back in the next cycle.
  // A word written in the cycle before the merge is not yet in the read data,
  // so it is taken from the forwarding register instead.
  update_t                                     head;
  logic                                        merge_valid_q;
  update_t                                     merge_q;
  logic                                        fwd_valid_q;
  logic    [POL_WORD_IDX_W-1:0]                fwd_word_q;
  entry_t  [         LANES-1:0]                fwd_data_q;
  logic    [      POL_BUFS-1:0][POL_WORDS-1:0] word_valid_q;  // word written since allocation
  logic    [      POL_BUFS-1:0][   WORD_W-1:0] ram_rd_data;
  entry_t  [         LANES-1:0]                base;
  entry_t  [         LANES-1:0]                merged;

  assign head = fifo_q[rd_ptr_q];

  always_comb begin
    if (fwd_valid_q && fwd_word_q == merge_q.word) begin
      base = fwd_data_q;
    end else if (word_valid_q[fill_buf_i][merge_q.word]) begin
      base = ram_rd_data[fill_buf_i];
    end else begin
      base = '0;
    end
    merged = base;
    merged[merge_q.lane].acc = base[merge_q.lane].acc + POL_ACC_W'(signed'(merge_q.llr));
    merged[merge_q.lane].written = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
      fwd_valid_q   <= 1'b0;
      word_valid_q  <= '0;
    end else begin
      merge_valid_q <= pop;
      fwd_valid_q   <= merge_valid_q;
      if (merge_valid_q) begin
        word_valid_q[fill_buf_i][merge_q.word] <= 1'b1;
      end
      if (alloc_valid_i) begin
        word_valid_q[alloc_buf_i] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      merge_q <= head;
    end
    if (merge_valid_q) begin
      fwd_word_q <= merge_q.word;
      fwd_data_q <= merged;
    end
  end

  // STORAGE
  // Each buffer has its own RAM. Its read port serves the merge stage while
  // the buffer fills and the decoder while the decoder holds it.
  logic [POL_BUFS-1:0] rd_word_valid_q;

  for (genvar b = 0; b < POL_BUFS; b++) begin : g_buf
    logic                      fill_sel;
    logic                      ram_rd_en;
    logic [POL_WORD_IDX_W-1:0] ram_rd_addr;

    assign fill_sel = (fill_buf_i == 1'(b));
    assign ram_rd_en = (pop && fill_sel) || (rd_valid_i && rd_buf_i == 1'(b));
    assign ram_rd_addr = (pop && fill_sel) ? head.word : rd_word_i;

    wz_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(POL_WORDS)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (ram_rd_en),
        .rd_addr_i(ram_rd_addr),
        .rd_data_o(ram_rd_data[b]),
        .wr_en_i  (merge_valid_q && fill_sel),
        .wr_addr_i(merge_q.word),
        .wr_data_i(merged)
    );
  end

  // DECODER READ
  logic rd_buf_q;

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rd_buf_q <= rd_buf_i;
      for (int unsigned b = 0; b < POL_BUFS; b++) begin
        rd_word_valid_q[b] <= word_valid_q[b][rd_word_i];
      end
    end
  end

  entry_t [LANES-1:0] rd_entries;

  always_comb begin
    rd_entries = ram_rd_data[rd_buf_q];
    for (int unsigned l = 0; l < LANES; l++) begin
      rd_acc_o[l] = rd_entries[l].acc;
      rd_written_o[l] = rd_entries[l].written && rd_word_valid_q[rd_buf_q];
    end
  end

  assign idle_o = (count_q == '0) && !merge_valid_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) + 32'(push_count) <= FIFO_DEPTH)
  else $error("wz_pol_chbuf_bank: update FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |->
                   !(rd_buf_i == fill_buf_i && (pop || merge_valid_q)))
  else $error("wz_pol_chbuf_bank: decoder read of the buffer being filled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |->
                   !(alloc_buf_i == fill_buf_i && !idle_o))
  else $error("wz_pol_chbuf_bank: buffer allocated with updates in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(fill_buf_i) |-> $past(idle_o))
  else $error("wz_pol_chbuf_bank: fill buffer changed with updates in flight");
`endif

endmodule
