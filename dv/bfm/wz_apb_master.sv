// APB4 master with blocking read and write tasks.
module wz_apb_master #(
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t,
    parameter int unsigned READY_LIMIT = 16  // access cycles before a transfer is given up
) (
    input  logic     clk,
    input  logic     rst_n,
    output apb_req_t req_o,
    input  apb_rsp_t rsp_i
);

  typedef enum logic [1:0] {
    IDLE,
    SETUP,
    ACCESS
  } state_e;

  typedef struct {
    logic [11:0] addr;
    logic        write;
    logic [31:0] data;
  } request_t;

  request_t           requests                                   [$];
  state_e             state;
  request_t           current;
  int unsigned        issued = 0;
  int unsigned        completed = 0;
  int unsigned        wait_cycles;
  logic        [31:0] read_data;
  bit                 aborted;  // last transfer was cut by reset
  int                 errors = 0;

  // Transfers are queued on a falling edge, so the setup phase starts on the next rising
  // edge and a task called right after a rising edge issues in the following cycle.
  task automatic transfer(input logic [11:0] addr, input logic write, input logic [31:0] wdata,
                          output logic [31:0] rdata);
    int unsigned ticket;
    rdata = '0;
    @(negedge clk);
    if (!rst_n) begin
      aborted = 1;
      return;
    end
    ticket = issued;
    issued++;
    requests.push_back('{addr: addr, write: write, data: wdata});
    while (completed <= ticket) @(negedge clk);
    rdata = read_data;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    transfer(addr, 1'b1, data, unused);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    transfer(addr, 1'b0, '0, data);
  endtask

  function automatic apb_req_t setup_phase(request_t request);
    apb_req_t req = '0;
    req.psel   = 1'b1;
    req.paddr  = request.addr;
    req.pwrite = request.write;
    req.pwdata = request.write ? request.data : $urandom();
    req.pstrb  = request.write ? 4'hF : 4'h0;
    return req;
  endfunction

  // TRANSFER SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_o <= '0;
      state = IDLE;
      if (completed != issued) aborted = 1;
      requests.delete();
      completed = issued;
    end else begin
      apb_req_t next;
      next = req_o;
      case (state)
        IDLE: begin
          if (requests.size() > 0) begin
            current = requests.pop_front();
            next    = setup_phase(current);
            state   = SETUP;
          end
        end
        SETUP: begin
          next.penable = 1'b1;
          wait_cycles  = 0;
          state        = ACCESS;
        end
        default: begin
          if (rsp_i.pready || wait_cycles + 1 >= READY_LIMIT) begin
            if (!rsp_i.pready) begin
              $display("ERROR apb: no PREADY within %0d cycles at 0x%03h", READY_LIMIT,
                       current.addr);
              errors++;
            end else if (rsp_i.pslverr) begin
              $display("ERROR apb: PSLVERR on %s of 0x%03h", current.write ? "write" : "read",
                       current.addr);
              errors++;
            end
            read_data = rsp_i.prdata;
            aborted   = 0;
            completed++;
            next        = '0;
            next.pwdata = $urandom();
            state       = IDLE;
          end else begin
            if (wait_cycles == 0) begin
              $display("ERROR apb: PREADY low in the first access cycle at 0x%03h", current.addr);
              errors++;
            end
            wait_cycles++;
          end
        end
      endcase
      req_o <= next;
    end
  end

  // PROTOCOL CHECKS
  assert property (@(posedge clk) disable iff (!rst_n) req_o.penable |-> req_o.psel)
  else $error("apb: PENABLE without PSEL");
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_o.psel && !req_o.penable |=> req_o.psel && req_o.penable &&
                   $stable(
      req_o.paddr
  ) && $stable(
      req_o.pwrite
  ) && $stable(
      req_o.pwdata
  ))
  else $error("apb: setup phase not followed by a stable access phase");
  assert property (@(posedge clk) !rst_n |-> !rsp_i.pready)
  else $error("apb: PREADY high during reset");

endmodule
